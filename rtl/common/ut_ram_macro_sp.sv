// One single-port platform macro, chosen by SEL from ut_ram_tile_pkg's list
module ut_ram_macro_sp #(
    parameter int unsigned SEL = 0,
    parameter int unsigned DEPTH = 2048,
    parameter int unsigned WIDTH = 39,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  case (SEL)
    0: begin : g_fakeram7_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    1: begin : g_fakeram7_256x256
      fakeram7_256x256 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    2: begin : g_fakeram_256x128
      fakeram_256x128 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    3: begin : g_fakeram_256x64
      fakeram_256x64 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    4: begin : g_fakeram7_256x34
      fakeram7_256x34 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    5: begin : g_fakeram7_256x32
      fakeram7_256x32 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    6: begin : g_fakeram7_128x64
      fakeram7_128x64 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    7: begin : g_fakeram7_64x256
      fakeram7_64x256 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    8: begin : g_fakeram7_64x28
      fakeram7_64x28 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    9: begin : g_fakeram7_64x25
      fakeram7_64x25 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    10: begin : g_fakeram_64x22
      fakeram_64x22 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    11: begin : g_fakeram7_64x21
      fakeram7_64x21 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    12: begin : g_fakeram_64x20
      fakeram_64x20 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    13: begin : g_fakeram_32x46
      fakeram_32x46 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    14: begin : g_fakeram_512x8
      fakeram_512x8 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    default:
    begin : g_none
      $error("ut_ram_macro_sp: no macro %0d", SEL);
    end
  endcase

endmodule
