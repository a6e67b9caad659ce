// Formal harness of the decision log ring at its production size
module ut_ring_formal
  import ut_pkg::*;
  import ut_audit_pkg::*;
#(
    parameter int unsigned IDX_W = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                      i_wr_valid,
    input log_rec_t                  i_wr_rec,
    input logic     [LOG_FILL_W-1:0] i_irq_level,
    input logic                      i_tready,
    input logic     [     IDX_W-1:0] i_watch
);

  localparam int unsigned REC_W = $bits(log_rec_t);

  // Reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // The bounded runs start from any state the proof's invariants allow,
  // because an overflow needs 256 writes from reset
  always_comb begin
`ifdef START_ANY
    if (first_r) begin
      assume (i_rst_n && u_props.state_ok);
    end
`else
    if (first_r) begin
      assume (!i_rst_n);
    end
`endif
    // Record indices never wrap, which covers the first 2^64 - 1 writes
    assume (u_props.written_r != '1);
  end

  // Ring
  logic tvalid;
  logic [LOG_W-1:0] tdata;
  logic tlast;
  logic [LOG_FILL_W-1:0] fill;
  logic overflow;
  logic irq_ev;

  ut_audit_ring u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr_valid (i_wr_valid),
      .i_wr_rec   (i_wr_rec),
      .i_irq_level(i_irq_level),
      .o_tvalid   (tvalid),
      .i_tready   (i_tready),
      .o_tdata    (tdata),
      .o_tlast    (tlast),
      .o_fill     (fill),
      .o_overflow (overflow),
      .o_irq_ev   (irq_ev)
  );

  ut_ring_props #(
      .REC_W(REC_W),
      .IDX_W(IDX_W)
  ) u_props (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_valid  (i_wr_valid),
      .i_wr_rec    (i_wr_rec),
      .i_tvalid    (tvalid),
      .i_tready    (i_tready),
      .i_tdata     (tdata),
      .i_tlast     (tlast),
      .i_fill      (fill),
      .i_overflow  (overflow),
      .i_watch     (i_watch),
      .i_wr_ptr    (u_dut.wr_ptr_r),
      .i_rd_ptr    (u_dut.rd_ptr_r),
      .i_count     (u_dut.count_r),
      .i_staged    (u_dut.staged_r),
      .i_staged_rec(u_dut.ram_rdata),
      .i_slot_rec  (u_dut.u_ring.g_array.mem_r[u_props.watch_r[$clog2(LOG_DEPTH)-1:0]]),
      .i_out_beat  (u_dut.beat_r),
      .i_out_rec   (u_dut.out_r)
  );

`ifdef COVER
  // Reachability of the events the properties are about
  c_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) overflow);

  c_overflow_staged :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) overflow && u_dut.staged_r && tvalid);

  c_last_and_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      tvalid && i_tready && tlast && u_dut.staged_r);

  c_watched_leaves :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      tvalid && i_tready && tlast && (u_props.port_idx == u_props.watch) && (u_props.watch != '0));
`endif

`ifdef COVER_RESET
  // Port events from reset, without the first-cycle assumption
  c_second_record_whole :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      tvalid && i_tready && tlast && (u_props.port_idx == 64'd1) && (u_props.watch == 64'd1));

  c_start_at_last_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      tvalid && i_tready && tlast && u_dut.staged_r && (u_props.port_idx == 64'd0));
`endif

endmodule
