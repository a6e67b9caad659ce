// One-read one-write RAM wrapper. A read of the address written in the same
// cycle returns X in simulation because the register-file macros do not
// define it; callers forward around that case.
module ut_ram_1r1w #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned MACRO_MIN_BITS = 4097,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_wen,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_ren,
    input  logic [ADDR_W-1:0] i_raddr,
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
    ut_ram_1r1w_tiles #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tiles (
        .i_clk  (i_clk),
        .i_wen  (i_wen),
        .i_waddr(i_waddr),
        .i_wdata(i_wdata),
        .i_ren  (i_ren),
        .i_raddr(i_raddr),
        .o_rdata(o_rdata)
    );
`endif
  end else begin : g_array
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_wen) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_ren) begin
`ifndef SYNTHESIS
        if (i_wen && (i_waddr == i_raddr)) begin
          rdata_r <= 'x;
        end else begin
          rdata_r <= mem_r[i_raddr];
        end
`else
        rdata_r <= mem_r[i_raddr];
`endif
      end
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge i_clk) i_wen |-> (32'(i_waddr) < DEPTH))
  else $error("ut_ram_1r1w: write address %0d out of range", i_waddr);

  a_raddr_range :
  assert property (@(posedge i_clk) i_ren |-> (32'(i_raddr) < DEPTH))
  else $error("ut_ram_1r1w: read address %0d out of range", i_raddr);
`endif

endmodule
