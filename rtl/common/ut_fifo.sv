// Synchronous flop FIFO with first-word fall-through
module ut_fifo #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 32,
    // Registers for the storage, however many bits it holds
    parameter  bit          FLOPS   = 1'b0,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_wdata,
    output logic               o_full,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_rdata,
    output logic               o_empty,
    output logic [COUNT_W-1:0] o_count
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] count_r;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // Storage. Synthesis builds an array written at a run-time index as a
  // memory, and refuses one past its memory limit, so under FLOPS every
  // entry is written at its own constant index.
  if (FLOPS) begin : g_flops
    always_ff @(posedge i_clk) begin
      for (int unsigned e = 0; e < DEPTH; e++) begin
        if (i_push && 32'(wr_ptr_r) == e) begin
          mem_r[e] <= i_wdata;
        end
      end
    end
  end else begin : g_memory
    always_ff @(posedge i_clk) begin
      if (i_push) begin
        mem_r[wr_ptr_r] <= i_wdata;
      end
    end
  end

  // Pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= next_ptr(wr_ptr_r);
      end
      if (i_pop) begin
        rd_ptr_r <= next_ptr(rd_ptr_r);
      end
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  assign o_rdata = mem_r[rd_ptr_r];
  assign o_empty = (count_r == '0);
  assign o_full  = (32'(count_r) == DEPTH);
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_push && o_full && !i_pop))
  else $error("ut_fifo: push while full");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pop && o_empty))
  else $error("ut_fifo: pop while empty");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH)
  else $error("ut_fifo: count out of range");
`endif

endmodule
