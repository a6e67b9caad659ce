// Order builder unit test: pair and basket bursts, aborts, kill, backpressure and reset
module tb_builder;
  import ut_pkg::*;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  logic dec_valid;
  dec_t dec;
  logic kill;
  logic ord_valid;
  logic ord_ready;
  logic [ORD_W-1:0] ord_data;
  logic ord_last;
  logic ord_abort;
  logic out_valid;
  bld_out_t out;
  logic [4:0] stat;
  logic sent_valid;
  logic [NUM_PAIRS-1:0] sent_pairs;
  stage_ev_t ev_order;
  stage_ev_t ev_beat;
  stage_ev_t ev_verdict;
  msg_tag_vec_t tag_held;

  ut_order_builder u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_dec_valid(dec_valid),
      .i_dec      (dec),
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
      .o_stat     (stat),
      .o_ev_order (ev_order),
      .o_ev_beat  (ev_beat),
      .o_ev_verdict(ev_verdict),
      .o_tag_held (tag_held)
  );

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
  // Record as the order record table lays it out
  // ---------------------------------------------------------------------------
  function automatic logic [ORD_W-1:0] expect_record(dec_t d, int leg);
    byte unsigned b[64];
    logic [ORD_W-1:0] r;
    foreach (b[i]) b[i] = 0;
    for (int i = 0; i < 4; i++) b[i] = d.order_id[8*i+:8];
    b[4] = leg;
    b[5] = d.leg[leg].side;
    b[6] = d.action;
    for (int i = 0; i < 4; i++) b[8+i] = d.leg[leg].inst_id[8*i+:8];
    for (int i = 0; i < 3; i++) b[12+i] = d.leg[leg].qty[8*i+:8];
    for (int i = 0; i < 4; i++) b[16+i] = d.leg[leg].price[8*i+:8];
    b[20] = d.pair;
    for (int i = 0; i < 2; i++) b[22+i] = d.epoch[8*i+:8];
    for (int i = 0; i < 8; i++) b[24+i] = d.trace.seq[8*i+:8];
    for (int i = 0; i < 2; i++) b[32+i] = d.trace.msg_idx[8*i+:8];
    for (int i = 0; i < 2; i++) b[34+i] = d.trace.frame_id[8*i+:8];
    b[36] = d.leg[leg].slot[7:0];
    b[37] = 8'(d.leg[leg].slot >> 8);
    foreach (b[i]) r[8*i+:8] = b[i];
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  typedef enum int {
    K_GOOD,
    K_FRAME,
    K_KILL
  } burst_kind_e;

  dec_t sent_dec[order_id_t];
  int sent_cycle[order_id_t];
  int sent_index[order_id_t];
  int started_cycle[order_id_t];
  outcome_e expect_out[order_id_t];
  int burst_end_cycle[order_id_t];
  int last_taken_cycle[order_id_t];
  int sent_takes = 0;
  bit sent_due = 0;
  logic [NUM_PAIRS-1:0] sent_due_pairs;
  order_id_t awaiting_take[$];
  bit beat_event_due = 0;
  order_id_t beat_event_oid;
  outcome_e got_out[order_id_t];
  reject_e got_reason[order_id_t];
  int got_cycle[order_id_t];
  int kill_seen_from[order_id_t];
  frame_end_t frame_fend[frame_id_t];
  int next_index = 0;
  int last_started_index = -1;
  order_id_t burst_groups[$];
  int burst_beats = 0;
  // Records of the current group still to come, in leg order
  logic [ORD_W-1:0] pending_legs[$];
  bit pending_basket = 0;
  int beats_shown = 0;
  // Kill cuts by the beats still missing from a basket group (0 to 2)
  int basket_cuts[3] = '{default: 0};
  int basket_groups_shown = 0;
  bit expect_flush = 1;
  bit flush_shown = 0;
  int serial = 0;
  int max_latency = 0;
  int kind_count[6] = '{default: 0};

  // Held tags: a decision holds its tag from the cycle after it arrives to
  // the cycle of its outcome
  int held_count[NUM_MSG_TAGS] = '{default: 0};
  msg_tag_vec_t held_want = '0;
  int held_checks = 0;

  logic prev_valid = 0;
  logic prev_ready = 0;
  logic prev_kill = 0;
  logic [ORD_W-1:0] prev_data;
  logic prev_last;
  logic prev_abort;

  // A pair's leg c is noise that no record may show
  function automatic dec_t make_dec(int pair, int frame, action_e act, bit basket = 0);
    dec_t d;
    d = '0;
    d.kind = DK_DEC;
    d.order_id = {8'(pair), 24'(serial)};
    serial++;
    d.pair   = pair;
    d.action = act;
    d.basket = basket;
    for (int l = 0; l < NUM_LEGS; l++) begin
      d.leg[l].slot = $urandom_range(0, NUM_INSTRUMENTS - 1);
      d.leg[l].inst_id = $urandom;
      d.leg[l].side = side_e'($urandom_range(0, 1));
      d.leg[l].qty = $urandom_range(1, 1000);
      d.leg[l].price = $urandom;
      d.leg[l].mid = $urandom;
    end
    d.epoch = $urandom;
    d.trace.seq = {$urandom, $urandom};
    d.trace.msg_idx = $urandom;
    d.trace.frame_id = frame;
    // Tag and lane name the decision among the last 512
    d.trace.tag = d.order_id[MSG_TAG_W-1:0];
    d.trace.lane = d.order_id[MSG_TAG_W+:LANE_W];
    return d;
  endfunction

  function automatic dec_t make_token(dk_kind_e kind, int frame, bit good);
    dec_t d;
    d = '0;
    d.kind = kind;
    d.trace.frame_id = frame;
    d.fend.good = good;
    d.fend.verdict = good ? VRD_GOOD : VRD_FCS;
    d.epoch = $urandom;
    return d;
  endfunction

  // Monitor: sample every signal in the cycle before the edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      check(tag_held == held_want, $sformatf(
            "held tags\n  got  %h\n  want %h", tag_held, held_want));
      held_checks++;
      if (dec_valid && dec.kind == DK_DEC) held_count[dec.trace.tag]++;
      if (out_valid) held_count[out.info.trace.tag]--;
    end else begin
      held_count = '{default: 0};
    end
    foreach (held_count[t]) held_want[t] = held_count[t] != 0;

    if (!rst_n) begin
      sent_due = 0;
      prev_valid <= 0;
      prev_ready <= 0;
      prev_kill  <= 0;
      expect_flush = 1;
      awaiting_take.delete();
      beat_event_due = 0;
      burst_groups.delete();
      burst_beats = 0;
      pending_legs.delete();
    end else begin
      // Held beats do not change
      if (prev_valid && !prev_ready) begin
        check(
            ord_valid && ord_data == prev_data && ord_last == prev_last && ord_abort == prev_abort,
            "beat held until ready");
      end

      // New beat: kill lets only the aborting beat through
      if (ord_valid && (!prev_valid || prev_ready)) begin
        if (expect_flush) begin
          flush_shown = 1;
          check(ord_data == '0 && ord_last && ord_abort, "flush beat first after reset");
        end else if (prev_kill) begin
          check(ord_data == '0 && ord_last && ord_abort, "only an aborting beat under kill");
        end
        if (!expect_flush && !ord_abort && ord_data[32+:8] == 0) begin
          order_id_t oid;
          oid = ord_data[31:0];
          if (sent_cycle.exists(oid) && !started_cycle.exists(oid)) begin
            started_cycle[oid] = cycle;
          end
        end
      end

      // Beats are scored when first shown
      if (ord_valid && (!prev_valid || prev_ready)) take_beat();
      if (out_valid) take_out();
      check_events();

      // A good burst is sent when the port takes its last beat, and its
      // members' pairs are named in the next cycle
      if (sent_due) begin
        check(sent_valid && sent_pairs == sent_due_pairs,
              "sent pairs named in the cycle after the take of the last beat");
        sent_takes++;
      end else begin
        check(!sent_valid, "sent pairs only after the take of a good last beat");
      end
      sent_due = 0;
      if (ord_valid && ord_ready && ord_last && !ord_abort) begin
        sent_due = 1;
        sent_due_pairs = '0;
        foreach (awaiting_take[i]) begin
          last_taken_cycle[awaiting_take[i]] = cycle;
          sent_due_pairs[sent_dec[awaiting_take[i]].pair] = 1'b1;
        end
        awaiting_take.delete();
      end

      // Status pulses line up with the beats and outcomes they count
      begin
        bit new_last;
        new_last = ord_valid && (!prev_valid || prev_ready) && ord_last && !flush_shown;
        check(stat[0] == (out_valid && out.outcome == OUT_SENT), "status: group sent");
        check(stat[1] == new_last, "status: burst ended");
        check(stat[2] == (new_last && ord_abort && ord_data != '0), "status: frame abort");
        check(stat[3] == (new_last && ord_abort && ord_data == '0), "status: kill abort");
        check(stat[4] == (out_valid && out.outcome == OUT_REJECT && out.reason == REJ_BUILD_QUEUE),
              "status: queue reject");
      end
      flush_shown = 0;

      prev_valid <= ord_valid;
      prev_ready <= ord_ready;
      prev_kill  <= kill;
      prev_data  <= ord_data;
      prev_last  <= ord_last;
      prev_abort <= ord_abort;
      if (kill) begin
        foreach (sent_cycle[oid]) begin
          if (!kill_seen_from.exists(oid)) kill_seen_from[oid] = cycle;
        end
      end
    end
  end

  task automatic end_burst(burst_kind_e kind);
    outcome_e oc;
    oc = (kind == K_GOOD) ? OUT_SENT : (kind == K_FRAME) ? OUT_ABORT_FRAME : OUT_ABORT_KILL;
    foreach (burst_groups[i]) begin
      expect_out[burst_groups[i]] = oc;
      burst_end_cycle[burst_groups[i]] = cycle;
      if (kind == K_GOOD) awaiting_take.push_back(burst_groups[i]);
    end
    burst_groups.delete();
    burst_beats = 0;
    pending_legs.delete();
  endtask

  task automatic take_beat();
    if (expect_flush) begin
      expect_flush = 0;
      return;
    end
    beats_shown++;
    if (ord_last && ord_abort && ord_data == '0) begin
      check(burst_groups.size() > 0, "kill abort ends an open burst");
      if (pending_basket) basket_cuts[pending_legs.size()]++;
      end_burst(K_KILL);
      return;
    end
    if (pending_legs.size() > 0) begin
      check(ord_data == pending_legs[0], "legs of a group follow leg a in order");
      void'(pending_legs.pop_front());
      check(!ord_last || pending_legs.size() == 0, "a burst ends only on a group's last leg");
      if (ord_last) begin
        frame_id_t f;
        f = sent_dec[burst_groups[$]].trace.frame_id;
        check(frame_fend.exists(f), "burst ends only after its frame end");
        if (frame_fend.exists(f)) begin
          check(ord_abort == !frame_fend[f].good, "abort follows the frame verdict");
        end
        end_burst(ord_abort ? K_FRAME : K_GOOD);
      end
      return;
    end
    begin
      order_id_t oid;
      oid = ord_data[31:0];
      check(!ord_last, "a group's first beat never ends a burst");
      check(sent_dec.exists(oid), "beat carries a known order ID");
      if (!sent_dec.exists(oid)) return;
      check(ord_data == expect_record(sent_dec[oid], 0), "leg a record content");
      check(sent_index[oid] > last_started_index, "groups leave in decision order");
      last_started_index = sent_index[oid];
      if (burst_groups.size() > 0) begin
        check(sent_dec[burst_groups[0]].trace.frame_id == sent_dec[oid].trace.frame_id,
              "one frame per burst");
      end
      burst_groups.push_back(oid);
      pending_legs.push_back(expect_record(sent_dec[oid], 1));
      if (sent_dec[oid].basket) pending_legs.push_back(expect_record(sent_dec[oid], 2));
      pending_basket = sent_dec[oid].basket;
      if (pending_basket) basket_groups_shown++;
    end
  endtask

  task automatic take_out();
    order_id_t oid;
    oid = out.order_id;
    check(sent_dec.exists(oid), "outcome for a known order ID");
    check(!got_out.exists(oid), "one outcome per decision");
    if (sent_dec.exists(oid)) check(out.pair == sent_dec[oid].pair, "outcome names its decision's pair");
    got_out[oid] = out.outcome;
    kind_count[(out.outcome==OUT_REJECT)?4+int'(out.reason==REJ_KILL) : int'(out.outcome)]++;
    got_reason[oid] = out.reason;
    got_cycle[oid]  = cycle;
    if (sent_dec.exists(oid)) begin
      check(out.info.trace == sent_dec[oid].trace && out.info.epoch == sent_dec[oid].epoch &&
                out.info.action == sent_dec[oid].action && out.info.basket == sent_dec[oid].basket,
            "outcome carries its decision's info");
    end
    if (expect_out.exists(oid)) begin
      check(out.outcome == expect_out[oid], "outcome matches the burst end");
      check(cycle > burst_end_cycle[oid], "outcome after the burst's last beat");
      if (out.outcome == OUT_SENT) begin
        check(last_taken_cycle.exists(oid) && cycle >= last_taken_cycle[oid] + 2,
              "sent only after the port took the last beat");
      end
    end else begin
      check(out.outcome == OUT_REJECT, "a group that never started is rejected");
      if (out.reason == REJ_BUILD_QUEUE) begin
        check(cycle == sent_cycle[oid] + 1, "queue reject in the cycle after arrival");
      end else begin
        check(out.reason == REJ_KILL && kill_seen_from.exists(oid), "kill reject only under kill");
      end
    end
  endtask

  // Stage events: ORDER when a group's first beat is shown or the group is
  // removed under kill, BEAT the cycle after the first beat is taken, VERDICT
  // with every outcome
  function automatic bit ev_names(stage_ev_t ev, order_id_t oid, bit last);
    if (!sent_dec.exists(oid)) return 0;
    return ev.tag == sent_dec[oid].trace.tag && ev.lane == sent_dec[oid].trace.lane &&
        ev.last == last;
  endfunction

  task automatic check_events();
    bit order_due;
    order_id_t order_oid;
    order_due = 0;
    if (ord_valid && (!prev_valid || prev_ready) && !expect_flush && !ord_abort &&
        ord_data[32+:8] == 0 && started_cycle.exists(ord_data[31:0]) &&
        started_cycle[ord_data[31:0]] == cycle) begin
      order_due = 1;
      order_oid = ord_data[31:0];
    end
    if (out_valid && out.outcome == OUT_REJECT && out.reason == REJ_KILL) begin
      check(!order_due, "one group leaves the queue a cycle");
      order_due = 1;
      order_oid = out.order_id;
    end
    check(ev_order.valid == order_due, "ORDER event when a group leaves the queue");
    if (order_due && ev_order.valid) begin
      check(ev_names(ev_order, order_oid, 0), "ORDER names its group");
    end

    check(ev_beat.valid == beat_event_due, "BEAT event the cycle after a first beat is taken");
    if (beat_event_due && ev_beat.valid) begin
      check(ev_names(ev_beat, beat_event_oid, 0), "BEAT names its group");
    end
    beat_event_due = 0;
    if (ord_valid && ord_ready && !ord_abort && ord_data[32+:8] == 0 &&
        sent_dec.exists(ord_data[31:0])) begin
      beat_event_due = 1;
      beat_event_oid = ord_data[31:0];
    end

    check(ev_verdict.valid == out_valid, "VERDICT event with every outcome");
    if (out_valid && ev_verdict.valid) begin
      check(ev_names(ev_verdict, out.order_id, 1), "VERDICT names its decision and ends it");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic drive(dec_t d);
    @(negedge clk);
    dec_valid = 1;
    dec = d;
    if (d.kind == DK_DEC) begin
      sent_dec[d.order_id]   = d;
      sent_cycle[d.order_id] = cycle;
      sent_index[d.order_id] = next_index++;
    end else if (d.kind == DK_FRAME_END) begin
      frame_fend[d.trace.frame_id] = d.fend;
    end
    @(negedge clk);
    dec_valid = 0;
  endtask

  task automatic drive_back_to_back(dec_t d);
    @(negedge clk);
    dec_valid = 1;
    dec = d;
    sent_dec[d.order_id] = d;
    sent_cycle[d.order_id] = cycle;
    sent_index[d.order_id] = next_index++;
  endtask

  task automatic settle();
    @(negedge clk);
    dec_valid = 0;
    repeat (400) @(negedge clk);
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 0;
    dec_valid = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
  endtask

  task automatic final_check(string name);
    int missing;
    missing = 0;
    foreach (sent_dec[oid]) if (!got_out.exists(oid)) missing++;
    check(missing == 0, $sformatf("%s: every decision has an outcome", name));
  endtask

  int frame = 100;

  initial begin
    dec_t d;
    int   first_cycle;
    void'($urandom(7));
    rst_n = 0;
    dec_valid = 0;
    dec = '0;
    kill = 0;
    ord_ready = 1;
    repeat (4) @(negedge clk);
    rst_n = 1;

    // Several groups in one good frame, one decision every second cycle
    idle(4);
    for (int g = 0; g < 4; g++) begin
      d = make_dec(g, frame, ACT_ENTER_LONG);
      drive(d);
    end
    drive(make_token(DK_FRAME_END, frame++, 1));
    settle();
    foreach (sent_dec[oid])
    check(got_out.exists(oid) && got_out[oid] == OUT_SENT, "good frame sent");
    foreach (sent_dec[oid]) begin
      int lat;
      lat = started_cycle[oid] - sent_cycle[oid];
      if (lat > max_latency) max_latency = lat;
      check(lat <= 2, $sformatf("first beat within two cycles (%0d)", lat));
    end
    check(sent_cycle.size() == 4 && started_cycle.size() == 4, "four groups started");

    // A bad frame with several groups, all aborted
    for (int g = 0; g < 3; g++) drive(make_dec(10 + g, frame, ACT_EXIT));
    drive(make_token(DK_COMMIT, frame, 1));
    drive(make_token(DK_FRAME_END, frame++, 0));
    settle();
    foreach (sent_dec[oid]) begin
      if (oid[31:24] >= 10 && oid[31:24] < 13) begin
        check(got_out.exists(oid) && got_out[oid] == OUT_ABORT_FRAME, "bad frame aborted");
      end
    end

    // Kill at every beat position of a burst with groups queued behind it
    for (int k = 0; k < 14; k++) begin
      fork
        begin
          for (int g = 0; g < 4; g++) drive(make_dec(20 + g, frame, ACT_ENTER_SHORT));
        end
        begin
          idle(k);
          kill = 1;
        end
        begin
          // Slow the port so that groups queue up
          repeat (16) begin
            @(negedge clk);
            ord_ready = $urandom_range(0, 2) != 0;
          end
          ord_ready = 1;
        end
      join
      drive(make_token(DK_FRAME_END, frame++, 1));
      idle(30);
      kill = 0;
      settle();
    end

    // Backpressure on every beat, random verdicts and commits
    for (int f = 0; f < 40; f++) begin
      int groups;
      int first_pair;
      groups = $urandom_range(0, 4);
      // A pair has at most one group in a frame's burst
      first_pair = $urandom_range(0, NUM_PAIRS - 1);
      fork
        begin
          for (int g = 0; g < groups; g++) begin
            drive(make_dec((first_pair + g) % NUM_PAIRS, frame, action_e'($urandom_range(0, 3))));
            if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 6));
          end
          if ($urandom_range(0, 4) == 0) drive(make_token(DK_COMMIT, frame, 1));
          drive(make_token(DK_FRAME_END, frame++, $urandom_range(0, 2) != 0));
        end
        begin
          repeat (30) begin
            @(negedge clk);
            ord_ready = $urandom_range(0, 1);
          end
        end
      join
    end
    ord_ready = 1;
    settle();

    // One burst with a group from every pair
    for (int g = 0; g < NUM_PAIRS; g++) drive(make_dec(g, frame, ACT_ENTER_LONG));
    drive(make_token(DK_FRAME_END, frame++, 1));
    settle();
    check(kind_count[0] >= NUM_PAIRS, "a burst of one group per pair is sent");

    // The port held far longer than a round of tags at line rate: every
    // waiting group keeps its tag until its outcome
    ord_ready = 0;
    begin
      order_id_t ids[$];
      for (int g = 0; g < 3; g++) begin
        d = make_dec(80 + g, frame, ACT_ENTER_LONG);
        ids.push_back(d.order_id);
        drive(d);
      end
      drive(make_token(DK_FRAME_END, frame++, 1));
      for (int g = 0; g < 2; g++) begin
        d = make_dec(90 + g, frame, ACT_ENTER_SHORT);
        ids.push_back(d.order_id);
        drive(d);
      end
      drive(make_token(DK_FRAME_END, frame++, 1));
      for (int n = 0; n < 12; n++) begin
        idle(1000);
        foreach (ids[i]) begin
          check(tag_held[sent_dec[ids[i]].trace.tag] && !got_out.exists(ids[i]),
                $sformatf("group %0d waits with its tag held after %0d cycles", i, 1000 * n));
        end
      end
      ord_ready = 1;
      settle();
      foreach (ids[i]) begin
        check(got_out.exists(ids[i]) && got_out[ids[i]] == OUT_SENT, "held group sent");
      end
      check(tag_held == '0, "no tag held once every outcome is out");
    end

    // A full queue rejects with its own reason
    ord_ready = 0;
    begin
      order_id_t ids[$];
      for (int g = 0; g < 11; g++) begin
        d = make_dec(40 + g, frame, ACT_ENTER_LONG);
        ids.push_back(d.order_id);
        drive(d);
      end
      idle(5);
      // One group on the port, six queued, the rest refused
      for (int g = 0; g < 11; g++) begin
        bit rejected;
        rejected = got_out.exists(ids[g]) && got_reason[ids[g]] == REJ_BUILD_QUEUE;
        check(rejected == (g >= 7), $sformatf("queue reject of group %0d", g));
      end
    end
    drive(make_token(DK_FRAME_END, frame++, 1));
    ord_ready = 1;
    settle();

    // Queue reject at its boundary: a group on the held port and six queued.
    // An entry that leaves in a decision's arrival cycle does not count, so
    // of three decisions in a row only the one that arrives as the head group
    // starts is taken. The first arrives as the port takes a beat with no
    // entry leaving, and the last after the port is held again.
    ord_ready = 0;
    begin
      order_id_t ids[$];
      bit want_rej[order_id_t];
      int left_in[order_id_t];
      for (int g = 0; g < 7; g++) begin
        d = make_dec(150 + g, frame, ACT_ENTER_LONG);
        ids.push_back(d.order_id);
        drive(d);
      end
      idle(3);
      for (int g = 0; g < 3; g++) begin
        @(negedge clk);
        if (g == 0) ord_ready = 1;
        if (g == 2) ord_ready = 0;
        d = make_dec(157 + g, frame, ACT_ENTER_LONG);
        ids.push_back(d.order_id);
        dec_valid = 1;
        dec = d;
        sent_dec[d.order_id] = d;
        sent_cycle[d.order_id] = cycle;
        sent_index[d.order_id] = next_index++;
      end
      @(negedge clk);
      dec_valid = 0;
      idle(5);

      // Expected rejects by the rule, from the cycles the groups started in
      // (a first beat loaded in cycle u is on the port from u + 1)
      foreach (ids[x]) begin
        int staying;
        int leaving;
        bit starts_now;
        staying = 0;
        leaving = 0;
        starts_now = started_cycle.exists(ids[x]) &&
            started_cycle[ids[x]] - 1 == sent_cycle[ids[x]];
        for (int e = 0; e < x; e++) begin
          if (want_rej[ids[e]]) continue;
          if (started_cycle.exists(ids[e]) && started_cycle[ids[e]] - 1 == sent_cycle[ids[x]]) begin
            leaving++;
          end else if (!started_cycle.exists(ids[e]) ||
                       started_cycle[ids[e]] - 1 > sent_cycle[ids[x]]) begin
            staying++;
          end
        end
        want_rej[ids[x]] = !starts_now && staying >= 6;
        left_in[ids[x]] = leaving;
        if (x >= 7) begin
          check(staying + leaving == 6, $sformatf(
                "boundary decision %0d finds six entries (%0d staying, %0d leaving)", x,
                staying, leaving));
        end
      end
      check(left_in[ids[7]] == 0 && left_in[ids[8]] == 1 && left_in[ids[9]] == 0,
            "one entry leaves in the middle decision's arrival cycle only");
      foreach (ids[x]) begin
        bit rejected;
        rejected = got_out.exists(ids[x]) && got_reason[ids[x]] == REJ_BUILD_QUEUE;
        check(rejected == want_rej[ids[x]], $sformatf(
              "queue reject at the boundary, decision %0d (want %0d)", x, want_rej[ids[x]]));
      end
      check(!want_rej[ids[8]] && want_rej[ids[7]] && want_rej[ids[9]],
            "boundary: taken when an entry leaves, rejected when none does");
    end
    drive(make_token(DK_FRAME_END, frame++, 1));
    ord_ready = 1;
    settle();
    final_check("queue boundary");

    // The port held while many frames pass behind an open burst: frame ends
    // of frames with no group in the builder, and commits, never fill the
    // queue
    ord_ready = 0;
    drive(make_dec(80, frame, ACT_ENTER_LONG));
    drive(make_token(DK_FRAME_END, frame++, 1));
    for (int f = 0; f < 24; f++) begin
      if (f % 4 == 1) drive(make_dec(81 + f, frame, ACT_ENTER_LONG));
      drive(make_token(DK_COMMIT, frame, 1));
      drive(make_token(DK_FRAME_END, frame++, f % 3 != 0));
    end
    idle(20);
    ord_ready = 1;
    settle();
    final_check("port held across frames");

    // A basket's leg c is held until the next group or the frame end
    begin
      dec_t b0;
      dec_t p1;
      dec_t b2;
      int shown;
      b0 = make_dec(100, frame, ACT_ENTER_LONG, 1);
      drive(b0);
      idle(20);
      check(started_cycle.exists(b0.order_id) && started_cycle[b0.order_id] - sent_cycle[b0.order_id] <= 2,
            "basket's first beat within two cycles");
      check(pending_legs.size() == 1, "basket's legs a and b shown, leg c held");
      shown = beats_shown;
      p1 = make_dec(101, frame, ACT_ENTER_LONG);
      drive(p1);
      idle(20);
      check(beats_shown == shown + 2, "the next group releases leg c and starts");
      drive(make_token(DK_FRAME_END, frame++, 1));
      settle();
      check(got_out.exists(b0.order_id) && got_out[b0.order_id] == OUT_SENT &&
                got_out.exists(p1.order_id) && got_out[p1.order_id] == OUT_SENT,
            "basket and pair of one burst sent");

      // Leg c as the burst's last beat, good and bad
      b2 = make_dec(102, frame, ACT_EXIT, 1);
      drive(b2);
      idle(10);
      drive(make_token(DK_FRAME_END, frame++, 1));
      settle();
      check(got_out.exists(b2.order_id) && got_out[b2.order_id] == OUT_SENT,
            "basket alone sent with leg c last");
      b2 = make_dec(103, frame, ACT_EXIT, 1);
      drive(b2);
      drive(make_token(DK_FRAME_END, frame++, 0));
      settle();
      check(got_out.exists(b2.order_id) && got_out[b2.order_id] == OUT_ABORT_FRAME,
            "basket aborted on leg c by its frame");
    end

    // Back to back at a free port: a, b, held c released, next group's a
    begin
      dec_t b0;
      dec_t p1;
      dec_t b2;
      b0 = make_dec(110, frame, ACT_ENTER_SHORT, 1);
      p1 = make_dec(111, frame, ACT_ENTER_SHORT);
      b2 = make_dec(112, frame, ACT_ENTER_SHORT, 1);
      drive_back_to_back(b0);
      drive_back_to_back(p1);
      drive_back_to_back(b2);
      @(negedge clk);
      dec_valid = 0;
      drive(make_token(DK_FRAME_END, frame++, 1));
      settle();
      check(started_cycle[b0.order_id] == sent_cycle[b0.order_id] + 1,
            "first basket's leg a on the port a cycle after arrival");
      check(started_cycle[p1.order_id] == started_cycle[b0.order_id] + 3,
            "pair starts three beats after the basket");
      check(started_cycle[b2.order_id] == started_cycle[p1.order_id] + 2,
            "basket starts two beats after the pair");
    end

    // Kill at every beat position of basket groups, port free and slowed
    for (int k = 0; k < 16; k++) begin
      fork
        begin
          for (int g = 0; g < 3; g++) drive(make_dec(120 + g, frame, ACT_ENTER_LONG, 1));
        end
        begin
          idle(k);
          kill = 1;
        end
        begin
          if (k >= 8) begin
            repeat (16) begin
              @(negedge clk);
              ord_ready = $urandom_range(0, 2) != 0;
            end
            ord_ready = 1;
          end
        end
      join
      drive(make_token(DK_FRAME_END, frame++, 1));
      idle(30);
      kill = 0;
      settle();
    end
    check(basket_cuts[0] > 0 && basket_cuts[1] > 0 && basket_cuts[2] > 0,
          $sformatf("kill cut a basket group after each of its beats (%0d, %0d, %0d)",
                    basket_cuts[2], basket_cuts[1], basket_cuts[0]));

    // Mixed bursts of pairs and baskets under backpressure
    for (int f = 0; f < 60; f++) begin
      int groups;
      int first_pair;
      groups = $urandom_range(0, 4);
      first_pair = $urandom_range(0, NUM_PAIRS - 1);
      fork
        begin
          for (int g = 0; g < groups; g++) begin
            drive(make_dec((first_pair + g) % NUM_PAIRS, frame, action_e'($urandom_range(0, 3)),
                           $urandom_range(0, 1)));
            if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 6));
          end
          if ($urandom_range(0, 4) == 0) drive(make_token(DK_COMMIT, frame, 1));
          drive(make_token(DK_FRAME_END, frame++, $urandom_range(0, 2) != 0));
        end
        begin
          repeat (30) begin
            @(negedge clk);
            ord_ready = $urandom_range(0, 1);
            kill = $urandom_range(0, 40) == 0;
          end
          kill = 0;
        end
      join
    end
    ord_ready = 1;
    kill = 0;
    settle();
    final_check("mixed bursts");

    // A full queue of baskets rejects as one of pairs does
    ord_ready = 0;
    begin
      order_id_t ids[$];
      for (int g = 0; g < 11; g++) begin
        d = make_dec(140 + g, frame, ACT_ENTER_LONG, 1);
        ids.push_back(d.order_id);
        drive(d);
      end
      idle(5);
      for (int g = 0; g < 11; g++) begin
        bit rejected;
        rejected = got_out.exists(ids[g]) && got_reason[ids[g]] == REJ_BUILD_QUEUE;
        check(rejected == (g >= 7), $sformatf("queue reject of basket %0d", g));
      end
    end
    drive(make_token(DK_FRAME_END, frame++, 1));
    ord_ready = 1;
    settle();

    // One burst with a group from every pair, every other one a basket
    for (int g = 0; g < NUM_PAIRS; g++) drive(make_dec(g, frame, ACT_EXIT, g % 2));
    drive(make_token(DK_FRAME_END, frame++, 1));
    settle();
    final_check("basket burst of every pair");

    // Reset in mid-burst, then a group in the first cycle after it
    for (int g = 0; g < 2; g++) drive(make_dec(60 + g, frame, ACT_ENTER_LONG));
    idle(1);
    @(negedge clk);
    rst_n = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    // Outcomes of the cut burst are lost with the reset
    foreach (sent_dec[oid]) if (!got_out.exists(oid)) sent_dec.delete(oid);
    frame++;
    d = make_dec(70, frame, ACT_ENTER_LONG);
    dec_valid = 1;
    dec = d;
    sent_dec[d.order_id] = d;
    sent_cycle[d.order_id] = cycle;
    sent_index[d.order_id] = next_index++;
    @(negedge clk);
    dec_valid = 0;
    drive(make_token(DK_FRAME_END, frame++, 1));
    settle();
    check(got_out.exists(d.order_id) && got_out[d.order_id] == OUT_SENT,
          "group right after reset sent after the flush beat");

    final_check("all");
    $display(
        "builder: outcomes sent %0d, frame aborts %0d, kill aborts %0d, queue rejects %0d, kill rejects %0d",
        kind_count[0], kind_count[1], kind_count[2], kind_count[4], kind_count[5]);
    check(
        kind_count[0] > 0 && kind_count[1] > 0 && kind_count[2] > 0 && kind_count[4] > 0 &&
              kind_count[5] > 0,
        "every outcome kind was exercised");
    $display("builder: max first-beat latency %0d cycles, good bursts taken %0d", max_latency,
             sent_takes);
    check(sent_takes > 0, "sent pairs checked at some take");
    $display("builder: held tags checked in %0d cycles", held_checks);
    $display("builder: basket groups shown %0d, kill cuts with 2, 1 and 0 legs missing %0d, %0d, %0d",
             basket_groups_shown, basket_cuts[2], basket_cuts[1], basket_cuts[0]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "builder test failed");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $error("watchdog: test hung");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "builder test hung");
  end

endmodule
