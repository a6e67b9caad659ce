// Integrity monitor unit testbench
`timescale 1ns / 1ps

module tb_mon;
  import ut_pkg::*;
  import ut_mon_pkg::STAGE_TAP;
  import ut_mon_pkg::MON_CFG_RESET;
  import mon_model_pkg::*;

  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned MSG_PERIOD = 8;
  localparam int LANE_STAGES = NUM_STAGES - NUM_MSG_STAGES;

  logic clk;
  logic rst_n;
  stage_ev_t [NUM_STAGES-1:0] ev;
  logic ord_stall;
  mon_cfg_t cfg;
  logic cause_clr;
  mon_cause_t cause;
  logic kill_req;
  logic vio;
  logic [TS_W-1:0] now;
  stage_chk_t [NUM_STAGES-1:0] chk;
  logic [TS_W-1:0] chk_through;

  ut_integrity_mon u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_ev         (ev),
      .i_ord_stall  (ord_stall),
      .i_cfg        (cfg),
      .i_cause_clr  (cause_clr),
      .o_cause      (cause),
      .o_kill_req   (kill_req),
      .o_vio        (vio),
      .o_now        (now),
      .o_chk        (chk),
      .o_chk_through(chk_through)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // An order builder for the order-port tests: its ORDER, BEAT and VERDICT
  // events and its port's stalls go to the monitor and the model in place of
  // planned ones while bld_on is set
  logic bld_on;
  logic bld_dec_valid;
  dec_t bld_dec;
  logic bld_ready;
  logic bld_ord_valid;
  logic [ORD_W-1:0] bld_ord_data;
  logic bld_ord_last;
  logic bld_ord_abort;
  logic bld_out_valid;
  bld_out_t bld_out;
  logic bld_sent_valid;
  logic [NUM_PAIRS-1:0] bld_sent_pairs;
  logic [4:0] bld_stat;
  stage_ev_t bld_ev_order;
  stage_ev_t bld_ev_beat;
  stage_ev_t bld_ev_verdict;
  msg_tag_vec_t bld_tag_held;

  ut_order_builder u_bld (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_dec_valid (bld_dec_valid),
      .i_dec       (bld_dec),
      .i_kill      (1'b0),
      .o_ord_valid (bld_ord_valid),
      .i_ord_ready (bld_ready),
      .o_ord_data  (bld_ord_data),
      .o_ord_last  (bld_ord_last),
      .o_ord_abort (bld_ord_abort),
      .o_out_valid (bld_out_valid),
      .o_out       (bld_out),
      .o_sent_valid(bld_sent_valid),
      .o_sent_pairs(bld_sent_pairs),
      .o_stat      (bld_stat),
      .o_ev_order  (bld_ev_order),
      .o_ev_beat   (bld_ev_beat),
      .o_ev_verdict(bld_ev_verdict),
      .o_tag_held  (bld_tag_held)
  );

  // Bookkeeping
  longint cycle;
  longint now_base;
  bit reset_seen;
  string test_name;
  int unsigned errors;
  int unsigned checks;
  int unsigned tests_passed;
  int unsigned tests_failed;
  mon_model model;
  int unsigned planned_events;
  int unsigned planned_paths;
  longint plan_end;

  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) $display("[%0d, now %0d] %s: %s", cycle, cycle - now_base, test_name, what);
  endfunction

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  // Stimulus schedule by absolute cycle
  stage_ev_t [NUM_STAGES-1:0] sched[longint];
  bit stall_at[longint];
  bit clr_at[longint];
  mon_cfg_t cfg_at[longint];
  dec_t dec_at[longint];
  bit busy_at[longint];

  function automatic void clear_stimulus();
    sched.delete();
    stall_at.delete();
    clr_at.delete();
    cfg_at.delete();
    dec_at.delete();
    busy_at.delete();
  endfunction

  always @(negedge clk) begin
    ev <= '0;
    ord_stall <= 1'b0;
    cause_clr <= 1'b0;
    if (sched.exists(cycle)) ev <= sched[cycle];
    if (stall_at.exists(cycle)) ord_stall <= 1'b1;
    if (clr_at.exists(cycle)) cause_clr <= 1'b1;
    if (cfg_at.exists(cycle)) cfg <= cfg_at[cycle];
    bld_dec_valid <= dec_at.exists(cycle);
    bld_dec <= dec_at.exists(cycle) ? dec_at[cycle] : '0;
    bld_ready <= !busy_at.exists(cycle);
    if (bld_on) begin
      ev[STG_ORDER] <= bld_ev_order;
      ev[STG_BEAT] <= bld_ev_beat;
      ev[STG_VERDICT] <= bld_ev_verdict;
      ord_stall <= bld_ord_valid && busy_at.exists(cycle);
    end
  end

  // Stage taps and the cycle an event with timestamp ts is driven
  int unsigned tap[NUM_STAGES];

  function automatic longint drive_cycle(stage_e stage, longint ts);
    return now_base + ts + longint'(tap[stage]);
  endfunction

  function automatic bit slot_free(stage_e stage, longint ts);
    longint c;
    c = drive_cycle(stage, ts);
    if (!sched.exists(c)) return 1;
    return !sched[c][stage].valid;
  endfunction

  function automatic void put_event(stage_e stage, msg_tag_t tag, lane_t lane, bit last, longint ts);
    longint c;
    stage_ev_t e;
    c = drive_cycle(stage, ts);
    if (!sched.exists(c)) sched[c] = '0;
    if (sched[c][stage].valid) $fatal(1, "%s: two events of stage %s in cycle %0d", test_name, stage.name(), c);
    e.valid = 1'b1;
    e.tag = tag;
    e.lane = lane;
    e.last = last;
    sched[c][stage] = e;
  endfunction

  // Random legal paths over the map and windows in force
  int dist_end[NUM_STAGES];
  int unsigned delay_cap;

  function automatic void plan_distances();
    bit changed;
    for (int s = 0; s < NUM_STAGES; s++) dist_end[s] = cfg.map[s].end_ok ? 0 : 1000;
    do begin
      changed = 0;
      for (int s = 0; s < NUM_STAGES; s++) begin
        for (int n = 1; n < NUM_STAGES; n++) begin
          if (n == s || !cfg.map[n].prev_ok[s]) continue;
          if (is_msg_stage(stage_e'(s)) != is_msg_stage(stage_e'(n)) && s != int'(STG_BOOK)) continue;
          if (dist_end[n] + 1 < dist_end[s]) begin
            dist_end[s] = dist_end[n] + 1;
            changed = 1;
          end
        end
      end
    end while (changed);
  endfunction

  function automatic int unsigned pick_delay(mon_win_t win);
    int unsigned lo;
    int unsigned hi;
    lo = win.min;
    hi = win.max;
    if (hi > lo + delay_cap) hi = lo + delay_cap;
    case ($urandom_range(9))
      0: return lo;
      1: return hi;
      default: return $urandom_range(hi, lo);
    endcase
  endfunction

  // Last stall cycle at or before ts, or -1
  function automatic longint stall_before(longint ts);
    for (longint t = ts; t >= 0 && t + 256 > ts; t--) begin
      if (stall_at.exists(now_base + t)) return t;
    end
    return -1;
  endfunction

  // The event's elapsed time lies in its window, and under the order port
  // rule no earlier cycle lets the waiting trigger expire
  function automatic bit port_window_ok(stage_e stage, longint prev_ts, longint ts, mon_win_t win);
    longint base;
    longint s;
    base = prev_ts;
    if (is_port_stage(stage)) begin
      s = stall_before(ts);
      if (s > base) base = s;
    end
    if (ts - base < longint'(win.min) || ts - base > longint'(win.max)) return 0;
    if (!is_port_stage(stage)) return 1;
    for (longint t = prev_ts; t < ts; t++) begin
      base = prev_ts;
      s = stall_before(t);
      if (s > base) base = s;
      if (t - base > longint'(win.max)) return 0;
    end
    return 1;
  endfunction

  // A free timestamp for stage inside its window, or -1: a random pick first,
  // then the earliest that fits
  function automatic longint place(stage_e stage, longint prev_ts);
    mon_win_t win;
    longint ts;
    longint limit;
    win = cfg.win[stage];
    ts = prev_ts + longint'(pick_delay(win));
    if (slot_free(stage, ts) && port_window_ok(stage, prev_ts, ts, win)) return ts;
    limit = prev_ts + longint'(win.max) + (is_port_stage(stage) ? 128 : 0);
    for (ts = prev_ts + longint'(win.min); ts <= limit; ts++) begin
      if (slot_free(stage, ts) && port_window_ok(stage, prev_ts, ts, win)) return ts;
    end
    $display("no slot for %s after %0d", stage.name(), prev_ts);
    return -1;
  endfunction

  function automatic stage_e pick_next(stage_e cur, bit lane_level, int steps_left);
    stage_e options[$];
    int best;
    best = 1000;
    for (int n = 1; n < NUM_STAGES; n++) begin
      if (!cfg.map[n].prev_ok[cur] || is_msg_stage(stage_e'(n)) == lane_level) continue;
      if (dist_end[n] >= 1000) continue;
      if (dist_end[n] < best) best = dist_end[n];
      options.push_back(stage_e'(n));
    end
    if (options.size() == 0) return STG_INGRESS;
    if (steps_left <= 0) begin
      foreach (options[i]) if (dist_end[options[i]] == best) return options[i];
    end
    return options[$urandom_range(options.size() - 1)];
  endfunction

  // A fixed path: stages GAP cycles apart, lanes one cycle apart, with
  // per-event overrides of the gap and a per-lane last stage
  localparam int unsigned GAP = 4;
  int shift[string];
  bit skip[string];
  stage_e lane_end[FANOUT];
  bit end_last[FANOUT];
  bit book_open;

  function automatic string key(msg_tag_t tag, int lane, stage_e stage);
    return $sformatf("%0d/%0d/%0d", tag, lane, stage);
  endfunction

  function automatic void chain_reset();
    shift.delete();
    skip.delete();
    for (int l = 0; l < FANOUT; l++) begin
      lane_end[l] = STG_VERDICT;
      end_last[l] = 1'b1;
    end
    book_open = 0;
  endfunction

  function automatic longint chain_put(msg_tag_t tag, int lane, stage_e stage, bit last, longint ts);
    string k;
    k = key(tag, lane, stage);
    if (shift.exists(k)) ts += shift[k];
    if (!skip.exists(k)) begin
      put_event(stage, tag, lane_t'(lane), last, ts);
      planned_events++;
    end
    return ts;
  endfunction

  function automatic longint plan_chain(msg_tag_t tag, longint ts0, int unsigned lanes);
    longint ts;
    longint lane_ts;
    longint end_ts;
    ts = chain_put(tag, 0, STG_INGRESS, 1'b0, ts0);
    ts = chain_put(tag, 0, STG_LOOKUP, 1'b0, ts + GAP);
    ts = chain_put(tag, 0, STG_FIELD, 1'b0, ts + GAP);
    ts = chain_put(tag, 0, STG_BOOK, lanes == 0 && !book_open, ts + GAP);
    end_ts = ts;
    for (int l = 0; l < int'(lanes); l++) begin
      lane_ts = ts + l;
      for (int s = int'(STG_FANOUT); s <= int'(lane_end[l]); s++) begin
        lane_ts = chain_put(tag, l, stage_e'(s), s == int'(lane_end[l]) && end_last[l], lane_ts + GAP);
      end
      if (lane_ts > end_ts) end_ts = lane_ts;
    end
    return end_ts;
  endfunction

  // One lane's path after its message's last message-level stage
  function automatic bit plan_lane(msg_tag_t tag, lane_t lane, stage_e from, longint from_ts);
    stage_e cur;
    stage_e nxt;
    longint ts;
    longint t;
    bit last;
    int steps;
    cur = from;
    ts = from_ts;
    steps = 0;
    forever begin
      nxt = pick_next(cur, 1, LANE_STAGES - 1 - steps);
      if (nxt == STG_INGRESS) return 0;
      t = place(nxt, ts);
      if (t < 0) return 0;
      last = cfg.map[nxt].end_ok && (dist_end[nxt] == 0) &&
          (steps >= LANE_STAGES - 1 || $urandom_range(3) == 0 || pick_next(nxt, 1, 0) == STG_INGRESS);
      put_event(nxt, tag, lane, last, t);
      planned_events++;
      steps++;
      cur = nxt;
      ts = t;
      if (t > plan_end) plan_end = t;
      if (last) return 1;
      if (steps > LANE_STAGES) return 0;
    end
  endfunction

  // One message: its message-level path, then up to four lanes
  function automatic bit plan_message(msg_tag_t tag, longint ts0, int unsigned lanes);
    stage_e cur;
    stage_e nxt;
    longint ts;
    longint t;
    bit last;
    if (!slot_free(STG_INGRESS, ts0)) return 0;
    put_event(STG_INGRESS, tag, '0, 1'b0, ts0);
    planned_events++;
    planned_paths++;
    cur = STG_INGRESS;
    ts = ts0;
    forever begin
      nxt = pick_next(cur, 0, 6);
      if (nxt == STG_INGRESS) break;
      t = place(nxt, ts);
      if (t < 0) return 0;
      last = (lanes == 0 && cfg.map[nxt].end_ok && dist_end[nxt] == 0) ||
          (nxt == STG_LOOKUP && cfg.map[nxt].end_ok && $urandom_range(15) == 0);
      put_event(nxt, tag, '0, last, t);
      planned_events++;
      cur = nxt;
      ts = t;
      if (t > plan_end) plan_end = t;
      if (last) return 1;
      if (nxt == STG_BOOK) break;
    end
    for (int l = 0; l < int'(lanes); l++) begin
      planned_paths++;
      if (!plan_lane(tag, lane_t'(l), cur, ts)) return 0;
    end
    return 1;
  endfunction

  // Configurations
  function automatic mon_cfg_t cfg_chain();
    mon_cfg_t c;
    c = '0;
    c.enable = 1'b1;
    c.map[STG_LOOKUP].prev_ok[STG_INGRESS] = 1'b1;
    c.map[STG_FIELD].prev_ok[STG_LOOKUP] = 1'b1;
    c.map[STG_BOOK].prev_ok[STG_FIELD] = 1'b1;
    c.map[STG_FANOUT].prev_ok[STG_BOOK] = 1'b1;
    c.map[STG_ESTIMATE].prev_ok[STG_FANOUT] = 1'b1;
    c.map[STG_COMPARE].prev_ok[STG_ESTIMATE] = 1'b1;
    c.map[STG_DECIDE].prev_ok[STG_COMPARE] = 1'b1;
    c.map[STG_RISK].prev_ok[STG_DECIDE] = 1'b1;
    c.map[STG_ORDER].prev_ok[STG_RISK] = 1'b1;
    c.map[STG_BEAT].prev_ok[STG_ORDER] = 1'b1;
    c.map[STG_VERDICT].prev_ok[STG_BEAT] = 1'b1;
    c.map[STG_VERDICT].prev_ok[STG_ORDER] = 1'b1;
    c.map[STG_LOOKUP].end_ok = 1'b1;
    c.map[STG_BOOK].end_ok = 1'b1;
    c.map[STG_COMPARE].end_ok = 1'b1;
    c.map[STG_DECIDE].end_ok = 1'b1;
    c.map[STG_RISK].end_ok = 1'b1;
    c.map[STG_VERDICT].end_ok = 1'b1;
    for (int s = 1; s < NUM_STAGES; s++) begin
      c.win[s].min = 16'd1;
      c.win[s].max = 16'd40;
    end
    return c;
  endfunction

  function automatic mon_cfg_t cfg_random_windows(mon_cfg_t base);
    mon_cfg_t c;
    int unsigned lo;
    c = base;
    for (int s = 1; s < NUM_STAGES; s++) begin
      lo = $urandom_range(3);
      c.win[s].min = 16'(lo);
      c.win[s].max = 16'(lo + $urandom_range(40, 16));
    end
    return c;
  endfunction

  // Model stepping and output checks, one call per cycle
  int unsigned vio_seen;
  int unsigned kill_seen;
  int unsigned chk_seen[NUM_STAGES];
  int unsigned cross_cycles;
  longint first_kill;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("%0d passed, %0d failed", tests_passed, tests_failed + 1);
      $fatal(1, "watchdog at cycle %0d", cycle);
    end

    if (!rst_n) begin
      model.reset();
      now_base = cycle + 1;
    end else if (reset_seen) begin
      compare_outputs();
      if (ev[STG_COMPARE].valid && ev[STG_DECIDE].valid && ev[STG_COMPARE].tag == ev[STG_DECIDE].tag &&
          ev[STG_COMPARE].lane != ev[STG_DECIDE].lane)
        cross_cycles++;
      model.step(ev, ord_stall, cfg, cause_clr);
      if (bld_on) port_elapsed();
    end
  end

  // Elapsed times of the builder's ORDER and BEAT events under the order
  // port rule, by the leg count of the group
  longint risk_ts[string];
  longint order_ts[string];
  bit basket_of[string];
  longint last_stall;
  int unsigned order_max[2];
  int unsigned beat_min[2];
  int unsigned beat_max[2];
  int unsigned groups_seen[2];
  int unsigned bld_events;

  function automatic void port_elapsed();
    longint t;
    longint base;
    string k;
    t = cycle - now_base;
    if (ev[STG_RISK].valid) risk_ts[key(ev[STG_RISK].tag, ev[STG_RISK].lane, STG_RISK)] = t - tap[STG_RISK];
    if (ev[STG_ORDER].valid) begin
      bld_events++;
      k = key(ev[STG_ORDER].tag, ev[STG_ORDER].lane, STG_RISK);
      base = risk_ts[k];
      if (last_stall > base) base = last_stall;
      if (t - tap[STG_ORDER] - base > order_max[basket_of[k]])
        order_max[basket_of[k]] = t - tap[STG_ORDER] - base;
      order_ts[k] = t - tap[STG_ORDER];
    end
    if (ev[STG_BEAT].valid) begin
      bld_events++;
      k = key(ev[STG_BEAT].tag, ev[STG_BEAT].lane, STG_RISK);
      base = order_ts[k];
      if (last_stall > base) base = last_stall;
      groups_seen[basket_of[k]]++;
      if (t - tap[STG_BEAT] - base > beat_max[basket_of[k]]) beat_max[basket_of[k]] = t - tap[STG_BEAT] - base;
      if (t - tap[STG_BEAT] - base < beat_min[basket_of[k]]) beat_min[basket_of[k]] = t - tap[STG_BEAT] - base;
    end
    if (ev[STG_VERDICT].valid) bld_events++;
    if (ord_stall) last_stall = t;
  endfunction

  function automatic void compare_outputs();
    if (cycle == now_base) begin
      check(now == '0 && !vio && !kill_req && !cause.valid && chk == '0,
            "first cycle after reset: timestamp not zero or something raised");
    end
    check(now == TS_W'(model.now), $sformatf("o_now %0d, model %0d", now, model.now));
    check(vio == model.out_vio, $sformatf("o_vio %b, model %b", vio, model.out_vio));
    check(kill_req == model.out_kill, $sformatf("o_kill_req %b, model %b", kill_req, model.out_kill));
    check(cause_match(cause, model.out_cause), $sformatf(
          "o_cause %s, model %s", cause_text(cause), cause_text(model.out_cause)));
    for (int s = 0; s < NUM_STAGES; s++) begin
      stage_e st;
      st = stage_e'(s);
      check(chk[s].valid == model.out_chk[s].valid && (!chk[s].valid || chk[s] == model.out_chk[s]), $sformatf(
            "o_chk[%s] %s, model %s", st.name(), chk_text(chk[s]), chk_text(model.out_chk[s])));
      if (chk[s].valid) chk_seen[s]++;
    end
    check(chk_through == model.out_through, $sformatf(
          "o_chk_through %0d, model %0d", chk_through, model.out_through));
    if (vio) vio_seen++;
    if (kill_req) begin
      if (kill_seen == 0) first_kill = cycle - now_base;
      kill_seen++;
    end
  endfunction

  // The cause's previous timestamp need not be exact more than 131,071
  // cycles before the event's
  function automatic bit cause_match(mon_cause_t dut_cause, mon_cause_t want);
    mon_cause_t a;
    a = dut_cause;
    if (want.valid && want.ts_event - want.ts_prev > 131071) a.ts_prev = want.ts_prev;
    return a == want;
  endfunction

  function automatic string cause_text(mon_cause_t c);
    if (!c.valid) return "none";
    return $sformatf("%s at %s tag %0d lane %0d ts %0d/%0d", c.kind.name(), c.stage.name(), c.tag,
                     c.lane, c.ts_prev, c.ts_event);
  endfunction

  function automatic string chk_text(stage_chk_t c);
    if (!c.valid) return "idle";
    return $sformatf("tag %0d lane %0d last %b ts %0d", c.tag, c.lane, c.last, c.ts);
  endfunction

  // Random stall bursts on the order port
  function automatic void plan_stalls(longint from, longint to, int unsigned pct);
    longint t;
    t = from;
    while (t < to) begin
      if ($urandom_range(99) < pct) begin
        int unsigned run;
        run = $urandom_range(24, 1);
        for (int unsigned i = 0; i < run; i++) stall_at[now_base + t + i] = 1'b1;
        t += run + 1;
      end else begin
        t++;
      end
    end
  endfunction

  // Run until the schedule is done and the monitor has drained
  task automatic run_out(int unsigned extra);
    longint last;
    last = cycle;
    foreach (sched[c]) if (c > last) last = c;
    foreach (stall_at[c]) if (c > last) last = c;
    foreach (clr_at[c]) if (c > last) last = c;
    while (cycle < last + extra) @(posedge clk);
  endtask

  task automatic start_test(string name, int unsigned seed);
    test_name = name;
    errors = 0;
    checks = 0;
    void'($urandom(seed));
    clear_stimulus();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    vio_seen = 0;
    kill_seen = 0;
    cross_cycles = 0;
    first_kill = -1;
    delay_cap = 12;
    planned_events = 0;
    planned_paths = 0;
    plan_end = 0;
    chk_seen = '{default: 0};
    cfg = cfg_chain();
    rst_n <= 1'b1;
    now_base = cycle + 1;
    reset_seen = 1;
  endtask

  task automatic end_test();
    @(negedge clk);
    $display("  %0d events on %0d paths, %0d violations in %0d cycles, %0d drops, %0d expiries",
             planned_events, planned_paths, model.found.size(), model.vio_count, model.drops,
             model.expiries);
    $display("  deepest bank queue %0d, %0d compare/decide crossings", model.max_queue, cross_cycles);
    $display("  scan: %0d expiries behind a busy bank, %0d records skipped, %0d retires lost to an event",
             model.lagged_expiries, model.skipped_records, model.retires_lost);
    $write("  events by stage:");
    foreach (chk_seen[s]) $write(" %0d", chk_seen[s]);
    $display("");
    for (int i = 0; i < model.found.size() && i < 5; i++)
      $display("  model: %s at %s tag %0d lane %0d ts %0d/%0d", model.found[i].kind.name(),
               model.found[i].stage.name(), model.found[i].tag, model.found[i].lane,
               model.found[i].ts_prev, model.found[i].ts_event);
    if (checks == 0) fail("no check ran");
    if (errors == 0) begin
      tests_passed++;
      $display("PASSED %s (%0d checks)", test_name, checks);
    end else begin
      tests_failed++;
      $display("FAILED %s (%0d errors)", test_name, errors);
    end
  endtask

  // Random legal traffic at full rate: a message every 8 cycles, mostly four lanes
  task automatic t_random_legal(string name, int unsigned seed, int unsigned messages,
                                int unsigned stalls, bit random_windows, bit reset_cfg = 0);
    start_test(name, seed);
    cfg = random_windows ? cfg_random_windows(cfg_chain()) : cfg_chain();
    if (reset_cfg) cfg = MON_CFG_RESET;
    plan_distances();
    delay_cap = 12;
    plan_stalls(0, messages * MSG_PERIOD + 400, stalls);
    for (int unsigned m = 0; m < messages; m++) begin
      int unsigned lanes;
      lanes = ($urandom_range(7) == 0) ? $urandom_range(3) : FANOUT;
      if (!plan_message(msg_tag_t'(m), 20 + m * MSG_PERIOD, lanes))
        $fatal(1, "%s: no legal timing for message %0d", name, m);
    end
    run_out(400);
    check(model.vio_count == 0, $sformatf("model found %0d violations in legal traffic", model.vio_count));
    check(vio_seen == 0, "o_vio in legal traffic");
    check(kill_seen == 0, "o_kill_req in legal traffic");
    check_drained();
    end_test();
  endtask

  function automatic void check_drained();
    int unsigned total;
    total = 0;
    for (int s = 0; s < NUM_STAGES; s++) total += chk_seen[s];
    check(total == planned_events, $sformatf("%0d events on o_chk, %0d driven", total, planned_events));
  endfunction

  // Expect exactly the model's violations of one kind, and a kill for them
  function automatic void expect_found(vio_e kind, int unsigned count);
    int unsigned n;
    n = 0;
    foreach (model.found[i]) if (model.found[i].kind == kind) n++;
    check(n == count && model.found.size() == count, $sformatf(
          "stimulus gave the model %0d violations, %0d of %s; %0d wanted", model.found.size(), n,
          kind.name(), count));
    check(kill_seen > 0, "no kill request");
    check(vio_seen == model.vio_count, $sformatf(
          "%0d cycles with o_vio, model %0d", vio_seen, model.vio_count));
  endfunction

  // The first kill request lies in the cycles the specification states,
  // counted from a timestamp
  function automatic void expect_kill(longint from, int unsigned lo, int unsigned hi);
    check(first_kill >= from + lo && first_kill <= from + hi, $sformatf(
          "first kill request at %0d, stated %0d to %0d", first_kill, from + lo, from + hi));
    $display("  kill request %0d cycles after %0d", first_kill - from, from);
  endfunction

  // Pair and basket groups through a real order builder, with random port
  // stalls, against windows worked out for three-beat groups (Integrity
  // monitor, Order port). A message every 8 cycles, each with a
  // mix of groups, risk passing a pair every 2 cycles and a basket every 3,
  // and frames of one to eight messages.
  localparam int unsigned ORDER_WAIT_MAX = 18;

  task automatic t_order_port_groups(string name, int unsigned seed, int unsigned messages,
                                     int unsigned busy_pct, bit reset_cfg);
    longint risk_free;
    int unsigned frame_left;
    frame_id_t frame;
    int unsigned serial;
    int unsigned pair;
    start_test(name, seed);
    if (reset_cfg) begin
      cfg = MON_CFG_RESET;
    end else begin
      cfg = cfg_chain();
      cfg.win[STG_ORDER] = '{min: 16'd0, max: 16'(ORDER_WAIT_MAX)};
      cfg.win[STG_BEAT] = '{min: 16'd1, max: 16'd1};
      cfg.win[STG_VERDICT] = '{min: 16'd0, max: 16'd2000};
      cfg.map[STG_VERDICT].prev_ok[STG_RISK] = 1'b1;
    end
    risk_ts.delete();
    order_ts.delete();
    basket_of.delete();
    last_stall = -1;
    order_max = '{default: 0};
    beat_min = '{default: 1000};
    beat_max = '{default: 0};
    groups_seen = '{default: 0};
    bld_events = 0;
    risk_free = 0;
    frame_left = 0;
    frame = 0;
    serial = 0;
    pair = 0;
    bld_on = 1'b1;

    // Port held in runs of 1 to 30 cycles
    for (longint t = 0; t < messages * MSG_PERIOD + 200;) begin
      if ($urandom_range(99) < busy_pct) begin
        int unsigned run;
        run = $urandom_range(30, 1);
        for (int unsigned i = 0; i < run; i++) busy_at[now_base + t + i] = 1'b1;
        t += run + 1;
      end else begin
        t++;
      end
    end

    for (int unsigned m = 0; m < messages; m++) begin
      longint t0;
      int unsigned pairs;
      int unsigned baskets;
      msg_tag_t tag;
      t0 = 20 + m * MSG_PERIOD;
      tag = msg_tag_t'(m);
      // Mixes up to nine beats, most within eight
      case ($urandom_range(7))
        0: begin pairs = 4; baskets = 0; end
        1: begin pairs = 0; baskets = 2; end
        2: begin pairs = 2; baskets = 1; end
        3: begin pairs = 1; baskets = 1; end
        4: begin pairs = 0; baskets = 3; end
        5: begin pairs = 3; baskets = 0; end
        6: begin pairs = 0; baskets = 1; end
        default: begin pairs = 1; baskets = 2; end
      endcase
      if (frame_left == 0) frame_left = $urandom_range(8, 1);
      put_event(STG_INGRESS, tag, '0, 1'b0, t0);
      put_event(STG_LOOKUP, tag, '0, 1'b0, t0 + 1);
      put_event(STG_FIELD, tag, '0, 1'b0, t0 + 2);
      put_event(STG_BOOK, tag, '0, 1'b0, t0 + 3);
      planned_events += 4;
      planned_paths++;
      for (int unsigned l = 0; l < pairs + baskets; l++) begin
        longint t;
        longint decide_ts;
        bit basket;
        dec_t d;
        string k;
        basket = (l < baskets);
        t = t0 + 4 + l;
        put_event(STG_FANOUT, tag, lane_t'(l), 1'b0, t);
        put_event(STG_ESTIMATE, tag, lane_t'(l), 1'b0, t + 1);
        put_event(STG_COMPARE, tag, lane_t'(l), 1'b0, t + 2);
        decide_ts = t + 3;
        planned_events += 3;
        planned_paths++;
        if (risk_free < decide_ts + 1) risk_free = decide_ts + 1;
        // Risk's backlog stays within its window
        if (risk_free - decide_ts > 30) begin
          put_event(STG_DECIDE, tag, lane_t'(l), 1'b1, decide_ts);
          planned_events++;
          continue;
        end
        put_event(STG_DECIDE, tag, lane_t'(l), 1'b0, decide_ts);
        put_event(STG_RISK, tag, lane_t'(l), 1'b0, risk_free);
        planned_events += 2;
        d = '0;
        d.kind = DK_DEC;
        pair = (pair + 1) % NUM_PAIRS;
        d.pair = pair_t'(pair);
        d.order_id = {8'(pair), 24'(serial)};
        serial++;
        d.basket = basket;
        d.trace.tag = tag;
        d.trace.lane = lane_t'(l);
        d.trace.frame_id = frame;
        dec_at[now_base + risk_free] = d;
        k = key(tag, l, STG_RISK);
        basket_of[k] = basket;
        risk_free += basket ? 3 : 2;
      end
      frame_left--;
      if (frame_left == 0) begin
        dec_t d;
        d = '0;
        d.kind = DK_FRAME_END;
        d.trace.frame_id = frame;
        d.fend.good = ($urandom_range(5) != 0);
        if (risk_free < t0 + 12) risk_free = t0 + 12;
        dec_at[now_base + risk_free] = d;
        risk_free++;
        frame++;
      end
    end
    if (frame_left != 0) begin
      dec_t d;
      d = '0;
      d.kind = DK_FRAME_END;
      d.trace.frame_id = frame;
      d.fend.good = 1'b1;
      dec_at[now_base + risk_free] = d;
    end

    run_out(3000);
    bld_on = 1'b0;
    $display("  pairs: %0d groups, ORDER wait at most %0d, BEAT after ORDER %0d to %0d", groups_seen[0],
             order_max[0], beat_min[0], beat_max[0]);
    $display("  baskets: %0d groups, ORDER wait at most %0d, BEAT after ORDER %0d to %0d",
             groups_seen[1], order_max[1], beat_min[1], beat_max[1]);
    check(groups_seen[0] > 0 && groups_seen[1] > 0, "no pair or no basket group reached the port");
    check(model.vio_count == 0, $sformatf("model found %0d violations in legal traffic", model.vio_count));
    check(vio_seen == 0, "o_vio in legal traffic");
    check(kill_seen == 0, "o_kill_req in legal traffic");
    check(order_max[1] <= ORDER_WAIT_MAX, "a basket group waited longer than worked out");
    begin
      int unsigned total;
      total = 0;
      for (int s = 0; s < NUM_STAGES; s++) total += chk_seen[s];
      check(total == planned_events + bld_events, $sformatf(
            "%0d events on o_chk, %0d driven", total, planned_events + bld_events));
    end
    end_test();
  endtask

  // One violation of each kind, alone in otherwise legal traffic
  task automatic t_map_skip();
    start_test("vio_map_skipped_stage", 31);
    chain_reset();
    skip[key(7, 2, STG_ESTIMATE)] = 1;
    void'(plan_chain(7, 20, FANOUT));
    run_out(200);
    expect_found(VIO_MAP, 1);
    expect_kill(model.found[0].ts_event, 10, 10 + 95);
    end_test();
  endtask

  task automatic t_map_end();
    start_test("vio_map_bad_end", 32);
    chain_reset();
    lane_end[1] = STG_ESTIMATE;
    void'(plan_chain(9, 20, FANOUT));
    run_out(200);
    expect_found(VIO_MAP, 1);
    end_test();
  endtask

  task automatic t_early();
    start_test("vio_early", 33);
    chain_reset();
    shift[key(3, 1, STG_DECIDE)] = -int'(GAP);
    void'(plan_chain(3, 20, FANOUT));
    run_out(200);
    expect_found(VIO_EARLY, 1);
    expect_kill(model.found[0].ts_event, 10, 10 + 95);
    end_test();
  endtask

  task automatic t_late();
    start_test("vio_late", 34);
    chain_reset();
    shift[key(5, 3, STG_RISK)] = int'(cfg.win[STG_RISK].max) - int'(GAP) + 1;
    void'(plan_chain(5, 20, FANOUT));
    run_out(200);
    expect_found(VIO_LATE, 1);
    expect_kill(model.found[0].ts_event, 10, 10 + 95);
    end_test();
  endtask

  // Lane 0 of the first message stops after compare without ending, and the
  // tag comes back before that lane's deadline
  task automatic t_tag_reuse();
    start_test("vio_tag_reuse", 35);
    chain_reset();
    lane_end[0] = STG_COMPARE;
    end_last[0] = 1'b0;
    void'(plan_chain(12, 20, FANOUT));
    chain_reset();
    void'(plan_chain(12, 70, FANOUT));
    run_out(200);
    expect_found(VIO_TAG_REUSE, 1);
    expect_kill(70, 10, 10);
    end_test();
  endtask

  // Several violations: two of one timestamp in two banks share a merge, a
  // later one arrives with a clear in its merge cycle, then a clear alone and
  // one more
  task automatic t_several();
    mon_cfg_t c;
    start_test("vio_several", 36);
    c = cfg_chain();
    c.win[STG_ESTIMATE].min = 16'd2;
    cfg = c;
    chain_reset();
    skip[key(4, 1, STG_ESTIMATE)] = 1;
    shift[key(4, 3, STG_ORDER)] = int'(c.win[STG_ORDER].max) - int'(GAP) + 1;
    void'(plan_chain(4, 20, FANOUT));
    chain_reset();
    shift[key(5, 0, STG_ESTIMATE)] = -3;
    void'(plan_chain(5, 28, FANOUT));

    // Merge cycle of the late order (timestamp 96) in an idle bank
    clr_at[now_base + 96 + 9] = 1'b1;

    // Two lone lane events of one timestamp in two idle banks
    put_event(STG_FANOUT, 60, 0, 1'b1, 150);
    put_event(STG_ESTIMATE, 61, 2, 1'b1, 150);
    planned_events += 2;
    clr_at[now_base + 200] = 1'b1;
    chain_reset();
    lane_end[2] = STG_FANOUT;
    void'(plan_chain(5, 300, FANOUT));
    run_out(300);
    check(model.found.size() == 6, $sformatf("model found %0d violations, 6 wanted", model.found.size()));
    check(model.vio_count == 4, $sformatf("model raised %0d cycles, 4 wanted", model.vio_count));
    check(vio_seen == model.vio_count, $sformatf(
          "%0d cycles with o_vio, model %0d", vio_seen, model.vio_count));
    end_test();
  endtask

  // Design review finding 9: the four lanes of a message cross each other at
  // every stage, in every order, and compare and decide of different lanes
  // meet in one cycle
  task automatic t_lanes_cross();
    int perm[24][FANOUT];
    int n;
    longint lane_ts[FANOUT];
    longint base;
    longint t;
    n = 0;
    for (int a = 0; a < 4; a++)
      for (int b = 0; b < 4; b++)
        for (int c = 0; c < 4; c++)
          for (int d = 0; d < 4; d++)
            if (a != b && a != c && a != d && b != c && b != d && c != d) begin
              perm[n] = '{a, b, c, d};
              n++;
            end
    start_test("lanes_cross_every_order", 41);
    chain_reset();
    book_open = 1;
    for (int m = 0; m < 48; m++) begin
      longint book_ts;
      book_ts = plan_chain(msg_tag_t'(m), 20 + m * MSG_PERIOD, 0);
      base = book_ts;
      foreach (lane_ts[l]) lane_ts[l] = book_ts;
      for (int s = int'(STG_FANOUT); s <= int'(STG_VERDICT); s++) begin
        int p;
        p = (m + s) % 24;
        base += (s == int'(STG_DECIDE)) ? $urandom_range(4, 1) : $urandom_range(5, 3);
        for (int i = 0; i < FANOUT; i++) begin
          int l;
          l = perm[p][i];
          t = base + i;
          if (t < lane_ts[l] + 1) t = lane_ts[l] + 1;
          while (!slot_free(stage_e'(s), t)) t++;
          if (t - lane_ts[l] > longint'(cfg.win[s].max)) $fatal(1, "crossing plan left the window");
          put_event(stage_e'(s), msg_tag_t'(m), lane_t'(l), s == int'(STG_VERDICT), t);
          planned_events++;
          lane_ts[l] = t;
        end
      end
    end
    run_out(300);
    check(model.vio_count == 0, $sformatf("model found %0d violations", model.vio_count));
    check(vio_seen == 0 && kill_seen == 0, "violation raised on crossing lanes");
    check(cross_cycles > 0, "no cycle with compare and decide of two lanes");
    check_drained();
    end_test();
  endtask

  // Enable low: violations are found but not raised, and events still pass
  task automatic t_enable();
    mon_cfg_t c;
    start_test("enable_off_then_on", 42);
    c = cfg_chain();
    c.enable = 1'b0;
    cfg = c;
    chain_reset();
    skip[key(20, 2, STG_ESTIMATE)] = 1;
    void'(plan_chain(20, 20, FANOUT));
    c.enable = 1'b1;
    cfg_at[now_base + 150] = c;
    chain_reset();
    skip[key(21, 3, STG_COMPARE)] = 1;
    void'(plan_chain(21, 200, FANOUT));
    run_out(200);
    check(model.vio_count == 1, $sformatf("model raised %0d violations, 1 wanted", model.vio_count));
    check(vio_seen == 1, $sformatf("%0d cycles with o_vio, 1 wanted", vio_seen));
    check_drained();
    end_test();
  endtask

  // Order port stalls: beat and verdict time from the last stall
  task automatic t_stall_window();
    longint order_ts;
    start_test("stall_window", 43);
    chain_reset();
    shift[key(30, 0, STG_BEAT)] = int'(cfg.win[STG_BEAT].max) + 10;
    void'(plan_chain(30, 20, 1));
    order_ts = 20 + 3 * GAP + 6 * GAP;
    for (longint t = order_ts + 1; t < order_ts + GAP + cfg.win[STG_BEAT].max + 10 - 2; t++)
      stall_at[now_base + t] = 1'b1;
    chain_reset();
    shift[key(31, 0, STG_BEAT)] = int'(cfg.win[STG_BEAT].max) - int'(GAP) + 1;
    void'(plan_chain(31, 300, 1));
    run_out(200);
    check(model.vio_count == 1, $sformatf("model raised %0d violations, 1 wanted", model.vio_count));
    check(model.found.size() == 1 && model.found[0].tag == 31 && model.found[0].kind == VIO_LATE,
          "the unstalled late beat is not the one violation");
    check(vio_seen == 1, $sformatf("%0d cycles with o_vio, 1 wanted", vio_seen));
    end_test();
  endtask

  // Reset in the middle of traffic, then a message from the first cycle after it
  task automatic t_reset_mid_traffic(string name, int unsigned seed, int unsigned hold);
    start_test(name, seed);
    plan_distances();
    delay_cap = 12;
    put_event(STG_DECIDE, 127, 3, 1'b1, 50);
    for (int unsigned m = 0; m < 40; m++)
      if (!plan_message(msg_tag_t'(m), 20 + m * MSG_PERIOD, FANOUT)) $fatal(1, "no legal timing");
    repeat (hold) @(posedge clk);
    check(model.out_cause.valid, "no cause latched before the reset");
    rst_n <= 1'b0;
    clear_stimulus();

    // Events, a stall and a clear while reset is low are not taken
    for (longint c = cycle + 1; c <= cycle + 2; c++) begin
      sched[c] = '0;
      for (int s = 0; s < NUM_STAGES; s++) sched[c][s] = '{valid: 1'b1, tag: msg_tag_t'(s), lane: '0, last: 1'b0};
      stall_at[c] = 1'b1;
      clr_at[c] = 1'b1;
    end
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    chain_reset();
    planned_events = 0;
    vio_seen = 0;
    kill_seen = 0;
    chk_seen = '{default: 0};
    void'(plan_chain(0, 0, FANOUT));
    for (int unsigned m = 1; m < 20; m++)
      if (!plan_message(msg_tag_t'(m), 20 + m * MSG_PERIOD, FANOUT)) $fatal(1, "no legal timing");
    run_out(300);
    check(model.vio_count == 0 && vio_seen == 0 && kill_seen == 0, "violation raised after the reset");
    check_drained();
    end_test();
  endtask

  // A lane stops at decide without ending: the scan expires it, and its late
  // risk event then finds no previous stage
  task automatic t_deadline_lane();
    longint decide_ts;
    start_test("vio_deadline_lane", 51);
    chain_reset();
    lane_end[2] = STG_DECIDE;
    end_last[2] = 1'b0;
    void'(plan_chain(17, 20, FANOUT));
    decide_ts = 20 + 3 * GAP + 2 + 4 * GAP;
    put_event(STG_RISK, 17, 2, 1'b1, decide_ts + 120);
    planned_events++;
    run_out(200);
    check(model.found.size() == 2 && model.found[0].kind == VIO_DEADLINE &&
              model.found[1].kind == VIO_MAP, "deadline then map not predicted");
    check(vio_seen == 2, $sformatf("%0d cycles with o_vio, 2 wanted", vio_seen));
    expect_kill(decide_ts + cfg.win[STG_RISK].max + 1, 8, 23);
    end_test();
  endtask

  task automatic t_deadline_message();
    start_test("vio_deadline_message", 52);
    chain_reset();
    skip[key(18, 0, STG_BOOK)] = 1;
    void'(plan_chain(18, 20, 0));
    run_out(200);
    expect_found(VIO_DEADLINE, 1);
    expect_kill(20 + 2 * GAP + cfg.win[STG_BOOK].max + 1, 8, 23);
    end_test();
  endtask

  // A lane left live at verdict waits at a stage that no map row follows, so
  // the first scan visit expires it
  task automatic t_deadline_no_successor();
    start_test("vio_deadline_no_successor", 53);
    chain_reset();
    end_last[3] = 1'b0;
    void'(plan_chain(19, 20, FANOUT));
    run_out(200);
    expect_found(VIO_DEADLINE, 1);
    expect_kill(20 + 3 * GAP + 3 + 8 * GAP, 8, 8 + 15 + 2 + 8);
    end_test();
  endtask

  // Sixteen messages of bank 0 with their message stages one cycle apart: four
  // events a timestamp fill the bank's queue
  task automatic t_fifo_full();
    start_test("vio_fifo_full", 54);
    for (int i = 0; i < 16; i++) begin
      put_event(STG_INGRESS, msg_tag_t'(8 * i), 0, 1'b0, 10 + i);
      put_event(STG_LOOKUP, msg_tag_t'(8 * i), 0, 1'b0, 11 + i);
      put_event(STG_FIELD, msg_tag_t'(8 * i), 0, 1'b0, 12 + i);
      put_event(STG_BOOK, msg_tag_t'(8 * i), 0, 1'b1, 13 + i);
      planned_events += 4;
    end
    run_out(300);
    check(model.found.size() > 0 && model.found[0].kind == VIO_FIFO_FULL, "no full queue predicted first");
    if (model.found.size() > 0) expect_kill(model.found[0].ts_event, 7, 7);
    check(model.drops > 0, "nothing dropped");
    check(vio_seen == model.vio_count, $sformatf(
          "%0d cycles with o_vio, model %0d", vio_seen, model.vio_count));
    end_test();
  endtask

  // The first event the specification allows after reset: a lane event in the
  // second cycle, timestamp 0, with no previous stage
  task automatic t_first_event();
    start_test("first_event_after_reset", 55);
    put_event(STG_FANOUT, 99, 1, 1'b1, 0);
    planned_events++;
    chain_reset();
    void'(plan_chain(0, 0, FANOUT));
    run_out(200);
    expect_found(VIO_MAP, 1);
    check(model.found[0].ts_event == 0 && model.found[0].tag == 99, "map violation not at timestamp 0");
    expect_kill(0, 10, 10);
    end_test();
  endtask

  // A stall in the beat's own cycle gives E = 0, early against MIN 1; an order
  // held behind a stall passes
  task automatic t_stall_own_cycle();
    longint order_ts;
    start_test("stall_own_cycle", 56);
    chain_reset();
    shift[key(40, 0, STG_ORDER)] = int'(cfg.win[STG_ORDER].max) + 20;
    void'(plan_chain(40, 20, 1));
    order_ts = 20 + 3 * GAP + 6 * GAP + int'(cfg.win[STG_ORDER].max) + 20;
    for (longint t = order_ts - 30; t < order_ts - 2; t++) stall_at[now_base + t] = 1'b1;
    chain_reset();
    void'(plan_chain(41, 300, 1));
    stall_at[now_base + 300 + 3 * GAP + 7 * GAP] = 1'b1;
    run_out(200);
    expect_found(VIO_EARLY, 1);
    check(model.found[0].stage == STG_BEAT && model.found[0].tag == 41, "early beat not predicted");
    end_test();
  endtask

  // Legal traffic with random faults, clears, and map, window and enable changes
  task automatic t_random_faults(string name, int unsigned seed, int unsigned messages);
    longint keys[$];
    longint c;
    longint to;
    int s;
    int kinds[vio_e];
    mon_cfg_t c2;
    start_test(name, seed);
    cfg = cfg_random_windows(cfg_chain());
    plan_distances();
    delay_cap = 12;
    plan_stalls(0, messages * MSG_PERIOD + 400, 2);
    for (int unsigned m = 0; m < messages; m++) begin
      if (!plan_message(msg_tag_t'(m), 20 + m * MSG_PERIOD, FANOUT))
        $fatal(1, "%s: no legal timing for message %0d", name, m);
    end
    foreach (sched[k]) keys.push_back(k);
    for (int i = 0; i < int'(messages) / 6; i++) begin
      c = keys[$urandom_range(keys.size() - 1)];
      s = $urandom_range(NUM_STAGES - 1);
      if (!sched[c][s].valid) continue;
      case ($urandom_range(5))
        0: begin
          sched[c][s].valid = 1'b0;
          planned_events--;
        end
        1: begin
          to = c + longint'($urandom_range(90)) - 3;
          if (!sched.exists(to)) sched[to] = '0;
          if (sched[to][s].valid) continue;
          sched[to][s] = sched[c][s];
          sched[c][s].valid = 1'b0;
        end
        2: sched[c][s].last = !sched[c][s].last;
        3: sched[c][s].lane = lane_t'($urandom);
        4: sched[c][s].tag = msg_tag_t'($urandom);
        default: begin
          if (sched[c][STG_INGRESS].valid) continue;
          sched[c][STG_INGRESS] = '{valid: 1'b1, tag: msg_tag_t'($urandom), lane: '0, last: 1'b0};
          planned_events++;
        end
      endcase
    end
    for (int i = 0; i < int'(messages) / 20; i++)
      clr_at[now_base + longint'($urandom_range(messages * MSG_PERIOD + 200, 20))] = 1'b1;
    c2 = cfg;
    for (int i = 0; i < 6; i++) begin
      int unsigned st;
      st = $urandom_range(NUM_STAGES - 1, 1);
      case ($urandom_range(3))
        0: c2.enable = !c2.enable;
        1: c2.win[st].min = c2.win[st].min + 16'd1;
        2: c2.win[st].max = c2.win[st].max - 16'($urandom_range(4));
        default: c2.map[st].prev_ok = c2.map[st].prev_ok ^ (1 << $urandom_range(NUM_STAGES - 1));
      endcase
      cfg_at[now_base + longint'($urandom_range(messages * MSG_PERIOD, 20))] = c2;
    end
    c2.enable = 1'b1;
    cfg_at[now_base + messages * MSG_PERIOD + 1] = c2;
    run_out(600);
    foreach (model.found[i]) kinds[model.found[i].kind]++;
    foreach (kinds[k]) $display("  %s %0d", k.name(), kinds[k]);
    check(model.found.size() > 0, "no violation predicted");
    check(vio_seen == model.vio_count, $sformatf(
          "%0d cycles with o_vio, model %0d", vio_seen, model.vio_count));
    check_drained();
    end_test();
  endtask

  // A map or window change lands in an event's check cycle (applies) or one
  // cycle later (does not), and enable low in a merge cycle hides only it
  task automatic t_cfg_timing();
    mon_cfg_t loose;
    mon_cfg_t tight;
    mon_cfg_t off;
    start_test("cfg_change_timing", 57);
    loose = cfg_chain();
    tight = loose;
    tight.win[STG_DECIDE].max = 16'd3;
    off = loose;
    off.enable = 1'b0;
    cfg = loose;
    chain_reset();
    void'(plan_chain(50, 20, 1));
    cfg_at[now_base + 48 + 8] = tight;
    cfg_at[now_base + 48 + 9] = loose;
    void'(plan_chain(51, 200, 1));
    cfg_at[now_base + 228 + 9] = tight;
    cfg_at[now_base + 228 + 10] = loose;
    skip[key(52, 0, STG_ESTIMATE)] = 1;
    void'(plan_chain(52, 400, 1));
    cfg_at[now_base + 424 + 9] = off;
    cfg_at[now_base + 424 + 10] = loose;
    chain_reset();
    skip[key(53, 0, STG_ESTIMATE)] = 1;
    void'(plan_chain(53, 600, 1));
    cfg_at[now_base + 624 + 10] = off;
    cfg_at[now_base + 624 + 11] = loose;
    run_out(200);
    check(model.found.size() == 2 && model.found[0].kind == VIO_LATE && model.found[0].tag == 50 &&
              model.found[1].kind == VIO_MAP && model.found[1].tag == 53,
          "model did not apply the changes at the stated cycles");
    check(vio_seen == 2, $sformatf("%0d cycles with o_vio, 2 wanted", vio_seen));
    end_test();
  endtask

  // MAX at its top value: E = 65,535 passes and E = 65,536 is late
  task automatic t_window_max();
    mon_cfg_t c;
    start_test("window_max", 58);
    c = cfg_chain();
    c.win[STG_RISK].max = 16'hFFFF;
    cfg = c;
    chain_reset();
    shift[key(60, 0, STG_RISK)] = 65535 - int'(GAP);
    shift[key(60, 1, STG_RISK)] = 65536 - int'(GAP);
    void'(plan_chain(60, 20, 2));
    run_out(200);
    expect_found(VIO_LATE, 1);
    check(model.found[0].lane == 1, "late risk not on lane 1");
    end_test();
  endtask

  // Traffic across the 2**17 wrap of the monitor's narrow timestamps, and a
  // cause with its full timestamps after it
  task automatic t_long_run();
    start_test("timestamps_past_wrap", 59);
    chain_reset();
    void'(plan_chain(70, 131050, FANOUT));
    void'(plan_chain(71, 131058, FANOUT));
    chain_reset();
    shift[key(72, 2, STG_COMPARE)] = -int'(GAP);
    void'(plan_chain(72, 131200, FANOUT));
    run_out(200);
    expect_found(VIO_EARLY, 1);
    check(model.found[0].ts_event > 131072, "violation not past the wrap");
    end_test();
  endtask

  // A lane waiting at risk for its order is held by a long stall, and
  // expires one window after the stall ends
  task automatic t_deadline_stall();
    start_test("deadline_after_stall", 60);
    chain_reset();
    lane_end[0] = STG_RISK;
    end_last[0] = 1'b0;
    void'(plan_chain(73, 20, 1));
    for (longint t = 53; t <= 252; t++) stall_at[now_base + t] = 1'b1;
    run_out(300);
    expect_found(VIO_DEADLINE, 1);
    expect_kill(252 + cfg.win[STG_ORDER].max + 1, 8, 23);
    end_test();
  endtask

  // INGRESS with last: a map violation while END_OK is clear, nothing once set
  task automatic t_ingress_last();
    mon_cfg_t c;
    start_test("vio_map_ingress_last", 61);
    put_event(STG_INGRESS, 80, 0, 1'b1, 20);
    c = cfg_chain();
    c.map[STG_INGRESS].end_ok = 1'b1;
    cfg_at[now_base + 100] = c;
    put_event(STG_INGRESS, 81, 0, 1'b1, 150);
    planned_events += 2;
    run_out(200);
    expect_found(VIO_MAP, 1);
    check(model.found[0].tag == 80 && model.found[0].stage == STG_INGRESS, "ingress end not predicted");
    end_test();
  endtask

  // Scan corners: a record just written by an event of timestamp B + 1 is
  // skipped and found one visit later, and an event applied in the visit
  // cycle keeps its record live while the deadline stands
  task automatic t_scan_corners();
    mon_cfg_t c;
    start_test("deadline_scan_corners", 62);
    c = cfg_chain();
    c.map[STG_RISK].prev_ok[STG_DECIDE] = 1'b0;
    cfg = c;
    chain_reset();

    // Tag 65 (bank 1, row 8) waits at decide (timestamp 48), which nothing
    // may follow. Tags 73 and 81 share its entry, so the bank picks decide
    // and risk in cycle 54 and verdict in 55. Visit of row 8 in cycle 56
    // skips tag 65, the one in cycle 72 finds it at B = 66.
    lane_end[0] = STG_DECIDE;
    end_last[0] = 1'b0;
    void'(plan_chain(65, 20, 1));
    put_event(STG_RISK, 73, 0, 1'b1, 48);
    put_event(STG_VERDICT, 81, 0, 1'b1, 48);
    planned_events += 2;

    // Tag 66 (bank 2, row 8) waits at estimate (330) under a compare window
    // of 40, expires at 371, and its late compare (385) is applied in cycle
    // 392, a visit of row 8
    chain_reset();
    lane_end[0] = STG_DECIDE;
    shift[key(66, 0, STG_COMPARE)] = 385 - 334;
    void'(plan_chain(66, 310, 1));
    run_out(300);
    check(model.found.size() == 5, $sformatf("model found %0d violations, 5 wanted", model.found.size()));
    if (model.found.size() == 5) begin
      check(model.found[0].kind == VIO_MAP && model.found[0].tag == 73, "map of tag 73 not first");
      check(model.found[1].kind == VIO_MAP && model.found[1].tag == 81, "map of tag 81 not second");
      check(model.found[2].kind == VIO_DEADLINE && model.found[2].tag == 65 && model.found[2].ts_event == 66,
            "skipped record not found at B = 66");
      check(model.found[3].kind == VIO_DEADLINE && model.found[3].tag == 66 && model.found[3].ts_event == 384,
            "deadline of tag 66 not at B = 384");
      check(model.found[4].kind == VIO_LATE && model.found[4].tag == 66, "late compare of tag 66 missing");
    end
    check(model.skipped_records > 0 && model.retires_lost > 0, "scan corners not reached");
    end_test();
  endtask

  // A fanned message record that waits past the 2**17 wrap before its last
  // lane starts: the lane's elapsed time is large, not the wrapped remainder
  task automatic t_fanned_old();
    mon_cfg_t c;
    start_test("fanned_record_past_wrap", 63);
    c = cfg_chain();
    c.win[STG_FANOUT].max = 16'hFFFF;
    cfg = c;
    chain_reset();
    void'(plan_chain(90, 20, 3));
    put_event(STG_FANOUT, 90, 3, 1'b1, 32 + 131072 + 30);
    planned_events++;
    run_out(200);
    expect_found(VIO_LATE, 1);
    end_test();
  endtask

  // A stall older than 2**17 cycles must not count as the last stall of a
  // later order
  task automatic t_stall_old();
    start_test("stall_past_wrap", 64);
    stall_at[now_base + 10] = 1'b1;
    chain_reset();
    shift[key(91, 0, STG_ORDER)] = int'(cfg.win[STG_ORDER].max) - int'(GAP) + 5;
    void'(plan_chain(91, 131040, 1));
    run_out(200);
    expect_found(VIO_LATE, 1);
    end_test();
  endtask

  // Four lanes of tag 100 (bank 4, row 12) stop at compare and all expire
  // between two visits of their row: one violation, for lane 0
  task automatic t_deadline_four_lanes();
    start_test("deadline_four_lanes_one_visit", 65);
    chain_reset();
    for (int l = 0; l < FANOUT; l++) begin
      lane_end[l] = STG_COMPARE;
      end_last[l] = 1'b0;
    end
    void'(plan_chain(100, 22, FANOUT));
    run_out(200);
    expect_found(VIO_DEADLINE, 1);
    check(model.found[0].lane == 0 && model.found[0].ts_event == 102, "expiry not lane 0 at B = 102");
    check(model.expiries == 1, "lanes expired in more than one visit");
    end_test();
  endtask

  // The scan takes a new window only through its 16-cycle sweep. Tag 110
  // (row 13) waits at decide from 48 and expires at 89 under RISK's MAX of 40;
  // a looser MAX set in cycle 95 is read in 104 and used from 112, too late
  // for the visit in 109. The same change in cycle 583 for tag 111 is read in
  // 584 and used from 592, in time for the visit in 605.
  task automatic t_scan_sweep();
    mon_cfg_t loose;
    mon_cfg_t tight;
    start_test("deadline_window_sweep", 66);
    tight = cfg_chain();
    loose = tight;
    loose.win[STG_RISK].max = 16'd2000;
    cfg = tight;
    chain_reset();
    lane_end[0] = STG_DECIDE;
    end_last[0] = 1'b0;
    void'(plan_chain(110, 20, 1));
    void'(plan_chain(111, 520, 1));
    put_event(STG_RISK, 111, 0, 1'b1, 548 + 100);
    planned_events++;
    cfg_at[now_base + 95] = loose;
    cfg_at[now_base + 300] = tight;
    cfg_at[now_base + 583] = loose;
    run_out(200);
    expect_found(VIO_DEADLINE, 1);
    check(model.found[0].tag == 110 && model.found[0].ts_event == 103, "deadline of tag 110 not at B = 103");
    end_test();
  endtask

  function automatic void ev_at(stage_e stage, msg_tag_t tag, int lane, bit last, longint ts);
    put_event(stage, tag, lane_t'(lane), last, ts);
    planned_events++;
  endfunction

  // Pair rule corners in bank 5. A FANOUT and ESTIMATE of one lane share an
  // entry and go one a cycle, so the INGRESS of the next entry is picked as
  // the second of a pair (tag 13, and tag 37 while its lane 1 is live, a
  // reuse). BOOK and FANOUT of tag 21 share an entry and are never paired.
  task automatic t_pair_rules();
    mon_cfg_t c;
    start_test("pair_rules", 67);
    c = cfg_chain();
    c.win[STG_FANOUT].min = 16'd0;
    c.win[STG_ESTIMATE].min = 16'd0;
    cfg = c;

    ev_at(STG_INGRESS, 5, 0, 0, 20);
    ev_at(STG_LOOKUP, 5, 0, 0, 24);
    ev_at(STG_FIELD, 5, 0, 0, 28);
    ev_at(STG_BOOK, 5, 0, 0, 32);
    ev_at(STG_FANOUT, 5, 0, 0, 40);
    ev_at(STG_ESTIMATE, 5, 0, 0, 40);
    ev_at(STG_COMPARE, 5, 0, 0, 44);
    ev_at(STG_DECIDE, 5, 0, 1, 48);
    ev_at(STG_INGRESS, 13, 0, 0, 41);
    ev_at(STG_LOOKUP, 13, 0, 0, 45);
    ev_at(STG_FIELD, 13, 0, 0, 49);
    ev_at(STG_BOOK, 13, 0, 1, 53);

    ev_at(STG_INGRESS, 21, 0, 0, 60);
    ev_at(STG_LOOKUP, 21, 0, 0, 64);
    ev_at(STG_FIELD, 21, 0, 0, 68);
    ev_at(STG_BOOK, 21, 0, 0, 72);
    ev_at(STG_FANOUT, 21, 0, 0, 72);
    ev_at(STG_ESTIMATE, 21, 0, 0, 76);
    ev_at(STG_COMPARE, 21, 0, 0, 80);
    ev_at(STG_DECIDE, 21, 0, 1, 84);

    ev_at(STG_INGRESS, 37, 0, 0, 80);
    ev_at(STG_LOOKUP, 37, 0, 0, 84);
    ev_at(STG_FIELD, 37, 0, 0, 88);
    ev_at(STG_BOOK, 37, 0, 0, 92);
    ev_at(STG_FANOUT, 37, 1, 0, 96);
    ev_at(STG_ESTIMATE, 37, 1, 0, 100);
    ev_at(STG_COMPARE, 37, 1, 0, 104);

    ev_at(STG_INGRESS, 29, 0, 0, 100);
    ev_at(STG_LOOKUP, 29, 0, 0, 104);
    ev_at(STG_FIELD, 29, 0, 0, 108);
    ev_at(STG_BOOK, 29, 0, 0, 112);
    ev_at(STG_FANOUT, 29, 0, 0, 120);
    ev_at(STG_ESTIMATE, 29, 0, 0, 120);
    ev_at(STG_COMPARE, 29, 0, 0, 124);
    ev_at(STG_DECIDE, 29, 0, 1, 128);

    ev_at(STG_INGRESS, 37, 0, 0, 121);
    ev_at(STG_LOOKUP, 37, 0, 0, 125);
    ev_at(STG_FIELD, 37, 0, 0, 129);
    ev_at(STG_BOOK, 37, 0, 0, 133);
    ev_at(STG_FANOUT, 37, 1, 0, 137);
    ev_at(STG_ESTIMATE, 37, 1, 0, 141);
    ev_at(STG_COMPARE, 37, 1, 0, 145);
    ev_at(STG_DECIDE, 37, 1, 1, 149);
    run_out(200);
    expect_found(VIO_TAG_REUSE, 1);
    check(model.found[0].tag == 37 && model.found[0].lane == 1 && model.found[0].ts_prev == 104 &&
              model.found[0].ts_event == 121, "reuse of tag 37 not predicted against lane 1 at 104");
    end_test();
  endtask

  // Two lanes wait at risk, whose followers are all order port stages, while
  // stalls come every 30 cycles for more than 2**16 cycles. Lane 0 then
  // orders within its window of the last stall; lane 1 expires one window
  // after the stalls end, its previous timestamp 70,000 cycles back.
  task automatic t_old_lane();
    longint stall_end;
    start_test("stalled_lane_past_window_width", 68);
    chain_reset();
    lane_end[0] = STG_RISK;
    end_last[0] = 1'b0;
    lane_end[1] = STG_RISK;
    end_last[1] = 1'b0;
    void'(plan_chain(120, 20, 2));
    stall_end = 70100;
    for (longint t = 60; t <= stall_end; t += 30) stall_at[now_base + t] = 1'b1;
    ev_at(STG_ORDER, 120, 0, 0, stall_end + 10);
    ev_at(STG_BEAT, 120, 0, 0, stall_end + 14);
    ev_at(STG_VERDICT, 120, 0, 1, stall_end + 18);
    run_out(300);
    expect_found(VIO_DEADLINE, 1);
    check(model.found[0].lane == 1 && model.found[0].ts_event - model.found[0].ts_prev > 65536,
          "lane 1 not expired after the stalls");
    end_test();
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    now_base = 0;
    tests_passed = 0;
    tests_failed = 0;
    reset_seen = 0;
    ev = '0;
    ord_stall = 1'b0;
    cause_clr = 1'b0;
    cfg = '0;
    bld_on = 1'b0;
    bld_dec_valid = 1'b0;
    bld_dec = '0;
    bld_ready = 1'b1;
    foreach (tap[s]) tap[s] = STAGE_TAP[s];
    model = new(tap);
    repeat (2) @(posedge clk);

    t_random_legal("random_legal_chain", 11, 300, 0, 0);
    t_random_legal("random_legal_windows_stalls", 12, 600, 3, 1);
    t_random_legal("random_legal_stalls", 13, 400, 6, 0);
    t_random_legal("random_legal_reset_config", 14, 600, 4, 0, 1);
    t_order_port_groups("order_port_groups", 15, 600, 6, 0);
    t_order_port_groups("order_port_groups_busy", 16, 600, 20, 0);
    t_order_port_groups("order_port_groups_reset_config", 17, 400, 10, 1);
    t_map_skip();
    t_map_end();
    t_early();
    t_late();
    t_tag_reuse();
    t_several();
    t_lanes_cross();
    t_enable();
    t_stall_window();
    t_reset_mid_traffic("reset_mid_traffic", 44, 150);
    for (int seed = 1; seed <= 3; seed++)
      t_reset_mid_traffic($sformatf("reset_mid_traffic_%0d", seed), 70 + seed, $urandom_range(300, 70));
    t_deadline_lane();
    t_deadline_message();
    t_deadline_no_successor();
    t_fifo_full();
    t_first_event();
    t_stall_own_cycle();
    t_cfg_timing();
    t_window_max();
    t_long_run();
    t_deadline_stall();
    t_ingress_last();
    t_scan_corners();
    t_fanned_old();
    t_deadline_four_lanes();
    t_scan_sweep();
    t_pair_rules();
    t_old_lane();
    t_stall_old();
    for (int seed = 1; seed <= 4; seed++) t_random_faults($sformatf("random_faults_%0d", seed), 60 + seed, 400);

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed > 0) $fatal(1, "monitor unit tests failed");
    $finish;
  end

endmodule
