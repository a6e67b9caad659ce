// Hedge test of the report pipe, |held_x * qty_a - held_a * qty_x| <=
// hedge_tol * qty_a for legs b and c, six cycles after its inputs. A pair's
// group has leg c's held and configured quantities at zero, so its leg c
// test always holds.
module ut_fsm_hedge
  import ut_pkg::*;
  import ut_fsm_pkg::*;
(
    input logic i_clk,

    input leg_qty_t i_held,
    input leg_qty_t i_cfg_qty,
    input qty_t     i_hedge_tol,

    output logic o_hedged
);

  localparam int unsigned PROD_W = 2 * (QTY_W + 1);
  localparam int unsigned FIRST_LEG = 1;

  // With d = prod_own - prod_cross and t = prod_tol, leg x is hedged when
  // d - t <= 0 and -d - t <= 0, that is when d - t - 1 and -d - t - 1 are
  // negative. Each is one sum of three words and a one: x + ~y + ~t + 1.
  localparam int unsigned SUM_W = PROD_W + 2;
  localparam int unsigned LO_W = SUM_W / 2;
  localparam int unsigned HI_W = SUM_W - LO_W;

  // The multipliers register their inputs, so the products are ready five
  // stages after the report's arithmetic and the bounds get two stages of
  // half-width sums
  logic signed [PROD_W-1:0] prod_tol;

  ut_mult #(
      .A_W   (QTY_W + 1),
      .B_W   (QTY_W + 1),
      .STAGES(3)
  ) u_mult_tol (
      .i_clk(i_clk),
      .i_a  ({1'b0, i_hedge_tol}),
      .i_b  ({1'b0, i_cfg_qty[0]}),
      .o_p  (prod_tol)
  );

  logic [SUM_W-1:0] word_tol;
  logic [HI_W-1:0] tol_hi_r;
  logic [NUM_LEGS-1:FIRST_LEG] leg_hedged;
  logic hedged_r;

  assign word_tol = ~SUM_W'(prod_tol);

  always_ff @(posedge i_clk) begin
    tol_hi_r <= word_tol[LO_W+:HI_W];
  end

  for (genvar x = FIRST_LEG; x < NUM_LEGS; x++) begin : g_leg
    logic signed [PROD_W-1:0] prod_cross;
    logic signed [PROD_W-1:0] prod_own;

    ut_mult #(
        .A_W   (QTY_W + 1),
        .B_W   (QTY_W + 1),
        .STAGES(3)
    ) u_mult_cross (
        .i_clk(i_clk),
        .i_a  ({1'b0, i_held[0]}),
        .i_b  ({1'b0, i_cfg_qty[x]}),
        .o_p  (prod_cross)
    );

    ut_mult #(
        .A_W   (QTY_W + 1),
        .B_W   (QTY_W + 1),
        .STAGES(3)
    ) u_mult_own (
        .i_clk(i_clk),
        .i_a  ({1'b0, i_held[x]}),
        .i_b  ({1'b0, i_cfg_qty[0]}),
        .o_p  (prod_own)
    );

    logic [SUM_W-1:0] word_cross;
    logic [SUM_W-1:0] word_own;
    logic [SUM_W-1:0] word_not_cross;
    logic [SUM_W-1:0] word_not_own;
    // Only the carries of the low halves are kept
    /* verilator lint_off UNUSEDSIGNAL */
    logic [LO_W+1:0] upper_lo;
    logic [LO_W+1:0] lower_lo;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [1:0] upper_carry_r;
    logic [1:0] lower_carry_r;
    logic [HI_W-1:0] cross_hi_r;
    logic [HI_W-1:0] own_hi_r;
    logic [HI_W-1:0] not_cross_hi_r;
    logic [HI_W-1:0] not_own_hi_r;
    logic [HI_W-1:0] upper_hi;
    logic [HI_W-1:0] lower_hi;
    logic upper_neg_r;
    logic lower_neg_r;

    assign word_cross = SUM_W'(prod_cross);
    assign word_own = SUM_W'(prod_own);
    assign word_not_cross = ~word_cross;
    assign word_not_own = ~word_own;

    // Low halves
    assign upper_lo = (LO_W + 2)'(word_own[LO_W-1:0]) + (LO_W + 2)'(word_not_cross[LO_W-1:0]) +
                      (LO_W + 2)'(word_tol[LO_W-1:0]) + (LO_W + 2)'(1);
    assign lower_lo = (LO_W + 2)'(word_cross[LO_W-1:0]) + (LO_W + 2)'(word_not_own[LO_W-1:0]) +
                      (LO_W + 2)'(word_tol[LO_W-1:0]) + (LO_W + 2)'(1);

    always_ff @(posedge i_clk) begin
      upper_carry_r <= upper_lo[LO_W+:2];
      lower_carry_r <= lower_lo[LO_W+:2];
      cross_hi_r <= word_cross[LO_W+:HI_W];
      own_hi_r <= word_own[LO_W+:HI_W];
      not_cross_hi_r <= word_not_cross[LO_W+:HI_W];
      not_own_hi_r <= word_not_own[LO_W+:HI_W];
    end

    // High halves and their signs
    assign upper_hi = own_hi_r + not_cross_hi_r + tol_hi_r + HI_W'(upper_carry_r);
    assign lower_hi = cross_hi_r + not_own_hi_r + tol_hi_r + HI_W'(lower_carry_r);

    always_ff @(posedge i_clk) begin
      upper_neg_r <= upper_hi[HI_W-1];
      lower_neg_r <= lower_hi[HI_W-1];
    end

    assign leg_hedged[x] = upper_neg_r && lower_neg_r;
  end

  always_ff @(posedge i_clk) begin
    hedged_r <= &leg_hedged;
  end

  assign o_hedged = hedged_r;

endmodule
