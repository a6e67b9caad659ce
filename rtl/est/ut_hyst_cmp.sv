// Hysteresis comparators. We square the deviation and scale the prior
// variance by both squared thresholds in parallel multipliers, then compare
// the products, so no square root or divide is needed. The result and the
// square come out MULT_STAGES cycles after the operands. Each threshold
// product is kept as two partial products of the variance halves, which the
// compare adds, because a whole 16 x 46 product does not fit one cycle.
module ut_hyst_cmp
  import ut_pkg::*;
  import ut_est_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic                        i_arm,
    input  logic signed [      D_W-1:0] i_d,
    input  logic        [RHS_VAR_W-1:0] i_var_scaled,
    input  logic        [ THETA2_W-1:0] i_theta_in2,
    input  logic        [ THETA2_W-1:0] i_theta_out2,
    output logic        [     D2_W-1:0] o_d2,
    output sig_e                        o_sig
);

  localparam int unsigned SQ_W = 2 * D_W;
  localparam int unsigned VAR_LO_W = RHS_VAR_W / 2;
  localparam int unsigned VAR_HI_W = RHS_VAR_W - VAR_LO_W;

  logic signed [SQ_W-1:0] square;
  logic [RHS_W-1:0] rhs_in;
  logic [RHS_W-1:0] rhs_out;
  logic [MULT_STAGES-1:0] valid_r;
  logic [MULT_STAGES-1:0] arm_r;
  logic [MULT_STAGES-1:0] neg_r;
  logic [MULT_STAGES-1:0] nonzero_r;
  logic enter;
  logic leave;

  // Products
  ut_mult #(
      .A_W   (D_W),
      .B_W   (D_W),
      .STAGES(MULT_STAGES)
  ) u_square (
      .i_clk(i_clk),
      .i_a  (i_d),
      .i_b  (i_d),
      .o_p  (square)
  );

  // Threshold products: operands, then partial products and their delay
  logic [THETA2_W-1:0] theta_in_r;
  logic [THETA2_W-1:0] theta_out_r;
  logic [RHS_VAR_W-1:0] var_r;
  logic [THETA2_W+VAR_LO_W-1:0] in_lo_r[1:MULT_STAGES-1];
  logic [THETA2_W+VAR_HI_W-1:0] in_hi_r[1:MULT_STAGES-1];
  logic [THETA2_W+VAR_LO_W-1:0] out_lo_r[1:MULT_STAGES-1];
  logic [THETA2_W+VAR_HI_W-1:0] out_hi_r[1:MULT_STAGES-1];

  always_ff @(posedge i_clk) begin
    theta_in_r <= i_theta_in2;
    theta_out_r <= i_theta_out2;
    var_r <= i_var_scaled;
    in_lo_r[1] <= theta_in_r * var_r[VAR_LO_W-1:0];
    in_hi_r[1] <= theta_in_r * var_r[RHS_VAR_W-1:VAR_LO_W];
    out_lo_r[1] <= theta_out_r * var_r[VAR_LO_W-1:0];
    out_hi_r[1] <= theta_out_r * var_r[RHS_VAR_W-1:VAR_LO_W];
    for (int unsigned s = 2; s < MULT_STAGES; s++) begin
      in_lo_r[s]  <= in_lo_r[s-1];
      in_hi_r[s]  <= in_hi_r[s-1];
      out_lo_r[s] <= out_lo_r[s-1];
      out_hi_r[s] <= out_hi_r[s-1];
    end
  end

  // Valid, arm and sign beside the multipliers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[MULT_STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    arm_r <= {arm_r[MULT_STAGES-2:0], i_arm};
    neg_r <= {neg_r[MULT_STAGES-2:0], i_d[D_W-1]};
    nonzero_r <= {nonzero_r[MULT_STAGES-2:0], |i_d};
  end

  // Compare
  assign o_d2 = square[D2_W-1:0];
  assign rhs_in = (RHS_W'(in_hi_r[MULT_STAGES-1]) << VAR_LO_W) + RHS_W'(in_lo_r[MULT_STAGES-1]);
  assign rhs_out = (RHS_W'(out_hi_r[MULT_STAGES-1]) << VAR_LO_W) + RHS_W'(out_lo_r[MULT_STAGES-1]);
  assign enter = valid_r[MULT_STAGES-1] && arm_r[MULT_STAGES-1] && nonzero_r[MULT_STAGES-1] && (RHS_W'(o_d2) >= rhs_in);
  assign leave = valid_r[MULT_STAGES-1] && arm_r[MULT_STAGES-1] && (RHS_W'(o_d2) < rhs_out);

  always_comb begin
    if (enter) begin
      o_sig = neg_r[MULT_STAGES-1] ? SIG_ENTER_LONG : SIG_ENTER_SHORT;
    end else if (leave) begin
      o_sig = SIG_EXIT;
    end else begin
      o_sig = SIG_NONE;
    end
  end

`ifndef SYNTHESIS
  // A saturated deviation keeps its square inside the field
  a_deviation_saturated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_d != D_W'(1 << (D_W - 1)))
  else $error("ut_hyst_cmp: deviation outside its saturated range");

  a_square_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[MULT_STAGES-1] |-> square[SQ_W-1:D2_W] == '0)
  else $error("ut_hyst_cmp: deviation square overflows %0d bits", D2_W);

  a_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(enter && !nonzero_r[MULT_STAGES-1]))
  else $error("ut_hyst_cmp: entry on a zero deviation");

  initial begin
    assert (MULT_STAGES >= 2)
    else $fatal(1, "ut_hyst_cmp: the threshold products need two stages");
  end
`endif

endmodule
