// Hedge multiplier on its own against the simulator's product of the same operands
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

  logic signed [A_W-1:0] a;
  logic signed [B_W-1:0] b;
  logic signed [P_W-1:0] p;
  logic signed [P_W-1:0] expected[$];

  ut_booth_mult #(
      .A_W(A_W),
      .B_W(B_W)
  ) dut (
      .i_clk(i_clk),
      .i_a  (a),
      .i_b  (b),
      .o_p  (p)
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

  // Compare the product of the operands given LATENCY cycles ago, then give
  // the next pair
  task automatic step(input logic [63:0] a_value, input logic [63:0] b_value, input bit last);
    @(negedge i_clk);
    if (expected.size() == LATENCY || (last && expected.size() > 0)) begin
      logic signed [P_W-1:0] want;
      want = expected.pop_front();
      o_checks++;
      if (p !== want) begin
        o_errors++;
        if (o_errors <= 5) begin
          $error("booth %0dx%0d: product %0d, expected %0d", A_W, B_W, p, want);
        end
      end
    end
    if (!last) begin
      a = A_W'(a_value);
      b = B_W'(b_value);
      expected.push_back(P_W'(a) * P_W'(b));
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
