// Hedge multiplier on its own, exact and rounded, against integer arithmetic
// on the same operands
`timescale 1ns / 1ps

module tb_booth_mult #(
    parameter int unsigned A_W = 4,
    parameter int unsigned B_W = 5,
    // every operand pair when set, else RANDOM_COUNT pairs
    parameter bit EXHAUSTIVE = 1'b1,
    parameter int unsigned RANDOM_COUNT = 0
) (
    input  logic        i_clk,
    output logic        o_done,
    output int unsigned o_checks,
    output int unsigned o_errors
);

  localparam int unsigned P_W = A_W + B_W;
  localparam int unsigned LATENCY = 2;
  // The estimator drops the mid's twelve fraction bits; a small shape drops
  // half of its product, so the exhaustive runs still see every carry
  localparam int unsigned ROUND_W = (P_W > 2 * ut_pkg::MID_FRAC) ? ut_pkg::MID_FRAC : P_W / 2;
  localparam int unsigned O_W = P_W - ROUND_W;

  typedef struct {
    longint exact;
    longint rounded;
  } want_t;

  logic signed [A_W-1:0] a;
  logic signed [B_W-1:0] b;
  logic signed [P_W-1:0] p_exact;
  logic signed [O_W-1:0] p_round;
  want_t expected[$];

  ut_booth_mult #(
      .A_W    (A_W),
      .B_W    (B_W),
      .ROUND_W(0)
  ) u_exact (
      .i_clk(i_clk),
      .i_a  (a),
      .i_b  (b),
      .o_p  (p_exact)
  );

  ut_booth_mult #(
      .A_W    (A_W),
      .B_W    (B_W),
      .ROUND_W(ROUND_W)
  ) u_round (
      .i_clk(i_clk),
      .i_a  (a),
      .i_b  (b),
      .o_p  (p_round)
  );

  // Random operand with its extremes weighted up
  function automatic logic [63:0] pick(input int unsigned width);
    logic [63:0] value;
    value = {$urandom, $urandom};
    case ($urandom % 8)
      0: value = 64'(1) << (width - 1);
      1: value = '1;
      2: value = (64'(1) << (width - 1)) - 1;
      3: value = '0;
      default: ;
    endcase
    return value;
  endfunction

  // Product of two signed operands, and the same rounded to nearest with
  // ROUND_W bits dropped, ties up, in 64-bit integers
  function automatic want_t product(input logic signed [A_W-1:0] x, input logic signed [B_W-1:0] y);
    want_t w;
    w.exact = longint'(x) * longint'(y);
    w.rounded = (w.exact + (longint'(1) <<< ROUND_W) / 2) >>> ROUND_W;
    return w;
  endfunction

  // Compare the products of the operands given LATENCY cycles ago, then give
  // the next pair
  task automatic step(input logic [63:0] a_value, input logic [63:0] b_value, input bit last);
    @(negedge i_clk);
    if (expected.size() == LATENCY || (last && expected.size() > 0)) begin
      want_t want;
      want = expected.pop_front();
      o_checks += 2;
      if (longint'(p_exact) != want.exact) begin
        o_errors++;
        if (o_errors <= 5) begin
          $error("booth %0dx%0d: product %0d, expected %0d", A_W, B_W, p_exact, want.exact);
        end
      end
      if (longint'(p_round) != want.rounded) begin
        o_errors++;
        if (o_errors <= 5) begin
          $error("booth %0dx%0d: product rounded by %0d bits %0d, expected %0d", A_W, B_W,
                 ROUND_W, p_round, want.rounded);
        end
      end
    end
    if (!last) begin
      a = A_W'(a_value);
      b = B_W'(b_value);
      expected.push_back(product(a, b));
    end
  endtask

  initial begin
    o_done = 1'b0;
    o_checks = 0;
    o_errors = 0;
    a = '0;
    b = '0;
    if (EXHAUSTIVE) begin
      for (longint unsigned i = 0; i < (longint'(1) << P_W); i++) begin
        step(64'(i), 64'(i >> A_W), 1'b0);
      end
    end else begin
      for (int unsigned i = 0; i < RANDOM_COUNT; i++) begin
        step(pick(A_W), pick(B_W), 1'b0);
      end
    end
    repeat (LATENCY) step('0, '0, 1'b1);
    o_done = 1'b1;
  end

endmodule
