// Outcome FIFO of the decision log, a RAM behind a three-entry head buffer.
// A read goes out whenever the buffer and the read in flight leave room, so
// the head can be popped every cycle, and an entry reaches the head three
// cycles after its push. The RAM is full at DEPTH entries, so a write never
// meets a read of the same address.
module ut_audit_fifo #(
    parameter  int unsigned DEPTH   = 128,
    parameter  int unsigned WIDTH   = 64,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_push,
    input  logic [WIDTH-1:0] i_wdata,
    output logic             o_full,

    input  logic             i_pop,
    output logic             o_head_valid,
    output logic [WIDTH-1:0] o_head,
    output logic             o_empty
);

  localparam int unsigned BUF_DEPTH = 3;
  localparam int unsigned BUF_W = 2;

  logic [ADDR_W-1:0] wr_ptr_r;
  logic [ADDR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] ram_count_r;
  logic inflight_r;
  logic [BUF_W-1:0] buf_count_r;
  logic [WIDTH-1:0] buf_r[BUF_DEPTH];

  logic read;
  logic [WIDTH-1:0] rdata;
  logic [BUF_W-1:0] kept;

  // Read whenever the buffer has room for the reads in flight
  assign read = (ram_count_r != '0) && (32'(buf_count_r) + 32'(inflight_r) < BUF_DEPTH);

  ut_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_wen  (i_push),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_wdata),
      .i_ren  (read),
      .i_raddr(rd_ptr_r),
      .o_rdata(rdata)
  );

  // RAM pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      ram_count_r <= '0;
      inflight_r <= 1'b0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (read) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      ram_count_r <= ram_count_r + COUNT_W'(i_push) - COUNT_W'(read);
      inflight_r  <= read;
    end
  end

  // Head buffer: shift out on a pop, append the arriving read
  assign kept = buf_count_r - BUF_W'(i_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_count_r <= '0;
    end else begin
      buf_count_r <= kept + BUF_W'(inflight_r);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < BUF_DEPTH; i++) begin
      if (inflight_r && (BUF_W'(i) == kept)) begin
        buf_r[i] <= rdata;
      end else if (i_pop && (i < BUF_DEPTH - 1)) begin
        buf_r[i] <= buf_r[i+1];
      end
    end
  end

  assign o_full = (32'(ram_count_r) == DEPTH);
  assign o_head_valid = (buf_count_r != '0);
  assign o_head = buf_r[0];
  assign o_empty = (ram_count_r == '0) && !inflight_r && (buf_count_r == '0);

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_push && o_full))
  else $error("ut_audit_fifo: push while full");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid)
  else $error("ut_audit_fifo: pop with no head");

  a_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(buf_count_r) + 32'(inflight_r) <= BUF_DEPTH)
  else $error("ut_audit_fifo: head buffer overrun");

  a_count_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(ram_count_r) == DEPTH ? wr_ptr_r == rd_ptr_r :
                   (wr_ptr_r - rd_ptr_r) == ADDR_W'(ram_count_r))
  else $error("ut_audit_fifo: count does not match the pointers");
`endif

endmodule
