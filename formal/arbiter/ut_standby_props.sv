// Ring and queue properties of one standby buffer, with the queue invariants
// they rest on, bound into ut_standby_buffer
module ut_standby_props
  import ut_pkg::*;
#(
    parameter int unsigned RING_WORDS = 1024,
    parameter int unsigned MAX_FRAME_WORDS = 364,
    parameter int unsigned DESC_DEPTH = 16,
    localparam int unsigned RING_AW = $clog2(RING_WORDS),
    localparam int unsigned RING_PTR_W = RING_AW + 1,
    localparam int unsigned LEN_W = $clog2(MAX_FRAME_WORDS + 1),
    localparam int unsigned DESC_AW = $clog2(DESC_DEPTH),
    localparam int unsigned DESC_CNT_W = DESC_AW + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Queue and ring occupancy
    input logic [RING_PTR_W-1:0] i_used,
    input logic [DESC_CNT_W-1:0] i_count,
    input logic                  i_pop,

    // Ring ports
    input logic               i_write_en,
    input logic [RING_AW-1:0] i_wr_addr,
    input logic               i_rd_en,
    input logic [RING_AW-1:0] i_rd_addr,
    input logic [  LEN_W-1:0] i_rd_offset,

    // Queue state
    input logic [   DESC_AW-1:0] i_head,
    input logic [   DESC_AW-1:0] i_tail,
    input logic [RING_PTR_W-1:0] i_wr_ptr,
    input logic                  i_cap_active,
    input logic [   DESC_AW-1:0] i_cap_idx,
    input logic [     LEN_W-1:0] i_cap_reserve,
    input seq_t                  i_seq        [DESC_DEPTH],
    input logic [RING_PTR_W-1:0] i_start      [DESC_DEPTH],
    input logic [     LEN_W-1:0] i_len        [DESC_DEPTH],
    input logic [DESC_DEPTH-1:0] i_good,

    // Register copies of the head, tail and capture descriptors agree
    input logic i_copies_ok
);

  logic [DESC_AW-1:0] last;
  logic [  LEN_W-1:0] head_len;
  logic [  LEN_W-1:0] cap_len;

  assign last = i_tail - 1'b1;
  assign head_len = i_len[i_head];
  assign cap_len = i_len[i_cap_idx];

  // Pairs of neighbouring queued descriptors
  logic [DESC_DEPTH-2:0] pair_queued;
  logic [DESC_DEPTH-2:0] pair_contiguous;
  logic [DESC_DEPTH-2:0] pair_increasing;
  logic [DESC_DEPTH-1:0] entry_queued;
  logic [DESC_DEPTH-1:0] entry_settled;

  always_comb begin
    for (int k = 0; k < DESC_DEPTH; k++) begin
      logic [DESC_AW-1:0] at;
      at = i_head + DESC_AW'(k);
      entry_queued[k] = (32'(k) < 32'(i_count));
      entry_settled[k] = i_good[at] || (i_cap_active && (at == i_cap_idx));
    end
    for (int k = 0; k < DESC_DEPTH - 1; k++) begin
      logic [DESC_AW-1:0] at;
      logic [DESC_AW-1:0] next;
      at = i_head + DESC_AW'(k);
      next = at + 1'b1;
      pair_queued[k] = (32'(k) + 1 < 32'(i_count));
      pair_contiguous[k] = (i_start[next] == i_start[at] + RING_PTR_W'(i_len[at]));
      pair_increasing[k] = (i_seq[at] < i_seq[next]);
    end
  end

`ifdef FORMAL
  b_ring_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_used) <= RING_WORDS);

  b_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_count) <= DESC_DEPTH);

  b_pop_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pop && (i_count == '0)));

  b_read_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_rd_en && ((i_count == '0) || (i_rd_offset >= head_len))));

  b_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_rd_en && i_write_en && (i_rd_addr == i_wr_addr)));

  // Lemmas
  s_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      DESC_AW'(i_tail - i_head) == DESC_AW'(i_count));

  s_capture_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_cap_active && ((i_count == '0) || (i_cap_idx != last) || (cap_len > i_cap_reserve) ||
        (32'(i_used) + 32'(i_cap_reserve) - 32'(cap_len) > RING_WORDS))));

  s_write_pointer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((i_count != '0) && (i_wr_ptr != i_start[last] + RING_PTR_W'(i_len[last]))));

  s_neighbours :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pair_queued & ~(pair_contiguous & pair_increasing)) == '0);

  s_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((entry_queued & ~entry_settled) == '0) && !(i_cap_active && i_good[i_cap_idx]));

  s_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_copies_ok);
`else
  // Failures are counted for the testbench summary
  int unsigned errors = 0;

  b_ring_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_used) <= RING_WORDS)
  else begin
    errors++;
    $error("ut_standby_props: ring overrun");
  end

  b_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_count) <= DESC_DEPTH)
  else begin
    errors++;
    $error("ut_standby_props: descriptor queue overrun");
  end

  b_pop_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> (i_count != '0))
  else begin
    errors++;
    $error("ut_standby_props: pop of an empty queue");
  end

  b_read_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_en |-> ((i_count != '0) && (i_rd_offset < head_len)))
  else begin
    errors++;
    $error("ut_standby_props: read beyond the words written");
  end

  b_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_en && i_write_en) |-> (i_rd_addr != i_wr_addr))
  else begin
    errors++;
    $error("ut_standby_props: ring read and write of one word in one cycle");
  end

  // Lemmas
  s_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      DESC_AW'(i_tail - i_head) == DESC_AW'(i_count))
  else begin
    errors++;
    $error("ut_standby_props: queue pointers disagree with the count");
  end

  s_capture_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cap_active |-> ((i_count != '0) && (i_cap_idx == last) && (cap_len <= i_cap_reserve) &&
                        (32'(i_used) + 32'(i_cap_reserve) - 32'(cap_len) <= RING_WORDS)))
  else begin
    errors++;
    $error("ut_standby_props: capture is not the tail or outgrew its reservation");
  end

  s_write_pointer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_count != '0) |-> (i_wr_ptr == i_start[last] + RING_PTR_W'(i_len[last])))
  else begin
    errors++;
    $error("ut_standby_props: write pointer is not behind the tail");
  end

  s_neighbours :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pair_queued & ~(pair_contiguous & pair_increasing)) == '0)
  else begin
    errors++;
    $error("ut_standby_props: queued packets not contiguous or not in order");
  end

  s_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((entry_queued & ~entry_settled) == '0) && !(i_cap_active && i_good[i_cap_idx]))
  else begin
    errors++;
    $error("ut_standby_props: a queued packet other than the capture has no verdict");
  end

  s_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_copies_ok)
  else begin
    errors++;
    $error("ut_standby_props: a register copy differs from its descriptor");
  end
`endif

endmodule
