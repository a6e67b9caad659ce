// Takes back the reservations of a frame that ends bad. Risk logs the legs of
// every decision it passes until the frame's end token leaves S2; a good end
// empties the log, and a bad end blocks new starts while the log is walked
// back through the update engine as releases. Risk then checks the next
// decision, such as one from a replayed copy, as if the bad frame had never
// decided anything.
module ut_risk_undo
  import ut_pkg::*;
  import ut_decision_pkg::*;
#(
    parameter int unsigned RESV_DEPTH = 2 * NUM_PAIRS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Passed decisions and frame ends, in stream order
    input logic  i_pass,
    input resv_t i_pass_resv,
    input logic  i_good_end,
    input logic  i_bad_start,
    input logic  i_dec_busy,
    input logic  i_pipe_busy,

    // Releases through the update engine
    input  logic     i_engine_idle,
    input  logic     i_engine_wrote,
    output logic     o_go,
    output pos_upd_t o_upd,
    input  logic     i_take,

    output logic o_block
);

  localparam int unsigned COUNT_W = $clog2(RESV_DEPTH + 1);
  localparam int unsigned ADDR_W = $clog2(RESV_DEPTH);

  logic [COUNT_W-1:0] count_r;
  logic block_r;
  logic read_r;
  logic have_r;
  logic leg_r;
  logic wrote_r;
  resv_t entry_r;
  resv_t log_rdata;
  logic walk;
  logic ren;
  logic done;

  // Log of the open frame's reservations
  ut_ram_1r1w #(
      .DEPTH(RESV_DEPTH),
      .WIDTH($bits(resv_t))
  ) u_log (
      .i_clk  (i_clk),
      .i_wen  (i_pass && i_rst_n),
      .i_waddr(ADDR_W'(count_r)),
      .i_wdata(i_pass_resv),
      .i_ren  (ren && i_rst_n),
      .i_raddr(ADDR_W'(count_r - 1'b1)),
      .o_rdata(log_rdata)
  );

  // Walk once the decisions ahead of the bad end have left the pipe
  assign walk = block_r && !i_pipe_busy;
  assign ren  = walk && !read_r && !have_r && count_r != '0;

  // The last release must reach the open total before the next gross check
  assign done = walk && count_r == '0 && !read_r && !have_r && i_engine_idle && !wrote_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      block_r <= 1'b0;
      read_r  <= 1'b0;
      have_r  <= 1'b0;
      leg_r   <= 1'b0;
      wrote_r <= 1'b0;
    end else begin
      if (i_good_end) count_r <= '0;
      else if (i_pass) count_r <= count_r + 1'b1;
      else if (ren) count_r <= count_r - 1'b1;

      if (i_bad_start && (count_r != '0 || i_dec_busy)) block_r <= 1'b1;
      else if (done) block_r <= 1'b0;

      read_r  <= ren;
      wrote_r <= i_engine_wrote;
      if (read_r) begin
        have_r <= 1'b1;
        leg_r  <= 1'b0;
      end else if (i_take) begin
        if (leg_r) have_r <= 1'b0;
        leg_r <= !leg_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_r) entry_r <= log_rdata;
  end

  resv_leg_t leg;

  assign leg = leg_r ? entry_r.b : entry_r.a;

  always_comb begin
    o_upd.slot = leg.slot;
    o_upd.side = leg.side;
    o_upd.fill_qty = '0;
    o_upd.release_qty = leg.qty;
  end

  assign o_go = have_r;
  assign o_block = block_r;

`ifndef SYNTHESIS
  a_log_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass |-> 32'(count_r) < RESV_DEPTH)
  else $error("ut_risk_undo: more passed decisions in one frame than the log holds");

  a_no_pass_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk |-> !i_pass)
  else $error("ut_risk_undo: a decision passed while the log was walked");

  a_take_when_go :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> have_r)
  else $error("ut_risk_undo: release taken with no log entry");
`endif

endmodule
