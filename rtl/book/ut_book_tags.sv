// Message tag allocator. Tags go out in order modulo NUM_MSG_TAGS, and a tag
// that a decision in the builder or the log still holds is skipped. The
// first free tag after the current one is found in two registered steps
// (rotate and search groups of 16, then pick the group). The search restarts
// at every BBO header and is done by the third cycle after it, which is as
// close as the next header can come.
module ut_book_tags
  import ut_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input msg_tag_vec_t i_held,
    input logic         i_take,

    output msg_tag_t o_next
);

  localparam int unsigned TAG_GROUP_W = 16;
  localparam int unsigned NUM_TAG_GROUPS = NUM_MSG_TAGS / TAG_GROUP_W;
  localparam int unsigned INDEX_W = $clog2(TAG_GROUP_W);
  localparam int unsigned TAG_GROUP_SEL_W = $clog2(NUM_TAG_GROUPS);

  msg_tag_vec_t held_r;
  msg_tag_t base_r;
  msg_tag_t next_r;
  logic ready_r;
  logic found_r;

  // Held tags, registered at the input because they come from far away
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= i_held;
    end
  end

  // Step 1: free tags rotated so that bit 0 is the tag after the current
  // one, and the first free tag of each group. The current tag itself is not
  // a candidate.
  msg_tag_vec_t free_rot;
  logic [NUM_TAG_GROUPS-1:0] group_any;
  logic [NUM_TAG_GROUPS-1:0][INDEX_W-1:0] group_index;
  logic [NUM_TAG_GROUPS-1:0] group_any_r;
  logic [NUM_TAG_GROUPS-1:0][INDEX_W-1:0] group_index_r;
  logic step1_valid_r;

  always_comb begin
    free_rot = NUM_MSG_TAGS'({~held_r, ~held_r} >> (base_r + 1'b1));
    free_rot[NUM_MSG_TAGS-1] = 1'b0;
    for (int unsigned g = 0; g < NUM_TAG_GROUPS; g++) begin
      group_any[g]   = 1'b0;
      group_index[g] = '0;
      for (int unsigned b = TAG_GROUP_W; b > 0; b--) begin
        if (free_rot[g*TAG_GROUP_W+b-1]) begin
          group_any[g]   = 1'b1;
          group_index[g] = INDEX_W'(b - 1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step1_valid_r <= 1'b0;
    end else begin
      step1_valid_r <= !i_take;
    end
  end

  always_ff @(posedge i_clk) begin
    group_any_r   <= group_any;
    group_index_r <= group_index;
  end

  // Step 2: first group with a free tag. With none free the tag after the
  // current one is taken anyway, and the monitor reports the reuse.
  logic [TAG_GROUP_SEL_W-1:0] group_sel;
  logic any_free;
  msg_tag_t offset;

  always_comb begin
    group_sel = '0;
    any_free  = 1'b0;
    for (int unsigned g = NUM_TAG_GROUPS; g > 0; g--) begin
      if (group_any_r[g-1]) begin
        group_sel = TAG_GROUP_SEL_W'(g - 1);
        any_free  = 1'b1;
      end
    end
    offset = any_free ? {group_sel, group_index_r[group_sel]} : '0;
  end

  // A header's own cycle keeps the result, which was found from the old tag
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r  <= '1;
      next_r  <= '0;
      ready_r <= 1'b1;
      found_r <= 1'b1;
    end else if (i_take) begin
      base_r  <= next_r;
      ready_r <= 1'b0;
    end else if (step1_valid_r) begin
      next_r  <= base_r + 1'b1 + offset;
      ready_r <= 1'b1;
      found_r <= any_free;
    end
  end

  assign o_next = next_r;

`ifndef SYNTHESIS
  a_ready_at_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> ready_r)
  else $error("ut_book_tags: BBO header before the next tag was found");

  a_free_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> found_r)
  else $error("ut_book_tags: every message tag held, tag %0d reused", next_r);
`endif

endmodule
