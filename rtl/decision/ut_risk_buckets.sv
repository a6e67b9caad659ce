// Risk's token buckets, one global and one per pair, kept as theoretical
// arrival times. A decision reads its pair's time in its start cycle, S1
// forms each bucket's debt and depth, and S2 compares them, in step with
// the checks in ut_risk. A passed entry moves both times on; the global one
// takes the pass a cycle later, from S3.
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

    // S1: the bucket settings
    input bucket_cfg_t i_global,
    input bucket_cfg_t i_pair,

    // S2: the result and the entry's pass
    input  logic  i_take,
    input  pair_t i_take_pair,
    output logic  o_fail_global,
    output logic  o_fail_pair
);

  localparam int unsigned RATE_W = 16;
  localparam int unsigned HALF_W = RATE_W / 2;
  localparam int unsigned PART_W = RATE_W + HALF_W;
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

  // S1: debt, depth and the next times
  logic [TIME_W-1:0] tat_global_r;
  logic signed [DIFF_W-1:0] gap_global_r;
  logic s3_global_take_r;
  logic [TIME_W-1:0] s3_tat_global_r;
  logic signed [DIFF_W-1:0] s3_gap_taken_r;
  logic [TIME_W-1:0] tat_global1;
  logic signed [DIFF_W-1:0] gap_global1;
  logic signed [DIFF_W-1:0] debt_global1;
  logic signed [DIFF_W-1:0] debt_pair1;
  logic [PART_W-1:0] depth_global_lo1;
  logic [PART_W-1:0] depth_global_hi1;
  logic [PART_W-1:0] depth_pair_lo1;
  logic [PART_W-1:0] depth_pair_hi1;
  logic [TIME_W-1:0] tat_global_next1;
  logic [TIME_W-1:0] tat_pair_next1;

  always_comb begin
    tat_global1 = s3_global_take_r ? s3_tat_global_r : tat_global_r;
    gap_global1 = s3_global_take_r ? s3_gap_taken_r : gap_global_r;
    debt_global1 = gap_global1 + DIFF_W'(i_global.rate);
    debt_pair1 = DIFF_W'(tat_rdata) - DIFF_W'(i_now) + DIFF_W'(i_pair.rate);
    depth_global_lo1 = PART_W'(i_global.burst) * PART_W'(i_global.rate[HALF_W-1:0]);
    depth_global_hi1 = PART_W'(i_global.burst) * PART_W'(i_global.rate[RATE_W-1:HALF_W]);
    depth_pair_lo1 = PART_W'(i_pair.burst) * PART_W'(i_pair.rate[HALF_W-1:0]);
    depth_pair_hi1 = PART_W'(i_pair.burst) * PART_W'(i_pair.rate[RATE_W-1:HALF_W]);
    tat_global_next1 = ((gap_global1 > 0) ? tat_global1 : i_now) + TIME_W'(i_global.rate);
    tat_pair_next1 = ((tat_rdata > i_now) ? tat_rdata : i_now) + TIME_W'(i_pair.rate);
  end

  // S2: a bucket has a token when tat - t <= (b - 1) * r, that is
  // tat - t + r <= b * r. The depth b * r comes from the bucket settings, an
  // input late in S1, so S1 forms it as two half products and S2 adds them.
  logic s2_global_on_r;
  logic s2_pair_on_r;
  logic s2_global_dry_r;
  logic s2_pair_dry_r;
  logic signed [DIFF_W-1:0] s2_debt_global_r;
  logic signed [DIFF_W-1:0] s2_debt_pair_r;
  logic [PART_W-1:0] s2_depth_global_lo_r;
  logic [PART_W-1:0] s2_depth_global_hi_r;
  logic [PART_W-1:0] s2_depth_pair_lo_r;
  logic [PART_W-1:0] s2_depth_pair_hi_r;
  logic [2*RATE_W-1:0] depth_global2;
  logic [2*RATE_W-1:0] depth_pair2;
  logic [TIME_W-1:0] s2_tat_global_next_r;
  logic [TIME_W-1:0] s2_tat_pair_next_r;

  always_ff @(posedge i_clk) begin
    s2_global_on_r <= i_global.rate != '0;
    s2_pair_on_r <= i_pair.rate != '0;
    s2_global_dry_r <= i_global.burst == '0;
    s2_pair_dry_r <= i_pair.burst == '0;
    s2_debt_global_r <= debt_global1;
    s2_debt_pair_r <= debt_pair1;
    s2_depth_global_lo_r <= depth_global_lo1;
    s2_depth_global_hi_r <= depth_global_hi1;
    s2_depth_pair_lo_r <= depth_pair_lo1;
    s2_depth_pair_hi_r <= depth_pair_hi1;
    s2_tat_global_next_r <= tat_global_next1;
    s2_tat_pair_next_r <= tat_pair_next1;
  end

  assign depth_global2 = (2 * RATE_W)'(s2_depth_global_lo_r) +
      ((2 * RATE_W)'(s2_depth_global_hi_r) << HALF_W);
  assign depth_pair2 = (2 * RATE_W)'(s2_depth_pair_lo_r) + ((2 * RATE_W)'(s2_depth_pair_hi_r) << HALF_W);

  assign o_fail_global = s2_global_on_r && (s2_global_dry_r || s2_debt_global_r > $signed(
      DIFF_W'(depth_global2)
  ));
  assign o_fail_pair = s2_pair_on_r && (s2_pair_dry_r || s2_debt_pair_r > $signed(
      DIFF_W'(depth_pair2)
  ));

  // Updates of a passed entry. The global bucket time and its gap to the
  // clock take a pass from S3, a cycle later, to keep the late pass out of
  // their sums, and S1 reads the S3 values in that cycle. The gap steps down
  // with the clock and jumps when the clock wraps. The gap to the next
  // cycle's clock, tat - (now + 1), is formed as tat + ~now in one sum.
  logic [DIFF_W-1:0] now_wide;
  logic [DIFF_W-1:0] now_wide_not;

  assign now_wide = DIFF_W'(i_now);
  assign now_wide_not = ~now_wide;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_global_take_r <= 1'b0;
      tat_global_r <= '0;
      gap_global_r <= '0;
    end else begin
      s3_global_take_r <= i_take && s2_global_on_r;
      tat_global_r <= tat_global1;
      gap_global_r <= gap_global1 + ((&i_now) ? DIFF_W'({TIME_W{1'b1}}) : '1);
    end
  end

  always_ff @(posedge i_clk) begin
    s3_tat_global_r <= s2_tat_global_next_r;
    s3_gap_taken_r  <= DIFF_W'(s2_tat_global_next_r) + now_wide_not;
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
