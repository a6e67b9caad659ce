// Formal harness of the message tag allocator
module ut_alloc_formal
  import ut_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input msg_tag_vec_t i_held,
    input logic         i_take,

    output msg_tag_t o_next
);

  // Reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  ut_book_tags u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_held (i_held),
      .i_take (i_take),
      .o_next (o_next)
  );

  ut_alloc_props u_props (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_held (i_held),
      .i_take (i_take),
      .i_next (o_next),
      .i_base (u_dut.base_r)
  );

  // Headers: none in the first three cycles after reset (frames are dropped
  // far longer, until the initialisation walks end), and at least three
  // cycles apart
`ifdef FORMAL
  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    if (i_take) begin
      assume (i_rst_n && u_props.settled);
    end
  end
`else
  a_take_settled :
  assert property (@(posedge i_clk) i_take |-> (i_rst_n && u_props.settled))
  else $error("ut_alloc_formal: header too close to reset or to the last one");
`endif

`ifdef COVER
  // Takes of the last three cycles
  logic [2:0] took_r;

  always_ff @(posedge i_clk) begin
    took_r <= {took_r[1:0], i_take};
  end

  c_close_takes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take && took_r[2] && (o_next != u_props.prev_r + 1'b1));

  c_skip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take && (o_next != u_props.prev_r + 1'b1) && u_props.any_free);

  c_reuse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_take && !u_props.any_free);

  c_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take && (o_next < u_props.prev_r) && (u_props.prev_r != '1) && u_props.any_free);
`endif

endmodule
