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

    // Starts held, and the walk under way with the pipe empty
    output logic o_block,
    output logic o_walk
);

  localparam int unsigned COUNT_W = $clog2(RESV_DEPTH + 1);
  localparam int unsigned ADDR_W = $clog2(RESV_DEPTH);

  logic [COUNT_W-1:0] count_r;
  logic block_r;
  logic read_r;
  logic wrote_r;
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

  // Two entries read ahead, so that the engine gets a leg every cycle. Each
  // entry keeps the legs it still has to release, and a leg that reserved
  // nothing is never released.
  resv_t entry_r[2];
  logic [1:0] left_a_r;
  logic [1:0] left_b_r;
  logic [1:0] fill_r;
  logic [1:0] fill_nxt;
  logic head_last;
  logic pop;
  logic push;
  logic slot_in;

  assign head_last = !(left_a_r[0] && left_b_r[0]);
  assign pop = i_take && head_last;
  assign push = read_r && (log_rdata.a.qty != '0 || log_rdata.b.qty != '0);

  // The read goes ahead while fewer than two entries are held or on the way
  assign walk = block_r && !i_pipe_busy;
  assign ren = walk && count_r != '0 && (2'(fill_r[0]) + 2'(fill_r[1]) + 2'(read_r)) < 2'd2;

  // The last release must reach the open total before the next gross check
  assign done = walk && count_r == '0 && !read_r && fill_r == '0 && i_engine_idle && !wrote_r;

  always_comb begin
    fill_nxt = fill_r;
    if (pop) fill_nxt = {1'b0, fill_r[1]};
    slot_in = pop ? fill_r[1] : fill_r[0];
    if (push) fill_nxt[slot_in] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      block_r <= 1'b0;
      read_r  <= 1'b0;
      wrote_r <= 1'b0;
      fill_r  <= '0;
    end else begin
      if (i_good_end) count_r <= '0;
      else if (i_pass) count_r <= count_r + 1'b1;
      else if (ren) count_r <= count_r - 1'b1;

      if (i_bad_start && (count_r != '0 || i_dec_busy)) block_r <= 1'b1;
      else if (done) block_r <= 1'b0;

      read_r  <= ren;
      wrote_r <= i_engine_wrote;
      fill_r  <= fill_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      entry_r[0]  <= entry_r[1];
      left_a_r[0] <= left_a_r[1];
      left_b_r[0] <= left_b_r[1];
    end else if (i_take) begin
      if (left_a_r[0]) left_a_r[0] <= 1'b0;
      else left_b_r[0] <= 1'b0;
    end
    if (push) begin
      entry_r[slot_in]  <= log_rdata;
      left_a_r[slot_in] <= log_rdata.a.qty != '0;
      left_b_r[slot_in] <= log_rdata.b.qty != '0;
    end
  end

  resv_leg_t leg;

  assign leg = left_a_r[0] ? entry_r[0].a : entry_r[0].b;

  always_comb begin
    o_upd.slot = leg.slot;
    o_upd.side = leg.side;
    o_upd.fill_qty = '0;
    o_upd.release_qty = leg.qty;
  end

  assign o_go = fill_r[0];
  assign o_walk = walk;
  assign o_block = block_r;

`ifndef SYNTHESIS
  a_log_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass |-> 32'(count_r) < RESV_DEPTH)
  else $error("ut_risk_undo: more passed decisions in one frame than the log holds");

  a_no_pass_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk |-> !i_pass)
  else $error("ut_risk_undo: a decision passed while the log was walked");

  a_take_when_go :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> fill_r[0])
  else $error("ut_risk_undo: release taken with no log entry");

  a_head_has_leg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r[0] |-> left_a_r[0] || left_b_r[0])
  else $error("ut_risk_undo: an entry with no leg left at the head");

  a_fill_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r[1] |-> fill_r[0])
  else $error("ut_risk_undo: read-ahead entry without a head");
`endif

endmodule
