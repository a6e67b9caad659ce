// ID FIFO as the order builder uses it, with its read data shown only while
// valid, counted from the first reset
module id_fifo_view
  import ut_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_push,
    input  logic [ORDER_ID_W-1:0] i_wdata,
    input  logic                  i_pop,
    output logic [ORDER_ID_W+1:0] o_view
);

  logic valid;
  logic [ORDER_ID_W-1:0] rdata;
  logic full;
  logic reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  ut_bld_id_fifo #(
      .DEPTH(NUM_PAIRS),
      .WIDTH(ORDER_ID_W)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_wdata(i_wdata),
      .i_pop  (i_pop),
      .o_valid(valid),
      .o_rdata(rdata),
      .o_full (full)
  );

  assign o_view = reset_seen_r ? {full, valid, valid ? rdata : '0} : '0;

endmodule
