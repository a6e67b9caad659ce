// Stand-in for the single-port RAM wrapper in the configuration unit's
// proof, with two words kept at free but fixed addresses, as in
// ut_ram_1r1w_watch.sv
module ut_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned MACRO_MIN_BITS = 4097,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [1:0][ADDR_W-1:0] watch_addr_r;
  logic [1:0][WIDTH-1:0] word_r;
  logic [WIDTH-1:0] rdata_r;

  // Left undriven, so the proof takes it as free data in every cycle
  logic [WIDTH-1:0] other;

  // Holds whatever it starts with
  always_ff @(posedge i_clk) begin
    watch_addr_r <= watch_addr_r;
  end

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < 2; w++) begin
      if (i_en && i_we && (i_addr == watch_addr_r[w])) begin
        word_r[w] <= i_wdata;
      end
    end
    if (i_en && !i_we) begin
      if (i_addr == watch_addr_r[0]) begin
        rdata_r <= word_r[0];
      end else if (i_addr == watch_addr_r[1]) begin
        rdata_r <= word_r[1];
      end else begin
        rdata_r <= other;
      end
    end
  end

  assign o_rdata = rdata_r;

endmodule
