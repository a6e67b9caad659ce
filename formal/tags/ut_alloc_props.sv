// Tag allocator properties, on the allocator's ports and its current tag
module ut_alloc_props
  import ut_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input msg_tag_vec_t i_held,
    input logic         i_take,
    input msg_tag_t     i_next,

    // Current tag, for the lemma
    input msg_tag_t i_base
);

  // Held sets of the last three cycles, cycles since reset and since the
  // last take (both saturating at 3, the cycle after a take counting 1), and
  // the tag handed out last
  msg_tag_vec_t held_1_r;
  msg_tag_vec_t held_2_r;
  msg_tag_vec_t held_3_r;
  logic [1:0] since_reset_r;
  logic [1:0] since_take_r;
  msg_tag_t prev_r;

  always_ff @(posedge i_clk) begin
    held_1_r <= i_held;
    held_2_r <= held_1_r;
    held_3_r <= held_2_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_reset_r <= '0;
      since_take_r <= '1;
      prev_r <= '1;
    end else begin
      if (since_reset_r != '1) since_reset_r <= since_reset_r + 1'b1;
      if (i_take) begin
        since_take_r <= 2'd1;
        prev_r <= i_next;
      end else if (since_take_r != '1) begin
        since_take_r <= since_take_r + 1'b1;
      end
    end
  end

  // Reference rule: the first tag after the previous one that was free three
  // cycles ago, or the tag after the previous one when none was
  msg_tag_t want;
  logic any_free;

  always_comb begin
    want = prev_r + 1'b1;
    any_free = 1'b0;
    for (int unsigned step = NUM_MSG_TAGS - 1; step > 0; step--) begin
      if (!held_3_r[msg_tag_t'(prev_r+msg_tag_t'(step))]) begin
        want = prev_r + msg_tag_t'(step);
        any_free = 1'b1;
      end
    end
  end

  // Ready for a take: out of reset for three cycles, and three cycles since
  // the last take
  logic settled;

  assign settled = (since_reset_r == '1) && (since_take_r == '1);

`ifdef FORMAL
  logic ok_next_rule;
  logic ok_free_tag;
  logic ok_base;

  assign ok_next_rule = !i_take || (i_next == want);
  assign ok_free_tag = !(i_take && any_free && held_3_r[i_next]);
  assign ok_base = (i_base == prev_r);

  t_next_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_next_rule);

  t_free_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_free_tag);

  // Lemma
  k_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_base);
`else
  int unsigned errors = 0;

  t_next_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> (i_next == want))
  else begin
    errors++;
    $error("ut_alloc_props: tag %0d handed out after %0d, the rule gives %0d", i_next, prev_r,
           want);
  end

  t_free_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_take && any_free) |-> !held_3_r[i_next])
  else begin
    errors++;
    $error("ut_alloc_props: held tag %0d handed out while a tag was free", i_next);
  end

  k_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_base == prev_r)
  else begin
    errors++;
    $error("ut_alloc_props: current tag %0d, last handed out %0d", i_base, prev_r);
  end
`endif

endmodule
