`timescale 1ns / 1ps

// Gate-level reset check: every register starts unknown, the inputs idle, and
// after reset every control output must be known in every cycle
module tb_gl_reset;
  import ut_pkg::*;

  localparam realtime HALF_PERIOD = 1.389ns;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned RUN_CYCLES = 6000;

  logic clk;
  logic rst_n;

  logic ord_valid;
  logic [ORD_W-1:0] ord_data;
  logic ord_last;
  logic ord_abort;
  logic rpt_ready;
  logic [APB_DW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic log_tvalid;
  logic [LOG_W-1:0] log_tdata;
  logic log_tlast;
  logic kill;
  logic irq;

  logic [5:0] start_controls;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  ut_t2t_top u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_a_valid(1'b0),
      .i_a_data('0),
      .i_a_keep('0),
      .i_a_last(1'b0),
      .i_a_err(1'b0),
      .i_b_valid(1'b0),
      .i_b_data('0),
      .i_b_keep('0),
      .i_b_last(1'b0),
      .i_b_err(1'b0),
      .o_ord_valid(ord_valid),
      .i_ord_ready(1'b1),
      .o_ord_data(ord_data),
      .o_ord_last(ord_last),
      .o_ord_abort(ord_abort),
      .i_rpt_valid(1'b0),
      .o_rpt_ready(rpt_ready),
      .i_rpt_data('0),
      .i_psel(1'b0),
      .i_penable(1'b0),
      .i_pwrite(1'b0),
      .i_paddr('0),
      .i_pwdata('0),
      .i_pstrb('0),
      .i_pprot('0),
      .o_prdata(prdata),
      .o_pready(pready),
      .o_pslverr(pslverr),
      .o_log_tvalid(log_tvalid),
      .i_log_tready(1'b1),
      .o_log_tdata(log_tdata),
      .o_log_tlast(log_tlast),
      .o_kill(kill),
      .o_irq(irq)
  );

  // Control outputs
  function automatic logic [9:0] controls();
    return {
      ord_valid, ord_last, ord_abort, rpt_ready, pready, pslverr, log_tvalid, log_tlast, kill, irq
    };
  endfunction

  // Control outputs that come from flops alone. The others (o_rpt_ready,
  // o_pready, o_pslverr, o_log_tvalid) are gated with i_rst_n and are low
  // from time zero.
  function automatic logic [5:0] flop_controls();
    return {ord_valid, ord_last, ord_abort, log_tlast, kill, irq};
  endfunction

  initial begin
    errors = 0;
    rst_n  = 1'b0;

    // Start from X
    #(HALF_PERIOD / 2);
    start_controls = flop_controls();
    foreach (start_controls[index]) begin
      if (!$isunknown(start_controls[index])) begin
        errors++;
        $error(
            "before the first clock edge: flop outputs %b (ord_valid ord_last ord_abort log_tlast kill irq), expected all X",
            start_controls);
        break;
      end
    end

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown(controls())) begin
        errors++;
        if (errors <= 10) begin
          $error(
              "cycle %0d after reset: control outputs %b (ord_valid ord_last ord_abort rpt_ready pready pslverr log_tvalid log_tlast kill irq)",
              cycle, controls());
        end
      end
      if (cycle == 0 && kill !== 1'b1) begin
        errors++;
        $error("o_kill is %b in the first cycle after reset, expected set", kill);
      end
    end

    if (errors == 0) begin
      $display("TEST gl_reset PASSED: %0d cycles after reset with every control output known",
               RUN_CYCLES);
    end else begin
      $display("TEST gl_reset FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
