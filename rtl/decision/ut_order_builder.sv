// Order builder. A passed decision becomes one 64-byte beat a leg on the
// order port, two for a pair and three for a basket, and the groups of one
// frame share one burst whose last beat waits for the frame-end token. The
// last beat of the latest group is held back; the next group of the frame
// sends it as an ordinary beat, and the frame end sends it as the burst's
// last beat. Group outcomes are reported once their burst has ended, and a
// good burst ends when the port takes its last beat.
module ut_order_builder
  import ut_pkg::*;
  import ut_decision_pkg::*;
  import ut_bld_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH   = 8,
    parameter int unsigned QUEUE_RESERVE = 2,
    parameter int unsigned RESULT_DEPTH  = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Passed decisions and tokens from risk
    input logic i_dec_valid,
    input dec_t i_dec,
    input logic i_kill,

    // Order port
    output logic             o_ord_valid,
    input  logic             i_ord_ready,
    output logic [ORD_W-1:0] o_ord_data,
    output logic             o_ord_last,
    output logic             o_ord_abort,

    // Outcomes to the FSM
    output logic                     o_out_valid,
    output bld_out_t                 o_out,
    output logic                     o_sent_valid,
    output logic     [NUM_PAIRS-1:0] o_sent_pairs,
    output logic     [          4:0] o_stat,

    // Stage events
    output stage_ev_t o_ev_order,
    output stage_ev_t o_ev_beat,
    output stage_ev_t o_ev_verdict,

    // Tags of the decisions between risk's pass and their outcome
    output msg_tag_vec_t o_tag_held
);

  localparam int unsigned QCOUNT_W = $clog2(QUEUE_DEPTH + 1);

  // What an open burst keeps of each member until its outcome. The pair is
  // kept apart from the order ID because the ID's layout is the FSM's, and
  // other sources of decisions need not follow it.
  typedef struct packed {
    order_id_t order_id;
    pair_t pair;
    dec_info_t info;
  } member_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic dec_info_t info_of(bld_entry_t dec);
    return '{trace: dec.trace, epoch: dec.epoch, action: dec.action, basket: dec.basket};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // B_LEG_B follows a basket's first beat, while its leg b still has to go
  typedef enum logic [1:0] {
    B_IDLE = 2'd0,
    B_HOLD = 2'd1,
    B_RELEASE = 2'd2,
    B_LEG_B = 2'd3
  } burst_state_e;

  // One record, byte 0 in bits [7:0]; the tokens fields stay behind
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ORD_W-1:0] record(bld_entry_t dec, leg_t leg);
    logic [ORD_W-1:0] rec;
    bld_leg_t order;
    order = dec.leg[leg];
    rec = '0;
    rec[0+:32] = dec.order_id;
    rec[32+:8] = 8'(leg);
    rec[40+:8] = 8'(order.side);
    rec[48+:8] = 8'(dec.action);
    rec[64+:32] = order.inst_id;
    rec[96+:32] = 32'(order.qty);
    rec[128+:32] = order.price;
    rec[160+:16] = 16'(dec.pair);
    rec[176+:16] = dec.epoch;
    rec[192+:64] = dec.trace.seq;
    rec[256+:16] = dec.trace.msg_idx;
    rec[272+:16] = dec.trace.frame_id;
    rec[288+:16] = 16'(order.slot);
    return rec;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Decision queue
  // ---------------------------------------------------------------------------
  logic q_full;
  logic q_empty;
  logic q_push;
  logic q_pop;
  bld_entry_t in_entry;
  bld_entry_t q_head;
  logic [QCOUNT_W-1:0] q_count;
  bld_entry_t head;
  logic head_valid;
  logic take_req;
  logic take;
  logic kill_req;
  logic kill_rej;
  logic q_leave;
  logic q_at_limit;
  logic q_past_limit;
  logic queue_rej;
  logic frame_group_r;
  logic in_valid;

  // Commits, and the end of a frame none of whose decisions got in, need no
  // beat and are dropped on arrival. A held port then leaves at most the
  // open burst's end, six groups and one more frame end in the queue.
  assign in_valid = i_dec_valid && i_dec.kind != DK_COMMIT &&
                    !(i_dec.kind == DK_FRAME_END && !frame_group_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_group_r <= 1'b0;
    end else if (i_dec_valid && i_dec.kind == DK_FRAME_END) begin
      frame_group_r <= 1'b0;
    end else if (i_dec_valid && i_dec.kind == DK_DEC && !queue_rej) begin
      frame_group_r <= 1'b1;
    end
  end

  assign in_entry = bld_entry(i_dec);
  assign head_valid = !q_empty || in_valid;
  assign head = q_empty ? in_entry : q_head;

  // An entry that leaves in the arrival cycle frees its place, as in risk's
  // input queue. Both compares start from the count's flops, so the late
  // leave only selects.
  assign q_leave = take_req && !q_empty;
  assign q_at_limit = q_count >= QCOUNT_W'(QUEUE_DEPTH - QUEUE_RESERVE);
  assign q_past_limit = q_count > QCOUNT_W'(QUEUE_DEPTH - QUEUE_RESERVE);
  assign queue_rej = i_dec_valid && i_dec.kind == DK_DEC && !q_empty &&
                     (q_leave ? q_past_limit : q_at_limit);

  // Kill rejects share o_out with queue rejects, which go first, and a
  // removal that yields stays at the head
  assign kill_rej = kill_req && !queue_rej;
  assign take = take_req && !(kill_req && queue_rej);
  assign q_push = in_valid && !(q_empty && take) && !queue_rej;
  assign q_pop = take && !q_empty;

  // Without mids and risk's values, eight decisions of three legs stay
  // below the size at which flop arrays go behind the RAM wrappers
  ut_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(BLD_ENTRY_W)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (q_push),
      .i_wdata(in_entry),
      .o_full (q_full),
      .i_pop  (q_pop),
      .o_rdata(q_head),
      .o_empty(q_empty),
      .o_count(q_count)
  );

  // ---------------------------------------------------------------------------
  // Burst control
  // ---------------------------------------------------------------------------
  burst_state_e state_r;
  burst_state_e state_nxt;
  logic flush_r;
  logic [ORD_W-1:0] hold_r;
  logic [ORD_W-1:0] leg_b_r;
  logic [PAIR_W:0] members_r;
  logic [PAIR_W:0] members_nxt;

  logic ord_valid_r;
  logic [ORD_W-1:0] ord_data_r;
  logic ord_last_r;
  logic ord_abort_r;

  logic port_free;
  logic load;
  logic [ORD_W-1:0] load_data;
  logic load_last;
  logic load_abort;
  logic hold_load;
  logic member_push;
  logic result_push;
  burst_result_t result_rec;
  logic sent_load;

  assign port_free = !ord_valid_r || i_ord_ready;

  always_comb begin
    state_nxt = state_r;
    members_nxt = members_r;
    take_req = 1'b0;
    load = 1'b0;
    load_data = '0;
    load_last = 1'b0;
    load_abort = 1'b0;
    hold_load = 1'b0;
    member_push = 1'b0;
    result_push = 1'b0;
    result_rec = '{count: members_r, outcome: OUT_SENT};
    sent_load = 1'b0;
    kill_req = 1'b0;

    if (flush_r) begin
      // Reset flush beat ahead of everything
      if (port_free) begin
        load = 1'b1;
        load_last = 1'b1;
        load_abort = 1'b1;
      end
    end else begin
      case (state_r)
        B_IDLE: begin
          if (head_valid && head.kind != DK_DEC) begin
            take_req = 1'b1;
          end else if (head_valid && i_kill) begin
            take_req = 1'b1;
            kill_req = 1'b1;
          end else if (head_valid && port_free) begin
            take_req = 1'b1;
            load = 1'b1;
            load_data = record(head, leg_t'(0));
            hold_load = 1'b1;
            member_push = 1'b1;
            members_nxt = 1;
            state_nxt = head.basket ? B_LEG_B : B_HOLD;
          end
        end

        B_HOLD: begin
          if (i_kill) begin
            if (port_free) begin
              load = 1'b1;
              load_last = 1'b1;
              load_abort = 1'b1;
              result_push = 1'b1;
              result_rec.outcome = OUT_ABORT_KILL;
              state_nxt = B_IDLE;
            end
          end else if (head_valid && port_free) begin
            load = 1'b1;
            load_data = hold_r;
            if (head.kind == DK_FRAME_END) begin
              // A good burst's result waits until the port takes the beat
              take_req = 1'b1;
              load_last = 1'b1;
              load_abort = !head.fend.good;
              result_push = !head.fend.good;
              result_rec.outcome = OUT_ABORT_FRAME;
              sent_load = head.fend.good;
              state_nxt = B_IDLE;
            end else begin
              state_nxt = B_RELEASE;
            end
          end
        end

        B_LEG_B: begin
          // A basket's leg b goes as an ordinary beat, and leg c is held
          if (i_kill) begin
            if (port_free) begin
              load = 1'b1;
              load_last = 1'b1;
              load_abort = 1'b1;
              result_push = 1'b1;
              result_rec.outcome = OUT_ABORT_KILL;
              state_nxt = B_IDLE;
            end
          end else if (port_free) begin
            load = 1'b1;
            load_data = leg_b_r;
            state_nxt = B_HOLD;
          end
        end

        default: begin
          // The held beat has gone; the group at the head starts next
          if (i_kill) begin
            if (port_free) begin
              load = 1'b1;
              load_last = 1'b1;
              load_abort = 1'b1;
              result_push = 1'b1;
              result_rec.outcome = OUT_ABORT_KILL;
              state_nxt = B_IDLE;
            end
          end else if (port_free) begin
            take_req = 1'b1;
            load = 1'b1;
            load_data = record(head, leg_t'(0));
            hold_load = 1'b1;
            member_push = 1'b1;
            members_nxt = members_r + 1'b1;
            state_nxt = head.basket ? B_LEG_B : B_HOLD;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= B_IDLE;
      flush_r <= 1'b1;
      members_r <= '0;
      ord_valid_r <= 1'b0;
      ord_last_r <= 1'b0;
      ord_abort_r <= 1'b0;
    end else begin
      state_r   <= state_nxt;
      members_r <= members_nxt;
      if (load) flush_r <= 1'b0;
      if (load) begin
        ord_valid_r <= 1'b1;
        ord_last_r  <= load_last;
        ord_abort_r <= load_abort;
      end else if (i_ord_ready) begin
        ord_valid_r <= 1'b0;
      end
    end
  end

  frame_id_t burst_frame_r;

  always_ff @(posedge i_clk) begin
    if (load) ord_data_r <= load_data;
    if (hold_load) hold_r <= record(head, last_leg(head.basket));
    if (hold_load) leg_b_r <= record(head, leg_t'(1));
    if (hold_load) burst_frame_r <= head.trace.frame_id;
  end

  // Good burst end, counted when the session engine takes the last beat
  logic sent_wait_r;
  logic [PAIR_W:0] sent_count_r;
  logic sent_push;
  logic res_push;
  burst_result_t res_wdata;

  assign sent_push = sent_wait_r && ord_valid_r && i_ord_ready;
  assign res_push  = result_push || sent_push;
  assign res_wdata = sent_push ? '{count: sent_count_r, outcome: OUT_SENT} : result_rec;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_wait_r <= 1'b0;
    end else if (sent_load) begin
      sent_wait_r <= 1'b1;
    end else if (sent_push) begin
      sent_wait_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sent_load) sent_count_r <= members_r;
  end

  // Pairs of the open burst and of the good burst waiting for its take. The
  // FSM marks them sent at the take itself, because the one-a-cycle outcomes
  // can reach a pair long after the session engine may report on it.
  logic [NUM_PAIRS-1:0] open_pairs_r;
  logic [NUM_PAIRS-1:0] sent_pairs_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_pairs_r <= '0;
      sent_pairs_r <= '0;
    end else begin
      if (sent_load) sent_pairs_r <= open_pairs_r;
      if (result_push || sent_load) begin
        open_pairs_r <= '0;
      end else if (member_push) begin
        open_pairs_r[head.pair] <= 1'b1;
      end
    end
  end

  // The sent pulse leaves from a register, a cycle after the take, while
  // sent_pairs_r still holds the burst's pairs
  logic sent_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_valid_r <= 1'b0;
    end else begin
      sent_valid_r <= sent_push;
    end
  end

  assign o_sent_valid = sent_valid_r;
  assign o_sent_pairs = sent_pairs_r;

  assign o_ord_valid  = ord_valid_r;
  assign o_ord_data   = ord_data_r;
  assign o_ord_last   = ord_last_r;
  assign o_ord_abort  = ord_abort_r;

  // ---------------------------------------------------------------------------
  // Outcomes
  // ---------------------------------------------------------------------------
  logic member_valid;
  member_t member_in;
  member_t member;
  logic member_full;
  logic member_pop;
  logic res_empty;
  logic res_full;
  logic res_pop;
  burst_result_t res_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(RESULT_DEPTH+1)-1:0] res_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PAIR_W:0] reported_r;
  bld_out_t out_nxt;
  logic out_valid_nxt;

  assign member_in = '{order_id: head.order_id, pair: head.pair, info: info_of(head)};

  ut_bld_id_fifo #(
      .DEPTH(NUM_PAIRS),
      .WIDTH($bits(member_t))
  ) u_members (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (member_push),
      .i_wdata(member_in),
      .i_pop  (member_pop),
      .o_valid(member_valid),
      .o_rdata(member),
      .o_full (member_full)
  );

  ut_fifo #(
      .DEPTH(RESULT_DEPTH),
      .WIDTH($bits(burst_result_t))
  ) u_results (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (res_push),
      .i_wdata(res_wdata),
      .o_full (res_full),
      .i_pop  (res_pop),
      .o_rdata(res_head),
      .o_empty(res_empty),
      .o_count(res_count)
  );

  assign member_pop = !queue_rej && !kill_rej && !res_empty && member_valid;
  assign res_pop = member_pop && reported_r + 1'b1 == res_head.count;

  always_comb begin
    out_valid_nxt = 1'b1;
    if (queue_rej) begin
      out_nxt = '{
          order_id: i_dec.order_id,
          pair: i_dec.pair,
          outcome: OUT_REJECT,
          reason: REJ_BUILD_QUEUE,
          info: info_of(in_entry)
      };
    end else if (kill_rej) begin
      out_nxt = '{
          order_id: head.order_id,
          pair: head.pair,
          outcome: OUT_REJECT,
          reason: REJ_KILL,
          info: info_of(head)
      };
    end else begin
      out_valid_nxt = member_pop;
      out_nxt = '{
          order_id: member.order_id,
          pair: member.pair,
          outcome: res_head.outcome,
          reason: REJ_NONE,
          info: member.info
      };
    end
  end

  logic out_valid_r;
  bld_out_t out_r;
  logic [4:0] stat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reported_r <= '0;
      out_valid_r <= 1'b0;
      stat_r <= '0;
    end else begin
      if (res_pop) reported_r <= '0;
      else if (member_pop) reported_r <= reported_r + 1'b1;
      out_valid_r <= out_valid_nxt;
      stat_r[0]   <= member_pop && res_head.outcome == OUT_SENT;
      stat_r[1]   <= result_push || sent_load;
      stat_r[2]   <= result_push && result_rec.outcome == OUT_ABORT_FRAME;
      stat_r[3]   <= result_push && result_rec.outcome == OUT_ABORT_KILL;
      stat_r[4]   <= queue_rej;
    end
  end

  always_ff @(posedge i_clk) begin
    out_r <= out_nxt;
  end

  assign o_out_valid = out_valid_r;
  assign o_out = out_r;
  assign o_stat = stat_r;

  // ---------------------------------------------------------------------------
  // Stage events
  // ---------------------------------------------------------------------------
  // The port register keeps the trigger of a group's first beat until the
  // beat is taken
  logic ord_first_r;
  msg_tag_t ord_tag_r;
  lane_t ord_lane_r;
  stage_ev_t ev_order_r;
  stage_ev_t ev_beat_r;
  stage_ev_t ev_verdict_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ord_first_r <= 1'b0;
    end else if (load) begin
      ord_first_r <= hold_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hold_load) begin
      ord_tag_r  <= head.trace.tag;
      ord_lane_r <= head.trace.lane;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_order_r   <= '0;
      ev_beat_r    <= '0;
      ev_verdict_r <= '0;
    end else begin
      ev_order_r <= '{
          valid: take && head.kind == DK_DEC,
          tag: head.trace.tag,
          lane: head.trace.lane,
          last: 1'b0
      };
      ev_beat_r <= '{
          valid: ord_valid_r && i_ord_ready && ord_first_r,
          tag: ord_tag_r,
          lane: ord_lane_r,
          last: 1'b0
      };
      ev_verdict_r <= '{
          valid: out_valid_nxt,
          tag: out_nxt.info.trace.tag,
          lane: out_nxt.info.trace.lane,
          last: 1'b1
      };
    end
  end

  assign o_ev_order   = ev_order_r;
  assign o_ev_beat    = ev_beat_r;
  assign o_ev_verdict = ev_verdict_r;

  // ---------------------------------------------------------------------------
  // Held message tags
  // ---------------------------------------------------------------------------
  // Every decision that arrives gets exactly one outcome, so counting
  // arrivals against outcomes covers the queue, open bursts and results
  // waiting for the port, whatever the session engine does.
  ut_tag_hold #(
      .TAG_W     (MSG_TAG_W),
      .NUM_ADD   (1),
      .NUM_REMOVE(1),
      .COUNT_W   (3)
  ) u_tag_hold (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_add       (i_dec_valid && i_dec.kind == DK_DEC),
      .i_add_tag   (i_dec.trace.tag),
      .i_remove    (out_valid_r),
      .i_remove_tag(out_r.info.trace.tag),
      .o_held      (o_tag_held)
  );

`ifndef SYNTHESIS
  // Every field a record or an outcome reads is queued
  function automatic bit queued_whole(dec_t d);
    bld_entry_t e = bld_entry(d);
    bit same = e.kind == d.kind && e.order_id == d.order_id && e.pair == d.pair &&
        e.action == d.action && e.basket == d.basket && e.epoch == d.epoch &&
        e.trace == d.trace && e.fend == d.fend;
    for (int l = 0; l < NUM_LEGS; l++) begin
      same &= e.leg[l].slot == d.leg[l].slot && e.leg[l].inst_id == d.leg[l].inst_id &&
          e.leg[l].side == d.leg[l].side && e.leg[l].qty == d.leg[l].qty &&
          e.leg[l].price == d.leg[l].price;
    end
    return same;
  endfunction

  if (QUEUE_DEPTH * BLD_ENTRY_W > BLD_FLOP_MEM_BITS) begin : g_queue_size
    $error("ut_order_builder: decision queue too large for flops");
  end

  a_queue_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q_push |-> queued_whole(i_dec))
  else $error("ut_order_builder: a queued decision does not come back whole");

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q_push |-> !q_full || q_pop)
  else $error("ut_order_builder: queue overflow");

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !q_full)
  else $error("ut_order_builder: queue reached its last entry");

  a_member_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) member_push |-> !member_full)
  else $error("ut_order_builder: more open groups than pairs");

  a_result_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_push |-> !res_full)
  else $error("ut_order_builder: burst result queue overflow");

  a_port_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ord_valid && !i_ord_ready |=> o_ord_valid && $stable(
      o_ord_data
  ) && $stable(
      o_ord_last
  ) && $stable(
      o_ord_abort
  ))
  else $error("ut_order_builder: beat changed before ready");

  a_release_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == B_RELEASE |-> head_valid && head.kind == DK_DEC)
  else $error("ut_order_builder: release without a group at the head");

  a_group_same_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r != B_IDLE && !flush_r && head_valid |->
                   head.trace.frame_id == burst_frame_r)
  else $error("ut_order_builder: another frame's group or end reached an open burst");

  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(result_push && sent_push))
  else $error("ut_order_builder: two burst results in one cycle");

  a_sent_is_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   sent_wait_r |-> ord_valid_r && ord_last_r && !ord_abort_r)
  else $error("ut_order_builder: good burst end lost its last beat");

  a_sent_pairs_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sent_load |-> !sent_wait_r)
  else $error("ut_order_builder: a good burst ended while another waited for its take");

  a_one_group_a_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   member_push && state_r != B_IDLE |-> !open_pairs_r[head.pair])
  else $error("ut_order_builder: two groups of one pair in a burst");

  a_leg_b_after_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == B_LEG_B |-> o_ord_valid && !o_ord_last && o_ord_data[32+:8] == 8'd0)
  else $error("ut_order_builder: a basket's leg b without its leg a on the port");

  a_abort_only_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ord_abort |-> o_ord_last)
  else $error("ut_order_builder: abort without last");
`endif

endmodule
