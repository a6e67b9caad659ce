// Hedge products and spread of the estimator, stages 1 to 3. Two multipliers
// take the update's own mid side by side, so an update of legs b and c on one
// instrument has both products at once. A leg that the update does not name
// takes its stored product, from the RAM or from the youngest older update of
// the entry in flight, and the products are held for that forwarding until
// the state write.
module ut_est_spread
  import ut_pkg::*;
  import ut_est_pkg::*;
(
    input  logic                          i_clk,
    input  logic signed [     BETA_W-1:0] i_beta,
    input  logic signed [     BETA_W-1:0] i_beta_c,
    input  wmid_t                         i_mid,
    input  logic signed [     PROD_W-1:0] i_ram_prod_b,
    input  logic signed [     PROD_W-1:0] i_ram_prod_c,
    input  logic        [FWD_MAX:FWD_MIN] i_fwd_sel,
    input  logic                          i_own_b,
    input  logic                          i_own_c,
    input  logic                          i_basket,
    input  wmid_t                         i_mid_a,
    output logic signed [        S_W-1:0] o_spread,
    output logic signed [     PROD_W-1:0] o_prod_b,
    output logic signed [     PROD_W-1:0] o_prod_c
);

  logic signed [PROD_W-1:0] own_prod_b;
  logic signed [PROD_W-1:0] own_prod_c;
  logic signed [PROD_W-1:0] ram_prod_b_r;
  logic signed [PROD_W-1:0] ram_prod_c_r;
  logic signed [PROD_W-1:0] src_prod_b;
  logic signed [PROD_W-1:0] src_prod_c;
  logic signed [PROD_W-1:0] src_prod_b_r;
  logic signed [PROD_W-1:0] src_prod_c_r;
  logic signed [PROD_W-1:0] post_prod_b;
  logic signed [PROD_W-1:0] post_prod_c;
  logic signed [PROD_W-1:0] prod_b_r[ST_DEV:PROD_LAST];
  logic signed [PROD_W-1:0] prod_c_r[ST_DEV:PROD_LAST];
  logic signed [S_W-1:0] spread;
  logic signed [S_W-1:0] spread_r;

  // Stage 1: the hedge ratios come from the table only now, so they select
  // the mid's product rows in this stage and the rows are added in the next.
  // Both products are rounded back to the mid's units, r(beta * m).
  ut_booth_mult #(
      .A_W    (BETA_W),
      .B_W    (WMID_W),
      .ROUND_W(MID_FRAC)
  ) u_beta_b (
      .i_clk(i_clk),
      .i_a  (i_beta),
      .i_b  (i_mid),
      .o_p  (own_prod_b)
  );

  ut_booth_mult #(
      .A_W    (BETA_W),
      .B_W    (WMID_W),
      .ROUND_W(MID_FRAC)
  ) u_beta_c (
      .i_clk(i_clk),
      .i_a  (i_beta_c),
      .i_b  (i_mid),
      .o_p  (own_prod_c)
  );

  always_ff @(posedge i_clk) begin
    ram_prod_b_r <= i_ram_prod_b;
    ram_prod_c_r <= i_ram_prod_c;
  end

  // Stage 2: stored products from the RAM or an older update, taken a stage
  // before their use where that update's value is already final one
  // register further down its pipe
  always_comb begin
    src_prod_b = (i_fwd_sel == '0) ? ram_prod_b_r : '0;
    src_prod_c = (i_fwd_sel == '0) ? ram_prod_c_r : '0;
    for (int unsigned dd = FWD_MIN; dd <= FWD_MAX; dd++) begin
      src_prod_b = src_prod_b | (i_fwd_sel[dd] ? prod_b_r[ST_MID+dd] : '0);
      src_prod_c = src_prod_c | (i_fwd_sel[dd] ? prod_c_r[ST_MID+dd] : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    src_prod_b_r <= src_prod_b;
    src_prod_c_r <= src_prod_c;
  end

  // Stage 3: spread. Leg a's mid is already in the products' units. A pair's
  // leg-c term is zero, which keeps its spread exactly the two-leg one.
  always_comb begin
    post_prod_b = i_own_b ? own_prod_b : src_prod_b_r;
    if (!i_basket) begin
      post_prod_c = '0;
    end else if (i_own_c) begin
      post_prod_c = own_prod_c;
    end else begin
      post_prod_c = src_prod_c_r;
    end
    spread = S_W'(i_mid_a) - S_W'(post_prod_b) - S_W'(post_prod_c);
  end

  always_ff @(posedge i_clk) begin
    prod_b_r[ST_DEV] <= post_prod_b;
    prod_c_r[ST_DEV] <= post_prod_c;
    spread_r <= spread;
    for (int unsigned j = ST_DEV + 1; j <= PROD_LAST; j++) begin
      prod_b_r[j] <= prod_b_r[j-1];
      prod_c_r[j] <= prod_c_r[j-1];
    end
  end

  assign o_spread = spread_r;
  assign o_prod_b = prod_b_r[ST_OUT];
  assign o_prod_c = prod_c_r[ST_OUT];

endmodule
