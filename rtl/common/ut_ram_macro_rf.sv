// One register-file platform macro, chosen by SEL from ut_ram_tile_pkg's list
module ut_ram_macro_rf #(
    parameter int unsigned SEL = 0,
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_wen,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_ren,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  case (SEL)
    0: begin : g_fakeregfile_128x64
      fakeregfile_128x64 u_macro (
          .wclk     (i_clk),
          .wen_in   (i_wen),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in ('1),
          .rclk     (i_clk),
          .ren_in   (i_ren),
          .raddr_in (i_raddr),
          .rdata_out(o_rdata)
      );
    end
    1: begin : g_fakeregfile_64x64
      fakeregfile_64x64 u_macro (
          .wclk     (i_clk),
          .wen_in   (i_wen),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in ('1),
          .rclk     (i_clk),
          .ren_in   (i_ren),
          .raddr_in (i_raddr),
          .rdata_out(o_rdata)
      );
    end
    2: begin : g_fakeregfile_32x46
      fakeregfile_32x46 u_macro (
          .wclk     (i_clk),
          .wen_in   (i_wen),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in ('1),
          .rclk     (i_clk),
          .ren_in   (i_ren),
          .raddr_in (i_raddr),
          .rdata_out(o_rdata)
      );
    end
    default:
    begin : g_none
      $error("ut_ram_macro_rf: no macro %0d", SEL);
    end
  endcase

endmodule
