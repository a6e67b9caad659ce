// Signed multiplier whose first stage forms the radix-8 rows of the product
// and whose second adds them. The early operand (i_b) has the whole first
// cycle to form its multiples, negatives included, and the late one (i_a)
// only selects a multiple for each row, so the add tree starts straight from
// flops and has no negation ones to take in. The product leaves two cycles
// after the operands, as from ut_mult with two stages, rounded to nearest
// with ROUND_W fraction bits dropped (ties toward plus infinity).
module ut_booth_mult #(
    parameter  int unsigned A_W     = 16,
    parameter  int unsigned B_W     = 45,
    parameter  int unsigned ROUND_W = 12,
    localparam int unsigned P_W     = A_W + B_W,
    localparam int unsigned O_W     = P_W - ROUND_W
) (
    input  logic                  i_clk,
    input  logic signed [A_W-1:0] i_a,
    input  logic signed [B_W-1:0] i_b,
    output logic signed [O_W-1:0] o_p
);

  localparam int unsigned DIGITS = (A_W + 2) / 3;
  localparam int unsigned EXT_W = 3 * DIGITS;
  localparam int unsigned DIGIT_MAX = 4;
  localparam int unsigned MULTIPLES = 2 * DIGIT_MAX + 1;
  // A row holds up to 4 times the early operand in either sign, and -4 times
  // its most negative value needs the third extra bit
  localparam int unsigned ROW_W = B_W + 3;

  // Every row is stored with its sign bit inverted, which makes it a positive
  // number. The sum then needs no sign extension, and one constant takes off
  // what the inverted sign bits added.
  function automatic logic [P_W-1:0] sign_correction();
    logic [P_W-1:0] total;
    total = '0;
    for (int unsigned d = 0; d < DIGITS; d++) begin
      if (ROW_W - 1 + 3 * d < P_W) begin
        total = total - (P_W'(1) << (ROW_W - 1 + 3 * d));
      end
    end
    return total;
  endfunction

  // The rounding half is folded into the same constant, so rounding costs no
  // adder of its own
  function automatic logic [P_W-1:0] round_half();
    return (ROUND_W == 0) ? '0 : P_W'(1) << (ROUND_W - 1);
  endfunction

  localparam logic [P_W-1:0] SIGN_FIX = sign_correction() + round_half();

  logic [EXT_W:0] a_ext;
  logic signed [ROW_W-1:0] b_one;
  logic signed [ROW_W-1:0] b_two;
  logic signed [ROW_W-1:0] multiple[MULTIPLES];
  logic [ROW_W-1:0] row_nxt[DIGITS];
  logic [ROW_W-1:0] row_r[DIGITS];
  // The dropped fraction bits only pass their carry on
  /* verilator lint_off UNUSEDSIGNAL */
  logic [P_W-1:0] sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [O_W-1:0] prod_r;

  // Multiples of the early operand, from -4 to 4 times
  assign b_one = ROW_W'(i_b);
  assign b_two = b_one <<< 1;

  always_comb begin
    multiple[DIGIT_MAX-4] = -(b_one <<< 2);
    multiple[DIGIT_MAX-3] = -b_one - b_two;
    multiple[DIGIT_MAX-2] = -b_two;
    multiple[DIGIT_MAX-1] = -b_one;
    multiple[DIGIT_MAX]   = '0;
    multiple[DIGIT_MAX+1] = b_one;
    multiple[DIGIT_MAX+2] = b_two;
    multiple[DIGIT_MAX+3] = b_one + b_two;
    multiple[DIGIT_MAX+4] = b_one <<< 2;
  end

  // Digit decode and row select
  assign a_ext = {(EXT_W)'(i_a), 1'b0};

  always_comb begin
    for (int unsigned d = 0; d < DIGITS; d++) begin
      logic [3:0] bits;
      int digit;
      logic signed [ROW_W-1:0] chosen;

      bits   = a_ext[3*d+:4];
      digit  = 2 * int'(bits[2]) + int'(bits[1]) + int'(bits[0]) - 4 * int'(bits[3]);
      chosen = '0;
      for (int unsigned k = 0; k < MULTIPLES; k++) begin
        if (digit == int'(k) - int'(DIGIT_MAX)) begin
          chosen = chosen | multiple[k];
        end
      end
      row_nxt[d] = {!chosen[ROW_W-1], chosen[ROW_W-2:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned d = 0; d < DIGITS; d++) begin
      row_r[d] <= row_nxt[d];
    end
  end

  // Row sum
  always_comb begin
    sum = SIGN_FIX;
    for (int unsigned d = 0; d < DIGITS; d++) begin
      sum = sum + (P_W'(row_r[d]) << (3 * d));
    end
  end

  always_ff @(posedge i_clk) begin
    prod_r <= $signed(sum[P_W-1:ROUND_W]);
  end

  assign o_p = prod_r;

`ifndef SYNTHESIS
  initial begin
    assert (A_W >= 1 && B_W >= 1)
    else $fatal(1, "ut_booth_mult: both operands need a bit");
    assert (ROUND_W < P_W)
    else $fatal(1, "ut_booth_mult: rounding leaves no product bit");
  end
`endif

endmodule
