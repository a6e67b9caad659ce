// Signed multiplier whose first stage forms the radix-4 rows of the product
// and whose second adds them. A late operand (i_a) only selects rows of the
// early one (i_b) before the row registers, so the add tree starts straight
// from flops. The product leaves two cycles after the operands, as from
// ut_mult with two stages.
module ut_booth_mult #(
    parameter  int unsigned A_W = 16,
    parameter  int unsigned B_W = 33,
    localparam int unsigned P_W = A_W + B_W
) (
    input  logic                  i_clk,
    input  logic signed [A_W-1:0] i_a,
    input  logic signed [B_W-1:0] i_b,
    output logic signed [P_W-1:0] o_p
);

  localparam int unsigned DIGITS = A_W / 2;
  localparam int unsigned ROW_W = B_W + 1;

  logic [A_W:0] a_ext;
  logic signed [ROW_W-1:0] b_one;
  logic signed [ROW_W-1:0] b_two;
  logic signed [ROW_W-1:0] row_nxt[DIGITS];
  logic [DIGITS-1:0] neg_nxt;
  logic signed [ROW_W-1:0] row_r[DIGITS];
  logic [DIGITS-1:0] neg_r;
  logic [A_W-1:0] carry_in;
  logic signed [P_W-1:0] sum;
  logic signed [P_W-1:0] prod_r;

  // Digit decode and row select
  assign a_ext = {i_a, 1'b0};
  assign b_one = ROW_W'(i_b);
  assign b_two = ROW_W'(i_b) <<< 1;

  always_comb begin
    for (int unsigned d = 0; d < DIGITS; d++) begin
      logic [2:0] bits;
      logic single;
      logic double;

      bits = a_ext[2*d+:3];
      single = bits[1] ^ bits[0];
      double = (bits == 3'b100) || (bits == 3'b011);
      neg_nxt[d] = bits[2] && !(bits[1] && bits[0]);
      row_nxt[d] = (single ? b_one : '0) | (double ? b_two : '0);
      row_nxt[d] = row_nxt[d] ^ {ROW_W{neg_nxt[d]}};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned d = 0; d < DIGITS; d++) begin
      row_r[d] <= row_nxt[d];
    end
    neg_r <= neg_nxt;
  end

  // Row sum. A negative row is stored inverted, and its missing one is
  // added at the row's lowest bit.
  always_comb begin
    carry_in = '0;
    for (int unsigned d = 0; d < DIGITS; d++) begin
      carry_in[2*d] = neg_r[d];
    end

    sum = P_W'(carry_in);
    for (int unsigned d = 0; d < DIGITS; d++) begin
      sum = sum + (P_W'(row_r[d]) <<< (2 * d));
    end
  end

  always_ff @(posedge i_clk) begin
    prod_r <= sum;
  end

  assign o_p = prod_r;

`ifndef SYNTHESIS
  initial begin
    assert (A_W >= 2 && A_W % 2 == 0)
    else $fatal(1, "ut_booth_mult: A_W must be even");
  end
`endif

endmodule
