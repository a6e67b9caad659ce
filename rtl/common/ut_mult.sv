// Pipelined signed multiplier. The inputs are registered; with three or more
// stages the product is formed as two half-width partial products in the
// next stage and added in the stage after, and further stages only delay.
// One or two stages leave the whole product to one register stage.
module ut_mult #(
    parameter int unsigned A_W = 16,
    parameter int unsigned B_W = 16,
    parameter int unsigned STAGES = 3,
    localparam int unsigned P_W = A_W + B_W
) (
    input  logic                  i_clk,
    input  logic signed [A_W-1:0] i_a,
    input  logic signed [B_W-1:0] i_b,
    output logic signed [P_W-1:0] o_p
);

  localparam int unsigned LO_W = B_W / 2;
  localparam int unsigned HI_W = B_W - LO_W;
  localparam int unsigned DELAY = (STAGES > 3) ? STAGES - 3 : 0;

  logic signed [A_W-1:0] a_r;
  logic signed [B_W-1:0] b_r;
  logic signed [P_W-1:0] sum;
  logic signed [P_W-1:0] prod_r;

  // Input registers
  always_ff @(posedge i_clk) begin
    a_r <= i_a;
    b_r <= i_b;
  end

  // Sum
  if (STAGES >= 3) begin : g_split
    logic signed [A_W+LO_W:0] part_lo_r;
    logic signed [A_W+HI_W-1:0] part_hi_r;
    logic signed [P_W-1:0] hi_ext;
    logic signed [P_W-1:0] lo_ext;

    // Partial products
    always_ff @(posedge i_clk) begin
      part_lo_r <= a_r * $signed({1'b0, b_r[LO_W-1:0]});
      part_hi_r <= a_r * $signed(b_r[B_W-1:LO_W]);
    end

    assign hi_ext = {{(P_W - A_W - HI_W) {part_hi_r[A_W+HI_W-1]}}, part_hi_r};
    assign lo_ext = {{(P_W - A_W - LO_W - 1) {part_lo_r[A_W+LO_W]}}, part_lo_r};
    assign sum = (hi_ext <<< LO_W) + lo_ext;
  end else begin : g_whole
    assign sum = a_r * b_r;
  end

  if (STAGES == 1) begin : g_one_stage
    assign prod_r = sum;
  end else begin : g_registered
    always_ff @(posedge i_clk) begin
      prod_r <= sum;
    end
  end

  // Extra delay
  if (DELAY == 0) begin : g_no_delay
    assign o_p = prod_r;
  end else begin : g_delay
    logic signed [P_W-1:0] delay_r[DELAY];

    always_ff @(posedge i_clk) begin
      delay_r[0] <= prod_r;
      for (int unsigned i = 1; i < DELAY; i++) begin
        delay_r[i] <= delay_r[i-1];
      end
    end

    assign o_p = delay_r[DELAY-1];
  end

`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 1)
    else $fatal(1, "ut_mult: STAGES must be at least 1");
  end
`endif

endmodule
