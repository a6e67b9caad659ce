// Risk's token buckets, one global and one per pair, kept as theoretical
// arrival times. A decision reads its pair's time in its start cycle, and S1
// forms each bucket's debt and depth and compares them, in step with the
// checks in ut_risk. A passed entry moves both times on in its result cycle.
module ut_risk_buckets
  import ut_pkg::*;
  import ut_decision_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Time and the initialisation walk over the pair times
    input logic              i_init_done,
    input logic [  PAIR_W:0] i_walk,
    input logic [TIME_W-1:0] i_now,

    // Start: the pair time is read
    input logic  i_start,
    input pair_t i_start_pair,

    // S1: the bucket settings and the verdicts
    input  bucket_cfg_t i_global,
    input  bucket_cfg_t i_pair,
    output logic        o_fail_global,
    output logic        o_fail_pair,

    // Result cycle: a passed entry takes a token from each bucket
    input logic  i_take,
    input pair_t i_take_pair
);

  localparam int unsigned RATE_W = 16;
  localparam int unsigned DEPTH_W = 2 * RATE_W;
  localparam int unsigned DIFF_W = TIME_W + 2;

  // Pair bucket times
  logic tat_wen;
  pair_t tat_waddr;
  logic [TIME_W-1:0] tat_wdata;
  logic [TIME_W-1:0] tat_rdata;

  ut_ram_1r1w #(
      .DEPTH(NUM_PAIRS),
      .WIDTH(TIME_W)
  ) u_tat_ram (
      .i_clk  (i_clk),
      .i_wen  (tat_wen && i_rst_n),
      .i_waddr(tat_waddr),
      .i_wdata(tat_wdata),
      .i_ren  (i_start && i_rst_n),
      .i_raddr(i_start_pair),
      .o_rdata(tat_rdata)
  );

  // A pass of the same pair in the start cycle writes the time being read,
  // which the RAM does not return, so it is forwarded
  logic s1_fwd_r;
  logic [TIME_W-1:0] s1_fwd_tat_r;

  always_ff @(posedge i_clk) begin
    s1_fwd_r <= tat_wen && tat_waddr == i_start_pair;
    s1_fwd_tat_r <= tat_wdata;
  end

  // S1: a bucket has a token when tat - t <= (b - 1) * r, that is
  // tat - t + r <= b * r
  logic [TIME_W-1:0] tat_global_r;
  logic signed [DIFF_W-1:0] gap_global_r;
  logic [TIME_W-1:0] tat_pair1;
  logic signed [DIFF_W-1:0] debt_global1;
  logic signed [DIFF_W-1:0] debt_pair1;
  logic [DEPTH_W-1:0] depth_global1;
  logic [DEPTH_W-1:0] depth_pair1;
  logic [TIME_W-1:0] tat_global_next1;
  logic [TIME_W-1:0] tat_pair_next1;

  always_comb begin
    tat_pair1 = s1_fwd_r ? s1_fwd_tat_r : tat_rdata;
    debt_global1 = gap_global_r + DIFF_W'(i_global.rate);
    debt_pair1 = DIFF_W'(tat_pair1) - DIFF_W'(i_now) + DIFF_W'(i_pair.rate);
    depth_global1 = DEPTH_W'(i_global.burst) * DEPTH_W'(i_global.rate);
    depth_pair1 = DEPTH_W'(i_pair.burst) * DEPTH_W'(i_pair.rate);
    tat_global_next1 = ((gap_global_r > 0) ? tat_global_r : i_now) + TIME_W'(i_global.rate);
    tat_pair_next1 = ((tat_pair1 > i_now) ? tat_pair1 : i_now) + TIME_W'(i_pair.rate);
  end

  assign o_fail_global = i_global.rate != '0 && (i_global.burst == '0 || debt_global1 > $signed(
      DIFF_W'(depth_global1)
  ));
  assign o_fail_pair = i_pair.rate != '0 && (i_pair.burst == '0 || debt_pair1 > $signed(
      DIFF_W'(depth_pair1)
  ));

  // Result cycle
  logic s2_global_on_r;
  logic s2_pair_on_r;
  logic [TIME_W-1:0] s2_tat_global_next_r;
  logic [TIME_W-1:0] s2_tat_pair_next_r;

  always_ff @(posedge i_clk) begin
    s2_global_on_r <= i_global.rate != '0;
    s2_pair_on_r <= i_pair.rate != '0;
    s2_tat_global_next_r <= tat_global_next1;
    s2_tat_pair_next_r <= tat_pair_next1;
  end

  // The global time is kept with its gap to the clock, tat - now, so that S1
  // needs no subtract of two times. The gap steps down with the clock and
  // jumps when the clock wraps. A take sets it to the gap to the next cycle's
  // clock, tat - (now + 1), formed as tat + ~now in one sum.
  logic [DIFF_W-1:0] now_wide_not;

  assign now_wide_not = ~DIFF_W'(i_now);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tat_global_r <= '0;
      gap_global_r <= '0;
    end else if (i_take && s2_global_on_r) begin
      tat_global_r <= s2_tat_global_next_r;
      gap_global_r <= DIFF_W'(s2_tat_global_next_r) + now_wide_not;
    end else begin
      gap_global_r <= gap_global_r + ((&i_now) ? DIFF_W'({TIME_W{1'b1}}) : '1);
    end
  end

  assign tat_wen   = i_init_done ? (i_take && s2_pair_on_r) : !i_walk[PAIR_W];
  assign tat_waddr = i_init_done ? i_take_pair : i_walk[PAIR_W-1:0];
  assign tat_wdata = i_init_done ? s2_tat_pair_next_r : '0;

`ifndef SYNTHESIS
  a_take_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |=> !i_take)
  else $error("ut_risk_buckets: passes in consecutive cycles");
`endif

endmodule
