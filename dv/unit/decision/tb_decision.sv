// Decision end as one chain (FSM, risk, builder): latency from the signal to
// the first order beat for pairs and baskets, and the group mixes of one
// message at the BBO message rate
module tb_decision;
  import ut_pkg::*;
  import ut_decision_pkg::*;

  // The fourth lane's signal leaves the estimator in cycle 14
  localparam int SIG_CYCLE = 14;
  localparam int TARGET = 20;
  localparam int BUDGET = 19;
  localparam int MSG_PERIOD = 8;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  logic sig_valid;
  sig_t sig;
  fsm_cfg_t fsm_rd_data;
  fsm_global_cfg_t fsm_gcfg;
  logic [NUM_PAIRS-1:0] drain_req;
  logic [NUM_PAIRS-1:0] drained;
  logic fsm_dec_valid;
  dec_t fsm_dec;
  logic rej_valid;
  risk_rej_t rej;
  logic out_valid;
  bld_out_t out;
  logic rpt_valid;
  logic rpt_ready;
  rpt_t rpt;
  logic pos_valid;
  logic pos_ready;
  pos_upd_t pos;
  logic kill_req;
  logic [1:0] fsm_irq;
  logic [3:0] fsm_stat;
  logic sent_valid;
  logic [NUM_PAIRS-1:0] sent_pairs;
  inst_limit_t [NUM_LEGS-1:0] lim_rd_data;
  bucket_cfg_t bkt_rd_data;
  risk_global_cfg_t risk_gcfg;
  logic risk_commit;
  logic risk_dec_valid;
  dec_t risk_dec;
  logic kill_set;
  logic kill_clr;
  logic kill;
  logic pos_rd_done;
  pos_view_t pos_rd_data;
  logic pos_wr_done;
  logic [POS_W-1:0] gross;
  logic risk_init_done;
  logic ord_valid;
  logic ord_ready;
  logic [ORD_W-1:0] ord_data;
  logic ord_last;
  logic ord_abort;
  logic [4:0] bld_stat;
  stage_ev_t ev_decide;
  stage_ev_t ev_risk;
  stage_ev_t ev_order;
  stage_ev_t ev_beat;
  stage_ev_t ev_verdict;

  ut_pair_fsm u_fsm (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_init_done  (risk_init_done),
      .i_sig_valid  (sig_valid),
      .i_sig        (sig),
      .i_fsm_rd_data(fsm_rd_data),
      .i_lim_rd_data(lim_rd_data),
      .i_bkt_rd_data(bkt_rd_data),
      .i_risk_gcfg  (risk_gcfg),
      .i_gcfg       (fsm_gcfg),
      .i_drain_req  (drain_req),
      .o_drained    (drained),
      .o_dec_valid  (fsm_dec_valid),
      .o_dec        (fsm_dec),
      .i_rej_valid  (rej_valid),
      .i_rej        (rej),
      .i_out_valid  (out_valid),
      .i_out        (out),
      .i_sent_valid (sent_valid),
      .i_sent_pairs (sent_pairs),
      .i_rpt_valid  (rpt_valid),
      .o_rpt_ready  (rpt_ready),
      .i_rpt        (rpt),
      .o_pos_valid  (pos_valid),
      .i_pos_ready  (pos_ready),
      .o_pos        (pos),
      .o_kill_req   (kill_req),
      .o_irq        (fsm_irq),
      .o_stat       (fsm_stat),
      .o_ev_decide  (ev_decide)
  );

  ut_risk u_risk (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_dec_valid   (fsm_dec_valid),
      .i_dec         (fsm_dec),
      .o_risk_commit (risk_commit),
      .o_dec_valid   (risk_dec_valid),
      .o_dec         (risk_dec),
      .o_rej_valid   (rej_valid),
      .o_rej         (rej),
      .i_pos_valid   (pos_valid),
      .o_pos_ready   (pos_ready),
      .i_pos         (pos),
      .i_kill_set    (kill_set),
      .i_kill_clr    (kill_clr),
      .i_kill_req    (kill_req),
      .o_kill        (kill),
      .i_pos_rd_valid(1'b0),
      .i_pos_rd_slot ('0),
      .o_pos_rd_done (pos_rd_done),
      .o_pos_rd_data (pos_rd_data),
      .i_pos_wr_valid(1'b0),
      .i_pos_wr_slot ('0),
      .i_pos_wr_data ('0),
      .o_pos_wr_done (pos_wr_done),
      .o_gross       (gross),
      .o_init_done   (risk_init_done),
      .o_ev_risk     (ev_risk)
  );

  ut_order_builder u_builder (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_dec_valid(risk_dec_valid),
      .i_dec      (risk_dec),
      .i_kill     (kill),
      .o_ord_valid(ord_valid),
      .i_ord_ready(ord_ready),
      .o_ord_data (ord_data),
      .o_ord_last (ord_last),
      .o_ord_abort(ord_abort),
      .o_out_valid(out_valid),
      .o_out      (out),
      .o_sent_valid(sent_valid),
      .o_sent_pairs(sent_pairs),
      .o_stat     (bld_stat),
      .o_ev_order (ev_order),
      .o_ev_beat  (ev_beat),
      .o_ev_verdict(ev_verdict)
  );

  // Tables, read ahead of the signal by the estimator, so their data are
  // at the FSM with it: every entry trades 10 lots a leg, limits and buckets
  // are open unless a test sets a limit, and an entry is a basket where a
  // test says so
  inst_limit_t limit = 32'd1000000;
  bit basket_of[NUM_PAIRS];

  assign fsm_rd_data = '{
      basket: basket_of[sig.pair],
      qty_a: 10,
      qty_b: 10,
      qty_c: 10,
      beta_neg: 0,
      beta_c_neg: 0,
      hedge_tol: 1,
      cooldown: 100
  };
  assign lim_rd_data = {limit, limit, limit};
  assign bkt_rd_data = '0;

  int passed = 0;
  int failed = 0;
  int cycle = 0;

  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $error("check failed: %s (cycle %0d)", what, cycle);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Latency bookkeeping, keyed by the trace sequence carried in the record
  // ---------------------------------------------------------------------------
  int zero_cycle[longint];
  int message_of[longint];
  int first_beat[int];
  int group_latency[$];
  int message_latency[$];
  int beat_cycles[$];
  int rejects = 0;
  outcome_e outcome_of[order_id_t];
  int replay_beat[longint];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && ord_valid && ord_ready && !ord_abort) begin
      longint seq;
      seq = ord_data[192+:64];
      beat_cycles.push_back(cycle);
      if (ord_data[32+:8] == 0 && !replay_beat.exists(seq)) replay_beat[seq] = cycle;
      if (ord_data[32+:8] == 0 && zero_cycle.exists(seq)) begin
        int lat;
        lat = cycle - zero_cycle[seq];
        group_latency.push_back(lat);
        if (!first_beat.exists(message_of[seq])) begin
          first_beat[message_of[seq]] = cycle;
          message_latency.push_back(lat);
        end
      end
    end
    if (rst_n && (rej_valid || (out_valid && out.outcome != OUT_SENT))) rejects++;
    if (rst_n && out_valid) outcome_of[out.order_id] = out.outcome;
  end

  // ---------------------------------------------------------------------------
  // Stage events of each trigger, at their reference cycles (event cycle less
  // the tap delay of *Decision, risk and order builder*, Stage events)
  // ---------------------------------------------------------------------------
  localparam int NUM_EV = 5;
  localparam int TAP[NUM_EV] = '{0, 1, 1, 1, 0};
  localparam string EV_NAME[NUM_EV] = '{"DECIDE", "RISK", "ORDER", "BEAT", "VERDICT"};

  typedef struct {
    bit seen[NUM_EV];
    bit last[NUM_EV];
    int at[NUM_EV];
  } trig_t;

  trig_t trig[int];
  int beat_taken[int];
  int signal_at[int];
  int paths_checked = 0;
  int tag_next = 0;
  int key_of_seq[longint];

  function automatic int trig_key(msg_tag_t tag, lane_t lane);
    return int'(tag) * FANOUT + int'(lane);
  endfunction

  task automatic record(int stage, stage_ev_t ev);
    int key;
    trig_t t;
    if (!ev.valid) return;
    key = trig_key(ev.tag, ev.lane);
    if (trig.exists(key)) t = trig[key];
    else t = '{seen: '{default: 0}, last: '{default: 0}, at: '{default: 0}};
    check(!t.seen[stage], $sformatf("one %s event per trigger", EV_NAME[stage]));
    t.seen[stage] = 1;
    t.last[stage] = ev.last;
    t.at[stage] = cycle - TAP[stage];
    trig[key] = t;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      record(0, ev_decide);
      record(1, ev_risk);
      record(2, ev_order);
      record(3, ev_beat);
      record(4, ev_verdict);
      if (ord_valid && ord_ready && !ord_abort && ord_data[32+:8] == 0) begin
        if (key_of_seq.exists(ord_data[192+:64])) beat_taken[key_of_seq[ord_data[192+:64]]] = cycle;
      end
    end
  end

  // Every update decides or ends at DECIDE; every decision here passes risk
  // and reaches the port, so its path is the full one, in order
  task automatic check_paths();
    foreach (signal_at[key]) begin
      trig_t t;
      check(trig.exists(key), "every pair update raised DECIDE");
      if (!trig.exists(key)) continue;
      t = trig[key];
      check(t.seen[0] && t.at[0] == signal_at[key] + 1, "DECIDE in the cycle after the signal");
      if (t.last[0]) begin
        check(!t.seen[1] && !t.seen[2] && !t.seen[3] && !t.seen[4], "nothing after a last DECIDE");
        continue;
      end
      paths_checked++;
      check(t.seen[1] && t.seen[2] && t.seen[3] && t.seen[4],
            "a passed decision raises every stage");
      check(!t.last[1] && !t.last[2] && !t.last[3] && t.last[4], "only VERDICT ends a sent path");
      check(t.at[0] < t.at[1] && t.at[1] <= t.at[2] && t.at[2] < t.at[3] && t.at[3] < t.at[4],
            $sformatf("stages in order: %0d %0d %0d %0d %0d", t.at[0], t.at[1], t.at[2], t.at[3],
                      t.at[4]));
      check(beat_taken.exists(key) && beat_taken[key] == t.at[3],
            "BEAT refers to the cycle the first beat was taken");
    end
    trig.delete();
    beat_taken.delete();
    signal_at.delete();
    key_of_seq.delete();
    tag_next = 0;
  endtask

  // Session engine: every leg of a good burst fills in full
  bit session_on = 0;
  rpt_t rpt_queue[$];
  rpt_t burst_legs[$];

  always @(posedge clk) begin
    if (rst_n && session_on && ord_valid && ord_ready) begin
      if (ord_last && ord_abort && ord_data == '0) begin
        burst_legs.delete();
      end else begin
        rpt_t r;
        r = '0;
        r.order_id = ord_data[31:0];
        {r.leg_hi, r.leg_lo} = ord_data[32+:LEG_W];
        r.qty = ord_data[96+:QTY_W];
        r.final_rpt = 1;
        burst_legs.push_back(r);
        if (ord_last) begin
          if (!ord_abort) foreach (burst_legs[i]) rpt_queue.push_back(burst_legs[i]);
          burst_legs.delete();
        end
      end
    end
  end

  // Early session engine: every leg of a good burst is refused, one report a
  // cycle from the cycle after the take of the burst's last beat, the last
  // group first and every leg a before the legs b, and those before legs c
  bit early_on = 0;
  int unmatched = 0;
  int last_take = 0;
  int early_first = 0;

  always @(posedge clk) begin
    if (rst_n && early_on && ord_valid && ord_ready) begin
      if (ord_last && ord_abort && ord_data == '0) begin
        burst_legs.delete();
      end else begin
        rpt_t r;
        r = '0;
        r.order_id = ord_data[31:0];
        {r.leg_hi, r.leg_lo} = ord_data[32+:LEG_W];
        r.reject = 1;
        r.final_rpt = 1;
        burst_legs.push_back(r);
        if (ord_last) begin
          if (!ord_abort) begin
            for (int leg = 0; leg < NUM_LEGS; leg++) begin
              for (int i = burst_legs.size() - 1; i >= 0; i--) begin
                if (rpt_leg(burst_legs[i]) == leg) rpt_queue.push_back(burst_legs[i]);
              end
            end
          end
          burst_legs.delete();
          last_take = cycle;
        end
      end
    end
    if (rst_n && early_on && rpt_valid && rpt_ready && early_first == 0) early_first = cycle;
    if (rst_n && fsm_stat[3]) unmatched++;
  end

  always @(negedge clk) begin
    if (rpt_valid && rpt_ready_seen) void'(rpt_queue.pop_front());
    rpt_valid = (session_on || early_on) && rpt_queue.size() > 0;
    if (rpt_valid) rpt = rpt_queue[0];
  end

  logic rpt_ready_seen;
  always @(posedge clk) rpt_ready_seen <= rpt_valid && rpt_ready;

  int seq_next = 1;
  int frame = 1;

  // One message: four lanes on consecutive cycles, the lanes in `fire` enter
  task automatic message(int message_id, int first_pair, bit [3:0] fire,
                         sig_e kind = SIG_ENTER_LONG);
    for (int lane = 0; lane < FANOUT; lane++) begin
      sig_t s;
      s = '0;
      s.kind = PK_UPD;
      s.pair = first_pair + lane;
      s.sig = fire[lane] ? kind : SIG_NONE;
      s.sampled = 1;
      s.tradable = 1;
      s.warm = 1;
      for (int l = 0; l < 2; l++) begin
        s.leg[l].slot = 2 * (first_pair + lane) + l;
        s.leg[l].inst_id = 100 + 2 * (first_pair + lane) + l;
        s.leg[l].bid = 1000;
        s.leg[l].ask = 1001;
      end
      if (basket_of[first_pair+lane]) begin
        s.leg[2].slot = 2 * NUM_PAIRS + first_pair + lane;
        s.leg[2].inst_id = 100 + 2 * NUM_PAIRS + first_pair + lane;
        s.leg[2].bid = 1000;
        s.leg[2].ask = 1001;
      end
      s.trace.seq = seq_next;
      s.trace.msg_idx = message_id;
      s.trace.frame_id = frame;
      s.trace.tag = MSG_TAG_W'(tag_next);
      s.trace.lane = lane;
      // Cycle 0 is fourteen cycles before the fourth lane's signal
      zero_cycle[seq_next] = cycle + (FANOUT - 1 - lane) - SIG_CYCLE + 1;
      message_of[seq_next] = message_id;
      seq_next++;
      @(negedge clk);
      sig_valid = 1;
      sig = s;
      signal_at[trig_key(s.trace.tag, s.trace.lane)] = cycle;
      key_of_seq[s.trace.seq] = trig_key(s.trace.tag, s.trace.lane);
    end
    tag_next++;
    @(negedge clk);
    sig_valid = 0;
  endtask

  task automatic frame_end(bit good = 1);
    @(negedge clk);
    sig_valid = 1;
    sig = '0;
    sig.kind = PK_FRAME_END;
    sig.fend.good = good;
    sig.fend.verdict = good ? VRD_GOOD : VRD_FCS;
    sig.trace.frame_id = frame++;
    @(negedge clk);
    sig_valid = 0;
  endtask

  // Tokens at risk's input, on risk's output and the commit pulse, by cycle
  int token_in_cycle = -1;
  int token_out_cycle = -1;
  int commit_pulse_cycle = -1;

  always @(posedge clk) begin
    if (rst_n && fsm_dec_valid && fsm_dec.kind != DK_DEC) token_in_cycle <= cycle;
    if (rst_n && risk_dec_valid && risk_dec.kind != DK_DEC) token_out_cycle <= cycle;
    if (rst_n && risk_commit) commit_pulse_cycle <= cycle;
  end

  function automatic int median(int q[$]);
    int s[$];
    s = q;
    s.sort();
    return (s.size() == 0) ? 0 : s[s.size()/2];
  endfunction

  function automatic int maximum(int q[$]);
    int x;
    x = 0;
    foreach (q[i]) if (q[i] > x) x = q[i];
    return x;
  endfunction

  task automatic restart();
    @(negedge clk);
    rst_n = 0;
    repeat (2) @(negedge clk);
    rst_n = 1;
    @(posedge clk);
    while (!risk_init_done) @(posedge clk);
    @(negedge clk);
    kill_clr = 1;
    @(negedge clk);
    kill_clr = 0;
    repeat (4) @(negedge clk);
    rejects = 0;
  endtask

  // Thirty-two messages at the BBO message period, frames of eight. Message
  // m fires the lanes of fire[m % 4], and the lanes of basket[m % 4] among
  // them are baskets. Returns the largest first-beat latency of a message.
  task automatic mix_run(string name, bit [3:0] fire[4], bit [3:0] basket[4], int first_msg,
                         output int max_first);
    int groups;
    int beats;
    group_latency.delete();
    message_latency.delete();
    beat_cycles.delete();
    first_beat.delete();
    restart();
    groups = 0;
    beats  = 0;
    for (int m = 0; m < 32; m++) begin
      for (int lane = 0; lane < FANOUT; lane++) begin
        basket_of[4*m+lane] = basket[m%4][lane];
        if (fire[m%4][lane]) begin
          groups++;
          beats += basket[m%4][lane] ? 3 : 2;
        end
      end
    end
    for (int m = 0; m < 32; m++) begin
      message(first_msg + m, 4 * m, fire[m%4]);
      repeat (MSG_PERIOD - FANOUT - 1) @(negedge clk);
      if (m % 8 == 7) frame_end();
    end
    repeat (60) @(negedge clk);
    max_first = maximum(message_latency);
    $display(
        "decision: %s: %0d groups, %0d beats, message latency max %0d median %0d, group latency max %0d",
        name, group_latency.size(), beat_cycles.size(), max_first, median(message_latency),
        maximum(group_latency));
    check(group_latency.size() == groups, $sformatf("%s: all %0d groups went out", name, groups));
    check(beat_cycles.size() == beats, $sformatf("%s: %0d beats", name, beats));
    check(rejects == 0, $sformatf("%s: no rejects at the message rate", name));
    check(message_latency.size() == 32, $sformatf("%s: every message's first group", name));
    foreach (basket_of[p]) basket_of[p] = 0;
  endtask

  initial begin
    int pair;
    int max_single;
    int max_four;
    int four_first;
    rst_n = 0;
    sig_valid = 0;
    sig = '0;
    fsm_gcfg = '0;
    drain_req = '0;
    rpt_valid = 0;
    rpt = '0;
    kill_set = 0;
    kill_clr = 0;
    ord_ready = 1;
    risk_gcfg = '0;
    risk_gcfg.band = 1000;
    risk_gcfg.max_qty = 1000;
    risk_gcfg.gross_limit = 32'hffff_ffff;
    restart();

    // Only the fourth lane fires; frames of one to four messages, so that a
    // held beat is open for every message after the first in a frame
    pair = 0;
    for (int f = 0; f < 24; f++) begin
      for (int k = 0; k <= f % 4; k++) begin
        message(pair, pair, 4'b1000);
        pair += FANOUT;
        repeat (MSG_PERIOD - FANOUT - 1) @(negedge clk);
      end
      frame_end();
      repeat (20) @(negedge clk);
    end
    max_single = maximum(message_latency);
    $display(
        "decision: fourth lane alone: %0d messages, latency max %0d median %0d (cycle 0 to first beat)",
        message_latency.size(), max_single, median(message_latency));
    check(message_latency.size() == 60, "every message's group went out");
    check(max_single <= BUDGET, $sformatf("first beat by cycle %0d (got %0d)", BUDGET, max_single));
    check(max_single <= TARGET, "latency target");

    check_paths();

    // Four pairs fire on every message, at the BBO message period
    group_latency.delete();
    message_latency.delete();
    beat_cycles.delete();
    first_beat.delete();
    restart();
    for (int m = 0; m < 32; m++) begin
      message(1000 + m, 4 * m, 4'b1111);
      repeat (MSG_PERIOD - FANOUT - 1) @(negedge clk);
      if (m % 8 == 7) frame_end();
    end
    repeat (60) @(negedge clk);
    max_four   = maximum(message_latency);
    four_first = median(message_latency);
    $display(
        "decision: four lanes every message: %0d groups, message latency max %0d median %0d, group latency max %0d",
        group_latency.size(), max_four, four_first, maximum(group_latency));
    check(group_latency.size() == 128, "all 128 groups went out");
    check(rejects == 0, "no queue rejects at the message rate");
    check(max_four <= TARGET, $sformatf(
          "first beat of every message by cycle %0d (got %0d)", TARGET, max_four));
    // Two beats a group: 128 groups need 256 port cycles, one beat every cycle
    begin
      check(beat_cycles.size() >= 256, "every beat seen");
      check(beat_cycles[$] - beat_cycles[0] <= 32 * MSG_PERIOD + 8,
            "the port keeps up with four groups a message");
    end

    check_paths();

    // Round trip: entries fill, positions reach risk, exits flatten them
    restart();
    session_on = 1;
    for (int m = 0; m < 4; m++) begin
      message(2000 + m, 4 * m, 4'b1111);
      repeat (MSG_PERIOD - FANOUT - 1) @(negedge clk);
    end
    frame_end();
    repeat (200) @(negedge clk);
    check(gross == 16 * 20, $sformatf("gross after sixteen filled entries: %0d", gross));
    check_paths();
    for (int m = 0; m < 4; m++) begin
      message(3000 + m, 4 * m, 4'b1111, SIG_EXIT);
      repeat (MSG_PERIOD - FANOUT - 1) @(negedge clk);
    end
    frame_end();
    repeat (200) @(negedge clk);
    check(gross == 0, $sformatf("gross after the exits filled: %0d", gross));
    check(rejects == 0, "no rejects in the round trip");
    session_on = 0;
    check_paths();
    $display("decision: %0d trigger paths checked through all five stage events", paths_checked);
    check(paths_checked == 60 + 128 + 32, "every decision's path checked");

    // Replay: line A's copy of a frame decides and then fails its check;
    // line B's copy follows at once and must decide again, also while the
    // port holds off the aborting beat
    outcome_of.delete();
    for (int r = 0; r < 4; r++) begin
      int pair_b;
      pair_b = 100 + 4 * r + 3;
      ord_ready = (r % 2 == 0);
      message(4000 + r, 100 + 4 * r, 4'b1000);
      frame_end(0);
      message(4000 + r, 100 + 4 * r, 4'b1000);
      frame_end(1);
      repeat (12) @(negedge clk);
      ord_ready = 1;
      repeat (40) @(negedge clk);
      check(outcome_of.exists({8'(pair_b), 24'd0}) && outcome_of[{8'(pair_b), 24'd0}] ==
                OUT_ABORT_FRAME, "A's group aborted with its frame");
      check(outcome_of.exists({8'(pair_b), 24'd1}) && outcome_of[{8'(pair_b), 24'd1}] ==
                OUT_SENT, $sformatf("B's replayed group sent (port held: %0d)", r % 2));
    end
    check_paths();

    // Early reports: a session engine refuses every leg of an eight-group
    // burst, starting in the cycle after the take of its last beat. Every
    // refusal must count, so every pair ends its group in a cooldown.
    restart();
    early_on = 1;
    message(5000, 200, 4'b1111);
    repeat (MSG_PERIOD - FANOUT - 1) @(negedge clk);
    message(5001, 204, 4'b1111);
    frame_end();
    repeat (200) @(negedge clk);
    early_on = 0;
    check(early_first == last_take + 1, $sformatf(
          "first report taken in the cycle after the take (take %0d, report %0d)", last_take,
          early_first));
    check(rpt_queue.size() == 0, "every early report taken");
    check(unmatched == 0, $sformatf("no early report counted as unmatched (%0d)", unmatched));
    for (int p = 200; p < 208; p++) begin
      check(u_fsm.u_entries.st_r[p] == FS_COOLDOWN, $sformatf(
            "pair %0d ended its refused group in cooldown (state %0d)", p, u_fsm.u_entries.st_r[p]));
    end
    check(!kill, "no accounting error after the early refusals");
    check_paths();

    // Replay at a limit: line A's copy passes right at the position limit
    // (one group) and at the gross limit (two groups), and ends bad. Line B's
    // copy must pass as the first good copy would have, whether the port
    // has let the abort out yet or not.
    for (int r = 0; r < 4; r++) begin
      int first;
      int replay_seq;
      restart();
      outcome_of.delete();
      first = (r < 2) ? 3 : 2;
      limit = (r < 2) ? 32'd10 : 32'd1000000;
      risk_gcfg.gross_limit = (r < 2) ? 32'hffff_ffff : 32'd40;
      ord_ready = (r % 2 == 0);
      message(6000 + r, 120, (r < 2) ? 4'b1000 : 4'b1100);
      frame_end(0);
      replay_seq = seq_next;
      message(6000 + r, 120, (r < 2) ? 4'b1000 : 4'b1100);
      frame_end(1);
      repeat (12) @(negedge clk);
      ord_ready = 1;
      repeat (60) @(negedge clk);
      for (int lane = first; lane < FANOUT; lane++) begin
        order_id_t id_a;
        order_id_t id_b;
        id_a = {8'(120 + lane), 24'd0};
        id_b = {8'(120 + lane), 24'd1};
        check(outcome_of.exists(id_a) && outcome_of[id_a] == OUT_ABORT_FRAME, $sformatf(
              "A's group of pair %0d aborted with its frame (case %0d)", 120 + lane, r));
        check(outcome_of.exists(id_b) && outcome_of[id_b] == OUT_SENT, $sformatf(
              "B's replayed group of pair %0d sent at the %s limit (port held: %0d)",
              120 + lane, (r < 2) ? "position" : "gross", r % 2));
      end
      check(!kill, "no accounting error after the replay");
      // With the port free the replay's first group keeps the latency target,
      // since risk takes the first copy's reservations back at once
      if (r % 2 == 0) begin
        int lat;
        lat = -1;
        foreach (zero_cycle[seq]) begin
          if (seq >= replay_seq && seq < replay_seq + FANOUT && replay_beat.exists(seq) &&
              (lat < 0 || replay_beat[seq] - zero_cycle[seq] < lat)) begin
            lat = replay_beat[seq] - zero_cycle[seq];
          end
        end
        $display("decision: replay at the %s limit, first beat %0d cycles after cycle 0",
                 (r < 2) ? "position" : "gross", lat);
        check(lat >= 0 && lat <= TARGET, $sformatf(
              "replay's first group by cycle %0d behind a bad frame (got %0d)", TARGET, lat));
      end
    end
    limit = 32'd1000000;
    risk_gcfg.gross_limit = 32'hffff_ffff;
    check_paths();

    // Baskets. The fourth lane alone, as for pairs above: a basket's group
    // keeps the same latency.
    restart();
    group_latency.delete();
    message_latency.delete();
    first_beat.delete();
    pair = 0;
    for (int f = 0; f < 24; f++) begin
      for (int k = 0; k <= f % 4; k++) begin
        basket_of[pair+3] = 1;
        message(7000 + pair, pair, 4'b1000);
        pair += FANOUT;
        repeat (MSG_PERIOD - FANOUT - 1) @(negedge clk);
      end
      frame_end();
      repeat (20) @(negedge clk);
    end
    max_single = maximum(message_latency);
    $display(
        "decision: basket on the fourth lane alone: %0d messages, latency max %0d median %0d (cycle 0 to first beat)",
        message_latency.size(), max_single, median(message_latency));
    check(message_latency.size() == 60, "every message's basket group went out");
    check(max_single <= BUDGET, $sformatf(
          "basket's first beat by cycle %0d (got %0d)", BUDGET, max_single));
    check(max_single <= TARGET, "latency target for a basket");
    check(rejects == 0, "no rejects of lone baskets");
    foreach (basket_of[p]) basket_of[p] = 0;
    check_paths();

    // The group mixes whose beats fit one message's eight cycles: two
    // baskets, and two pairs and a basket, on lanes that move from message
    // to message. Four pairs are above.
    begin
      bit [3:0] fire[4];
      bit [3:0] basket[4];
      int max_first;
      fire = '{4'b1100, 4'b1001, 4'b0110, 4'b0011};
      basket = fire;
      mix_run("two baskets every message", fire, basket, 8000, max_first);
      check(max_first <= TARGET, $sformatf(
            "two baskets: first beat of every message by cycle %0d (got %0d)", TARGET,
            max_first));
      check_paths();
      fire = '{4'b1110, 4'b0111, 4'b1011, 4'b1101};
      basket = '{4'b1000, 4'b0001, 4'b0010, 4'b0100};
      mix_run("two pairs and a basket every message", fire, basket, 8100, max_first);
      check(max_first <= TARGET, $sformatf(
            "two pairs and a basket: first beat of every message by cycle %0d (got %0d)", TARGET,
            max_first));
      check_paths();
    end

    // Round trip with baskets: a session model fills every leg of eight
    // pairs and eight baskets, and then of their exits
    restart();
    for (int p = 0; p < 16; p++) basket_of[p] = p % 2;
    session_on = 1;
    for (int m = 0; m < 4; m++) begin
      message(9000 + m, 4 * m, 4'b1111);
      repeat (MSG_PERIOD - FANOUT - 1) @(negedge clk);
    end
    frame_end();
    // A group's reports follow each other on one entry, and each waits nine
    // cycles behind the one before, so a basket group takes longer to settle
    repeat (400) @(negedge clk);
    check(gross == 8 * 20 + 8 * 30, $sformatf(
          "gross after eight pair and eight basket entries: %0d", gross));
    for (int m = 0; m < 4; m++) begin
      message(9100 + m, 4 * m, 4'b1111, SIG_EXIT);
      repeat (MSG_PERIOD - FANOUT - 1) @(negedge clk);
    end
    frame_end();
    repeat (400) @(negedge clk);
    check(gross == 0, $sformatf("gross after the basket exits filled: %0d", gross));
    check(rejects == 0, "no rejects in the basket round trip");
    session_on = 0;
    check_paths();
    foreach (basket_of[p]) basket_of[p] = 0;

    // Early reports on baskets: every leg of a burst of four baskets and
    // four pairs is refused from the cycle after the take
    restart();
    for (int p = 208; p < 216; p++) basket_of[p] = p % 2;
    early_on = 1;
    early_first = 0;
    unmatched = 0;
    message(9200, 208, 4'b1111);
    repeat (MSG_PERIOD - FANOUT - 1) @(negedge clk);
    message(9201, 212, 4'b1111);
    frame_end();
    repeat (200) @(negedge clk);
    early_on = 0;
    check(early_first == last_take + 1, $sformatf(
          "first basket report taken in the cycle after the take (take %0d, report %0d)",
          last_take, early_first));
    check(rpt_queue.size() == 0, "every early basket report taken");
    check(unmatched == 0, $sformatf("no early basket report counted as unmatched (%0d)", unmatched));
    for (int p = 208; p < 216; p++) begin
      check(u_fsm.u_entries.st_r[p] == FS_COOLDOWN, $sformatf(
            "entry %0d ended its refused group in cooldown (state %0d)", p,
            u_fsm.u_entries.st_r[p]));
    end
    check(!kill, "no accounting error after the early basket refusals");
    check_paths();
    foreach (basket_of[p]) basket_of[p] = 0;

    // A commit token reaches risk's input queue in the cycle after it
    // reaches the FSM, as a frame end does, and both leave risk two cycles
    // after their start at an idle unit
    restart();
    for (int kind = 0; kind < 2; kind++) begin
      int at;
      @(negedge clk);
      sig_valid = 1;
      sig = '0;
      sig.trace.frame_id = frame;
      if (kind == 0) begin
        sig.kind = PK_FRAME_END;
        sig.fend.good = 1;
        sig.fend.verdict = VRD_GOOD;
        frame++;
      end else begin
        sig.kind = PK_COMMIT;
        sig.epoch = 5;
      end
      at = cycle;
      @(negedge clk);
      sig_valid = 0;
      repeat (8) @(negedge clk);
      check(token_in_cycle == at + 1, $sformatf(
            "%s at risk's input in the cycle after the FSM (%0d, token at the FSM in %0d)",
            kind == 0 ? "frame end" : "commit", token_in_cycle, at));
      check(token_out_cycle == at + 3, $sformatf(
            "%s on risk's output two cycles after its start", kind == 0 ? "frame end" : "commit"));
      if (kind == 1) check(commit_pulse_cycle == at + 2, "commit pulse in the token's S1 cycle");
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "decision chain test failed");
    $finish;
  end

  initial begin
    repeat (100000) @(posedge clk);
    $error("watchdog: test hung");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "decision chain test hung");
  end

endmodule
