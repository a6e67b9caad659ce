// Cycle model of the integrity monitor, from its specification
package mon_model_pkg;
  import ut_pkg::*;
  import ut_mon_pkg::MON_CFG_RESET;

  // Sizes the specification gives
  parameter int unsigned BANKS = 8;
  parameter int unsigned QUEUE_ENTRIES = 8;
  parameter int unsigned SCAN_ROWS = NUM_MSG_TAGS / BANKS;
  parameter int unsigned ALIGN = 5;

  typedef enum {
    REC_IDLE,
    REC_LIVE,
    REC_FANNED
  } rec_state_e;

  typedef struct {
    stage_e stage;
    msg_tag_t tag;
    lane_t lane;
    bit last;
    longint ts;
  } mon_ev_t;

  typedef struct {
    longint ts;
    mon_ev_t ev[$];
  } mon_entry_t;

  typedef struct {
    rec_state_e state;
    stage_e stage;
    longint ts;
  } mon_msg_rec_t;

  typedef struct {
    bit live;
    bit used;
    stage_e stage;
    longint ts;
  } mon_lane_rec_t;

  typedef struct {
    bit valid;
    vio_e kind;
    stage_e stage;
    msg_tag_t tag;
    lane_t lane;
    longint ts_prev;
    longint ts_event;
  } mon_vio_t;

  // An applied event on its way to the check
  typedef struct {
    bit valid;
    mon_ev_t ev;
    bit has_prev;
    stage_e prev_stage;
    longint prev_ts;
    bit reuse;
    longint reuse_ts;
    lane_t reuse_lane;
  } mon_applied_t;

  function automatic bit is_msg_stage(stage_e stage);
    return int'(stage) < NUM_MSG_STAGES;
  endfunction

  function automatic bit is_port_stage(stage_e stage);
    return stage == STG_ORDER || stage == STG_BEAT || stage == STG_VERDICT;
  endfunction

  function automatic int unsigned bank_of(msg_tag_t tag);
    return tag % BANKS;
  endfunction

  class mon_model;

    int unsigned tap[NUM_STAGES];

    // Records
    mon_msg_rec_t msg[NUM_MSG_TAGS];
    mon_lane_rec_t lane[NUM_MSG_TAGS][FANOUT];

    // Events by timestamp until their aligned cycle, and the bank pipeline
    mon_ev_t pending[longint][$];
    mon_entry_t queue[BANKS][$];
    // Two checkers a bank: events picked, applied and checked in pairs
    int unsigned picks[BANKS];
    mon_ev_t pick_ev[BANKS][2];
    mon_applied_t applied[BANKS][2];
    mon_vio_t drop_vio[BANKS];
    mon_vio_t check_vio[BANKS][2];
    mon_vio_t scan_vio[BANKS];

    // Stall cycles in rising order
    longint stalls[$];

    // The scan's map rows and maxima, rebuilt by a 16-cycle sweep
    mon_cfg_t scan_cfg;
    mon_cfg_t sweep_cfg;
    longint now;

    // Outputs in the current cycle
    bit out_vio;
    bit out_kill;
    mon_cause_t out_cause;
    stage_chk_t out_chk[NUM_STAGES];
    longint out_through;

    // Every violation the merge saw with enable high, and cycles of o_vio
    mon_vio_t found[$];
    int unsigned vio_count;
    int unsigned drops;
    int unsigned expiries;
    int unsigned lagged_expiries;
    int unsigned skipped_records;
    int unsigned retires_lost;
    int unsigned max_queue;

    function new(int unsigned taps[NUM_STAGES]);
      tap = taps;
      reset();
    endfunction

    function void reset();
      foreach (msg[t]) begin
        msg[t] = '{state: REC_IDLE, stage: STG_INGRESS, ts: 0};
        for (int l = 0; l < FANOUT; l++) lane[t][l] = '{live: 0, used: 0, stage: STG_INGRESS, ts: 0};
      end
      pending.delete();
      for (int b = 0; b < BANKS; b++) begin
        queue[b].delete();
        picks[b] = 0;
        applied[b][0].valid = 0;
        applied[b][1].valid = 0;
        drop_vio[b].valid = 0;
        check_vio[b][0].valid = 0;
        check_vio[b][1].valid = 0;
        scan_vio[b].valid = 0;
      end
      stalls.delete();
      scan_cfg = MON_CFG_RESET;
      sweep_cfg = MON_CFG_RESET;
      now = 0;
      out_vio = 0;
      out_kill = 0;
      out_cause = '0;
      foreach (out_chk[s]) out_chk[s] = '0;
      out_through = 0;
      found.delete();
      vio_count = 0;
      drops = 0;
      expiries = 0;
      lagged_expiries = 0;
      skipped_records = 0;
      retires_lost = 0;
      max_queue = 0;
    endfunction

    // Last stall cycle at or before t, or -1
    function longint stall_before(longint t);
      int lo;
      int hi;
      int mid;
      if (stalls.size() == 0 || stalls[0] > t) return -1;
      lo = 0;
      hi = stalls.size() - 1;
      while (lo < hi) begin
        mid = (lo + hi + 1) / 2;
        if (stalls[mid] <= t) lo = mid;
        else hi = mid - 1;
      end
      return stalls[lo];
    endfunction

    // Time since a stage at ts as stage q measures it at time t
    function longint elapsed(stage_e q, longint prev_ts, longint t);
      longint base;
      base = prev_ts;
      if (is_port_stage(q)) begin
        longint s;
        s = stall_before(t);
        if (s > base) base = s;
      end
      return t - base;
    endfunction

    function bit tag_live(msg_tag_t tag);
      if (msg[tag].state == REC_LIVE) return 1;
      for (int l = 0; l < FANOUT; l++) if (lane[tag][l].live) return 1;
      return 0;
    endfunction

    // Record read and write of one event
    function mon_applied_t apply(mon_ev_t ev);
      mon_applied_t a;
      a.valid = 1;
      a.ev = ev;
      a.has_prev = 0;
      a.prev_stage = STG_INGRESS;
      a.prev_ts = 0;
      a.reuse = 0;
      a.reuse_ts = 0;
      a.reuse_lane = '0;
      if (is_msg_stage(ev.stage)) a.ev.lane = '0;

      if (ev.stage == STG_INGRESS) begin
        if (tag_live(ev.tag)) begin
          a.reuse = 1;
          if (msg[ev.tag].state == REC_LIVE) begin
            a.reuse_ts = msg[ev.tag].ts;
          end else begin
            for (int l = FANOUT - 1; l >= 0; l--) begin
              if (lane[ev.tag][l].live) begin
                a.reuse_ts = lane[ev.tag][l].ts;
                a.reuse_lane = lane_t'(l);
              end
            end
          end
        end
        for (int l = 0; l < FANOUT; l++) lane[ev.tag][l] = '{live: 0, used: 0, stage: STG_INGRESS, ts: 0};
      end else if (is_msg_stage(ev.stage)) begin
        if (msg[ev.tag].state == REC_LIVE) begin
          a.has_prev = 1;
          a.prev_stage = msg[ev.tag].stage;
          a.prev_ts = msg[ev.tag].ts;
        end
      end else begin
        if (lane[ev.tag][ev.lane].live) begin
          a.has_prev = 1;
          a.prev_stage = lane[ev.tag][ev.lane].stage;
          a.prev_ts = lane[ev.tag][ev.lane].ts;
        end else if (!lane[ev.tag][ev.lane].used && msg[ev.tag].state != REC_IDLE) begin
          a.has_prev = 1;
          a.prev_stage = msg[ev.tag].stage;
          a.prev_ts = msg[ev.tag].ts;
        end
      end

      if (is_msg_stage(ev.stage)) begin
        msg[ev.tag].stage = ev.stage;
        msg[ev.tag].ts = ev.ts;
        if (ev.last) msg[ev.tag].state = REC_IDLE;
        else if (ev.stage == STG_BOOK) msg[ev.tag].state = REC_FANNED;
        else msg[ev.tag].state = REC_LIVE;
      end else begin
        lane[ev.tag][ev.lane] = '{live: !ev.last, used: 1, stage: ev.stage, ts: ev.ts};
      end
      return a;
    endfunction

    // Map, window and end checks of an applied event
    function mon_vio_t check(mon_applied_t a, mon_cfg_t cfg);
      mon_vio_t v;
      longint e;
      v.valid = 1;
      v.stage = a.ev.stage;
      v.tag = a.ev.tag;
      v.lane = a.ev.lane;
      v.ts_event = a.ev.ts;
      v.ts_prev = a.has_prev ? a.prev_ts : 0;
      if (a.ev.stage == STG_INGRESS) begin
        v.ts_prev = 0;
        if (a.reuse) begin
          v.kind = VIO_TAG_REUSE;
          v.ts_prev = a.reuse_ts;
          v.lane = a.reuse_lane;
        end else if (a.ev.last && !cfg.map[STG_INGRESS].end_ok) begin
          v.kind = VIO_MAP;
        end else begin
          v.valid = 0;
        end
        return v;
      end
      e = elapsed(a.ev.stage, a.prev_ts, a.ev.ts);
      if (!a.has_prev) v.kind = VIO_MAP;
      else if (!cfg.map[a.ev.stage].prev_ok[a.prev_stage]) v.kind = VIO_MAP;
      else if (e < longint'(cfg.win[a.ev.stage].min)) v.kind = VIO_EARLY;
      else if (e > longint'(cfg.win[a.ev.stage].max)) v.kind = VIO_LATE;
      else if (a.ev.last && !cfg.map[a.ev.stage].end_ok) v.kind = VIO_MAP;
      else v.valid = 0;
      return v;
    endfunction

    // Whether a record waiting at stage p with timestamp ts has expired at B
    function bit expired(stage_e p, longint ts, longint b, mon_cfg_t cfg);
      for (int q = 1; q < NUM_STAGES; q++) begin
        if (!cfg.map[q].prev_ok[p]) continue;
        if (elapsed(stage_e'(q), ts, b) <= longint'(cfg.win[q].max)) return 0;
      end
      return 1;
    endfunction

    // One visit of a bank's scan: the first expiry, and the records to retire
    function mon_vio_t scan(int unsigned bank, longint b, mon_cfg_t cfg, ref bit retire[FANOUT+1]);
      mon_vio_t v;
      msg_tag_t tag;
      v.valid = 0;
      tag = msg_tag_t'((now % SCAN_ROWS) * BANKS + bank);
      foreach (retire[i]) retire[i] = 0;
      if (msg[tag].state == REC_LIVE && msg[tag].ts != b + 1 && expired(msg[tag].stage, msg[tag].ts, b, cfg)) begin
        retire[0] = 1;
        v = '{valid: 1, kind: VIO_DEADLINE, stage: msg[tag].stage, tag: tag, lane: '0,
              ts_prev: msg[tag].ts, ts_event: b};
      end
      for (int l = 0; l < FANOUT; l++) begin
        if (!lane[tag][l].live || lane[tag][l].ts == b + 1) continue;
        if (!expired(lane[tag][l].stage, lane[tag][l].ts, b, cfg)) continue;
        retire[l+1] = 1;
        if (!v.valid)
          v = '{valid: 1, kind: VIO_DEADLINE, stage: lane[tag][l].stage, tag: tag, lane: lane_t'(l),
                ts_prev: lane[tag][l].ts, ts_event: b};
      end
      return v;
    endfunction

    function bit disjoint(mon_ev_t a, mon_ev_t b);
      if (a.tag != b.tag) return 1;
      return !is_msg_stage(a.stage) && !is_msg_stage(b.stage) && a.lane != b.lane;
    endfunction

    // One clock edge: the inputs of cycle now in, the outputs of cycle now + 1 out
    function void step(stage_ev_t [NUM_STAGES-1:0] ev, bit stall, mon_cfg_t cfg, bit cause_clr);
      mon_vio_t first;
      bit any;
      mon_vio_t next_check[BANKS][2];
      mon_vio_t next_scan[BANKS];
      mon_vio_t next_drop[BANKS];
      mon_applied_t next_applied[BANKS][2];
      int unsigned start_size[BANKS];

      // Merge
      any = 0;
      first.valid = 0;
      for (int b = 0; b < BANKS; b++) begin
        mon_vio_t cand[4];
        cand[0] = drop_vio[b];
        cand[1] = check_vio[b][0];
        cand[2] = check_vio[b][1];
        cand[3] = scan_vio[b];
        foreach (cand[i]) begin
          if (!cand[i].valid) continue;
          if (cfg.enable) found.push_back(cand[i]);
          if (!any) first = cand[i];
          any = 1;
        end
      end
      if (cfg.enable && any && (!out_cause.valid || cause_clr)) begin
        out_cause.valid = 1'b1;
        out_cause.kind = first.kind;
        out_cause.stage = first.stage;
        out_cause.tag = first.tag;
        out_cause.lane = first.lane;
        out_cause.ts_prev = TS_W'(first.ts_prev);
        out_cause.ts_event = TS_W'(first.ts_event);
      end else if (cause_clr) begin
        out_cause = '0;
      end
      out_vio = cfg.enable && any;
      out_kill = out_vio;
      if (out_vio) vio_count++;

      for (int b = 0; b < BANKS; b++) begin
        bit retire[FANOUT+1];
        longint bank_time;
        msg_tag_t tag;

        // Checks of the events applied last cycle
        for (int k = 0; k < 2; k++) begin
          next_check[b][k].valid = 0;
          if (applied[b][k].valid) next_check[b][k] = check(applied[b][k], cfg);
        end

        // Scan visit on the records before this cycle's apply
        bank_time = now - 6;
        foreach (queue[b][i]) if (queue[b][i].ev[0].ts - 1 < bank_time) bank_time = queue[b][i].ev[0].ts - 1;
        for (int k = 0; k < int'(picks[b]); k++)
          if (pick_ev[b][k].ts - 1 < bank_time) bank_time = pick_ev[b][k].ts - 1;
        next_scan[b] = scan(b, bank_time, scan_cfg, retire);
        tag = msg_tag_t'((now % SCAN_ROWS) * BANKS + b);
        if (next_scan[b].valid) expiries++;
        if (next_scan[b].valid && bank_time < now - 6) lagged_expiries++;
        if (msg[tag].state == REC_LIVE && msg[tag].ts == bank_time + 1) skipped_records++;
        for (int l = 0; l < FANOUT; l++) if (lane[tag][l].live && lane[tag][l].ts == bank_time + 1) skipped_records++;

        // Apply the events picked last cycle; they share no record, so one
        // after the other is the same as together. An event wins over a
        // retire of its record.
        for (int k = 0; k < 2; k++) begin
          mon_ev_t e;
          next_applied[b][k].valid = 0;
          if (k >= int'(picks[b])) continue;
          e = pick_ev[b][k];
          next_applied[b][k] = apply(e);
          if (e.tag == tag && next_scan[b].valid) retires_lost++;
          if (e.tag == tag) begin
            if (is_msg_stage(e.stage)) retire[0] = 0;
            else retire[e.lane+1] = 0;
            // INGRESS rewrites every lane of its tag
            if (e.stage == STG_INGRESS) foreach (retire[i]) retire[i] = 0;
          end
        end
        if (retire[0]) msg[tag].state = REC_IDLE;
        for (int l = 0; l < FANOUT; l++) if (retire[l+1]) lane[tag][l].live = 0;

        // Pick the first pending event, and the next one too when the two
        // touch different records
        start_size[b] = queue[b].size();
        picks[b] = 0;
        if (queue[b].size() > 0) begin
          pick_ev[b][0] = queue[b][0].ev.pop_front();
          picks[b] = 1;
          if (queue[b][0].ev.size() == 0) void'(queue[b].pop_front());
          if (queue[b].size() > 0 && disjoint(pick_ev[b][0], queue[b][0].ev[0])) begin
            pick_ev[b][1] = queue[b][0].ev.pop_front();
            picks[b] = 2;
            if (queue[b][0].ev.size() == 0) void'(queue[b].pop_front());
          end
        end
      end

      // Aligned cycle: bank entries of timestamp now - ALIGN
      for (int b = 0; b < BANKS; b++) next_drop[b].valid = 0;
      if (pending.exists(now - ALIGN)) begin
        mon_entry_t entry[BANKS];
        for (int b = 0; b < BANKS; b++) entry[b].ts = now - ALIGN;
        for (int s = 0; s < NUM_STAGES; s++) begin
          foreach (pending[now-ALIGN][i]) begin
            if (pending[now-ALIGN][i].stage == stage_e'(s))
              entry[bank_of(pending[now-ALIGN][i].tag)].ev.push_back(pending[now-ALIGN][i]);
          end
        end
        for (int b = 0; b < BANKS; b++) begin
          mon_ev_t head;
          if (entry[b].ev.size() == 0) continue;
          if (start_size[b] >= QUEUE_ENTRIES) begin
            head = entry[b].ev[0];
            drops++;
            next_drop[b] = '{valid: 1, kind: VIO_FIFO_FULL, stage: head.stage, tag: head.tag,
                             lane: is_msg_stage(head.stage) ? lane_t'(0) : head.lane, ts_prev: 0,
                             ts_event: head.ts};
          end else begin
            queue[b].push_back(entry[b]);
            if (queue[b].size() > max_queue) max_queue = queue[b].size();
          end
        end
        pending.delete(now - ALIGN);
      end

      for (int b = 0; b < BANKS; b++) begin
        applied[b] = next_applied[b];
        check_vio[b] = next_check[b];
        scan_vio[b] = next_scan[b];
        drop_vio[b] = next_drop[b];
      end

      // Push with the stage's tap, and the stall history
      for (int s = 0; s < NUM_STAGES; s++) begin
        mon_ev_t e;
        if (!ev[s].valid) continue;
        e.stage = stage_e'(s);
        e.tag = ev[s].tag;
        e.lane = ev[s].lane;
        e.last = ev[s].last;
        e.ts = now - longint'(tap[s]);
        pending[e.ts].push_back(e);
      end
      if (stall) stalls.push_back(now);
      if (now % 16 >= 1 && now % 16 < NUM_STAGES) begin
        sweep_cfg.map[now%16].prev_ok = cfg.map[now%16].prev_ok;
        sweep_cfg.win[now%16].max = cfg.win[now%16].max;
      end
      if (now % 16 == 15) scan_cfg = sweep_cfg;

      // Outputs of the next cycle
      now++;
      foreach (out_chk[s]) out_chk[s] = '0;
      if (pending.exists(now - ALIGN)) begin
        foreach (pending[now-ALIGN][i]) begin
          mon_ev_t e;
          e = pending[now-ALIGN][i];
          out_chk[e.stage] = '{valid: 1'b1, tag: e.tag, lane: e.lane, last: e.last, ts: TS_W'(e.ts)};
        end
      end
      out_through = (now < ALIGN) ? 0 : now - ALIGN;
    endfunction

  endclass

endpackage
