// RAM-backed first-word fall-through FIFO for the order IDs of open bursts
module ut_bld_id_fifo #(
    parameter  int unsigned DEPTH   = 256,
    parameter  int unsigned WIDTH   = 32,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_wdata,
    input  logic             i_pop,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_rdata,
    output logic             o_full
);

  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] stored_r;
  logic [COUNT_W-1:0] stored_up;
  logic [COUNT_W-1:0] stored_down;
  logic head_valid_r;
  logic head_fresh_r;
  logic [WIDTH-1:0] head_r;
  logic [WIDTH-1:0] ram_rdata;
  logic fetch;

  // Fetch the next entry when the head is empty or leaving
  assign fetch = stored_r != '0 && (!head_valid_r || i_pop);

  ut_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_wen  (i_push && i_rst_n),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_wdata),
      .i_ren  (fetch && i_rst_n),
      .i_raddr(rd_ptr_r),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      stored_r <= '0;
      head_valid_r <= 1'b0;
      head_fresh_r <= 1'b0;
    end else begin
      if (i_push) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (fetch) rd_ptr_r <= rd_ptr_r + 1'b1;
      if (i_push && !fetch) stored_r <= stored_up;
      else if (!i_push && fetch) stored_r <= stored_down;
      if (fetch) begin
        head_valid_r <= 1'b1;
        head_fresh_r <= 1'b1;
      end else begin
        if (i_pop) head_valid_r <= 1'b0;
        head_fresh_r <= 1'b0;
      end
    end
  end

  // The count's sums start from the flops alone, so a late push only selects
  assign stored_up   = stored_r + 1'b1;
  assign stored_down = stored_r - 1'b1;

  // Read data is only good in the cycle after the fetch, so keep a copy
  always_ff @(posedge i_clk) begin
    if (head_fresh_r) head_r <= ram_rdata;
  end

  assign o_valid = head_valid_r;
  assign o_rdata = head_fresh_r ? ram_rdata : head_r;
  assign o_full  = 32'(stored_r) + 32'(head_valid_r) >= DEPTH;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full || i_pop)
  else $error("ut_bld_id_fifo: push while full");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("ut_bld_id_fifo: pop while empty");
`endif

endmodule
