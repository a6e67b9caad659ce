// Formal harness of the order builder's held tags, with a small queue
module ut_bld_held_formal
  import ut_pkg::*;
  import ut_bld_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH   = 4,
    parameter int unsigned QUEUE_RESERVE = 1,
    parameter int unsigned RESULT_DEPTH  = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_dec_valid,
    input dec_t i_dec,
    input logic i_kill,
    input logic i_ord_ready,

    output logic         o_out_valid,
    output bld_out_t     o_out,
    output msg_tag_vec_t o_tag_held
);

  localparam int unsigned MEMBER_DEPTH = NUM_PAIRS;
  localparam int unsigned NUM_ENTRIES = QUEUE_DEPTH + MEMBER_DEPTH + 2;

  // A member as the builder stores it
  typedef struct packed {
    order_id_t order_id;
    pair_t pair;
    dec_info_t info;
  } member_view_t;

  // Where the reference for a decision's pair sits in its order ID. The
  // testbenches keep the FSM's layout, with the pair in the top bits. The
  // proof moves it to the bottom, away from the bits the builder once read,
  // so that an outcome with the pair cut from its order ID fails.
`ifdef FORMAL
  localparam int unsigned PAIR_LSB = 0;
`else
  localparam int unsigned PAIR_LSB = ORDER_ID_W - PAIR_W;
`endif

  function automatic logic pair_in_id(order_id_t order_id, pair_t pair);
    return order_id[PAIR_LSB+:PAIR_W] == pair;
  endfunction

  // Reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // The watched tag, free and fixed
  msg_tag_t watch_r;

  always_ff @(posedge i_clk) begin
    watch_r <= watch_r;
  end

  // Builder
  logic ord_valid;
  logic [ORD_W-1:0] ord_data;
  logic ord_last;
  logic ord_abort;
  logic sent_valid;
  logic [NUM_PAIRS-1:0] sent_pairs;
  logic [4:0] stat;
  stage_ev_t ev_order;
  stage_ev_t ev_beat;
  stage_ev_t ev_verdict;

  ut_order_builder #(
      .QUEUE_DEPTH  (QUEUE_DEPTH),
      .QUEUE_RESERVE(QUEUE_RESERVE),
      .RESULT_DEPTH (RESULT_DEPTH)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dec_valid (i_dec_valid),
      .i_dec       (i_dec),
      .i_kill      (i_kill),
      .o_ord_valid (ord_valid),
      .i_ord_ready (i_ord_ready),
      .o_ord_data  (ord_data),
      .o_ord_last  (ord_last),
      .o_ord_abort (ord_abort),
      .o_out_valid (o_out_valid),
      .o_out       (o_out),
      .o_sent_valid(sent_valid),
      .o_sent_pairs(sent_pairs),
      .o_stat      (stat),
      .o_ev_order  (ev_order),
      .o_ev_beat   (ev_beat),
      .o_ev_verdict(ev_verdict),
      .o_tag_held  (o_tag_held)
  );

  // Places a decision can be in: the queue, the member FIFO's RAM and head,
  // and the outcome register
  logic [NUM_ENTRIES-1:0] valid;
  msg_tag_t [NUM_ENTRIES-1:0] tag;
  member_view_t member_head;

  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      bld_entry_t entry;
      entry = u_dut.u_queue.mem_r[(32'(u_dut.u_queue.rd_ptr_r)+i)%QUEUE_DEPTH];
      valid[i] = (i < 32'(u_dut.u_queue.count_r)) && (entry.kind == DK_DEC);
      tag[i] = entry.trace.tag;
    end
    for (int unsigned i = 0; i < MEMBER_DEPTH; i++) begin
      member_view_t member;
      member = u_dut.u_members.u_ram.g_array.mem_r[i];
      valid[QUEUE_DEPTH+i] = ((i + MEMBER_DEPTH - 32'(u_dut.u_members.rd_ptr_r)) % MEMBER_DEPTH) <
          32'(u_dut.u_members.stored_r);
      tag[QUEUE_DEPTH+i] = member.info.trace.tag;
    end
    member_head = u_dut.u_members.o_rdata;
    valid[QUEUE_DEPTH+MEMBER_DEPTH] = u_dut.u_members.o_valid;
    tag[QUEUE_DEPTH+MEMBER_DEPTH] = member_head.info.trace.tag;
    valid[QUEUE_DEPTH+MEMBER_DEPTH+1] = o_out_valid;
    tag[QUEUE_DEPTH+MEMBER_DEPTH+1] = o_out.info.trace.tag;
  end

  ut_held_props #(
      .NUM_ENTRIES(NUM_ENTRIES),
      .COUNT_W    (3),
      .COUNTED    (1'b1)
  ) u_props (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_held (o_tag_held),
      .i_count(u_dut.u_tag_hold.count_r),
      .i_valid(valid),
      .i_tag  (tag),
      .i_watch(watch_r)
  );

  // Lemmas on the FIFOs and the burst state. Only decisions and frame ends
  // are queued, and in B_RELEASE the head is a decision.
  logic ok_queue;
  logic ok_members;

  always_comb begin
    bld_entry_t queue_head;
    queue_head = u_dut.u_queue.mem_r[u_dut.u_queue.rd_ptr_r];
    ok_queue = (32'(u_dut.u_queue.count_r) <= QUEUE_DEPTH) &&
        (32'(u_dut.u_queue.wr_ptr_r) ==
         (32'(u_dut.u_queue.rd_ptr_r) + 32'(u_dut.u_queue.count_r)) % QUEUE_DEPTH) &&
        ((u_dut.state_r != 2'd2) ||
         ((u_dut.u_queue.count_r != '0) && (queue_head.kind == DK_DEC)));
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      bld_entry_t entry;
      entry = u_dut.u_queue.mem_r[(32'(u_dut.u_queue.rd_ptr_r)+i)%QUEUE_DEPTH];
      if ((i < 32'(u_dut.u_queue.count_r)) && (entry.kind != DK_DEC) &&
          (entry.kind != DK_FRAME_END)) begin
        ok_queue = 1'b0;
      end
    end
    ok_members = (32'(u_dut.u_members.stored_r) + 32'(u_dut.u_members.head_valid_r) <=
                  MEMBER_DEPTH) &&
        (32'(u_dut.u_members.wr_ptr_r) ==
         (32'(u_dut.u_members.rd_ptr_r) + 32'(u_dut.u_members.stored_r)) % MEMBER_DEPTH) &&
        (!u_dut.u_members.head_fresh_r || u_dut.u_members.head_valid_r);
  end

  // Every queued decision and every member keeps the pair of its order ID
  logic ok_pairs;

  always_comb begin
    ok_pairs = 1'b1;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      bld_entry_t entry;
      entry = u_dut.u_queue.mem_r[(32'(u_dut.u_queue.rd_ptr_r)+i)%QUEUE_DEPTH];
      if ((i < 32'(u_dut.u_queue.count_r)) && (entry.kind == DK_DEC) &&
          !pair_in_id(entry.order_id, entry.pair)) begin
        ok_pairs = 1'b0;
      end
    end
    for (int unsigned i = 0; i < MEMBER_DEPTH; i++) begin
      member_view_t member;
      member = u_dut.u_members.u_ram.g_array.mem_r[i];
      if (valid[QUEUE_DEPTH+i] && !pair_in_id(member.order_id, member.pair)) begin
        ok_pairs = 1'b0;
      end
    end
    if (u_dut.u_members.o_valid && !pair_in_id(member_head.order_id, member_head.pair)) begin
      ok_pairs = 1'b0;
    end
  end

  // Decisions of the watched tag arriving now
  logic arriving;

  assign arriving = i_dec_valid && (i_dec.kind == DK_DEC) && (i_dec.trace.tag == watch_r);

`ifdef FORMAL
  e_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_queue);

  e_members :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_members);

  e_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_pairs);

  p_out_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_out_valid || pair_in_id(o_out.order_id, o_out.pair));

  // Assumptions: risk's stream, and the builder's own FIFO bounds
  always_comb begin
`ifdef START_ANY
    if (first_r) begin
      assume (i_rst_n && ok_queue && ok_members && ok_pairs && u_props.ok_count && u_props.ok_held &&
              (32'(u_props.watched) <= FANOUT));
    end
`else
    if (first_r) begin
      assume (!i_rst_n);
    end
`endif
    if (!i_rst_n) begin
      assume (!i_dec_valid);
    end
    if (i_dec_valid) begin
      assume (i_dec.kind != DK_COMMIT + 2'd1);
    end
    if (i_dec_valid && (i_dec.kind == DK_DEC)) begin
      assume (pair_in_id(i_dec.order_id, i_dec.pair));
    end
    // The queue reserve keeps room for risk's tokens (a_queue_room), and
    // members fit their FIFO (a_member_room)
    assume (!(u_dut.q_push && u_dut.q_full && !u_dut.q_pop));
    assume (!(u_dut.member_push && u_dut.member_full && !u_dut.member_pop));
    // One decision a fan-out lane, so at most four of a message at once
    assume (32'(u_props.watched) + 32'(arriving) <= FANOUT);
  end
`else
  e_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_queue)
  else $error("ut_bld_held_formal: builder queue out of shape");

  e_members :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_members)
  else $error("ut_bld_held_formal: member FIFO out of shape");

  e_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_pairs)
  else $error("ut_bld_held_formal: a queued decision or member lost its pair");

  p_out_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid |-> pair_in_id(o_out.order_id, o_out.pair))
  else $error("ut_bld_held_formal: outcome %h names pair %0d", o_out.order_id, o_out.pair);
`endif

`ifdef COVER
  c_sent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid && (o_out.outcome == OUT_SENT) && (o_out.info.trace.tag == watch_r) &&
      (u_dut.u_tag_hold.count_r[watch_r] == 3'd2));

  c_kill_reject :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid && (o_out.reason == REJ_KILL) && (o_out.info.trace.tag == watch_r));

  c_queue_reject :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid && (o_out.reason == REJ_BUILD_QUEUE) && (o_out.info.trace.tag == watch_r));

  // A decision that finds the queue at its limit, taken because the head
  // leaves in its arrival cycle
  c_taken_at_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_valid && (i_dec.kind == DK_DEC) && u_dut.q_at_limit && u_dut.q_pop &&
      !u_dut.queue_rej);
`endif

endmodule
