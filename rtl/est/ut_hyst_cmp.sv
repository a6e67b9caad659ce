// Hysteresis comparators. We square the deviation and scale the prior
// variance by both squared thresholds in parallel multipliers, then compare
// the products, so no square root or divide is needed. The result and the
// square come out MULT_STAGES cycles after the operands.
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

  localparam int unsigned THETA_SW = THETA2_W + 1;
  localparam int unsigned VAR_SW = RHS_VAR_W + 1;
  localparam int unsigned SQ_W = 2 * D_W;
  localparam int unsigned RHS_P_W = THETA_SW + VAR_SW;

  logic signed [SQ_W-1:0] square;
  logic signed [RHS_P_W-1:0] rhs_in_p;
  logic signed [RHS_P_W-1:0] rhs_out_p;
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

  // The thresholds and variance are unsigned, so each gets a zero sign bit
  ut_mult #(
      .A_W   (THETA_SW),
      .B_W   (VAR_SW),
      .STAGES(MULT_STAGES)
  ) u_rhs_in (
      .i_clk(i_clk),
      .i_a  ($signed({1'b0, i_theta_in2})),
      .i_b  ($signed({1'b0, i_var_scaled})),
      .o_p  (rhs_in_p)
  );

  ut_mult #(
      .A_W   (THETA_SW),
      .B_W   (VAR_SW),
      .STAGES(MULT_STAGES)
  ) u_rhs_out (
      .i_clk(i_clk),
      .i_a  ($signed({1'b0, i_theta_out2})),
      .i_b  ($signed({1'b0, i_var_scaled})),
      .o_p  (rhs_out_p)
  );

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
  assign rhs_in = rhs_in_p[RHS_W-1:0];
  assign rhs_out = rhs_out_p[RHS_W-1:0];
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

  a_rhs_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[MULT_STAGES-1] |-> rhs_in_p[RHS_P_W-1:RHS_W] == '0 && rhs_out_p[RHS_P_W-1:RHS_W] == '0)
  else $error("ut_hyst_cmp: threshold product overflows %0d bits", RHS_W);

  a_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(enter && !nonzero_r[MULT_STAGES-1]))
  else $error("ut_hyst_cmp: entry on a zero deviation");
`endif

endmodule
