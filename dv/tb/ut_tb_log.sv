// Decision-log reader and its comparison with the model's records
module ut_tb_log
  import ut_pkg::*;
  import ut_tb_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_tvalid,
    output logic             o_tready,
    input  logic [LOG_W-1:0] i_tdata,
    input  logic             i_tlast
);

  // FIELD is stamped with the port cycle of the decisive byte for a live copy,
  // and one cycle later while the arbiter's skid is full after a commit
  localparam int unsigned FIELD_LAG = 0;
  localparam int unsigned FIELD_LAG_SKID = 1;
  localparam logic [LOG_DELTA_W-1:0] NOT_REACHED = '1;

  typedef struct {
    log_rec_t rec;
    cycle_t first_cycle;
    cycle_t last_cycle;
  } seen_rec_t;

  // Ready: 0 random with ready_low_permille, 1 held at ready_value
  int unsigned ready_mode;
  int unsigned ready_low_permille;
  bit ready_value;

  logic [LOG_W-1:0] beats[$];
  int unsigned cmp_epoch;
  cycle_t cmp_release;
  cycle_t record_first;
  seen_rec_t seen[$];
  // Every record read since the last restart, kept past the comparison
  log_rec_t kept[$];
  int unsigned records_total;
  int unsigned cut_by_reset;
  int unsigned bad_shape;
  int unsigned ts_checked;
  int unsigned latency_checked;
  int unsigned skid_lag_seen;
  // Messages whose decisive field left the arbiter through its skid
  bit field_held[logic [SEQ_W+MSG_IDX_W-1:0]];
  cycle_t first_cycle_after_reset;
  bit started_first_cycle;
  longint unsigned lost_total;

  initial begin
    o_tready = 1'b0;
    ready_mode = 0;
    ready_low_permille = 500;
    ready_value = 1'b1;
    restart();
  end

  function automatic void restart();
    beats.delete();
    seen.delete();
    kept.delete();
    records_total = 0;
    cut_by_reset = 0;
    bad_shape = 0;
    ts_checked = 0;
    latency_checked = 0;
    skid_lag_seen = 0;
    field_held.delete();
    decide_checked = 0;
    decide_off = 0;
    started_first_cycle = 0;
    lost_total = 0;
  endfunction

  always @(posedge i_clk) begin
    case (ready_mode)
      0: o_tready <= ($urandom_range(999) >= ready_low_permille);
      default: o_tready <= ready_value;
    endcase
  end

  // Beats and records
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (beats.size() != 0) cut_by_reset++;
      beats.delete();
    end else if (i_tvalid && o_tready) begin
      if (beats.size() == 0) begin
        record_first = now;
        if (now == reset_end_cycle + 1) started_first_cycle = 1;
      end
      beats.push_back(i_tdata);
      if (i_tlast != (beats.size() == LOG_BEATS)) begin
        bad_shape++;
        fail($sformatf("decision log: o_log_tlast %0d on beat %0d of a record", i_tlast,
                       beats.size() - 1));
      end
      if (i_tlast || beats.size() == LOG_BEATS) begin
        seen_rec_t item;
        logic [LOG_BEATS*LOG_W-1:0] flat;
        foreach (beats[b]) flat[LOG_W*b+:LOG_W] = beats[b];
        item.rec = log_rec_t'(flat);
        item.first_cycle = record_first;
        item.last_cycle = now;
        seen.push_back(item);
        kept.push_back(item.rec);
        records_total++;
        beats.delete();
      end
    end
  end

  // Port rules
  a_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tvalid && !o_tready |=> i_tvalid && $stable(i_tdata) && $stable(i_tlast))
  else fail("decision log beat changed while held");

  a_reset_idle : assert property (@(posedge i_clk) !i_rst_n && $past(!i_rst_n) |-> !i_tvalid)
  else fail("o_log_tvalid high in reset");

  a_known : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$isunknown(i_tvalid) && (!i_tvalid || !$isunknown({i_tdata, i_tlast})))
  else fail("decision log port unknown");

  function automatic bit idle();
    return beats.size() == 0 && !i_tvalid;
  endfunction

  // ---------------------------------------------------------------------------
  // Comparison with the model
  // ---------------------------------------------------------------------------

  // First taken beat of a group, by its order ID, among the bursts of the
  // current reset epoch
  function automatic tb_beat first_beat(order_id_t order_id, output tb_burst found);
    found = null;
    for (int b = bursts.size() - 1; b >= 0; b--) begin
      if (bursts[b].flush || bursts[b].reset_epoch != cmp_epoch) continue;
      foreach (bursts[b].beat[i]) begin
        if (bursts[b].beat[i].data == '0) continue;
        if (bursts[b].beat[i].rec.order_id == order_id && bursts[b].beat[i].rec.leg == 0) begin
          found = bursts[b];
          return bursts[b].beat[i];
        end
      end
    end
    return null;
  endfunction

  // Outcome order. A sent burst's members follow the cycle the port took its
  // last beat by two cycles and one a cycle, and an aborted burst's follow
  // the cycle its aborting beat was loaded, a cycle before the port first
  // offered it. Only the testbench knows these cycles.
  // Place of a group in the design's burst, counted in groups
  function automatic int unsigned member_of(tb_burst burst, order_id_t order_id);
    int unsigned member = 0;
    foreach (burst.beat[i]) begin
      if (burst.beat[i].data == '0 || burst.beat[i].rec.leg != 0) continue;
      if (burst.beat[i].rec.order_id == order_id) return member;
      member++;
    end
    return member;
  endfunction

  function automatic void order_expected(ref ut_ref_pkg::ut_ref_decision list[$]);
    foreach (list[i]) begin
      tb_burst burst;
      tb_beat beat;
      int unsigned member;
      if (list[i].outcome == OUT_REJECT) continue;
      beat = first_beat(list[i].order_id, burst);
      if (burst == null) continue;
      member = member_of(burst, list[i].order_id);
      list[i].member = member;
      if (list[i].outcome == OUT_SENT) list[i].cycle = burst.last_cycle + 2 + member;
      else list[i].cycle = burst.beat[burst.beat.size()-1].offered_cycle + 1 + member;
    end
    share_outcome_port(list);
    list.sort() with ({item.cycle, !item.from_risk, item.index});
  endfunction

  // The builder's outcome port carries one outcome a cycle: queue rejects
  // and kill rejects in the cycles the model gives them, then burst members
  // in order in the cycles left free, so a reject in a member's cycle moves
  // the members that remain on by a cycle. Two builder rejects in one cycle
  // are a fault of the model.
  function automatic void share_outcome_port(ref ut_ref_pkg::ut_ref_decision list[$]);
    ut_ref_pkg::ut_ref_decision members[$];
    bit taken[cycle_t];
    cycle_t next_member = 0;
    foreach (list[i]) begin
      if (list[i].from_risk) continue;
      if (list[i].outcome != OUT_REJECT) begin
        members.push_back(list[i]);
      end else begin
        if (taken.exists(list[i].cycle))
          fail($sformatf("decision log: the model puts two builder rejects on o_out in cycle %0d",
                         list[i].cycle));
        taken[list[i].cycle] = 1'b1;
      end
    end
    // members in burst order: by their burst's take, then their place in it
    members.sort() with ({item.cycle - item.member, item.member, item.index});
    foreach (members[i]) begin
      if (members[i].cycle < next_member) members[i].cycle = next_member;
      while (taken.exists(members[i].cycle)) members[i].cycle++;
      taken[members[i].cycle] = 1'b1;
      next_member = members[i].cycle + 1;
    end
  endfunction

  function automatic string rec_text(log_rec_t rec);
    return $sformatf("serial %0d seq %0d msg %0d pair %0d legs %0d epoch %0d action %0d outcome %0d reason %0d tag %0d lane %0d order %08x frame %0d",
                     rec.serial, rec.seq, rec.msg_idx, rec.pair, rec.legs, rec.epoch, rec.action,
                     rec.outcome, rec.reason, rec.tag, rec.lane, rec.order_id, rec.frame_id);
  endfunction

  function automatic log_rec_t expected_rec(ut_ref_pkg::ut_ref_decision d, longint unsigned serial);
    log_rec_t rec = '0;
    rec.serial = serial;
    rec.seq = d.seq;
    rec.msg_idx = msg_idx_t'(d.msg_idx);
    rec.pair = 8'(d.pair);
    rec.epoch = d.epoch;
    rec.action = d.action;
    rec.legs = 2'(d.legs);
    rec.outcome = d.outcome;
    rec.reason = d.reason;
    rec.tag = d.tag;
    rec.lane = 2'(d.lane);
    rec.order_id = d.order_id;
    rec.frame_id = d.frame_id;
    return rec;
  endfunction

  function automatic bit same_fields(log_rec_t got, log_rec_t want);
    return got.serial == want.serial && got.seq == want.seq && got.msg_idx == want.msg_idx &&
        got.pair == want.pair && got.epoch == want.epoch && got.action == want.action &&
        got.legs == want.legs &&
        got.outcome == want.outcome && got.reason == want.reason && got.tag == want.tag &&
        got.lane == want.lane && got.order_id == want.order_id && got.frame_id == want.frame_id &&
        got.rsvd2 == '0 && got.rsvd6 == '0;
  endfunction

  // The decide stage against the cycle in which the model has the FSM put
  // the decision out
  int unsigned decide_checked;
  int unsigned decide_off;

  function automatic void check_decide(log_rec_t rec, cycle_t decide_cycle);
    if (rec.d_decide == NOT_REACHED || rec.d_decide == NOT_REACHED - 1) return;
    decide_checked++;
    if (rec.ts_base + rec.d_decide != decide_cycle - cmp_release) begin
      decide_off++;
      $display("LOG decide stage at %0d after reset, the model's decision at %0d: %s",
               rec.ts_base + rec.d_decide, decide_cycle - cmp_release, rec_text(rec));
    end
  endfunction

  // Stage deltas against the ports: stage order in time, the stages the
  // outcome implies, the first beat's cycle, and the measured latency
  function automatic void check_stamps(log_rec_t rec, bit from_risk, int unsigned commits_after_start);
    logic [LOG_DELTA_W-1:0] delta[NUM_STAGES];
    tb_burst burst;
    tb_beat beat;
    int last_reached = -1;
    delta[STG_INGRESS] = '0;
    delta[STG_LOOKUP] = rec.d_lookup;
    delta[STG_FIELD] = rec.d_field;
    delta[STG_BOOK] = rec.d_book;
    delta[STG_FANOUT] = rec.d_fanout;
    delta[STG_ESTIMATE] = rec.d_estimate;
    delta[STG_COMPARE] = rec.d_compare;
    delta[STG_DECIDE] = rec.d_decide;
    delta[STG_RISK] = rec.d_risk;
    delta[STG_ORDER] = rec.d_order;
    delta[STG_BEAT] = rec.d_beat;
    delta[STG_VERDICT] = rec.d_verdict;

    // every decision passed the stages up to risk; lookup may come after
    // the field, so it is left out of the order
    for (int s = 0; s <= int'(STG_RISK); s++)
      if (delta[s] == NOT_REACHED)
        fail($sformatf("decision log: stage %s not reached in %s", stage_e'(s), rec_text(rec)));
    for (int s = STG_FIELD; s < NUM_STAGES; s++) begin
      if (delta[s] == NOT_REACHED) continue;
      if (last_reached >= 0 && delta[s] < delta[last_reached])
        fail($sformatf("decision log: stage %s at %0d before %s at %0d in %s", stage_e'(s),
                       delta[s], stage_e'(last_reached), delta[last_reached], rec_text(rec)));
      last_reached = s;
    end

    // stages reached by each outcome
    if (from_risk && (rec.d_order != NOT_REACHED || rec.d_beat != NOT_REACHED ||
                      rec.d_verdict != NOT_REACHED))
      fail($sformatf("decision log: a risk reject with builder stages in %s", rec_text(rec)));
    if (!from_risk && rec.d_verdict == NOT_REACHED)
      fail($sformatf("decision log: no verdict stage in %s", rec_text(rec)));
    if (!from_risk && rec.reason == REJ_BUILD_QUEUE &&
        (rec.d_order != NOT_REACHED || rec.d_beat != NOT_REACHED))
      fail($sformatf("decision log: a builder queue reject with order stages in %s", rec_text(rec)));
    if (rec.outcome != OUT_REJECT && (rec.d_order == NOT_REACHED || rec.d_beat == NOT_REACHED))
      fail($sformatf("decision log: a group on the port without order stages in %s", rec_text(rec)));

    beat = first_beat(rec.order_id, burst);
    if ((beat != null) != (rec.d_beat != NOT_REACHED))
      fail($sformatf("decision log: first beat %s at the port but d_beat 0x%04x in %s",
                     beat != null ? "taken" : "never taken", rec.d_beat, rec_text(rec)));
    if (beat == null || rec.d_beat == NOT_REACHED || rec.d_beat == NOT_REACHED - 1) return;

    // Time zero is the first cycle with i_rst_n high
    if (rec.ts_base + rec.d_beat != beat.cycle - cmp_release)
      fail($sformatf("decision log: first beat taken at cycle %0d after reset, record says %0d (%s)",
                     beat.cycle - cmp_release, rec.ts_base + rec.d_beat, rec_text(rec)));
    ts_checked++;

    // The latency the testbench measures, for a live copy with the port ready
    begin
      logic [SEQ_W+MSG_IDX_W-1:0] key = msg_key(rec.seq, rec.msg_idx);
      cycle_t at;
      int unsigned lag;
      if (!good_decisive_cycle.exists(key)) return;
      at = good_decisive_cycle[key];
      if (beat.ready_low_at >= at || beat.cycle <= at) return;
      if (replayed_copy(key)) return;
      lag = int'(beat.cycle - at) - int'(rec.d_beat - rec.d_field);
      latency_checked++;
      if (lag == FIELD_LAG_SKID && commits_after_start != 0) begin
        skid_lag_seen++;
        field_held[key] = 1;
      end else if (lag != FIELD_LAG)
        fail($sformatf("decision log: latency %0d measured at the port, FIELD to BEAT %0d in the record (%s)",
                       beat.cycle - at, rec.d_beat - rec.d_field, rec_text(rec)));

      // the header word's port cycle, on the same live copy, a cycle later
      // when the header left the arbiter with its skid full
      if (lag == FIELD_LAG && commits_after_start != 0 &&
          rec.ts_base == good_header_cycle[key] - cmp_release + FIELD_LAG_SKID)
        skid_lag_seen++;
      else if (lag == FIELD_LAG && rec.ts_base != good_header_cycle[key] - cmp_release)
        fail($sformatf("decision log: header word on the port at %0d after reset, ts_base %0d (%s)",
                       good_header_cycle[key] - cmp_release, rec.ts_base, rec_text(rec)));
    end
  endfunction

  // Records of one reset epoch. With prefix set the epoch was ended by a
  // reset, so the design may have lost the tail. Otherwise the read records
  // are the model's with at most one run of overwritten records removed,
  // which is returned as the loss.
  function automatic longint unsigned compare(ut_ref_pkg::ut_ref_decision list[$], bit prefix,
                                             int unsigned commits_after_start,
                                             int unsigned epoch, cycle_t release_cycle);
    int unsigned head = 0;
    int unsigned total;
    int unsigned tail_from;
    int unsigned mismatches = 0;
    int unsigned risk_queue_rejects = 0;
    int unsigned risk_kill_rejects = 0;
    int unsigned kill_rejects = 0;
    int unsigned kill_aborts = 0;
    cmp_epoch = epoch;
    cmp_release = release_cycle;
    order_expected(list);
    total = list.size();
    if (seen.size() > total) begin
      fail($sformatf("decision log: %0d records read, the model made %0d", seen.size(), total));
      seen.delete();
      return 0;
    end

    // Longest matching head, then the rest against the model's tail
    while (head < seen.size() && same_fields(seen[head].rec, expected_rec(list[head], head))) head++;
    tail_from = total - (seen.size() - head);
    if (prefix) tail_from = head;
    for (int unsigned i = head; i < seen.size(); i++) begin
      int unsigned want = prefix ? i : tail_from + (i - head);
      log_rec_t rec = expected_rec(list[want], want);
      if (!same_fields(seen[i].rec, rec)) begin
        mismatches++;
        if (mismatches <= 5)
          fail($sformatf("decision log record %0d: %s, model %s (outcome cycle %0d)", i,
                         rec_text(seen[i].rec), rec_text(rec), list[want].cycle));
      end
    end
    foreach (seen[i]) begin
      int unsigned want = (prefix || i < head) ? i : tail_from + (i - head);
      if (want < total && same_fields(seen[i].rec, expected_rec(list[want], want))) begin
        check_stamps(seen[i].rec, list[want].from_risk, commits_after_start);
        check_decide(seen[i].rec, list[want].decide_cycle);
      end
    end
    foreach (list[i]) begin
      if (list[i].reason == REJ_RISK_QUEUE) risk_queue_rejects++;
      else if (list[i].reason == REJ_KILL && list[i].from_risk) risk_kill_rejects++;
      else if (list[i].reason == REJ_KILL) kill_rejects++;
      else if (list[i].outcome == OUT_ABORT_KILL) kill_aborts++;
    end
    $display("LOG records read %0d of %0d made, %0d overwritten, stamps checked %0d, latency checked %0d (%0d with the skid full)",
             seen.size(), total, prefix ? 0 : total - seen.size(), ts_checked, latency_checked,
             skid_lag_seen);
    $display("LOG decide stage checked %0d, off the model's cycle %0d", decide_checked, decide_off);
    $display("LOG kill and queue outcomes: %0d risk queue rejects, %0d risk kill rejects, %0d builder kill rejects, %0d kill aborts",
             risk_queue_rejects, risk_kill_rejects, kill_rejects, kill_aborts);
    seen.delete();
    if (prefix || mismatches != 0) return 0;
    lost_total += tail_from - head;
    return tail_from - head;
  endfunction

endmodule
