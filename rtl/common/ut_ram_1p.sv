// Single-port RAM wrapper. Simulation and small arrays use a behavioural
// array; with UT_RAM_MACROS defined, arrays over MACRO_MIN_BITS are tiled
// onto the platform's single-port macros, which have no write mask.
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

`ifdef UT_RAM_MACROS
  localparam bit MACROS_ON = 1'b1;
`else
  localparam bit MACROS_ON = 1'b0;
`endif
  localparam bit USE_MACRO = MACROS_ON && ((DEPTH * WIDTH) >= MACRO_MIN_BITS);

  if (USE_MACRO) begin : g_macro
`ifdef UT_RAM_MACROS
    ut_ram_1p_tiles #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tiles (
        .i_clk  (i_clk),
        .i_en   (i_en),
        .i_we   (i_we),
        .i_addr (i_addr),
        .i_wdata(i_wdata),
        .o_rdata(o_rdata)
    );
`endif
  end else begin : g_array
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH))
  else $error("ut_ram_1p: address %0d out of range", i_addr);
`endif

endmodule
