// Session engine model: order port sink with backpressure, fills and rejects
module ut_session_bfm
  import ut_pkg::*;
  import ut_tb_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_ord_valid,
    output logic             o_ord_ready,
    input  logic [ORD_W-1:0] i_ord_data,
    input  logic             i_ord_last,
    input  logic             i_ord_abort,
    output logic             o_rpt_valid,
    input  logic             i_rpt_ready,
    output logic [RPT_W-1:0] o_rpt_data
);

  typedef enum int {
    POL_FILL,
    POL_FILL_B_FIRST,
    POL_REJECT_B,
    POL_REJECT_A_B_FIRST,
    POL_PARTIAL,
    POL_PARTIAL_SHORT,
    POL_REJECT_BOTH,
    POL_SILENT,
    POL_FILL_C_FIRST,
    POL_REJECT_C,
    POL_REJECT_C_FIRST,
    POL_SHORT_C,
    POL_PLAN
  } policy_e;

  typedef struct {
    cycle_t due;
    rpt_t rpt;
  } pending_rpt_t;

  // Backpressure: 0 ready high, 1 random low with ready_low_permille, 2 held at
  // ready_value, 3 high only in the cycles of ready_high_at
  int unsigned ready_mode;
  bit ready_high_at[cycle_t];
  int unsigned ready_low_permille;
  bit ready_value;
  cycle_t last_ready_low;

  policy_e default_policy;
  policy_e policy_queue[$];
  report_plan_t plan_queue[$];
  // Policies of one entry's groups, taken ahead of the shared queue
  policy_e pair_policy[int unsigned][$];
  int unsigned report_latency;
  int unsigned report_jitter;
  int unsigned report_spacing;

  // Early mode: every group of a burst is reported on from the cycle after
  // the take of the burst's last beat, groups in random order, and each
  // burst is followed by reports that match no outstanding order
  bit early;
  int unsigned early_groups;
  // The early mode's choices come from the simulator's random stream, or,
  // with early_seed set before the traffic, from a generator of our own, so
  // that every simulator makes the same choices
  int unsigned early_seed;
  int unsigned early_state;
  int unsigned unmatched_sent;
  localparam order_id_t NEVER_ISSUED = 32'hC8AB_CDEF;
  localparam int unsigned UNMATCHED_DELAY = 400;

  pending_rpt_t pending[$];
  rpt_t sent_reports[$];
  cycle_t sent_cycles[$];
  tb_order_leg legs[order_id_t][NUM_LEGS];
  int unsigned group_size[order_id_t];
  longint position[inst_id_t];

  tb_burst current;
  bit expect_flush;
  int unsigned beats_accepted;
  int unsigned bursts_seen;
  int unsigned aborted_bursts;
  int unsigned reports_done;
  int unsigned flushed_open;
  // Cycles in which a report waited on the port with o_rpt_ready low
  int unsigned ready_low_waiting;

  initial begin
    o_ord_ready = 1'b0;
    o_rpt_valid = 1'b0;
    o_rpt_data = '0;
    ready_mode = 0;
    ready_low_permille = 0;
    ready_value = 1'b1;
    last_ready_low = 0;
    default_policy = POL_FILL;
    report_latency = 40;
    report_jitter = 0;
    report_spacing = 3;
    early = 0;
    early_groups = 0;
    early_seed = 0;
    early_state = 0;
    unmatched_sent = 0;
    current = null;
    expect_flush = 1;
    beats_accepted = 0;
    bursts_seen = 0;
    aborted_bursts = 0;
    reports_done = 0;
    flushed_open = 0;
    ready_low_waiting = 0;
  end

  function automatic void clear();
    pending.delete();
    policy_queue.delete();
    plan_queue.delete();
    pair_policy.delete();
    sent_reports.delete();
    sent_cycles.delete();
    legs.delete();
    group_size.delete();
    position.delete();
    current = null;
    expect_flush = 1;
    early_state = 0;
    ready_low_waiting = 0;
  endfunction

  // The engine cancels the orders it holds across a reset of the block, and
  // fills already taken stay in the positions, which software reloads. A
  // burst left open stays open until the flush beat ends it.
  function automatic void block_reset();
    pending.delete();
    legs.delete();
    group_size.delete();
    expect_flush = 1;
  endfunction

  // A report for an order the block does not know, for reset tests
  function automatic void inject(order_id_t id, int leg, int unsigned qty, bit final_rpt,
                                 bit reject);
    push_report(now, id, leg, qty, final_rpt, reject);
  endfunction

  function automatic bit quiet();
    return pending.size() == 0 && !o_rpt_valid && current == null;
  endfunction

  // Ready
  always @(posedge i_clk) begin
    logic next;
    case (ready_mode)
      0: next = 1'b1;
      1: next = ($urandom_range(999) >= ready_low_permille);
      3: next = ready_high_at.exists(now + 1);
      default: next = ready_value;
    endcase
    o_ord_ready <= next;
  end

  always @(posedge i_clk) if (!o_ord_ready) last_ready_low <= now;

  always @(posedge i_clk) if (i_rst_n && o_rpt_valid && !i_rpt_ready) ready_low_waiting++;

  // First cycle the beat on the port was offered
  logic held_before;
  cycle_t offered_since;
  always @(posedge i_clk) begin
    if (i_ord_valid && !held_before) offered_since = now;
    held_before <= i_rst_n && i_ord_valid && !o_ord_ready;
  end

  // Beats, then reports, in one block: a report scheduled at a burst's last
  // beat can be presented from the next cycle
  always @(posedge i_clk) begin
    if (i_rst_n && i_ord_valid && o_ord_ready) begin
      automatic tb_beat beat = new();
      beat.data = i_ord_data;
      beat.rec = decode_record(i_ord_data);
      beat.last = i_ord_last;
      beat.abort = i_ord_abort;
      beat.cycle = now;
      beat.offered_cycle = offered_since;
      beat.ready_low_at = last_ready_low;
      beats_accepted++;
      if (i_ord_abort && !i_ord_last) fail("order beat with abort but without last");
      if (current == null) begin
        current = new();
        current.first_cycle = now;
        current.reset_epoch = reset_epoch;
      end
      current.beat.push_back(beat);
      if (i_ord_last) close_burst();
    end

    // one report handshake at a time, in due order
    if (o_rpt_valid && i_rpt_ready && i_rst_n) begin
      automatic rpt_t r = rpt_t'(o_rpt_data);
      apply_report(r);
      sent_reports.push_back(r);
      sent_cycles.push_back(now);
      reports_sent.push_back(r);
      reports_cycle.push_back(now);
      reports_done++;
      o_rpt_valid <= 1'b0;
    end
    if (!(o_rpt_valid && !(i_rpt_ready && i_rst_n))) begin
      automatic int pick = -1;
      foreach (pending[i]) if (pending[i].due <= now && (pick < 0 || pending[i].due < pending[pick].due)) pick = i;
      if (pick >= 0) begin
        o_rpt_valid <= 1'b1;
        o_rpt_data <= pending[pick].rpt;
        pending.delete(pick);
      end
    end
  end

  function automatic void close_burst();
    tb_burst b = current;
    current = null;
    b.last_cycle = now;
    b.abort = b.beat[b.beat.size()-1].abort;
    b.split();
    bursts_seen++;
    if (expect_flush) begin
      tb_beat flush_beat = b.beat[b.beat.size()-1];
      b.flush = 1;
      expect_flush = 0;
      if (!(b.abort && flush_beat.data == '0))
        fail($sformatf("first burst end after reset is not the flush beat (%0d beats, abort %0d)",
                       b.beat.size(), b.abort));
      for (int i = 0; i + 1 < b.beat.size(); i++)
        if (b.beat[i].cycle > reset_end_cycle) fail("order beat after reset before the flush beat");
      if (b.beat.size() > 1) flushed_open++;
    end
    if (b.abort) begin
      aborted_bursts++;
    end else begin
      check_groups(b);
      accept_groups(b);
    end
    bursts.push_back(b);
  endfunction

  // Every group is two or three records in leg order, and its legs agree
  function automatic void check_groups(tb_burst b);
    ord_rec_t first = b.beat[0].rec;
    for (int g = 0; g < b.groups(); g++) begin
      ord_rec_t leg_a = b.leg_rec(g, 0);
      if (b.group_legs[g] < 2 || b.group_legs[g] > NUM_LEGS)
        fail($sformatf("completed burst has a group of %0d beats: %s", b.group_legs[g],
                       rec_str(leg_a)));
      for (int leg = 0; leg < b.group_legs[g]; leg++) begin
        ord_rec_t rec = b.leg_rec(g, leg);
        if (rec.leg != leg)
          fail($sformatf("beat %0d of a burst carries leg %0d", b.group_at[g] + leg, rec.leg));
        if (rec.byte7 != 0 || !rec.tail_zero) fail("order record reserved bytes not zero");
        if (rec.seq != first.seq || rec.frame_id != first.frame_id)
          fail($sformatf("burst mixes frames: %s after %s", rec_str(rec), rec_str(first)));
        if (leg != 0 && (rec.order_id != leg_a.order_id || rec.pair != leg_a.pair ||
                         rec.msg_idx != leg_a.msg_idx || rec.epoch != leg_a.epoch ||
                         rec.action != leg_a.action))
          fail($sformatf("group legs disagree: %s / %s", rec_str(leg_a), rec_str(rec)));
      end
    end
  endfunction

  // Orders are live only once their burst has ended unaborted
  function automatic void accept_groups(tb_burst b);
    order_id_t ids[$];
    bit exits[order_id_t];
    for (int g = 0; g < b.groups(); g++) begin
      order_id_t id = b.leg_rec(g, 0).order_id;
      int unsigned pair = b.leg_rec(g, 0).pair;
      policy_e policy;
      if (pair_policy.exists(pair) && pair_policy[pair].size() != 0) policy = pair_policy[pair].pop_front();
      else policy = policy_queue.size() != 0 ? policy_queue.pop_front() : default_policy;
      if (legs.exists(id)) fail($sformatf("order ID %0d reused while live", id));
      group_size[id] = b.group_legs[g] > NUM_LEGS ? NUM_LEGS : b.group_legs[g];
      for (int leg = 0; leg < group_size[id]; leg++) begin
        tb_order_leg order = new();
        ord_rec_t rec = b.leg_rec(g, leg);
        order.order_id = id;
        order.leg = leg;
        order.inst_id = rec.inst_id;
        order.side = rec.side;
        order.qty = rec.qty;
        // an empty leg is final from the start
        order.done = rec.qty == 0;
        legs[id][leg] = order;
      end
      if (early) begin
        ids.push_back(id);
        if (b.leg_rec(g, 0).action inside {ACT_EXIT, ACT_DRAIN_EXIT}) exits[id] = 1'b1;
      end else begin
        schedule(id, policy);
      end
    end
    if (early && ids.size() != 0) schedule_early(ids, exits);
  endfunction

  // Reports due from the take's own cycle are presented in the next one.
  // Entries are filled or refused at random, and exits filled, so that the
  // pairs that refused nothing end flat.
  function automatic void schedule_early(order_id_t ids[$], bit exits[order_id_t]);
    policy_e choice[] = '{POL_FILL, POL_FILL_B_FIRST, POL_REJECT_B, POL_REJECT_A_B_FIRST,
                          POL_REJECT_BOTH};
    policy_e basket_choice[] = '{POL_FILL, POL_FILL_C_FIRST, POL_REJECT_C, POL_REJECT_C_FIRST,
                                 POL_SHORT_C, POL_REJECT_B, POL_REJECT_BOTH};
    order_id_t done;
    shuffle_early(ids);
    foreach (ids[i]) begin
      policy_e policy;
      if (group_size[ids[i]] > 2)
        policy = basket_choice[early_pick(exits.exists(ids[i]) ? 1 : basket_choice.size() - 1)];
      else policy = choice[early_pick(exits.exists(ids[i]) ? 1 : choice.size() - 1)];
      if (early_seed != 0) $display("EARLY order %0d legs %0d %s", ids[i], group_size[ids[i]], policy.name());
      // An empty leg is final from the start, and a report on it would be
      // dropped and counted, so only the other legs are reported
      if (group_size[ids[i]] > 2 && has_empty_leg(ids[i])) begin
        int unsigned step = 0;
        for (int leg = 0; leg < group_size[ids[i]]; leg++)
          if (legs[ids[i]][leg].qty != 0) push_report(now + 2 * i + step++, ids[i], leg, legs[ids[i]][leg].qty, 1, 0);
      end
      else if (legs[ids[i]][1].qty == 0) push_report(now + 2 * i, ids[i], 0, legs[ids[i]][0].qty, 1, 0);
      else if (legs[ids[i]][0].qty == 0) push_report(now + 2 * i, ids[i], 1, legs[ids[i]][1].qty, 1, 0);
      else schedule_at(now + 2 * i, ids[i], policy, 1);
      early_groups++;
    end
    done = ids[early_pick(ids.size() - 1)];
    push_report(now + UNMATCHED_DELAY, done, 0, 1, 1, 0);
    push_report(now + UNMATCHED_DELAY + 1, NEVER_ISSUED, 1, 0, 1, 1);
    unmatched_sent += 2;
  endfunction

  // A number from 0 to most, from the own generator (xorshift32) when seeded
  function automatic int unsigned early_pick(int unsigned most);
    if (early_seed == 0) return $urandom_range(most);
    if (early_state == 0) early_state = early_seed;
    early_state ^= early_state << 13;
    early_state ^= early_state >> 17;
    early_state ^= early_state << 5;
    return early_state % (most + 1);
  endfunction

  function automatic void shuffle_early(ref order_id_t ids[$]);
    if (early_seed == 0) begin
      ids.shuffle();
      return;
    end
    for (int i = ids.size() - 1; i > 0; i--) begin
      int unsigned j = early_pick(i);
      order_id_t swap = ids[i];
      ids[i] = ids[j];
      ids[j] = swap;
    end
  endfunction

  function automatic bit has_empty_leg(order_id_t id);
    for (int leg = 0; leg < group_size[id]; leg++) if (legs[id][leg].qty == 0) return 1;
    return 0;
  endfunction

  function automatic void push_report(cycle_t due, order_id_t id, int leg, int unsigned qty,
                                      bit final_rpt, bit reject);
    pending_rpt_t p;
    p.due = due;
    p.rpt.order_id = id;
    p.rpt.leg_lo = leg[0];
    p.rpt.leg_hi = leg[1];
    p.rpt.qty = qty_t'(qty);
    p.rpt.final_rpt = final_rpt;
    p.rpt.reject = reject;
    pending.push_back(p);
  endfunction

  function automatic void schedule(order_id_t id, policy_e policy);
    schedule_at(now + report_latency + $urandom_range(report_jitter), id, policy, report_spacing);
  endfunction

  function automatic report_plan_t plan_of(policy_e policy);
    report_plan_t plan;
    plan.order = '{0, 1, 2};
    plan.outcome = '{LEG_FILL, LEG_FILL, LEG_FILL};
    case (policy)
      POL_FILL_B_FIRST: plan.order = '{1, 2, 0};
      POL_REJECT_B: plan.outcome[1] = LEG_REJECT;
      POL_REJECT_A_B_FIRST: begin
        plan.order = '{1, 2, 0};
        plan.outcome[0] = LEG_REJECT;
      end
      POL_PARTIAL: plan.outcome = '{LEG_PARTIAL, LEG_PARTIAL, LEG_PARTIAL};
      POL_PARTIAL_SHORT: plan.outcome = '{LEG_SHORT, LEG_SHORT, LEG_SHORT};
      POL_REJECT_BOTH: plan.outcome = '{LEG_REJECT, LEG_REJECT, LEG_REJECT};
      POL_FILL_C_FIRST: plan.order = '{2, 1, 0};
      POL_REJECT_C: plan.outcome[2] = LEG_REJECT;
      POL_REJECT_C_FIRST: begin
        plan.order = '{2, 0, 1};
        plan.outcome[2] = LEG_REJECT;
      end
      POL_SHORT_C: plan.outcome[2] = LEG_SHORT;
      default: ;
    endcase
    return plan;
  endfunction

  // One report every spacing cycles from t, on the legs the group has
  function automatic void schedule_at(cycle_t t, order_id_t id, policy_e policy,
                                      int unsigned spacing);
    report_plan_t plan;
    int unsigned count = group_size.exists(id) ? group_size[id] : 2;
    int unsigned partial[$];
    int unsigned step = 0;
    if (policy == POL_SILENT) return;
    if (policy == POL_PLAN) begin
      if (plan_queue.size() == 0) begin
        fail("session model: a group takes a report plan and none is queued");
        return;
      end
      plan = plan_queue.pop_front();
    end else begin
      plan = plan_of(policy);
    end
    foreach (plan.order[i]) begin
      int unsigned leg = plan.order[i];
      int unsigned qty;
      if (leg >= count) continue;
      qty = legs[id][leg].qty;
      case (plan.outcome[leg])
        LEG_FILL: push_report(t + spacing * step, id, leg, qty, 1, 0);
        LEG_PARTIAL: begin
          push_report(t + spacing * step, id, leg, qty / 2, 0, 0);
          partial.push_front(leg);
        end
        LEG_SHORT: push_report(t + spacing * step, id, leg, qty / 2, 1, 0);
        default: push_report(t + spacing * step, id, leg, 0, 1, 1);
      endcase
      step++;
    end
    foreach (partial[i]) begin
      push_report(t + spacing * step, id, partial[i], legs[id][partial[i]].qty - legs[id][partial[i]].qty / 2, 1, 0);
      step++;
    end
  endfunction

  function automatic void apply_report(rpt_t r);
    tb_order_leg order;
    bit all_done = 1;
    if (!legs.exists(r.order_id) || rpt_leg(r) >= group_size[r.order_id]) return;
    order = legs[r.order_id][rpt_leg(r)];
    if (!r.reject) begin
      order.filled += r.qty;
      if (!position.exists(order.inst_id)) position[order.inst_id] = 0;
      position[order.inst_id] += (order.side == SIDE_BUY) ? longint'(r.qty) : -longint'(r.qty);
    end
    check_positions(position);
    if (r.final_rpt) order.done = 1;
    for (int leg = 0; leg < group_size[r.order_id]; leg++) if (!legs[r.order_id][leg].done) all_done = 0;
    if (all_done) begin
      legs.delete(r.order_id);
      group_size.delete(r.order_id);
    end
  endfunction

endmodule
