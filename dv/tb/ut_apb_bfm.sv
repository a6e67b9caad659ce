// APB4 master: one transfer at a time, setup then access until pready
module ut_apb_bfm
  import ut_pkg::*;
  import ut_tb_pkg::*;
#(
    parameter int unsigned TIMEOUT = 200000
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    output logic              o_psel,
    output logic              o_penable,
    output logic              o_pwrite,
    output logic [APB_AW-1:0] o_paddr,
    output logic [APB_DW-1:0] o_pwdata,
    output logic [       3:0] o_pstrb,
    output logic [       2:0] o_pprot,
    input  logic [APB_DW-1:0] i_prdata,
    input  logic              i_pready,
    input  logic              i_pslverr
);

  bit busy;
  cycle_t last_done;
  int unsigned transfers;

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
    busy = 0;
    transfers = 0;
  end

  // Setup phase drives on the next edge, so the access cycle follows it
  task automatic transfer(input bit write, input logic [APB_AW-1:0] addr,
                          input logic [APB_DW-1:0] wdata, input logic [3:0] strb,
                          output logic [APB_DW-1:0] rdata, output bit slverr);
    int unsigned waited = 0;
    while (busy) @(posedge i_clk);
    busy = 1;
    o_psel <= 1'b1;
    o_penable <= 1'b0;
    o_pwrite <= write;
    o_paddr <= addr;
    o_pwdata <= write ? wdata : $urandom();
    o_pstrb <= write ? strb : 4'($urandom());
    o_pprot <= 3'($urandom());
    @(posedge i_clk);
    o_penable <= 1'b1;
    forever begin
      @(posedge i_clk);
      if (o_penable && i_pready) break;
      if (++waited > TIMEOUT) begin
        fail($sformatf("APB %s of 0x%05x never completes", write ? "write" : "read", addr));
        break;
      end
    end
    rdata = i_prdata;
    slverr = i_pslverr;
    if (!i_rst_n) fail($sformatf("APB access to 0x%05x completed in reset", addr));
    last_done = now;
    transfers++;

    // One idle cycle between transfers, so that the end of one transfer and
    // the setup of the next never drive psel in the same time step
    o_psel <= 1'b0;
    o_penable <= 1'b0;
    @(posedge i_clk);
    busy = 0;
  endtask

  task automatic write(input logic [APB_AW-1:0] addr, input logic [APB_DW-1:0] data,
                       output bit slverr);
    logic [APB_DW-1:0] unused;
    transfer(1, addr, data, 4'hf, unused, slverr);
  endtask

  task automatic read(input logic [APB_AW-1:0] addr, output logic [APB_DW-1:0] data,
                      output bit slverr);
    transfer(0, addr, '0, 4'h0, data, slverr);
  endtask

endmodule
