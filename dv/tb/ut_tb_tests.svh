// Top-level tests, included in tb_top

localparam int unsigned LATENCY_TARGET = 20;
// 45 BBO messages in a frame at the Ethernet maximum, each in four pairs
localparam int unsigned BEHIND_BAD_MAX = 180;

// Timing of the report probes (test_probe)
typedef enum int {
  PROBE_LIVE,
  PROBE_CAUGHT_UP,
  PROBE_SLOT_TAKEN
} probe_e;

localparam int unsigned PROBE_ROUNDS = 2;
// Decisive byte on the port to its live token on o_tok, and o_tok to the
// lane 0 signal at the FSM input (*Design overview*, Latency)
localparam int unsigned LIVE_TOK_LAT = 2;
localparam int unsigned TOK_TO_FSM = 9;
// Field presented to the arbiter to o_tok, for a replay that has caught up
// with its line (*Feed arbiter*, Latency)
localparam int unsigned CAUGHT_UP_LAT = 3;
// A report processed in cycle s reaches signals from s + 9, and a report
// taken in t is processed in t + 1 with nothing ahead of it
localparam int unsigned REPORT_EFFECT = 9;
// Signal at the FSM to the group's first beat, nothing queued, port ready
localparam int unsigned FSM_TO_BEAT = 4;
// Untagged frame without IP options: the port words holding the count field
// and the first message's first field, and the ask price's field number
localparam int unsigned COUNT_WORD = 12;
localparam int unsigned FIRST_FIELD_WORD = 15;
localparam int unsigned ASK_FIELD = 5;
localparam int unsigned BBO_FIELDS = 8;
localparam cycle_t PROBE_WAIT = 5000;
cycle_t probe_idle_cycle;

task automatic run_test(string name);
  // The coverage build compiles the tests in groups, because Verilator
  // inlines every test into this task; a test left out fails below
  case (name)
`ifndef TB_SKIP_A
    "main_path": test_main_path();
    "tie_fcs": test_tie_fcs();
    "skew_loss": test_skew_loss();
    "loss_both": test_loss_both();
    "multi_trigger": test_multi_trigger();
    "fcs_after_start": test_fcs_after_start();
    "line_rate": test_line_rate();
    "commit_random": test_commit_random();
    "commit_random_seed21": test_commit_random();
    "behind_bad_1": test_behind_bad("behind_bad_1", 1);
    "behind_bad_8": test_behind_bad("behind_bad_8", 8);
`endif
`ifndef TB_SKIP_B
    "drain_commit": test_drain_commit();
    "apb_errors": test_apb_errors();
    "status_irq": test_status_irq();
    "table_updates": test_table_updates();
    "commit_bad_frame": test_commit_bad_frame();
    "drain_pending": test_drain_pending();
    "long_frames": test_long_frames();
    "log_overflow": test_log_overflow();
    "behind_bad_max": test_behind_bad("behind_bad_max", BEHIND_BAD_MAX);
    "report_edge": test_probe("report_edge", PROBE_LIVE);
    "wide_limits": test_wide_limits();
`endif
`ifndef TB_SKIP_C
    "stale_leg": test_stale_leg();
    "four_pairs_limit": test_four_pairs_limit();
    "reports": test_reports();
    "kill_mid_burst": test_kill_mid_burst();
    "backpressure": test_backpressure();
    "commit_decisive": test_commit_decisive();
    "reset_traffic": test_reset_traffic();
    "mon_late": test_mon_window("mon_late", STG_COMPARE, 0, {16'd8, 16'd0}, {16'd7, 16'd0}, VIO_LATE);
    "release_wait_trades_1": test_release_wait("release_wait_trades_1");
    "release_wait_trades_2": test_release_wait("release_wait_trades_2");
    "exit_limits": test_exit_limits();
`endif
`ifndef TB_SKIP_D
    "reset_after": test_reset_after();
    "latency": test_latency();
    "hold_long": test_hold_long();
    "reports_early": test_reports_early();
    "k_beta_change": test_k_beta_change();
    "tie_fcs_early": test_tie_fcs_early();
    "abort_causes": test_abort_causes();
    "mon_early": test_mon_window("mon_early", STG_COMPARE, 0, {16'd255, 16'd8}, {16'd255, 16'd9}, VIO_EARLY);
    "release_wait_trades_3": test_release_wait("release_wait_trades_3");
    "release_wait_trades_4": test_release_wait("release_wait_trades_4");
    "reject_early_start": test_reject_early_start();
    "reject_engine_busy": test_reject_engine_busy();
`endif
`ifndef TB_SKIP_E
    "log_reset": test_log_reset();
    "log_disable": test_log_disable();
    "mon_disabled": test_mon_disabled();
    "mon_map": test_mon_window("mon_map", STG_ORDER, 1, 32'(1 << STG_RISK), 32'h0, VIO_MAP);
    "mon_beat_start": test_mon_window("mon_beat_start", STG_BEAT, 0, {16'd1, 16'd0}, {16'd0, 16'd0}, VIO_LATE);
    "replay_at_limit": test_replay_at_limit();
    "release_wait": test_release_wait("release_wait");
    "release_wait_filler": test_release_wait("release_wait_filler");
    "replay_caught_up": test_probe("replay_caught_up", PROBE_CAUGHT_UP);
    "replay_slot_taken": test_probe("replay_slot_taken", PROBE_SLOT_TAKEN);
    "lookup_churn": test_lookup_churn();
    "reject_engine_apb": test_reject_engine_apb();
`endif
`ifndef TB_SKIP_F
    "basket_entry_exit": test_basket_entry_exit();
    "basket_leg_c_reject": test_basket_leg_c_reject();
    "basket_stale_c": test_basket_stale_c();
    "basket_same_inst": test_basket_same_inst();
    "basket_bad_frame": test_basket_bad_frame();
    "basket_limits": test_basket_limits();
    "commit_random_baskets": test_commit_random_baskets();
    "cooldown_edge": test_cooldown_edge();
    "report_burst": test_report_burst();
    "bad_end_ask_pair": test_bad_end_ask("bad_end_ask_pair");
    "bad_end_ask_basket": test_bad_end_ask("bad_end_ask_basket");
`endif
`ifndef TB_SKIP_G
    "basket_commit_pending": test_basket_commit_pending();
    "basket_struct_commit": test_basket_struct_commit();
    "basket_line_rate": test_basket_line_rate();
    "latency_mixed": test_latency_mixed();
    "basket_kill": test_basket_kill();
    "basket_reports_early": test_basket_reports_early();
    "basket_backlog": test_basket_backlog();
    "build_queue_edge": test_build_queue_edge();
    "risk_queue_tokens": test_risk_queue_tokens();
    "bad_end_ask_status": test_bad_end_ask("bad_end_ask_status");
    "apb_reset_hold": test_apb_reset_hold();
`endif
`ifndef TB_SKIP_H
    "weighted_pair": test_weighted_pair();
    "weighted_basket": test_weighted_basket();
    "weighted_shared_leg": test_weighted_shared_leg();
    "weighted_change": test_weighted_change();
    "weighted_bad_frame": test_weighted_bad_frame();
    "weighted_line_rate": test_weighted_line_rate();
    "commit_random_weighted": test_commit_random_weighted();
    "latency_weighted": test_latency_weighted();
    "weighted_extremes": test_weighted_extremes();
    "latency_skid_long": test_latency_skid_long();
`endif
    default: fail($sformatf("no test named %s in this build", name));
  endcase
endtask

// Orders from packets that only one line delivered good
function automatic void cover_lines();
  bit on_line[seq_t][2];
  foreach (frames_done[i]) if (frames_done[i].good()) on_line[frames_done[i].seq][frames_done[i].line] = 1;
  foreach (bursts[b]) begin
    seq_t seq;
    if (bursts[b].flush || bursts[b].abort) continue;
    seq = bursts[b].beat[0].rec.seq;
    if (on_line.exists(seq)) begin
      cover_hit("order_from_line_a_only", on_line[seq][0] && !on_line[seq][1]);
      cover_hit("order_from_line_b_only", !on_line[seq][0] && on_line[seq][1]);
    end
  end
endfunction

// A packet whose first burst was aborted and which later went out good
function automatic void cover_replay();
  bit aborted[seq_t];
  foreach (bursts[b]) begin
    if (bursts[b].flush) continue;
    if (bursts[b].abort) aborted[bursts[b].beat[0].rec.seq] = 1;
    else cover_hit("resent_after_abort", aborted.exists(bursts[b].beat[0].rec.seq));
  end
endfunction

function automatic void check_latency_target();
  int unsigned worst = 0;
  foreach (latency_first[i]) if (latency_first[i] > worst) worst = latency_first[i];
  if (latency_first.size() == 0) fail("no latency sample was taken");
  else if (worst > LATENCY_TARGET)
    fail($sformatf("latency target missed: first group %0d cycles after the decisive byte, target %0d",
                   worst, LATENCY_TARGET));
endfunction

task automatic read_counter(input stat_e which, output longint unsigned value);
  apb_read64(REG_STAT_BASE + 8 * which, value);
endtask

task automatic test_main_path();
  bring_up("main_path");
  start_traffic();
  finish_case();
  cover_bursts();
  expect_cover("burst_good");
  expect_cover("action_2");
endtask

task automatic test_tie_fcs();
  bring_up("tie_fcs");
  start_traffic();
  finish_case();
  cover_bursts();
  cover_replay();
  expect_cover("burst_aborted");
  expect_cover("resent_after_abort");
endtask

task automatic test_skew_loss();
  bring_up("skew_loss");
  start_traffic();
  finish_case();
  cover_lines();
  expect_cover("order_from_line_a_only");
  expect_cover("order_from_line_b_only");
endtask

task automatic test_loss_both();
  longint unsigned expired;
  bring_up("loss_both");
  start_traffic();
  finish_case();
  read_counter(ST_GAP_EXPIRED, expired);
  cover_hit("gap_expired", expired != 0);
  expect_cover("gap_expired");
endtask

task automatic test_multi_trigger();
  bring_up("multi_trigger");
  start_traffic();
  finish_case();
  cover_bursts();
  expect_cover("burst_multi_group");
  expect_cover("message_several_groups");
  check_latency_target();
endtask

task automatic test_fcs_after_start();
  bring_up("fcs_after_start");
  start_traffic();
  finish_case();
  foreach (bursts[b]) begin
    if (bursts[b].flush || !bursts[b].abort) continue;
    cover_hit("abort_after_groups", bursts[b].beat.size() >= 4);
    cover_hit("abort_long_after_start", bursts[b].last_cycle - bursts[b].first_cycle > 100);
  end
  expect_cover("abort_after_groups");
  expect_cover("abort_long_after_start");
endtask

// Pair 2 trades on a message that also reaches pairs 0 and 1, whose other
// legs are stale at that point
task automatic test_stale_leg();
  bit traded[logic [SEQ_W+MSG_IDX_W-1:0]][int unsigned];
  bring_up("stale_leg");
  start_traffic();
  finish_case();
  foreach (bursts[b]) begin
    if (bursts[b].flush || bursts[b].abort) continue;
    for (int i = 0; i + 1 < bursts[b].beat.size(); i += 2)
      traded[msg_key(bursts[b].beat[i].rec.seq, bursts[b].beat[i].rec.msg_idx)][bursts[b].beat[i].rec.pair] = 1;
  end
  foreach (traded[key])
    cover_hit("stale_pairs_held", traded[key].exists(2) && !traded[key].exists(0) && !traded[key].exists(1));
  expect_cover("stale_pairs_held");
endtask

task automatic test_four_pairs_limit();
  longint unsigned rejects;
  bring_up("four_pairs_limit");
  start_traffic();
  finish_case();
  read_counter(ST_REJ_POSITION, rejects);
  cover_hit("position_reject", rejects != 0);
  cover_bursts();
  expect_cover("position_reject");
  expect_cover("message_several_groups");
endtask

task automatic test_reports();
  bring_up("reports");
  // entry then exit, round by round
  u_session.policy_queue = '{u_session.POL_REJECT_B, u_session.POL_FILL,
                             u_session.POL_PARTIAL, u_session.POL_FILL_B_FIRST,
                             u_session.POL_PARTIAL_SHORT, u_session.POL_PARTIAL,
                             u_session.POL_REJECT_A_B_FIRST, u_session.POL_FILL,
                             u_session.POL_FILL_B_FIRST, u_session.POL_REJECT_B,
                             u_session.POL_FILL, u_session.POL_FILL};
  start_traffic();
  finish_case();
  cover_hit("policies_used", u_session.policy_queue.size() <= 4);
  expect_cover("policies_used");
  foreach (bursts[b]) begin
    if (bursts[b].flush || bursts[b].abort) continue;
    for (int i = 0; i + 1 < bursts[b].beat.size(); i += 2)
      cover_hit("exit_with_empty_leg", bursts[b].beat[i].rec.action == ACT_EXIT &&
                                       (bursts[b].beat[i].rec.qty == 0 || bursts[b].beat[i+1].rec.qty == 0));
  end
  expect_cover("exit_with_empty_leg");
  cover_bursts();
  expect_cover("action_2");
endtask

task automatic test_kill_mid_burst();
  bring_up("kill_mid_burst");
  start_traffic();

  // groups queue behind a stalled port, then kill
  while (u_session.current == null) @(posedge clk);
  u_session.ready_mode = 2;
  u_session.ready_value = 0;
  wait_cycles(60);
  cover_hit("kill_with_groups_queued", ord_valid);
  kill_set();
  wait_cycles(20);
  u_session.ready_mode = 0;
  wait_cycles(400);
  kill_clear();

  // second burst: kill while the port runs and the last group's leg b is
  // held for the frame's end, so the burst ends inside a group. All five
  // decisions have passed risk by then, which keeps kill clear of them.
  while (u_session.current == null || u_session.current.beat.size() < 9) @(posedge clk);
  wait_cycles(20);
  kill_set();
  wait_cycles(400);
  kill_clear();
  finish_case();
  cover_bursts();
  expect_cover("kill_with_groups_queued");
  expect_cover("burst_kill_abort", 2);
  expect_cover("kill_inside_group");
endtask

task automatic test_backpressure();
  bring_up("backpressure");
  u_feed_b.skew = 37;
  u_session.report_jitter = 60;
  u_session.ready_mode = 1;
  u_session.ready_low_permille = 600;
  start_traffic();
  finish_case();
  cover_bursts();
  expect_cover("burst_multi_group");
endtask

// No drop at line rate: these counters must stay zero whatever the model says
task automatic check_no_drop();
  stat_e which[] = '{ST_PKT_BUSY_DROP, ST_FANOUT_DROP, ST_EST_STALL, ST_REJ_RISK_QUEUE,
                     ST_REJ_BUILD_QUEUE, ST_GAP_OPENED, ST_A_BAD_FRAMES, ST_B_BAD_FRAMES};
  longint unsigned value;
  foreach (which[i]) begin
    read_counter(which[i], value);
    if (value != 0) fail($sformatf("line rate: %s counts %0d", which[i], value));
  end
  read_counter(ST_PKT_FORWARDED, value);
  if (value != stim.frame[0].size())
    fail($sformatf("line rate: %0d packets forwarded of %0d", value, stim.frame[0].size()));
endtask

task automatic test_line_rate();
  bring_up("line_rate");
  start_traffic();
  finish_case();
  check_no_drop();
endtask

// Commit written so that it completes on a trigger's decisive cycle, at
// offsets around it
task automatic test_commit_decisive();
  int offsets[] = '{-8, -4, -2, -1, 0, 1, 2, 4};
  int round_index = 0;
  bring_up("commit_decisive");
  start_traffic();
  foreach (stim.frame[0][f]) begin
    tb_frame frame = stim.frame[0][f];
    if (frame.mark_idx.size() != 1 || frame.count < 20) continue;
    begin
      int unsigned mark_word = frame.mark_offset[0] / 4;
      int unsigned first_word = (frame.mark_offset[0] - ASK_PX_LAST) / 4;
      int pair = -1;
      tb_pair_cfg cfg;
      cycle_t target;
      while (frame.word_cycle.size() != frame.word.size()) @(posedge clk);
      for (int p = 0; p < stim.pair.size(); p++) begin
        if (stim.inst_id[stim.pair[p].slot_a] == frame.le32_at(frame.mark_offset[0] - ASK_PX_LAST + 4))
          pair = p;
      end
      target = frame.word_cycle[mark_word] + longint'(offsets[round_index % offsets.size()]);
      round_index++;
      if (pair < 0) begin
        fail("commit_decisive: trigger instrument is in no pair");
        continue;
      end
      cfg = stim.pair[pair];
      cfg.qty_a = 10 + next_epoch;
      write_pair_field(cfg, PAIR_SIZE, cfg.qty_a);
      if (now + 3 > target) continue;
      while (now + 3 < target) @(posedge clk);
      commit(0);
      cover_hit("commit_on_decisive", commits[commits.size()-1].write_cycle >= frame.word_cycle[first_word] &&
                                  commits[commits.size()-1].write_cycle <= frame.word_cycle[mark_word]);
      finish_commit();
    end
  end
  finish_case();
  expect_cover("commit_on_decisive");
endtask

// Random commits under line-rate traffic, as many as the requirement asks
localparam int unsigned RANDOM_COMMITS = 10000;

task automatic test_commit_random();
  int unsigned count = 0;
  bring_up("commit_random");
  start_traffic();
  while (!(u_feed_a.idle() && u_feed_b.idle()) && count < RANDOM_COMMITS) begin
    int unsigned pick = $urandom_range(stim.pair.size() - 1);
    tb_pair_cfg cfg = stim.pair[pick];
    cfg.qty_a = $urandom_range(40, 1);
    write_pair_field(cfg, PAIR_SIZE, cfg.qty_a);
    if ($urandom_range(3) == 0) begin
      cfg.theta_in = $urandom_range(96, 40);
      write_pair_field(cfg, PAIR_THETA, {8'(cfg.theta_out), 8'(cfg.theta_in)});
    end
    commit();
    count++;
  end
  $display("COMMITS %0d", count);
  cover_hit("commits_under_traffic", count >= RANDOM_COMMITS);
  finish_case();
  check_commit_lag();
  expect_cover("commits_under_traffic");
endtask

// Each commit must be in force within two message boundaries. For every
// group, count the messages that started on the port after a newer COMMIT
// write (plus the pipeline's few cycles) and before the group's message:
// two or more mean the newer commit should have been in force.
localparam int unsigned COMMIT_SLACK_CYCLES = 4;

function automatic void check_commit_lag();
  cycle_t starts[$];
  int unsigned worst = 0;
  int unsigned late = 0;
  foreach (msg_first_cycle[key]) starts.push_back(msg_first_cycle[key]);
  starts.sort();
  foreach (bursts[b]) begin
    if (bursts[b].flush || bursts[b].abort) continue;
    for (int g = 0; g < bursts[b].groups(); g++) begin
      ord_rec_t rec = bursts[b].leg_rec(g, 0);
      logic [SEQ_W+MSG_IDX_W-1:0] key = msg_key(rec.seq, rec.msg_idx);
      int index = u_invariants.commit_index(rec.epoch);
      cycle_t first;
      if (index < 0 || !msg_first_cycle.exists(key)) continue;
      first = msg_first_cycle[key];
      for (int j = commits.size() - 1; j > index; j--) begin
        int unsigned between = 0;
        if (!commits[j].accepted || commits[j].write_cycle + COMMIT_SLACK_CYCLES >= first) continue;
        foreach (starts[s])
          if (starts[s] > commits[j].write_cycle + COMMIT_SLACK_CYCLES && starts[s] < first) between++;
        if (between > worst) worst = between;
        if (between >= 2) begin
          late++;
          if (late <= 5)
            fail($sformatf("epoch %0d written at %0d not in force %0d messages later: %s",
                           commits[j].epoch, commits[j].write_cycle, between, rec_str(rec)));
        end
        break;
      end
    end
  end
  $display("COMMIT_LAG most messages started before a written commit took effect: %0d (%0d groups over two)",
           worst, late);
endfunction

// Frames that started while i_rst_n was low, and after it up to the walk's end
cycle_t init_seen_cycle;

function automatic void report_reset_frames();
  int unsigned in_reset[2];
  int unsigned in_walk[2];
  foreach (frames_done[i]) begin
    tb_frame f = frames_done[i];
    if (f.start_cycle >= reset_start_cycle && f.start_cycle <= reset_end_cycle) in_reset[f.line]++;
    else if (f.start_cycle > reset_end_cycle && f.start_cycle <= init_seen_cycle) in_walk[f.line]++;
  end
  $display("INFO frames started in reset: A %0d B %0d; after reset before INIT_DONE was read: A %0d B %0d",
           in_reset[0], in_reset[1], in_walk[0], in_walk[1]);
endfunction

// Reset in the middle of traffic, then bring the block up again and go on
task automatic test_reset_traffic();
  bring_up("reset_traffic");
  start_traffic();
  while (u_session.bursts_seen < 2) @(posedge clk);
  while (u_session.current == null || u_feed_a.playing == null || u_feed_b.playing == null)
    @(posedge clk);
  wait_cycles($urandom_range(20, 5));
  reset_dut(600);
  wait_init();
  init_seen_cycle = now;
  configure();
  reload_positions();
  kill_clear();
  finish_case();
  report_reset_frames();
  cover_hit("bursts_after_reset", u_session.bursts_seen > 4);
  cover_hit("flush_ends_open_burst", u_session.flushed_open != 0);
  expect_cover("bursts_after_reset");
  expect_cover("flush_ends_open_burst");
endtask

// Every port gets an access in the first cycle after reset ends
task automatic test_reset_after();
  logic [APB_DW-1:0] data;
  bit err;
  cycle_t release_at;
  ut_ref_pkg::ut_ref_decision records[$];
  int unsigned epoch_before;
  cycle_t release_before;
  bring_up("reset_after");
  epoch_before = reset_epoch;
  release_before = reset_end_cycle + 1;
  model.take_log(records);
  reset_epoch++;
  rst_n <= 1'b0;
  reset_start_cycle = now + 1;
  release_at = now + 200;
  reset_end_cycle = release_at;
  model.reset(release_at + 1);
  u_scoreboard.after_reset();
  u_session.block_reset();
  u_feed_a.load(stim.frame[0], release_at);
  u_feed_b.load(stim.frame[1], release_at);
  while (now + 1 < release_at) @(posedge clk);
  void'(u_log.compare(records, 1, commits.size(), epoch_before, release_before));
  u_session.inject(32'h0000_0005, 0, 3, 1, 0);
  u_session.ready_mode = 2;
  @(posedge clk);
  rst_n <= 1'b1;
  fork
    u_apb.read(REG_ID, data, err);
    repeat (16) begin
      u_session.ready_value = ~u_session.ready_value;
      @(posedge clk);
    end
  join
  u_session.ready_mode = 0;
  if (err || data != ID_VALUE) fail($sformatf("ID read in the first cycle after reset: 0x%08x err %0d", data, err));
  cover_hit("apb_first_cycle", u_apb.last_done > reset_end_cycle);
  cover_hit("frame_first_cycle", stim.frame[0][0].start_cycle == reset_end_cycle + 1 &&
                             stim.frame[1][0].start_cycle == reset_end_cycle + 1);
  wait_init();
  configure();
  reload_positions();
  kill_clear();
  finish_case();
  expect_cover("apb_first_cycle");
  expect_cover("frame_first_cycle");
endtask

task automatic test_latency();
  bring_up("latency");
  start_traffic();
  finish_case();
  check_latency_target();
endtask

// A structural change of a pair that holds a position: refused until the pair
// is drained, which exits the position, then accepted
task automatic test_drain_commit();
  logic [APB_DW-1:0] data;
  tb_pair_cfg cfg;
  inst_id_t leg_a;
  bring_up("drain_commit");
  start_traffic();
  cfg = stim.pair[0];
  leg_a = stim.inst_id[cfg.slot_a];
  while (!u_session.position.exists(leg_a) || u_session.position[leg_a] == 0) @(posedge clk);
  wait_cycles(100);

  // refused: pair 0 is not drained
  cfg.beta = 6144;
  write_pair_field(cfg, PAIR_BETA, 16'(cfg.beta));
  refusal_expected = 1;
  commit();
  refusal_expected = 0;
  cover_hit("commit_refused", !commits[commits.size()-1].accepted);
  apb_read(REG_COMMIT_STATUS, data);

  // drained: the pair exits and then the same shadow commits. DRAINED is
  // read while the pair still holds its entry, and again once the drain
  // exit's reports are done, away from the cycles in which a report ends
  // the pending state.
  apb_write(REG_DRAIN_REQ, 32'h1);
  apb_read(REG_DRAINED, data);
  cover_hit("held_not_drained", data[0] == 1'b0);
  while (u_session.position[leg_a] != 0) @(posedge clk);
  while (!u_session.quiet()) @(posedge clk);
  wait_cycles(100);
  apb_read(REG_DRAINED, data);
  cover_hit("drained_after_exit", data[0] == 1'b1);
  commit();
  cover_hit("commit_after_drain", commits[commits.size()-1].accepted);
  apb_write(REG_DRAIN_REQ, 32'h0);
  finish_case();
  cover_bursts();
  expect_cover("commit_refused");
  expect_cover("held_not_drained");
  expect_cover("drained_after_exit");
  expect_cover("commit_after_drain");
  expect_cover("action_3");
endtask

// Transfers that get pslverr change nothing; the model gives each expected
// response and the reads after them
task automatic test_apb_errors();
  logic [APB_DW-1:0] data;
  logic [APB_DW-1:0] unused;
  bit err;
  bit want;
  bring_up("main_path");
  apb_write(20'h0000C, 32'h1, 1);
  apb_write(20'h00012, 32'h1, 1);
  apb_write(REG_ID, 32'h0, 1);
  apb_write(REG_EPOCH, 32'h7, 1);
  apb_write(REG_PAIR_ACTIVE + PAIR_K, 32'h4, 1);
  apb_write(REG_PAIR_SHADOW + PAIR_K, 32'h1, 1);
  apb_write(REG_PAIR_SHADOW + PAIR_K, 32'd17, 1);
  apb_write(REG_LINE_BASE + LINE_CTRL, 32'h7, 1);
  apb_write(REG_LK_CMD, 32'h2, 1);
  apb_write(REG_LIMIT_ACTIVE, 32'h5, 1);

  // a write without every strobe
  u_apb.transfer(1, REG_GAP_WINDOW, 32'h55, 4'h7, unused, err);
  want = model.apb_write(32'(REG_GAP_WINDOW), 32'h55, u_apb.last_done, 4'h7);
  if (!err || err != want) fail($sformatf("GAP_WINDOW write with pstrb 0x7: pslverr %0d", err));

  // reads of what the refused writes named
  apb_read(REG_GAP_WINDOW, data);
  apb_read(REG_PAIR_SHADOW + PAIR_K, data);
  apb_read(REG_LINE_BASE + LINE_CTRL, data);
  apb_read(REG_ID, data);
  u_apb.read(20'h0000C, data, err);
  if (!err || data != '0) fail($sformatf("read of an unmapped address: 0x%08x pslverr %0d", data, err));
  void'(model.apb_read(32'h0000C, u_apb.last_done, unused, want));
  cover_hit("errors_checked", u_apb.transfers > 20);
  start_traffic();
  finish_case();
  expect_cover("errors_checked");
endtask

// o_kill follows the kill switch, and o_irq is high while an enabled status
// bit is set
task automatic check_irq_level(string when);
  logic [APB_DW-1:0] status;
  logic [APB_DW-1:0] enable;
  apb_read(REG_IRQ_STATUS, status);
  apb_read(REG_IRQ_ENABLE, enable);
  wait_cycles(2);
  if (irq != ((status & enable) != 0))
    fail($sformatf("%s: o_irq %0d with IRQ_STATUS 0x%03x and IRQ_ENABLE 0x%03x", when, irq, status,
                   enable));
  cover_hit("irq_high", irq);
  cover_hit("irq_low", !irq);
endtask

task automatic test_status_irq();
  logic [APB_DW-1:0] data;
  bring_up("main_path");
  check_irq_level("after bring-up");
  apb_write(REG_IRQ_ENABLE, 32'h11);

  kill_set();
  wait_cycles(3);
  if (!kill) fail("o_kill low after a KILL set write");
  apb_read(REG_STATUS, data);
  check_irq_level("after kill set");
  apb_write(REG_IRQ_STATUS, 32'h1);
  check_irq_level("after the kill bit is cleared");
  kill_clear();
  wait_cycles(3);
  if (kill) fail("o_kill high after a KILL clear write");

  commit();
  check_irq_level("after a commit");
  apb_write(REG_IRQ_STATUS, 32'h10);
  check_irq_level("after the commit bit is cleared");
  apb_read(REG_EPOCH, data);
  start_traffic();
  finish_case();
  expect_cover("irq_high");
  expect_cover("irq_low");
endtask

// Instrument-table and fan-out commands while traffic runs: two instruments
// and a pair are added, and an instrument that is no longer quoted is deleted
localparam cycle_t TABLE_PHASE_TWO = 20000;

task automatic test_table_updates();
  logic [APB_DW-1:0] data;
  tb_pair_cfg late_pair;
  cycle_t base;

  // hold back instruments 6 and 7, pair 2 and their fan-out from bring-up
  bring_up_held = 1;
  bring_up("table_updates");
  bring_up_held = 0;
  late_pair = held_pair;
  base = now;
  start_traffic();
  while (now < base + TABLE_PHASE_TWO) @(posedge clk);

  // delete instrument 5, then add 6 and 7 with their fan-out and pair 2
  apb_write(REG_LK_KEY, stim.inst_id[5]);
  apb_write(REG_LK_CMD, {6'h0, 10'(stim.inst_slot[5]), 14'h0, 2'd1});
  poll(REG_LK_STATUS, 32'h1, 32'h0, "instrument delete", data);
  cover_hit("instrument_deleted", data[6:4] == 3'(LKR_OK));
  foreach (held_inst_id[i]) begin
    apb_write(REG_LK_KEY, held_inst_id[i]);
    apb_write(REG_LK_CMD, {6'h0, 10'(held_inst_slot[i]), 14'h0, 2'd0});
    poll(REG_LK_STATUS, 32'h1, 32'h0, "instrument insert", data);
    cover_hit("instrument_inserted", data[6:4] == 3'(LKR_OK));
    apb_write(REG_LIMIT_SHADOW + 4 * held_inst_slot[i], 32'(held_inst_limit[i]));
    limit_of[held_inst_id[i]] = held_inst_limit[i];
    stim.inst_slot.push_back(held_inst_slot[i]);
    stim.inst_id.push_back(held_inst_id[i]);
    stim.inst_limit.push_back(held_inst_limit[i]);
  end
  foreach (held_fanout_slot[i]) begin
    apb_write(REG_FO_CMD, {1'b1, 7'h0, 8'(held_fanout_pair[i]), 2'h0, 2'(held_fanout_lane[i]),
                           2'h0, 10'(held_fanout_slot[i])});
    poll(REG_FO_STATUS, 32'h1, 32'h0, "fan-out write", data);
  end
  program_pair(late_pair);
  stim.pair.push_back(late_pair);
  apb_write(REG_DRAIN_REQ, 32'h1 << late_pair.pair);
  poll(REG_DRAINED, 32'h1 << late_pair.pair, 32'h1 << late_pair.pair, "drain of the new pair", data);
  commit();
  apb_write(REG_DRAIN_REQ, 32'h0);
  finish_case();
  foreach (bursts[b]) begin
    if (bursts[b].flush || bursts[b].abort) continue;
    for (int i = 0; i + 1 < bursts[b].beat.size(); i += 2)
      cover_hit("new_pair_traded", bursts[b].beat[i].rec.pair == late_pair.pair);
  end
  expect_cover("instrument_deleted");
  expect_cover("instrument_inserted", 2);
  expect_cover("new_pair_traded");
endtask

// Groups a pair sent that the session engine still holds open
function automatic bit pair_has_live_order(int unsigned pair);
  foreach (bursts[b]) begin
    if (bursts[b].flush || bursts[b].abort) continue;
    for (int i = 0; i + 1 < bursts[b].beat.size(); i += 2)
      if (bursts[b].beat[i].rec.pair == pair && u_session.legs.exists(bursts[b].beat[i].rec.order_id))
        return 1;
  end
  return 0;
endfunction

function automatic int unsigned pair_decisions(int unsigned pair, epoch_t epoch);
  int unsigned count = 0;
  foreach (bursts[b]) begin
    if (bursts[b].flush || bursts[b].abort) continue;
    for (int i = 0; i + 1 < bursts[b].beat.size(); i += 2)
      if (bursts[b].beat[i].rec.pair == pair && bursts[b].beat[i].rec.epoch == epoch) count++;
  end
  return count;
endfunction

// Line A's copy of a trigger packet fails FCS long after its groups started,
// and B's copy comes 400 cycles later. The COMMIT write completes halfway
// through A's copy, so its token enters the stream inside the bad frame.
task automatic test_commit_bad_frame();
  tb_frame bad = null;
  epoch_t epoch;
  int unsigned replayed = 0;
  bring_up("fcs_after_start");
  start_traffic();
  foreach (stim.frame[0][f])
    if (bad == null && !stim.frame[0][f].good() && !stim.frame[0][f].err) bad = stim.frame[0][f];
  if (bad == null) begin
    fail("commit_bad_frame: the case has no frame that fails FCS on line A");
    return;
  end

  // new sizes, so that the group sizes show the epoch as well
  foreach (stim.pair[i]) begin
    stim.pair[i].qty_a = stim.pair[i].qty_a + 5;
    write_pair_field(stim.pair[i], PAIR_SIZE, stim.pair[i].qty_a);
  end
  while (bad.word_cycle.size() != bad.word.size()) @(posedge clk);
  while (now + 3 < bad.word_cycle[bad.word.size() / 2]) @(posedge clk);
  epoch = next_epoch;
  commit();
  cover_hit("commit_inside_bad_frame", commits[commits.size()-1].write_cycle > bad.start_cycle &&
                                       commits[commits.size()-1].done_cycle < bad.end_cycle);
  finish_case();

  // every order from the replayed copy carries the new epoch
  foreach (bursts[b]) begin
    if (bursts[b].flush || bursts[b].beat[0].rec.seq != bad.seq) continue;
    cover_hit("bad_copy_aborted", bursts[b].abort);
    if (bursts[b].abort) begin
      $display("INFO aborted burst of the bad copy: %0d beats, first under epoch %0d",
               bursts[b].beat.size(), bursts[b].beat[0].rec.epoch);
      continue;
    end
    for (int i = 0; i + 1 < bursts[b].beat.size(); i += 2) begin
      replayed++;
      if (bursts[b].beat[i].rec.epoch != epoch)
        fail($sformatf("replayed copy decided under epoch %0d, the commit inside the bad frame set %0d: %s",
                       bursts[b].beat[i].rec.epoch, epoch, rec_str(bursts[b].beat[i].rec)));
    end
  end
  $display("INFO %0d groups from the replayed copy", replayed);
  cover_hit("replay_decided", replayed != 0);
  expect_cover("commit_inside_bad_frame");
  expect_cover("bad_copy_aborted");
  expect_cover("replay_decided");
endtask

// Pair 0 enters and never exits on its own. Its entry's reports are held
// back, and the drain is requested while the pair is pending.
localparam int unsigned HELD_REPORT_CYCLES = 100_000_000;

task automatic check_drained_read(int unsigned pair, string when, output bit drained);
  logic [APB_DW-1:0] data;
  apb_read(REG_DRAINED + 4 * (pair / 32), data);
  drained = data[pair % 32];
  if (drained && (pair_has_live_order(pair) ||
                  !(model.pair_state(pair) inside {ut_ref_pkg::PST_FLAT, ut_ref_pkg::PST_COOLDOWN})))
    fail($sformatf("%s: DRAINED set for pair %0d with state %s and live orders %0d", when, pair,
                   model.pair_state(pair).name(), pair_has_live_order(pair)));
endtask

task automatic test_drain_pending();
  tb_pair_cfg cfg;
  bit drained;
  bit entered = 0;
  int unsigned reads = 0;
  bring_up("drain_commit");
  cfg = stim.pair[0];
  u_session.report_latency = HELD_REPORT_CYCLES;
  start_traffic();
  while (!entered && !(u_feed_a.idle() && u_feed_b.idle())) begin
    @(posedge clk);
    foreach (bursts[b])
      if (!bursts[b].flush && !bursts[b].abort && bursts[b].beat[0].rec.pair == cfg.pair) entered = 1;
  end
  wait_cycles(50);

  // pending: the group is out and no report has come back
  apb_write(REG_DRAIN_REQ + 4 * (cfg.pair / 32), 32'h1 << (cfg.pair % 32));
  repeat (10) begin
    check_drained_read(cfg.pair, "reports held", drained);
    cover_hit("pending_not_drained", !drained && pair_has_live_order(cfg.pair));
    if (drained) fail("DRAINED set while the entry's reports are held back");
    wait_cycles(100);
  end

  // the reports arrive, the pair takes its position and drains it
  u_session.report_latency = 40;
  foreach (u_session.pending[i]) u_session.pending[i].due = now;
  drained = 0;
  while (!drained && reads < 4000) begin
    check_drained_read(cfg.pair, "after the reports", drained);
    cover_hit("exit_pending_not_drained", !drained && pair_has_live_order(cfg.pair) &&
                                         pair_decisions(cfg.pair, next_epoch - 1) >= 2);
    reads++;
  end
  if (!drained) fail($sformatf("pair %0d did not drain after its reports", cfg.pair));
  cover_hit("drained_when_flat", drained);

  // a structural change is accepted once the pair is drained
  cfg.beta = 6144;
  write_pair_field(cfg, PAIR_BETA, 16'(cfg.beta));
  commit();
  cover_hit("struct_commit_accepted", commits[commits.size()-1].accepted);
  apb_write(REG_DRAIN_REQ + 4 * (cfg.pair / 32), 32'h0);
  finish_case();
  cover_bursts();
  expect_cover("pending_not_drained", 10);
  expect_cover("exit_pending_not_drained");
  expect_cover("drained_when_flat");
  expect_cover("struct_commit_accepted");
  expect_cover("action_3");
endtask

// Pair 2 of main_path trades in rounds 1 and 4. Its k changes before round
// 1, and its beta after round 1 once it is drained, which reseeds it.
task automatic test_k_beta_change();
  tb_pair_cfg cfg;
  logic [APB_DW-1:0] data;
  epoch_t k_epoch;
  epoch_t beta_epoch;
  bring_up("main_path");
  cfg = stim.pair[2];
  start_traffic();
  while (u_session.bursts_seen < 2) @(posedge clk);

  // k: mean and variance carry over
  cfg.k = cfg.k + 2;
  write_pair_field(cfg, PAIR_K, cfg.k);
  k_epoch = next_epoch;
  commit();
  while (pair_decisions(cfg.pair, k_epoch) < 2 && !(u_feed_a.idle() && u_feed_b.idle()))
    @(posedge clk);
  while (!u_session.quiet()) @(posedge clk);

  // beta: drained first, then the pair warms up again
  apb_write(REG_DRAIN_REQ + 4 * (cfg.pair / 32), 32'h1 << (cfg.pair % 32));
  poll(REG_DRAINED + 4 * (cfg.pair / 32), 32'h1 << (cfg.pair % 32), 32'h1 << (cfg.pair % 32),
       "drain before the beta change", data);
  cfg.beta = cfg.beta - 2048;
  write_pair_field(cfg, PAIR_BETA, 16'(cfg.beta));
  beta_epoch = next_epoch;
  commit();
  apb_write(REG_DRAIN_REQ + 4 * (cfg.pair / 32), 32'h0);
  finish_case();
  $display("INFO pair %0d decisions under the k epoch %0d, under the beta epoch %0d", cfg.pair,
           pair_decisions(cfg.pair, k_epoch), pair_decisions(cfg.pair, beta_epoch));
  cover_hit("decision_after_k", pair_decisions(cfg.pair, k_epoch) != 0);
  cover_hit("decision_after_beta", pair_decisions(cfg.pair, beta_epoch) != 0);
  expect_cover("decision_after_k");
  expect_cover("decision_after_beta");
endtask

// Line A's copy fails FCS with the trigger as its first message, and B's
// copy, replayed, must decide as a first good copy would have
task automatic test_tie_fcs_early();
  int unsigned bad_packets = 0;
  bring_up("tie_fcs_early");
  start_traffic();
  finish_case();
  foreach (stim.frame[0][f]) if (stim.frame[0][f].kind == "fcs") bad_packets++;
  cover_bursts();
  cover_replay();
  expect_cover("burst_aborted", bad_packets);
  expect_cover("resent_after_abort", bad_packets);
endtask

// Bursts of each packet, as the session engine closed them
function automatic void bursts_of(seq_t seq, output int unsigned good, output int unsigned aborted);
  good = 0;
  aborted = 0;
  foreach (bursts[b]) begin
    if (bursts[b].flush || bursts[b].beat[0].rec.seq != seq) continue;
    if (bursts[b].abort) aborted++;
    else good++;
  end
endfunction

// A frame over the Ethernet maximum turns bad at its end, so the orders its
// trigger started are aborted; one at the maximum trades
task automatic test_long_frames();
  bring_up("long_frames");
  start_traffic();
  finish_case();
  foreach (stim.frame[0][f]) begin
    tb_frame frame = stim.frame[0][f];
    int unsigned good;
    int unsigned aborted;
    if (frame.count < 40) continue;
    bursts_of(frame.seq, good, aborted);
    if (frame.kind == "long") begin
      cover_hit("long_frame_aborted", aborted != 0);
      if (good != 0) fail($sformatf("packet %0d in a %0d-byte frame traded", frame.seq, frame.nbytes));
    end else begin
      cover_hit("max_frame_traded", good != 0);
      if (aborted != 0)
        fail($sformatf("packet %0d in a %0d-byte frame aborted", frame.seq, frame.nbytes));
    end
  end
  // each line counts its own long frames, as the capture marks them
  for (int line = 0; line < NUM_LINES; line++) begin
    longint unsigned counted;
    int unsigned sent = 0;
    foreach (stim.frame[line][f]) if (stim.frame[line][f].kind == "long") sent++;
    read_counter(line == 0 ? ST_A_LONG_FRAMES : ST_B_LONG_FRAMES, counted);
    cover_hit("long_frames_counted", counted == sent && sent != 0);
    if (counted != sent)
      fail($sformatf("line %0d: %0d long frames counted of %0d sent", line, counted, sent));
  end
  expect_cover("long_frame_aborted", 4);
  expect_cover("max_frame_traded", 2);
  expect_cover("long_frames_counted", 2);
endtask

// Each frame kind that turns bad after its trigger aborts the burst
task automatic test_abort_causes();
  bring_up("abort_causes");
  start_traffic();
  finish_case();
  foreach (stim.frame[0][f]) begin
    tb_frame frame = stim.frame[0][f];
    int unsigned good;
    int unsigned aborted;
    if (frame.good() || frame.count < 20) continue;
    bursts_of(frame.seq, good, aborted);
    cover_hit({"abort_", frame.kind}, aborted != 0);
    // line B's copy is still arriving when A's fails, so it is replayed and
    // then withdrawn in turn
    cover_hit("abort_withdrawn_replay", aborted >= 2);
    if (good != 0) fail($sformatf("packet %0d traded although both copies were bad", frame.seq));
  end
  expect_cover("abort_trunc");
  expect_cover("abort_udp_len");
  expect_cover("abort_count");
  expect_cover("abort_mac_err");
  expect_cover("abort_fcs");
  expect_cover("abort_withdrawn_replay", 5);
endtask

// The reader holds i_log_tready low through the whole run. The first record
// starts on the port as soon as it is written and is never overwritten, and
// the ring keeps the last LOG_DEPTH of the others.
localparam int unsigned LOG_HELD_STARTED = 1;

localparam int unsigned LOG_LEVEL_RESET = 128;

task automatic test_log_overflow();
  int unsigned made;
  bit level_seen = 0;
  logic [APB_DW-1:0] data;
  bring_up("log_overflow");
  u_log.ready_mode = 1;
  u_log.ready_value = 0;
  start_traffic();
  while (!(u_feed_a.idle() && u_feed_b.idle())) begin
    @(posedge clk);
    if (!level_seen && model.log_out.size() > LOG_HELD_STARTED + LOG_LEVEL_RESET) begin
      level_seen = 1;
      model.log_level_reached();
    end
  end
  wait_cycles(3000);
  made = model.log_out.size();

  // a full ring with the port held, and the fill interrupt
  apb_read(REG_LOG_FILL, data);
  cover_hit("log_fill_full", data == LOG_DEPTH);
  if (made > LOG_DEPTH + LOG_HELD_STARTED && data != LOG_DEPTH)
    fail($sformatf("LOG_FILL reads %0d with %0d records made and one on the port", data, made));
  apb_read(REG_IRQ_STATUS, data);
  cover_hit("log_level_irq", data[IRQ_LOG_LEVEL]);
  cover_hit("log_ring_overflowed", made > LOG_DEPTH + LOG_HELD_STARTED);
  log_loss_expected = made > LOG_DEPTH + LOG_HELD_STARTED ? made - LOG_DEPTH - LOG_HELD_STARTED : 0;
  $display("INFO %0d records made with the log port held, %0d expected overwritten", made,
           log_loss_expected);
  u_log.ready_mode = 0;
  finish_case();
  expect_cover("log_ring_overflowed");
  expect_cover("log_fill_full");
  expect_cover("log_level_irq");
endtask

// Reset with a record half read, then every port is used in the first cycle
// after it, the log reader included
task automatic test_log_reset();
  cycle_t release_cycle;
  cycle_t limit;
  longint unsigned now_value;
  logic [APB_DW-1:0] now_low;
  logic [APB_DW-1:0] now_high;
  cycle_t now_done;
  bring_up("reset_traffic");
  u_log.ready_mode = 1;
  u_log.ready_value = 0;
  start_traffic();
  while (u_session.bursts_seen < 2) @(posedge clk);
  limit = now + 20000;
  while (!log_tvalid && now < limit) @(posedge clk);

  // three beats of a record, then the reset
  u_log.ready_value = 1;
  repeat (3) begin
    @(posedge clk);
    while (!(log_tvalid && log_tready) && now < limit) @(posedge clk);
  end
  u_log.ready_value = 0;
  wait_cycles(2);
  cover_hit("log_reset_mid_record", u_log.beats.size() != 0);
  u_log.ready_value = 1;
  reset_dut(600);

  // the reader is ready from the first cycle after reset, and no record
  // can exist yet
  release_cycle = reset_end_cycle + 1;
  while (now <= release_cycle + 16) begin
    @(posedge clk);
    if (now == release_cycle) cover_hit("log_ready_first_cycle", log_tready);
    if (log_tvalid) fail("o_log_tvalid high in the first cycles after reset");
  end
  cover_hit("log_cut_by_reset", u_log.cut_by_reset != 0);

  // the monitor's time counts from the first cycle after reset, and a read
  // returns it as of its first access cycle, one wait state before pready
  apb_read(REG_MON_NOW, now_low);
  now_done = u_apb.last_done;
  apb_read(REG_MON_NOW + 4, now_high);
  now_value = {now_high, now_low};
  if (now_value != now_done - 1 - release_cycle)
    fail($sformatf("MON_NOW reads %0d, first access cycle %0d after reset", now_value,
                   now_done - 1 - release_cycle));
  u_log.ready_mode = 0;
  wait_init();
  configure();
  reload_positions();
  kill_clear();
  finish_case();
  expect_cover("log_reset_mid_record");
  expect_cover("log_cut_by_reset");
  expect_cover("log_ready_first_cycle");
endtask

// Integrity monitor trips. The monitor case sends one trigger a round with
// quiet time around it. In the first round the stage's window or map row
// holds a value just inside what the spec gives for the stage (COMPARE
// eight cycles after ESTIMATE, BEAT one after ORDER), which must pass. In the
// second round a value just outside it must trip on the trigger's first
// event at the stage, kill the burst, and latch the expected cause. The
// reset value is then restored and the remaining rounds run clean.
localparam int unsigned MON_TRIGGER_COUNT = 23;
localparam int unsigned MON_KILL_LAT = 10;
localparam int unsigned MON_KILL_SLACK = 8;

function automatic logic [APB_AW-1:0] mon_reg(stage_e stage, bit map_row);
  return (map_row ? REG_MON_MAP : REG_MON_WIN) + 4 * stage;
endfunction

task automatic wait_until(cycle_t cycle);
  while (now < cycle) @(posedge clk);
endtask

// Fan-out lane of a pair on its leg a slot, from the stimulus
function automatic int unsigned lane_of_pair(int unsigned pair);
  foreach (stim.pair[p])
    if (stim.pair[p].pair == pair)
      foreach (stim.fanout_pair[i])
        if (stim.fanout_pair[i] == pair && stim.fanout_slot[i] == stim.pair[p].slot_a)
          return stim.fanout_lane[i];
  return 0;
endfunction

task automatic test_mon_window(string name, stage_e stage, bit map_row, logic [31:0] pass_value,
                               logic [31:0] trip_value, vio_e kind);
  tb_frame triggers[$];
  tb_frame trigger;
  cycle_t base;
  int unsigned rises;
  logic [APB_DW-1:0] data;
  logic [APB_DW-1:0] cause;
  logic [APB_DW-1:0] reset_value;
  longint unsigned ts_prev;
  longint unsigned ts_event;
  cycle_t release_cycle;
  msg_tag_t tag;
  int unsigned lanes;
  int unsigned first_lane;
  int unsigned trips;
  tb_burst cut = null;
  int unsigned groups = 0;

  bring_up("monitor");
  base = now + 20;
  release_cycle = reset_end_cycle + 1;
  foreach (stim.frame[0][f]) if (stim.frame[0][f].count == MON_TRIGGER_COUNT) triggers.push_back(stim.frame[0][f]);
  if (triggers.size() < 3) begin
    fail($sformatf("%s: the monitor case has %0d trigger rounds", name, triggers.size()));
    return;
  end
  reset_value = map_row ? model.mon_map[stage] : model.mon_win[stage];
  start_traffic();

  // round 0: just inside
  wait_until(base + triggers[0].at - 3000);
  apb_write(mon_reg(stage, map_row), pass_value);
  rises = kill_rises;
  wait_until(base + triggers[1].at - 3000);
  cover_hit("mon_inside_no_trip", kill_rises == rises && !kill);
  if (kill_rises != rises) fail($sformatf("%s: the monitor tripped at 0x%08x", name, pass_value));
  apb_read(REG_MON_CAUSE, data);

  // round 1: just outside
  apb_write(mon_reg(stage, map_row), trip_value);
  trigger = triggers[1];
  while (trigger.word_cycle.size() == 0) @(posedge clk);
  while (kill_rises == rises && now < trigger.start_cycle + 3000) @(posedge clk);
  apb_write(mon_reg(stage, map_row), reset_value);
  if (kill_rises == rises) begin
    fail($sformatf("%s: no trip at 0x%08x", name, trip_value));
    finish_case();
    return;
  end
  model.mon_trip(kill_rise_cycle, 0);

  // the cause, against the trigger's tag and the spec's stage timing
  if (!model.message_tag(trigger.seq, trigger.mark_idx[0], tag, lanes, first_lane))
    fail($sformatf("%s: the model saw no tag for packet %0d message %0d", name, trigger.seq,
                   trigger.mark_idx[0]));
  apb_read(REG_MON_CAUSE, cause);
  apb_read64(REG_MON_TS_PREV, ts_prev);
  apb_read64(REG_MON_TS_EVENT, ts_event);
  $display("INFO %s: cause 0x%05x, ts_prev %0d ts_event %0d, kill seen %0d cycles after ts_event",
           name, cause, ts_prev, ts_event, kill_rise_cycle - release_cycle - ts_event);
  cover_hit("mon_tripped");
  if (stage == STG_COMPARE) begin
    trips = lanes;
    if (cause[17:16] != 2'(first_lane))
      fail($sformatf("%s: cause lane %0d, the message's first lane is %0d", name, cause[17:16], first_lane));
    if (ts_event - ts_prev != 8)
      fail($sformatf("%s: COMPARE %0d cycles after ESTIMATE in the cause", name, ts_event - ts_prev));
  end
  if (cause[0] != 1'b1 || cause[3:1] != 3'(kind) || cause[7:4] != 4'(stage) || cause[14:8] != 7'(tag))
    fail($sformatf("%s: cause valid %0d kind %0d stage %0d tag %0d, expected kind %0d stage %0d tag %0d",
                   name, cause[0], cause[3:1], cause[7:4], cause[14:8], kind, stage, tag));
  if (kill_rise_cycle < release_cycle + ts_event + MON_KILL_LAT ||
      kill_rise_cycle > release_cycle + ts_event + MON_KILL_LAT + MON_KILL_SLACK)
    fail($sformatf("%s: o_kill rose %0d cycles after the violating event, the monitor requests it after %0d",
                   name, kill_rise_cycle - release_cycle - ts_event, MON_KILL_LAT));

  // the monitor and kill interrupts, against the model's
  apb_read(REG_IRQ_STATUS, data);
  cover_hit("mon_irq", data[IRQ_MONITOR]);

  // clear the cause and the kill switch, then the rest runs clean
  apb_write(REG_MON_CTRL, 32'h3);
  apb_read(REG_MON_CAUSE, data);
  kill_clear();
  finish_case(0, 1);

  // the trigger's burst, cut by the kill switch
  foreach (bursts[b]) if (!bursts[b].flush && bursts[b].beat[0].rec.seq == trigger.seq) cut = bursts[b];
  if (cut == null) begin
    fail($sformatf("%s: no burst for the trigger packet %0d", name, trigger.seq));
  end else begin
    tb_beat first = cut.beat[0];
    for (int i = 0; i + 1 < cut.beat.size(); i += 2) if (cut.beat[i].data != '0) groups++;
    cover_hit("mon_kill_cut_burst", cut.abort && cut.beat[cut.beat.size()-1].data == '0);
    if (stage != STG_COMPARE) begin
      trips = groups;
      if (cause[17:16] != 2'(lane_of_pair(first.rec.pair)))
        fail($sformatf("%s: cause lane %0d, the first group is pair %0d on lane %0d", name,
                       cause[17:16], first.rec.pair, lane_of_pair(first.rec.pair)));
      // the first beat is taken a cycle after the group leaves the queue
      if (stage == STG_BEAT && ts_event != first.cycle - release_cycle)
        fail($sformatf("%s: cause at %0d, first beat taken at %0d", name, ts_event,
                       first.cycle - release_cycle));
      if (stage == STG_ORDER && ts_event + 1 != first.cycle - release_cycle)
        fail($sformatf("%s: cause at %0d, first beat taken at %0d", name, ts_event,
                       first.cycle - release_cycle));
    end
  end
  model.set_counter(ST_MONITOR_TRIPS, trips);
  compare_counters();
  expect_cover("mon_inside_no_trip");
  expect_cover("mon_tripped");
  expect_cover("mon_kill_cut_burst");
  expect_cover("mon_irq");
endtask

// The log is disabled for the middle rounds of main_path: outcomes in that
// time write no record and take no serial, and the records already written
// still leave
task automatic test_log_disable();
  longint unsigned made_before;
  longint unsigned decided_before;
  bring_up("main_path");
  start_traffic();
  while (u_session.bursts_seen < 3) @(posedge clk);
  wait_cycles(200);
  apb_write(REG_LOG_CTRL, 32'h0);
  made_before = model.stat[ST_LOG_RECORDS];
  decided_before = model.stat[ST_DECISIONS];
  while (u_session.bursts_seen < 6) @(posedge clk);
  wait_cycles(200);
  cover_hit("log_disabled_outcomes", model.stat[ST_DECISIONS] > decided_before &&
                                     model.stat[ST_LOG_RECORDS] == made_before);
  apb_write(REG_LOG_CTRL, 32'h1);
  finish_case();
  expect_cover("log_disabled_outcomes");
endtask

// With ENABLE clear the monitor raises nothing, even with a COMPARE window
// that every trigger breaks, and the log still gets every stage
task automatic test_mon_disabled();
  int unsigned rises;
  bring_up("monitor");
  apb_write(REG_MON_CTRL, 32'h0);
  apb_write(mon_reg(STG_COMPARE, 0), {16'd7, 16'd0});
  rises = kill_rises;
  start_traffic();
  finish_case();
  cover_hit("mon_disabled_no_trip", kill_rises == rises && u_log.records_total != 0);
  if (kill_rises != rises) fail("the monitor tripped with ENABLE clear");
  expect_cover("mon_disabled_no_trip");
endtask

// Line-rate traffic with the order port held three times for longer than
// the monitor's tags take to come round; nothing may trip
localparam int unsigned HOLD_CYCLES = 8300;
localparam int unsigned HOLD_COUNT = 3;
localparam int unsigned HOLD_GAP = 1500;

task automatic test_hold_long();
  int unsigned rises;
  longint unsigned decided;
  bring_up("hold_long");
  rises = kill_rises;
  start_traffic();
  while (u_session.bursts_seen < 3) @(posedge clk);
  repeat (HOLD_COUNT) begin
    wait_cycles(HOLD_GAP);
    decided = model.stat[ST_DECISIONS];
    u_session.ready_mode = 2;
    u_session.ready_value = 0;
    wait_cycles(HOLD_CYCLES);
    cover_hit("hold_with_beat_waiting", ord_valid);
    cover_hit("decisions_during_hold", model.stat[ST_DECISIONS] > decided);
    if (u_feed_a.idle() || u_feed_b.idle()) fail("hold_long: the traffic ended inside a hold");
    u_session.ready_mode = 0;
  end
  finish_case();
  $display("INFO tags the model skipped because the builder held them: %0d", model.tags_skipped);
  $display("INFO longest wait of a release for the report pipe in the model: %0d cycles",
           model.release_wait_max);
  cover_hit("release_backlog", model.release_wait_max > ut_ref_pkg::REPORT_SPACING);
  cover_hit("no_kill_after_holds", kill_rises == rises && !kill);
  if (kill_rises != rises) fail($sformatf("hold_long: o_kill rose %0d times", kill_rises - rises));
  expect_cover("hold_with_beat_waiting", HOLD_COUNT);
  expect_cover("decisions_during_hold", HOLD_COUNT);
  expect_cover("release_backlog");
  expect_cover("no_kill_after_holds");
endtask

// Pair states as DRAINED shows them with every configured pair's drain
// requested, against the model, with no traffic left to act on the request
task automatic check_pair_states();
  logic [31:0] words[8];
  logic [APB_DW-1:0] data;
  int unsigned unknown = unknown_reads;
  foreach (words[w]) words[w] = '0;
  foreach (stim.pair[i]) words[stim.pair[i].pair / 32][stim.pair[i].pair % 32] = 1'b1;
  foreach (words[w]) if (words[w] != '0) apb_write(REG_DRAIN_REQ + 4 * w, words[w]);
  wait_cycles(10);
  foreach (words[w]) begin
    if (words[w] == '0) continue;
    apb_read(REG_DRAINED + 4 * w, data);
    cover_hit("pair_flat_at_end", (data & words[w]) != '0);
    cover_hit("pair_in_position_at_end", (data & words[w]) != words[w]);
    apb_write(REG_DRAIN_REQ + 4 * w, 32'h0);
  end
  if (unknown_reads != unknown) fail("DRAINED read at the end of the test had no model value");
endtask

// The session engine reports on every group of a burst from the cycle after
// the take of its last beat, filling or refusing entries and filling exits,
// and sends reports for orders that are not outstanding
task automatic test_reports_early();
  bring_up("reports_early");
  u_session.early = 1;
  start_traffic();
  finish_case();
  check_pair_states();
  foreach (bursts[b]) begin
    if (bursts[b].flush || bursts[b].abort || bursts[b].beat.size() < 6) continue;
    foreach (reports_cycle[r]) begin
      if (reports_cycle[r] != bursts[b].last_cycle + 1) continue;
      for (int i = 4; i + 1 < bursts[b].beat.size(); i += 2)
        cover_hit("report_on_late_member_next_cycle",
                  reports_sent[r].order_id == bursts[b].beat[i].rec.order_id);
    end
  end
  cover_hit("unmatched_reports", model.counter(ST_RPT_UNMATCHED) == u_session.unmatched_sent &&
                                 u_session.unmatched_sent != 0);
  if (model.counter(ST_RPT_UNMATCHED) != u_session.unmatched_sent)
    fail($sformatf("reports_early: %0d reports sent for orders not outstanding, the model counts %0d",
                   u_session.unmatched_sent, model.counter(ST_RPT_UNMATCHED)));
  cover_bursts();
  expect_cover("report_on_late_member_next_cycle");
  expect_cover("unmatched_reports");
  expect_cover("pair_flat_at_end");
  expect_cover("pair_in_position_at_end");
  expect_cover("action_2");
endtask

// Every entry takes its legs exactly to their limit, and the copy that
// decides it first fails FCS: the standby copy's replay must go out
task automatic test_replay_at_limit();
  int unsigned bad_packets = 0;
  bring_up("replay_at_limit");
  start_traffic();
  finish_case();
  foreach (stim.frame[0][f]) begin
    tb_frame frame = stim.frame[0][f];
    int unsigned good;
    int unsigned aborted;
    if (frame.kind != "fcs") continue;
    bad_packets++;
    bursts_of(frame.seq, good, aborted);
    foreach (bursts[b]) begin
      tb_beat beat;
      if (bursts[b].flush || bursts[b].abort || bursts[b].beat[0].rec.seq != frame.seq) continue;
      beat = bursts[b].beat[0];
      cover_hit("replay_sent_at_limit", aborted != 0 && limit_of.exists(beat.rec.inst_id) &&
                                        beat.rec.qty == limit_of[beat.rec.inst_id]);
    end
    if (good == 0) fail($sformatf("replay_at_limit: no order from the replay of packet %0d", frame.seq));
  end
  expect_cover("replay_sent_at_limit", bad_packets);
endtask

// The port is held from before each packet whose two copies both turn bad
// until after the next trigger, so the pair's second group ends bad while
// the first still waits for its outcome, and the pair must refuse the next
// entry until the first group's release record is free
localparam int unsigned WAIT_LEAD = 100;
localparam int unsigned WAIT_AFTER = 300;

task automatic test_release_wait(string name);
  cycle_t base;
  seq_t ignored[$];
  int unsigned refused;
  bring_up(name);
  base = now + 20;
  start_traffic();
  foreach (stim.frame[0][f]) begin
    tb_frame next;
    if (stim.frame[0][f].kind != "fcs" || f + 1 >= stim.frame[0].size()) continue;
    next = stim.frame[0][f+1];
    wait_until(base + stim.frame[0][f].at - WAIT_LEAD);
    u_session.ready_mode = 2;
    u_session.ready_value = 0;
    while (next.word_cycle.size() != next.word.size()) @(posedge clk);
    wait_until(next.end_cycle + WAIT_AFTER);
    cover_hit("bad_group_held", ord_valid);
    u_session.ready_mode = 0;
    ignored.push_back(next.seq);
  end
  refused = model.entries_refused_waiting;
  finish_case();
  foreach (ignored[i]) begin
    int unsigned good;
    int unsigned aborted;
    bursts_of(ignored[i], good, aborted);
    if (good + aborted != 0) fail($sformatf("%s: packet %0d traded while the pair waited", name, ignored[i]));
  end
  cover_hit("entry_refused_waiting", refused >= ignored.size());
  $display("INFO release record waits %0d, entries refused while waiting %0d", model.record_waits, refused);
  expect_cover("bad_group_held", 2);
  expect_cover("entry_refused_waiting");
endtask

// Each bad frame on line A is followed at the minimum gap by a good frame of
// the same sequence on the same line. The bad frame must have passed the
// stated number of groups, and the first group of the next frame's first
// message must leave within the target although risk is taking the bad
// frame's reservations back.
function automatic void check_behind_bad(string name, int unsigned groups);
  foreach (stim.frame[0][f]) begin
    tb_frame bad = stim.frame[0][f];
    tb_frame next;
    logic [SEQ_W+MSG_IDX_W-1:0] key;
    tb_beat first = null;
    int unsigned passed = 0;
    if (bad.kind != "fcs" || f + 1 >= stim.frame[0].size()) continue;
    next = stim.frame[0][f+1];
    if (next.seq != bad.seq || !next.good())
      fail($sformatf("%s: the frame behind the bad frame of packet %0d is not its good copy", name,
                     bad.seq));
    if (next.start_cycle != bad.end_cycle + IFG_WORDS + 1)
      fail($sformatf("%s: %0d idle cycles behind the bad frame of packet %0d, the gap is %0d", name,
                     next.start_cycle - bad.end_cycle - 1, bad.seq, IFG_WORDS));

    foreach (bursts[b]) begin
      if (bursts[b].flush || bursts[b].beat[0].rec.seq != bad.seq) continue;
      if (bursts[b].abort) begin
        passed += bursts[b].beat.size() / 2;
        continue;
      end
      for (int i = 0; i + 1 < bursts[b].beat.size() && first == null; i += 2)
        if (bursts[b].beat[i].rec.msg_idx == 0) first = bursts[b].beat[i];
    end
    cover_hit("bad_frame_passed_groups", passed == groups);
    if (passed != groups)
      fail($sformatf("%s: the bad frame of packet %0d passed %0d groups, the test needs %0d", name,
                     bad.seq, passed, groups));

    key = msg_key(bad.seq, 0);
    if (replayed_copy(key))
      fail($sformatf("%s: packet %0d behind its bad frame is taken as a replay", name, bad.seq));
    if (first == null) begin
      fail($sformatf("%s: no group from the first message behind the bad frame of packet %0d", name,
                     bad.seq));
      continue;
    end
    if (first.ready_low_at >= good_decisive_cycle[key])
      fail($sformatf("%s: the port was not ready behind the bad frame of packet %0d", name, bad.seq));
    $display("INFO %s: bad frame of packet %0d (%0d groups) ends at %0d, the next decisive byte at %0d, its first group at %0d (%0d cycles)",
             name, bad.seq, passed, bad.end_cycle, good_decisive_cycle[key], first.cycle,
             first.cycle - good_decisive_cycle[key]);
    cover_hit("group_behind_bad_frame");
    if (first.cycle - good_decisive_cycle[key] > LATENCY_TARGET)
      fail($sformatf("%s: first group behind the bad frame of packet %0d left %0d cycles after its decisive byte, target %0d",
                     name, bad.seq, first.cycle - good_decisive_cycle[key], LATENCY_TARGET));
  end
endfunction

task automatic test_behind_bad(string name, int unsigned groups);
  longint unsigned queue_rejects;
  bring_up(name);
  start_traffic();
  finish_case();
  check_behind_bad(name, groups);
  read_counter(ST_REJ_RISK_QUEUE, queue_rejects);
  if (queue_rejects != 0)
    fail($sformatf("%s: %0d decisions rejected with REJ_RISK_QUEUE", name, queue_rejects));
  check_latency_target();
  expect_cover("bad_frame_passed_groups", 4);
  expect_cover("group_behind_bad_frame", 4);
endtask

// Signals that land on the cycle a session report lets their pair decide.
// Pairs 0 and 1 enter on one trigger, on lanes 0 and 1 of slot 0, and the
// test sends their reports itself. Each round it reads where the exit
// trigger's ask price is on the port, works out from the latencies of the
// specification when pair 0's exit signal reaches the FSM, and times the
// pairs' last reports so that pair 0 decides in the first cycle its report
// allows and pair 1, a cycle later, is ignored in the last cycle it is still
// pending. A report effect, an arbiter token or a replay start one cycle off,
// in the design or in the model, changes the exit orders.

function automatic tb_frame frame_of(int unsigned line, seq_t seq);
  foreach (stim.frame[line][f]) if (stim.frame[line][f].seq == seq) return stim.frame[line][f];
  return null;
endfunction

task automatic wait_scheduled(tb_frame frame);
  while (frame.word_cycle.size() != frame.word.size()) @(posedge clk);
endtask

function automatic tb_burst good_burst_of(seq_t seq);
  foreach (bursts[b])
    if (!bursts[b].flush && !bursts[b].abort && bursts[b].beat[0].rec.seq == seq) return bursts[b];
  return null;
endfunction

function automatic cycle_t report_taken(order_id_t id, int unsigned leg);
  foreach (reports_sent[r])
    if (reports_sent[r].order_id == id && rpt_leg(reports_sent[r]) == leg) return reports_cycle[r];
  return 0;
endfunction

function automatic cycle_t decisive_of(tb_frame frame);
  return frame.word_cycle[frame.mark_offset[0] / 4];
endfunction

// Cycle in which pair 0's exit signal reaches the FSM, from the frames that
// carry the round's exit packet, or 0 when the capture does not set up the
// case it was made for
task automatic probe_signal_cycle(string name, probe_e kind, int unsigned round_index,
                                  output cycle_t at);
  seq_t seq = stim.get($sformatf("probe_seq_%0d", round_index));
  tb_frame live = frame_of(0, seq);
  tb_frame standby = frame_of(1, seq);
  at = 0;
  if (live == null || standby == null || live.mark_idx.size() == 0 || live.mark_idx[0] != 0) begin
    fail($sformatf("%s: round %0d has no exit packet with its trigger first", name, round_index));
    return;
  end
  wait_scheduled(live);
  wait_scheduled(standby);
  case (kind)
    PROBE_LIVE: at = decisive_of(live) + LIVE_TOK_LAT + TOK_TO_FSM;
    PROBE_CAUGHT_UP: begin
      // B's header is captured by A's verdict v, and its first field comes
      // no earlier than v, so the replay picked in v + 1 waits for it
      cycle_t verdict = live.end_cycle + 1;
      if (live.good() || standby.word_cycle[COUNT_WORD] + 1 > verdict ||
          standby.word_cycle[FIRST_FIELD_WORD] + 1 < verdict) begin
        fail($sformatf("%s: round %0d: line B's header at %0d and first field at %0d do not bracket line A's verdict at %0d",
                       name, round_index, standby.word_cycle[COUNT_WORD] + 1,
                       standby.word_cycle[FIRST_FIELD_WORD] + 1, verdict));
        return;
      end
      at = decisive_of(standby) + 1 + CAUGHT_UP_LAT + TOK_TO_FSM;
    end
    default: begin
      // A's copy of the packet before fails with its verdict in v. B's copy
      // is picked in v + 1 and sends its start in that slot, its words in the
      // next slots and its end in the slot after them, so the forwarder is
      // idle again in v + words + 3. B's header of this packet arrives then,
      // while A's copy waits at the head of A's queue. The pick of A's copy
      // finds the slot taken by the commit, so its start goes in the next
      // slot and its first word in the one after.
      tb_frame earlier = frame_of(0, stim.get($sformatf("probe_before_seq_%0d", round_index)));
      cycle_t idle_cycle;
      if (earlier == null || earlier.good() || earlier.mark_idx.size() != earlier.count) begin
        fail($sformatf("%s: round %0d: no bad copy of BBOs ahead of the exit packet", name,
                       round_index));
        return;
      end
      wait_scheduled(earlier);
      idle_cycle = earlier.end_cycle + 1 + BBO_FIELDS * earlier.count + 3;
      if (standby.word_cycle[COUNT_WORD] + 1 != idle_cycle || live.end_cycle >= idle_cycle) begin
        fail($sformatf("%s: round %0d: line B's header at %0d, the forwarder idle at %0d, line A's copy ends at %0d",
                       name, round_index, standby.word_cycle[COUNT_WORD] + 1, idle_cycle,
                       live.end_cycle));
        return;
      end
      probe_idle_cycle = idle_cycle;
      at = idle_cycle + 2 + ASK_FIELD + 1 + TOK_TO_FSM;
    end
  endcase
endtask

task automatic probe_round(string name, probe_e kind, int unsigned round_index);
  seq_t entry_seq = stim.get($sformatf("probe_entry_seq_%0d", round_index));
  seq_t exit_seq = stim.get($sformatf("probe_seq_%0d", round_index));
  tb_burst entry = null;
  tb_burst exit_burst = null;
  order_id_t id[2];
  int unsigned qty[2][2];
  cycle_t signal_at;
  cycle_t taken[2];
  cycle_t limit = now + PROBE_WAIT;
  bit other_pair = 0;

  // both pairs enter, and their first legs are filled at once
  while (entry == null && now < limit) begin
    @(posedge clk);
    entry = good_burst_of(entry_seq);
  end
  if (entry == null || entry.beat.size() != 4 || entry.beat[0].rec.pair != 0 ||
      entry.beat[2].rec.pair != 1) begin
    fail($sformatf("%s: round %0d: the entry packet %0d did not send one group of pair 0 and one of pair 1",
                   name, round_index, entry_seq));
    return;
  end
  for (int p = 0; p < 2; p++) begin
    id[p] = entry.beat[2*p].rec.order_id;
    qty[p][0] = entry.beat[2*p].rec.qty;
    qty[p][1] = entry.beat[2*p+1].rec.qty;
    u_session.push_report(now, id[p], 0, qty[p][0], 1, 0);
  end

  // the last reports, processed 9 cycles before pair 0's signal and 8
  // before pair 1's
  probe_signal_cycle(name, kind, round_index, signal_at);
  if (signal_at == 0) return;
  taken[0] = signal_at - REPORT_EFFECT - 1;
  taken[1] = signal_at - REPORT_EFFECT + 1;
  if (now + 2 >= taken[0]) begin
    fail($sformatf("%s: round %0d: the exit signal at %0d is known only at %0d", name,
                   round_index, signal_at, now));
    return;
  end
  for (int p = 0; p < 2; p++) u_session.push_report(taken[p] - 1, id[p], 1, qty[p][1], 1, 0);

  // the COMMIT write completes in the idle cycle, so the token takes its slot
  if (kind == PROBE_SLOT_TAKEN) begin
    standby_packet[exit_seq] = 1;
    wait_until(probe_idle_cycle - 3);
    commit(0);
    cover_hit("commit_in_idle_cycle", u_apb.last_done == probe_idle_cycle);
    if (u_apb.last_done != probe_idle_cycle)
      fail($sformatf("%s: round %0d: COMMIT write completed at %0d, the idle cycle is %0d", name,
                     round_index, u_apb.last_done, probe_idle_cycle));
    finish_commit();
  end

  while (exit_burst == null && now < limit + PROBE_WAIT) begin
    @(posedge clk);
    exit_burst = good_burst_of(exit_seq);
  end
  for (int p = 0; p < 2; p++) begin
    if (report_taken(id[p], 1) != taken[p])
      fail($sformatf("%s: round %0d: pair %0d's last report taken at %0d, the test needs %0d", name,
                     round_index, p, report_taken(id[p], 1), taken[p]));
  end
  if (exit_burst == null) begin
    fail($sformatf("%s: round %0d: no exit order from packet %0d, whose signal reached pair 0 in the first cycle its report allowed (%0d)",
                   name, round_index, exit_seq, signal_at));
    return;
  end
  for (int i = 0; i + 1 < exit_burst.beat.size(); i += 2)
    if (exit_burst.beat[i].rec.pair != 0) other_pair = 1;
  if (exit_burst.beat[0].rec.pair != 0 || exit_burst.beat[0].rec.action != ACT_EXIT) begin
    fail($sformatf("%s: round %0d: packet %0d's first order is not pair 0's exit: %s", name,
                   round_index, exit_seq, rec_str(exit_burst.beat[0].rec)));
  end else begin
    cover_hit("probe_first_free_cycle");
    if (exit_burst.beat[0].cycle != signal_at + FSM_TO_BEAT)
      fail($sformatf("%s: round %0d: pair 0's exit beat taken at %0d, its signal at %0d gives %0d",
                     name, round_index, exit_burst.beat[0].cycle, signal_at,
                     signal_at + FSM_TO_BEAT));
  end
  if (other_pair)
    fail($sformatf("%s: round %0d: pair 1 decided on packet %0d in the last cycle it was pending (%0d)",
                   name, round_index, exit_seq, signal_at + 1));
  else cover_hit("probe_last_pending_cycle");
endtask

task automatic test_probe(string name, probe_e kind);
  bring_up(name);
  u_session.default_policy = u_session.POL_FILL;
  for (int r = 0; r < PROBE_ROUNDS; r++)
    u_session.policy_queue = {u_session.policy_queue, u_session.POL_SILENT, u_session.POL_SILENT,
                              u_session.POL_FILL, u_session.POL_FILL};
  start_traffic();
  for (int r = 0; r < PROBE_ROUNDS; r++) probe_round(name, kind, r);
  finish_case();
  $display("INFO model arbiter: %0d picks with the slot taken, %0d live headers passed over, %0d replayed words sent as written",
           model.arb.picks_slot_taken, model.arb.live_passed_over, model.arb.caught_up_words);
  cover_hit("model_caught_up_words", model.arb.caught_up_words != 0);
  cover_hit("model_live_header_passed_over", model.arb.live_passed_over >= PROBE_ROUNDS);
  expect_cover("probe_first_free_cycle", PROBE_ROUNDS);
  expect_cover("probe_last_pending_cycle", PROBE_ROUNDS);
  if (kind == PROBE_CAUGHT_UP) expect_cover("model_caught_up_words");
  if (kind == PROBE_SLOT_TAKEN) begin
    expect_cover("commit_in_idle_cycle", PROBE_ROUNDS);
    expect_cover("model_live_header_passed_over");
  end
endtask

// ---------------------------------------------------------------------------
// Cooldown end
// ---------------------------------------------------------------------------

// The session engine refuses both legs of every group, so each round's entry
// leaves the pair in COOLDOWN. The test works out from the specification
// the scan visit v that ends that cooldown and loads the round's trigger
// packet so that its entry signal reaches the FSM in v - 1, v and v + 1 in
// rounds 0, 1 and 2. Signals see the pair FLAT only from v + 1, so only the
// last round may trade. The model must decide exactly so, which shows that
// the rounds straddle its boundary, and the design must match the model.
localparam int unsigned EDGE_ROUNDS = 3;
// A report processed in s holds back its pair's next item until s + 9
localparam int unsigned REPORT_HOLD = 9;

// Frames of one line from the packet with the given sequence number on, up to
// the packet with the other one (or to the end)
function automatic void edge_segment(int unsigned line, seq_t from, bit from_start, seq_t upto,
                                     bit to_end, output tb_frame frames[$]);
  bit taking = from_start;
  frames.delete();
  foreach (stim.frame[line][f]) begin
    tb_frame frame = stim.frame[line][f];
    if (!taking && frame.seq == from) taking = 1;
    if (taking && !to_end && frame.seq == upto) break;
    if (taking) frames.push_back(frame);
  end
endfunction

// Entries of the pair decided on a packet: the design's groups and the
// model's records
function automatic int unsigned edge_design_entries(int unsigned pair, seq_t seq);
  int unsigned count = 0;
  foreach (bursts[b]) begin
    if (bursts[b].flush) continue;
    for (int g = 0; g < bursts[b].groups(); g++) begin
      ord_rec_t rec = bursts[b].leg_rec(g, 0);
      if (rec.pair == pair && rec.seq == seq && (rec.action == ACT_ENTER_LONG || rec.action == ACT_ENTER_SHORT))
        count++;
    end
  end
  return count;
endfunction

function automatic int unsigned edge_model_entries(int unsigned pair, seq_t seq);
  int unsigned count = 0;
  foreach (model.log_out[i])
    if (model.log_out[i].pair == pair && model.log_out[i].seq == seq &&
        (model.log_out[i].action == ACT_ENTER_LONG || model.log_out[i].action == ACT_ENTER_SHORT))
      count++;
  return count;
endfunction

task automatic test_cooldown_edge();
  int unsigned pair;
  int unsigned cooldown;
  cycle_t first_cycle;
  seq_t trigger[EDGE_ROUNDS];
  cycle_t signal_at[EDGE_ROUNDS];
  tb_frame frames[$];

  bring_up("cooldown_edge");
  pair = stim.get("edge_pair");
  cooldown = stim.get("edge_cooldown");
  for (int r = 0; r < EDGE_ROUNDS; r++) trigger[r] = stim.get($sformatf("edge_seq_%0d", r));
  u_session.default_policy = u_session.POL_REJECT_BOTH;
  // cycle 0 of the scan, the first cycle after reset with i_rst_n high
  first_cycle = reset_end_cycle + 1;

  // everything ahead of the first trigger keeps the capture's timing
  for (int line = 0; line < 2; line++) begin
    edge_segment(line, 0, 1, trigger[0], 0, frames);
    if (line == 0) u_feed_a.load(frames, now + 20);
    else u_feed_b.load(frames, now + 20);
  end

  for (int r = 0; r < EDGE_ROUNDS; r++) begin
    seq_t entry_seq = stim.get($sformatf("edge_entry_seq_%0d", r));
    tb_burst entry = null;
    tb_frame live;
    order_id_t id;
    cycle_t limit = now + PROBE_WAIT;
    cycle_t taken[2];
    cycle_t processed;
    cycle_t cooling;
    cycle_t visit;
    cycle_t lead;

    // the round's entry, refused on both legs by the session engine
    while (entry == null && now < limit) begin
      @(posedge clk);
      entry = good_burst_of(entry_seq);
    end
    if (entry == null || entry.beat.size() != 2 || entry.beat[0].rec.pair != pair ||
        (entry.beat[0].rec.action != ACT_ENTER_LONG && entry.beat[0].rec.action != ACT_ENTER_SHORT)) begin
      fail($sformatf("cooldown_edge: round %0d: packet %0d did not send one entry of pair %0d", r,
                     entry_seq, pair));
      return;
    end
    id = entry.beat[0].rec.order_id;
    taken = '{0, 0};
    while ((taken[0] == 0 || taken[1] == 0) && now < limit) begin
      @(posedge clk);
      for (int leg = 0; leg < 2; leg++) taken[leg] = report_taken(id, leg);
    end
    if (taken[0] == 0 || taken[1] == 0) begin
      fail($sformatf("cooldown_edge: round %0d: the refusals of order %08h were not taken", r, id));
      return;
    end

    // the cooldown's first cycle, its starting visit and its ending visit
    if (taken[0] > taken[1]) taken = '{taken[1], taken[0]};
    processed = taken[1] + 1;
    if (processed < taken[0] + 1 + REPORT_HOLD) processed = taken[0] + 1 + REPORT_HOLD;
    cooling = processed + REPORT_EFFECT;
    visit = cooling + (pair + 1 + NUM_PAIRS - (cooling - first_cycle) % NUM_PAIRS) % NUM_PAIRS;
    visit += NUM_PAIRS * ((cooldown + NUM_PAIRS - 1) / NUM_PAIRS);
    signal_at[r] = visit + r - 1;

    // the trigger and the rest of the round, moved so that the trigger's
    // first message reaches the FSM in the chosen cycle
    while (u_feed_a.queue.size() != 0 || u_feed_b.queue.size() != 0) @(posedge clk);
    edge_segment(0, trigger[r], 0, r + 1 < EDGE_ROUNDS ? trigger[r + 1] : 0, r + 1 == EDGE_ROUNDS,
                 frames);
    live = frames[0];
    lead = LIVE_TOK_LAT + TOK_TO_FSM + live.at + live.ifg + 1 + live.mark_offset[0] / 4;
    if (signal_at[r] < now + 2 + lead - live.at || live.mark_idx.size() == 0 || live.mark_idx[0] != 0) begin
      fail($sformatf("cooldown_edge: round %0d: the trigger cannot reach the FSM in cycle %0d from cycle %0d",
                     r, signal_at[r], now));
      return;
    end
    u_feed_a.load(frames, signal_at[r] - lead);
    edge_segment(1, trigger[r], 0, r + 1 < EDGE_ROUNDS ? trigger[r + 1] : 0, r + 1 == EDGE_ROUNDS,
                 frames);
    u_feed_b.load(frames, signal_at[r] - lead);
    wait_scheduled(live);
    if (decisive_of(live) + LIVE_TOK_LAT + TOK_TO_FSM != signal_at[r])
      fail($sformatf("cooldown_edge: round %0d: the trigger reaches the FSM in %0d, the test needs %0d",
                     r, decisive_of(live) + LIVE_TOK_LAT + TOK_TO_FSM, signal_at[r]));
    $display("INFO cooldown_edge: round %0d: refusals taken in %0d and %0d, COOLDOWN from %0d, cooldown ends at the visit in %0d, trigger at the FSM in %0d",
             r, taken[0], taken[1], cooling, visit, signal_at[r]);
  end

  wait_quiet();
  for (int r = 0; r < EDGE_ROUNDS; r++) begin
    int unsigned expected = r + 1 == EDGE_ROUNDS ? 1 : 0;
    int unsigned in_model = edge_model_entries(pair, trigger[r]);
    int unsigned in_design = edge_design_entries(pair, trigger[r]);
    if (in_model != expected)
      fail($sformatf("cooldown_edge: round %0d: the model takes %0d entries on packet %0d with the signal in cycle %0d, the boundary needs %0d",
                     r, in_model, trigger[r], signal_at[r], expected));
    else cover_hit(expected ? "edge_first_flat_cycle" : "edge_last_cooldown_cycles");
    if (in_design != in_model)
      fail($sformatf("cooldown_edge: round %0d: the design sent %0d entries on packet %0d with the signal in cycle %0d, the model %0d",
                     r, in_design, trigger[r], signal_at[r], in_model));
  end
  finish_case();
  expect_cover("edge_last_cooldown_cycles", EDGE_ROUNDS - 1);
  expect_cover("edge_first_flat_cycle");
endtask

// ---------------------------------------------------------------------------
// Baskets
// ---------------------------------------------------------------------------

// Every entry group has the leg count of its entry in the group's epoch and
// the sizes of that epoch on every leg, leg c included
function automatic void check_group_sizes();
  int unsigned checked = 0;
  foreach (bursts[b]) begin
    if (bursts[b].flush || bursts[b].abort) continue;
    for (int g = 0; g < bursts[b].groups(); g++) begin
      ord_rec_t rec = bursts[b].leg_rec(g, 0);
      int unsigned legs = bursts[b].group_legs[g];
      int unsigned want[NUM_LEGS];
      if (!basket_of.exists(rec.epoch) || !basket_of[rec.epoch].exists(rec.pair)) continue;
      if (legs != (basket_of[rec.epoch][rec.pair] ? 3 : 2)) begin
        fail($sformatf("entry %0d under epoch %0d sent a group of %0d legs, the epoch makes it a %s: %s",
                       rec.pair, rec.epoch, legs, basket_of[rec.epoch][rec.pair] ? "basket" : "pair",
                       rec_str(rec)));
        continue;
      end
      if (rec.action inside {ACT_EXIT, ACT_DRAIN_EXIT}) continue;
      want[0] = size_a_of[rec.epoch][rec.pair];
      want[1] = size_b_of[rec.epoch][rec.pair];
      want[2] = legs == 3 ? size_c_of[rec.epoch][rec.pair] : 0;
      for (int leg = 0; leg < legs; leg++)
        if (bursts[b].leg_rec(g, leg).qty != want[leg])
          fail($sformatf("entry %0d leg %0d size %0d, epoch %0d gives %0d: %s", rec.pair, leg,
                         bursts[b].leg_rec(g, leg).qty, rec.epoch, want[leg], rec_str(rec)));
      checked++;
    end
  end
  $display("INFO group sizes checked against their epochs: %0d entry groups", checked);
endfunction

// Reports on the legs of basket groups, in the order the block took them
function automatic void cover_basket_reports();
  bit basket_id[order_id_t];
  bit reported[order_id_t];
  foreach (bursts[b]) begin
    if (bursts[b].flush || bursts[b].abort) continue;
    for (int g = 0; g < bursts[b].groups(); g++)
      if (bursts[b].group_legs[g] == NUM_LEGS) basket_id[bursts[b].leg_rec(g, 0).order_id] = 1;
  end
  foreach (reports_sent[r]) begin
    rpt_t rpt = reports_sent[r];
    if (!basket_id.exists(rpt.order_id)) continue;
    if (!reported.exists(rpt.order_id)) begin
      reported[rpt.order_id] = 1;
      cover_hit("leg_c_reported_first", rpt_leg(rpt) == 2);
    end
    if (rpt_leg(rpt) != 2) continue;
    cover_hit("leg_c_filled", !rpt.reject && rpt.qty != 0);
    cover_hit("leg_c_partial", !rpt.reject && !rpt.final_rpt);
    cover_hit("leg_c_rejected", rpt.reject);
  end
endfunction

// Entries that sent a group on each message
function automatic void groups_by_message(output bit traded[logic [SEQ_W+MSG_IDX_W-1:0]][int unsigned]);
  foreach (bursts[b]) begin
    if (bursts[b].flush || bursts[b].abort) continue;
    for (int g = 0; g < bursts[b].groups(); g++) begin
      ord_rec_t rec = bursts[b].leg_rec(g, 0);
      traded[msg_key(rec.seq, rec.msg_idx)][rec.pair] = 1;
    end
  end
endfunction

// Next good group of an entry from burst index from on, entry or exit
task automatic wait_group(int unsigned pair, bit exit_group, inout int unsigned from,
                          output tb_burst burst, output int unsigned group, input cycle_t limit);
  burst = null;
  while (burst == null && now < limit) begin
    while (burst == null && from < bursts.size()) begin
      if (!bursts[from].flush && !bursts[from].abort)
        for (int g = 0; g < bursts[from].groups() && burst == null; g++) begin
          ord_rec_t rec = bursts[from].leg_rec(g, 0);
          if (rec.pair == pair && (rec.action inside {ACT_EXIT, ACT_DRAIN_EXIT}) == exit_group) begin
            burst = bursts[from];
            group = g;
          end
        end
      from++;
    end
    if (burst == null) @(posedge clk);
  end
endtask

task automatic finish_basket_case();
  finish_case();
  check_group_sizes();
  cover_bursts();
  cover_baskets();
  cover_basket_reports();
  foreach (stim.pair[i]) begin
    if (!stim.pair[i].basket) continue;
    read_basket_window(stim.pair[i], 1);
    cover_hit("basket_window_read");
  end
endtask

// Entries and exits of two baskets and a pair, every leg filled, in the
// report orders queued here: a to c, c first, partial fills, b first, and
// b, c, a with legs b and c partly filled
task automatic test_basket_entry_exit();
  report_plan_t plan;
  bring_up("basket_entry_exit");
  plan.order = '{1, 2, 0};
  plan.outcome = '{LEG_FILL, LEG_PARTIAL, LEG_PARTIAL};
  foreach (stim.pair[i]) u_session.plan_queue.push_back(plan);
  foreach (stim.pair[i])
    u_session.pair_policy[stim.pair[i].pair] = '{u_session.POL_FILL, u_session.POL_FILL_C_FIRST,
                                                 u_session.POL_PARTIAL, u_session.POL_FILL_B_FIRST,
                                                 u_session.POL_PLAN, u_session.POL_FILL_C_FIRST};
  start_traffic();
  finish_basket_case();
  expect_cover("basket_group", 4);
  expect_cover("basket_action_2", 2);
  expect_cover("leg_c_filled", 4);
  expect_cover("leg_c_reported_first");
  expect_cover("leg_c_partial");
  expect_cover("action_2");
endtask

// Basket 0's entries get leg c refused (in order, then first) and filled
// short, which leaves it legged, and its exits are filled
task automatic test_basket_leg_c_reject();
  longint unsigned legged;
  logic [APB_DW-1:0] data;
  bring_up("basket_leg_c_reject");
  apb_write(REG_IRQ_ENABLE, 32'(1 << IRQ_LEGGED));
  u_session.pair_policy[0] = '{u_session.POL_REJECT_C, u_session.POL_FILL,
                               u_session.POL_REJECT_C_FIRST, u_session.POL_FILL,
                               u_session.POL_SHORT_C, u_session.POL_FILL,
                               u_session.POL_REJECT_BOTH, u_session.POL_FILL};
  start_traffic();
  finish_basket_case();
  read_counter(ST_LEGGED, legged);
  apb_read(REG_IRQ_STATUS, data);
  cover_hit("basket_legged", legged != 0);
  cover_hit("legged_irq", data[IRQ_LEGGED]);
  foreach (bursts[b]) begin
    if (bursts[b].flush || bursts[b].abort) continue;
    for (int g = 0; g < bursts[b].groups(); g++)
      if (bursts[b].group_legs[g] == NUM_LEGS && bursts[b].leg_rec(g, 0).action == ACT_EXIT)
        cover_hit("exit_with_empty_leg_c", bursts[b].leg_rec(g, 2).qty == 0);
  end
  expect_cover("leg_c_rejected", 2);
  expect_cover("basket_legged");
  expect_cover("legged_irq");
  expect_cover("exit_with_empty_leg_c");
endtask

// Pair 1 and basket 2 trade on messages that reach basket 0 while its leg c
// is stale or halted, and basket 0 trades once leg c is fresh and open
task automatic test_basket_stale_c();
  bit traded[logic [SEQ_W+MSG_IDX_W-1:0]][int unsigned];
  int unsigned good;
  int unsigned aborted;
  longint unsigned expired;
  bring_up("basket_stale_c");
  start_traffic();
  finish_basket_case();
  groups_by_message(traded);
  foreach (traded[key]) begin
    cover_hit("stale_c_basket_held", (traded[key].exists(1) || traded[key].exists(2)) &&
                                     !traded[key].exists(0));
    cover_hit("basket_traded_with_fresh_c", traded[key].exists(0));
  end
  bursts_of(stim.get("gap_trigger_seq"), good, aborted);
  read_counter(ST_GAP_EXPIRED, expired);
  cover_hit("gap_expired", expired != 0);
  cover_hit("nothing_traded_after_gap_expiry", expired != 0 && good + aborted == 0);
  if (good + aborted != 0)
    fail($sformatf("basket_stale_c: packet %0d traded although only its trigger's instrument was fresh after the gap expired",
                   stim.get("gap_trigger_seq")));
  expect_cover("stale_c_basket_held", 3);
  expect_cover("basket_traded_with_fresh_c", 2);
  expect_cover("nothing_traded_after_gap_expiry");
endtask

// Two legs of one basket on one instrument, through one fan-out entry
task automatic test_basket_same_inst();
  bring_up("basket_same_inst");
  start_traffic();
  finish_basket_case();
  foreach (bursts[b]) begin
    if (bursts[b].flush || bursts[b].abort) continue;
    for (int g = 0; g < bursts[b].groups(); g++) begin
      if (bursts[b].group_legs[g] != NUM_LEGS) continue;
      cover_hit("legs_a_c_one_instrument", bursts[b].leg_rec(g, 0).inst_id == bursts[b].leg_rec(g, 2).inst_id);
      cover_hit("legs_b_c_one_instrument", bursts[b].leg_rec(g, 1).inst_id == bursts[b].leg_rec(g, 2).inst_id);
    end
  end
  expect_cover("legs_a_c_one_instrument", 2);
  expect_cover("legs_b_c_one_instrument", 2);
endtask

// Frames that turn bad after basket groups have gone out
task automatic test_basket_bad_frame();
  bring_up("basket_bad_frame");
  start_traffic();
  finish_basket_case();
  cover_replay();
  foreach (bursts[b]) begin
    bit basket_done = 0;
    if (bursts[b].flush || !bursts[b].abort) continue;
    for (int g = 0; g < bursts[b].groups(); g++)
      if (bursts[b].group_legs[g] == NUM_LEGS && g + 1 < bursts[b].groups()) basket_done = 1;
    cover_hit("abort_after_basket_group", basket_done);
    cover_hit("abort_long_after_start", bursts[b].last_cycle - bursts[b].first_cycle > 100);
  end
  expect_cover("basket_group_aborted", 2);
  expect_cover("abort_after_basket_group");
  expect_cover("abort_long_after_start");
  expect_cover("resent_after_abort");
endtask

// Phase one: instrument 5's limit admits leg c of one of the two baskets
// that share it. Phase two: that limit is raised and the gross limit lowered.
task automatic test_basket_limits();
  longint unsigned position_rejects;
  longint unsigned gross_rejects;
  cycle_t base;
  int unsigned slot_c;
  bit traded[logic [SEQ_W+MSG_IDX_W-1:0]][int unsigned];
  bring_up("basket_limits");
  slot_c = stim_slot_c(0);
  base = now + 20;
  start_traffic();
  wait_until(base + stim.get("phase_two_at"));
  read_counter(ST_REJ_POSITION, position_rejects);
  cover_hit("leg_c_position_reject", position_rejects != 0);
  apb_write(REG_LIMIT_SHADOW + 4 * slot_c, 32'(stim.get("phase_two_limit")));
  apb_write(REG_RISK_GROSS_LIMIT, 32'(stim.get("phase_two_gross")));
  commit();
  foreach (stim.inst_slot[i])
    if (stim.inst_slot[i] == slot_c) limit_of[stim.inst_id[i]] = stim.get("phase_two_limit");
  gross_limit = stim.get("phase_two_gross");
  finish_basket_case();
  read_counter(ST_REJ_GROSS, gross_rejects);
  cover_hit("gross_reject", gross_rejects != 0);
  groups_by_message(traded);
  foreach (bursts[b])
    if (!bursts[b].flush && !bursts[b].abort)
      for (int g = 0; g < bursts[b].groups(); g++) $display("INFO group %s", rec_str(bursts[b].leg_rec(g, 0)));
  foreach (traded[key]) begin
    cover_hit("limits_admit_some", traded[key].size() > 0 && traded[key].size() < 4);
    cover_hit("two_baskets_one_message", traded[key].exists(0) && traded[key].exists(1));
  end
  expect_cover("leg_c_position_reject");
  expect_cover("gross_reject");
  expect_cover("limits_admit_some", 4);
  expect_cover("two_baskets_one_message");
endtask

function automatic int unsigned stim_slot_c(int unsigned pair);
  foreach (stim.pair[i]) if (stim.pair[i].pair == pair) return stim.pair[i].slot_c;
  return 0;
endfunction

// Each entry of basket 0 is held without reports while the test commits a
// change, and the test then fills it. Round 0 commits new quantities and
// fills in full. Round 1 commits new quantities and a zero tolerance and
// fills leg c 2 lots short, inside the tolerance the group was decided
// with. Round 2 commits a wide tolerance and fills leg c 10 lots short,
// outside the zero tolerance the group was decided with.
localparam cycle_t PENDING_WAIT = 20000;

task automatic test_basket_commit_pending();
  tb_pair_cfg cfg;
  int unsigned from = 0;
  int unsigned shortfall[3] = '{0, 2, 10};
  bring_up("basket_commit_pending");
  cfg = stim.pair[0];
  u_session.default_policy = u_session.POL_SILENT;
  start_traffic();
  for (int round_index = 0; round_index < 3; round_index++) begin
    tb_burst burst;
    int unsigned group;
    order_id_t id;
    longint unsigned legged_before;
    longint unsigned legged_after;
    wait_group(cfg.pair, 0, from, burst, group, now + PENDING_WAIT);
    if (burst == null) begin
      fail($sformatf("basket_commit_pending: no entry of basket %0d in round %0d", cfg.pair, round_index));
      break;
    end
    id = burst.leg_rec(group, 0).order_id;
    wait_cycles(50);
    case (round_index)
      0: cfg.qty_a = 75;
      1: begin
        cfg.qty_a = 100;
        cfg.hedge_tol = 0;
      end
      default: cfg.hedge_tol = 50;
    endcase
    write_pair_field(cfg, PAIR_SIZE, cfg.qty_a);
    write_pair_field(cfg, PAIR_HEDGE_TOL, cfg.hedge_tol);
    commit();
    cover_hit("commit_while_basket_pending", u_session.legs.exists(id));
    read_counter(ST_LEGGED, legged_before);
    for (int leg = 0; leg < burst.group_legs[group]; leg++) begin
      int unsigned qty = burst.leg_rec(group, leg).qty;
      if (leg == 2) qty = qty - shortfall[round_index];
      u_session.push_report(now + 3 * leg, id, leg, qty, 1, 0);
    end
    while (u_session.legs.exists(id)) @(posedge clk);
    wait_cycles(100);
    read_counter(ST_LEGGED, legged_after);
    $display("INFO round %0d: %0d legs, quantities %0d/%0d/%0d, leg c short by %0d, legged count %0d to %0d",
             round_index, burst.group_legs[group], burst.leg_rec(group, 0).qty,
             burst.leg_rec(group, 1).qty,
             burst.group_legs[group] > 2 ? burst.leg_rec(group, 2).qty : 0, shortfall[round_index],
             legged_before, legged_after);
    if (round_index < 2) cover_hit("hedged_under_decided_config", legged_after == legged_before);
    else cover_hit("legged_under_decided_config", legged_after == legged_before + 1);

    // the exit, filled in full
    wait_group(cfg.pair, 1, from, burst, group, now + PENDING_WAIT);
    if (burst == null) begin
      fail($sformatf("basket_commit_pending: no exit of basket %0d in round %0d", cfg.pair, round_index));
      break;
    end
    id = burst.leg_rec(group, 0).order_id;
    for (int leg = 0; leg < burst.group_legs[group]; leg++)
      u_session.push_report(now + 3 * leg, id, leg, burst.leg_rec(group, leg).qty, 1, 0);
  end
  finish_basket_case();
  expect_cover("commit_while_basket_pending", 3);
  expect_cover("hedged_under_decided_config", 2);
  expect_cover("legged_under_decided_config");
endtask

// Pair 0 trades, is drained and becomes a basket with leg c on an
// instrument that has traded all along, in a commit that is done just
// before a frame that quotes every leg
localparam cycle_t STRUCT_DRAIN_LEAD = 3000;
localparam cycle_t STRUCT_COMMIT_LEAD = 40;

task automatic test_basket_struct_commit();
  tb_pair_cfg cfg;
  tb_frame every_leg;
  logic [APB_DW-1:0] data;
  cycle_t base;
  epoch_t epoch;
  commit_rec_t rec;
  bring_up("basket_struct_commit");
  cfg = stim.pair[0];
  base = now + 20;
  start_traffic();
  every_leg = frame_of(0, stim.get("struct_seq"));
  if (every_leg == null) begin
    fail("basket_struct_commit: the case has no frame that quotes every leg");
    finish_case();
    return;
  end
  wait_until(base + every_leg.at - STRUCT_DRAIN_LEAD);
  apb_write(REG_DRAIN_REQ + 4 * (cfg.pair / 32), 32'h1 << (cfg.pair % 32));
  poll(REG_DRAINED + 4 * (cfg.pair / 32), 32'h1 << (cfg.pair % 32), 32'h1 << (cfg.pair % 32),
       "drain before leg c", data);
  cfg.basket = 1;
  program_basket(cfg);
  read_basket_window(cfg, 0);
  wait_scheduled(every_leg);
  wait_until(every_leg.start_cycle - STRUCT_COMMIT_LEAD);
  epoch = next_epoch;
  commit();
  rec = commits[commits.size()-1];
  $display("INFO structural commit of epoch %0d written %0d, done %0d, frame quoting every leg starts %0d",
           epoch, rec.write_cycle, rec.done_cycle, every_leg.start_cycle);
  cover_hit("struct_commit_accepted", rec.accepted);
  cover_hit("struct_commit_right_before_traffic", rec.done_cycle < every_leg.start_cycle);
  apb_write(REG_DRAIN_REQ + 4 * (cfg.pair / 32), 32'h0);
  finish_basket_case();
  foreach (bursts[b]) begin
    if (bursts[b].flush || bursts[b].abort) continue;
    for (int g = 0; g < bursts[b].groups(); g++) begin
      ord_rec_t first = bursts[b].leg_rec(g, 0);
      if (first.pair != cfg.pair) continue;
      cover_hit("pair_before_struct_commit", first.epoch < epoch && bursts[b].group_legs[g] == 2);
      cover_hit("basket_after_struct_commit", first.epoch >= epoch && bursts[b].group_legs[g] == 3);
    end
  end
  expect_cover("struct_commit_accepted");
  expect_cover("struct_commit_right_before_traffic");
  expect_cover("pair_before_struct_commit", 2);
  expect_cover("basket_after_struct_commit", 2);
endtask

// Line rate with every instrument a leg of four baskets
task automatic test_basket_line_rate();
  bring_up("basket_line_rate");
  start_traffic();
  finish_basket_case();
  check_no_drop();
  report_latency_split("basket_line_rate");
  expect_cover("basket_group");
endtask

// Random commits under line-rate traffic with baskets among the entries
task automatic test_commit_random_baskets();
  int unsigned count = 0;
  bring_up("commit_random_baskets");
  start_traffic();
  while (!(u_feed_a.idle() && u_feed_b.idle()) && count < RANDOM_COMMITS) begin
    int unsigned pick = $urandom_range(stim.pair.size() - 1);
    tb_pair_cfg cfg = stim.pair[pick];
    cfg.qty_a = $urandom_range(40, 1);
    write_pair_field(cfg, PAIR_SIZE, cfg.qty_a);
    if ($urandom_range(3) == 0) begin
      cfg.theta_in = $urandom_range(96, 40);
      write_pair_field(cfg, PAIR_THETA, {8'(cfg.theta_out), 8'(cfg.theta_in)});
    end
    commit();
    count++;
  end
  $display("COMMITS %0d", count);
  cover_hit("commits_under_traffic", count >= RANDOM_COMMITS);
  finish_basket_case();
  check_commit_lag();
  expect_cover("commits_under_traffic");
  expect_cover("basket_group");
  expect_cover("burst_of_pairs_and_baskets");
endtask

// Maximum and median of the latency samples of one kind
function automatic void latency_line(string test, string kind, int unsigned samples[$]);
  samples.sort();
  if (samples.size() == 0) $display("LATENCY_SPLIT %s %s no samples", test, kind);
  else
    $display("LATENCY_SPLIT %s %s samples %0d max %0d median %0d", test, kind, samples.size(),
             samples[samples.size()-1], samples[(samples.size() - 1) / 2]);
endfunction

function automatic void report_latency_split(string test);
  int unsigned first_pair[$];
  int unsigned first_basket[$];
  int unsigned first_behind[$];
  int unsigned extra_pair[$];
  int unsigned extra_basket[$];
  int unsigned first_weighted_pair[$];
  int unsigned first_weighted_basket[$];
  int unsigned first_skid[$];
  foreach (latency_first[i]) begin
    if (latency_first_skid[i]) first_skid.push_back(latency_first[i]);
    if (latency_first_weighted[i] && latency_first_basket[i]) first_weighted_basket.push_back(latency_first[i]);
    if (latency_first_weighted[i] && !latency_first_basket[i]) first_weighted_pair.push_back(latency_first[i]);
    if (latency_first_behind[i]) first_behind.push_back(latency_first[i]);
    if (latency_first_basket[i]) first_basket.push_back(latency_first[i]);
    else first_pair.push_back(latency_first[i]);
  end
  foreach (latency_extra[i]) begin
    if (latency_extra_basket[i]) extra_basket.push_back(latency_extra[i]);
    else extra_pair.push_back(latency_extra[i]);
  end
  latency_line(test, "first_pair", first_pair);
  latency_line(test, "first_basket", first_basket);
  latency_line(test, "first_behind_long", first_behind);
  latency_line(test, "first_skid", first_skid);
  latency_line(test, "extra_pair", extra_pair);
  latency_line(test, "extra_basket", extra_basket);
  if (first_weighted_pair.size() + first_weighted_basket.size() != 0) begin
    latency_line(test, "first_weighted_pair", first_weighted_pair);
    latency_line(test, "first_weighted_basket", first_weighted_basket);
  end
endfunction

// First groups of pairs and baskets alike against the target, with
// messages of more than eight beats of groups and messages right behind them
task automatic test_latency_mixed();
  int unsigned beats[logic [SEQ_W+MSG_IDX_W-1:0]];
  bring_up("latency_mixed");
  start_traffic();
  finish_basket_case();
  report_latency_split("latency_mixed");
  foreach (bursts[b]) begin
    if (bursts[b].flush || bursts[b].abort) continue;
    for (int g = 0; g < bursts[b].groups(); g++) begin
      ord_rec_t rec = bursts[b].leg_rec(g, 0);
      logic [SEQ_W+MSG_IDX_W-1:0] key = msg_key(rec.seq, rec.msg_idx);
      if (!beats.exists(key)) beats[key] = 0;
      beats[key] += bursts[b].group_legs[g];
    end
  end
  foreach (beats[key]) cover_hit("message_over_eight_beats", beats[key] > 8);
  foreach (latency_first[i]) begin
    cover_hit("first_group_basket", latency_first_basket[i]);
    cover_hit("first_group_pair", !latency_first_basket[i]);
    cover_hit("first_group_behind_long", latency_first_behind[i]);
  end
  check_latency_target();
  expect_cover("message_over_eight_beats", 4);
  expect_cover("first_group_basket", 20);
  expect_cover("first_group_pair", 20);
  expect_cover("first_group_behind_long", 2);
endtask

// As kill_mid_burst with baskets among the five entries of each frame: the
// kill finds basket groups queued behind a stalled port, later ends a burst
// after leg b of a basket group whose leg c is held for the frame's end, and
// last comes at a frame's first beat with its other triggers still to come
task automatic test_basket_kill();
  int unsigned held_at = 0;
  longint unsigned kill_rejects;
  longint unsigned kill_rejects_after;
  bring_up("basket_kill");
  foreach (stim.pair[i]) held_at += stim.pair[i].basket ? 3 : 2;
  held_at--;
  start_traffic();

  // groups queue behind a stalled port, then kill
  while (u_session.current == null) @(posedge clk);
  u_session.ready_mode = 2;
  u_session.ready_value = 0;
  wait_cycles(60);
  cover_hit("kill_with_groups_queued", ord_valid);
  kill_set();
  wait_cycles(20);
  u_session.ready_mode = 0;
  wait_cycles(400);
  kill_clear();

  // every group out but the last beat, which waits for the frame's end
  while (u_session.current == null || u_session.current.beat.size() < held_at) @(posedge clk);
  wait_cycles(20);
  kill_set();
  wait_cycles(400);
  kill_clear();

  // kill at the first beat of a frame whose triggers are ten messages
  // apart, so that the later decisions meet the kill switch
  read_counter(ST_REJ_KILL, kill_rejects);
  while (u_session.current == null || u_session.current.beat[0].rec.seq != seq_t'(stim.get("spread_seq")))
    @(posedge clk);
  kill_set();
  wait_cycles(600);
  kill_clear();
  finish_basket_case();
  read_counter(ST_REJ_KILL, kill_rejects_after);
  cover_hit("kill_rejects_after_first_group", kill_rejects_after > kill_rejects);
  foreach (bursts[b]) begin
    tb_burst burst = bursts[b];
    int unsigned last;
    if (burst.flush || !burst.abort || burst.beat[burst.beat.size()-1].data != '0 || burst.groups() == 0)
      continue;
    last = burst.groups() - 1;
    cover_hit("kill_after_leg_b_of_basket", burst.group_legs[last] == 2 && basket_group(burst, last));
  end
  expect_cover("kill_with_groups_queued");
  expect_cover("burst_kill_abort", 2);
  expect_cover("kill_after_leg_b_of_basket");
  expect_cover("basket_group_aborted", 2);
  expect_cover("kill_rejects_after_first_group");
endtask

// reports_early with two baskets among the five entries: the session engine
// reports on every leg from the cycle after the take of a burst's last
// beat, refusing or filling leg c short on entries by its own seeded
// generator, so that some exits leave leg c empty and go unreported on it.
// The seed is fixed here, so every simulator makes the same choices.
localparam int unsigned BASKET_EARLY_SEED = 1;

task automatic test_basket_reports_early();
  bring_up("basket_reports_early");
  u_session.early = 1;
  u_session.early_seed = BASKET_EARLY_SEED;
  start_traffic();
  finish_basket_case();
  check_pair_states();
  foreach (bursts[b]) begin
    if (bursts[b].flush || bursts[b].abort) continue;
    foreach (reports_cycle[r]) begin
      if (reports_cycle[r] != bursts[b].last_cycle + 1) continue;
      for (int g = 0; g < bursts[b].groups(); g++)
        if (reports_sent[r].order_id == bursts[b].leg_rec(g, 0).order_id)
          cover_hit("basket_report_next_cycle", bursts[b].group_legs[g] == NUM_LEGS);
    end
    for (int g = 0; g < bursts[b].groups(); g++)
      if (bursts[b].group_legs[g] == NUM_LEGS && bursts[b].leg_rec(g, 0).action == ACT_EXIT)
        cover_hit("exit_with_empty_leg_c", bursts[b].leg_rec(g, 2).qty == 0);
  end
  if (model.counter(ST_RPT_UNMATCHED) != u_session.unmatched_sent)
    fail($sformatf("basket_reports_early: %0d reports sent for orders not outstanding, the model counts %0d",
                   u_session.unmatched_sent, model.counter(ST_RPT_UNMATCHED)));
  expect_cover("basket_report_next_cycle");
  expect_cover("leg_c_rejected");
  expect_cover("exit_with_empty_leg_c");
  expect_cover("pair_flat_at_end");
  expect_cover("pair_in_position_at_end");
endtask

// Eight consecutive messages that each make four basket decisions. Every
// outcome, queue rejects included, must be the model's. The latency of the
// later messages' first groups is printed and not checked, because the
// groups ahead of them take more than their messages' eight cycles.
task automatic test_basket_backlog();
  longint unsigned risk_queue;
  longint unsigned build_queue;
  int unsigned beats[logic [SEQ_W+MSG_IDX_W-1:0]];
  bring_up("basket_backlog");
  start_traffic();
  finish_basket_case();
  report_latency_split("basket_backlog");
  read_counter(ST_REJ_RISK_QUEUE, risk_queue);
  read_counter(ST_REJ_BUILD_QUEUE, build_queue);
  $display("INFO basket_backlog: %0d risk queue rejects, %0d builder queue rejects", risk_queue, build_queue);
  foreach (bursts[b]) begin
    string text = "";
    if (bursts[b].flush || bursts[b].abort) continue;
    for (int g = 0; g < bursts[b].groups(); g++)
      text = {text, $sformatf(" %0d/%0d", bursts[b].leg_rec(g, 0).pair, bursts[b].leg_rec(g, 0).msg_idx)};
    $display("INFO packet %0d groups (entry/message):%s", bursts[b].beat[0].rec.seq, text);
    cover_hit("burst_of_eight_baskets", bursts[b].groups() >= 8);
    for (int g = 0; g < bursts[b].groups(); g++) begin
      ord_rec_t rec = bursts[b].leg_rec(g, 0);
      logic [SEQ_W+MSG_IDX_W-1:0] key = msg_key(rec.seq, rec.msg_idx);
      if (!beats.exists(key)) beats[key] = 0;
      beats[key] += bursts[b].group_legs[g];
    end
  end
  foreach (beats[key]) cover_hit("message_over_eight_beats", beats[key] > 8);
  expect_cover("burst_of_eight_baskets");
  expect_cover("message_over_eight_beats", 4);
endtask

// ---------------------------------------------------------------------------
// Queue boundaries
// ---------------------------------------------------------------------------

// Entries that a new decision finds in the builder's and risk's queues when
// it is rejected, and risk's start-to-result latency
localparam int unsigned BUILD_QUEUE_LIMIT = 6;
localparam int unsigned RISK_QUEUE_LIMIT = 6;
localparam int unsigned RISK_RESULT_LAT = 2;
localparam int unsigned BUILD_EDGE_ROUNDS = 6;
localparam int unsigned EDGE_LEAVE_AT = 20;
localparam int unsigned EDGE_HOLD_LEAD = 100;
localparam int unsigned EDGE_HOLD_AFTER = 200;
localparam int unsigned RISK_TOKEN_FRAMES = 8;
localparam int unsigned TOKEN_FIRST_MARK = 3;

// Port cycle of a stage of a log record, or 0 when it was not reached
function automatic cycle_t stage_cycle(log_rec_t rec, logic [LOG_DELTA_W-1:0] delta);
  if (delta == '1) return 0;
  return reset_end_cycle + 1 + rec.ts_base + delta;
endfunction

function automatic string edge_text(log_rec_t rec);
  return $sformatf("pair %0d message %0d/%0d epoch %0d %s %s decide %0d risk %0d order %0d",
                   rec.pair, rec.seq, rec.msg_idx, rec.epoch, rec.outcome.name(), rec.reason.name(),
                   stage_cycle(rec, rec.d_decide), stage_cycle(rec, rec.d_risk),
                   stage_cycle(rec, rec.d_order));
endfunction

// Builder queue at the arrival of each decision of a packet: the decisions
// that arrived before it and leave the queue after its arrival cycle
// (staying), and those that leave in that cycle (leaving)
function automatic void cover_build_edge(seq_t seq);
  log_rec_t recs[$];
  foreach (u_log.kept[i])
    if (u_log.kept[i].seq == seq && u_log.kept[i].d_verdict != '1) recs.push_back(u_log.kept[i]);
  foreach (recs[i]) begin
    cycle_t arrival = stage_cycle(recs[i], recs[i].d_risk);
    int unsigned staying = 0;
    int unsigned leaving = 0;
    bit rejected = recs[i].reason == REJ_BUILD_QUEUE;
    foreach (recs[j]) begin
      cycle_t left = stage_cycle(recs[j], recs[j].d_order);
      if (j == i || left == 0 || stage_cycle(recs[j], recs[j].d_risk) >= arrival) continue;
      if (left > arrival) staying++;
      else if (left == arrival) leaving++;
    end
    $display("EDGE builder %s: %0d staying, %0d leaving", edge_text(recs[i]), staying, leaving);
    cover_hit("build_six_staying", staying == BUILD_QUEUE_LIMIT && leaving == 0);
    cover_hit("build_five_staying_one_leaving", staying + 1 == BUILD_QUEUE_LIMIT && leaving == 1);

    // an entry that leaves in the arrival cycle does not count
    if (rejected != (staying >= BUILD_QUEUE_LIMIT))
      fail($sformatf("builder queue: %s with %0d entries staying and %0d leaving in its arrival cycle, the rule %s it",
                     edge_text(recs[i]), staying, leaving, rejected ? "takes" : "rejects"));
  end
endfunction

// Twelve decisions of one frame reach the builder two cycles apart while the
// test holds the order port, so the eighth finds the second to seventh in
// the queue. In round 0 nothing leaves and it is rejected with
// REJ_BUILD_QUEUE. In the later rounds the port takes two beats, the first
// group's held leg b and then the second group's leg a, so that the second
// group leaves the queue near that arrival, a cycle later each round.

task automatic test_build_queue_edge();
  bring_up("build_queue_edge");
  start_traffic();
  for (int round_index = 0; round_index < BUILD_EDGE_ROUNDS; round_index++) begin
    tb_frame frame = frame_of(0, stim.get($sformatf("edge_seq_%0d", round_index)));
    cycle_t leave;
    if (frame == null || frame.mark_offset.size() < 2) begin
      fail($sformatf("build_queue_edge: round %0d has no frame of three triggers", round_index));
      break;
    end
    wait_scheduled(frame);
    wait_until(frame.start_cycle - EDGE_HOLD_LEAD);
    u_session.ready_high_at.delete();
    leave = frame.word_cycle[frame.mark_offset[1] / 4] + EDGE_LEAVE_AT + round_index - 3;
    if (round_index != 0) begin
      u_session.ready_high_at[leave - 1] = 1;
      u_session.ready_high_at[leave] = 1;
    end
    u_session.ready_mode = 3;
    wait_until(frame.end_cycle + EDGE_HOLD_AFTER);
    u_session.ready_mode = 0;
  end
  finish_case();
  for (int round_index = 0; round_index < BUILD_EDGE_ROUNDS; round_index++)
    cover_build_edge(stim.get($sformatf("edge_seq_%0d", round_index)));
  expect_cover("build_six_staying");
  expect_cover("build_five_staying_one_leaving");
endtask

// Risk's input queue at the arrival of each decision: the decisions that
// arrived before it and start after its arrival cycle, and whether the
// commit token ahead of it is still waiting. The token follows the last
// decision of the older epoch, and starts after it.
function automatic void cover_risk_edge(seq_t seq);
  log_rec_t recs[$];
  foreach (u_log.kept[i]) if (u_log.kept[i].seq == seq) recs.push_back(u_log.kept[i]);
  foreach (recs[i]) begin
    cycle_t arrival = stage_cycle(recs[i], recs[i].d_decide);
    int unsigned staying = 0;
    cycle_t token_after = 0;
    bit token_waits;
    bit rejected = recs[i].reason == REJ_RISK_QUEUE;
    foreach (recs[j]) begin
      cycle_t start;
      if (j == i || recs[j].reason == REJ_RISK_QUEUE) continue;
      start = stage_cycle(recs[j], recs[j].d_risk) - RISK_RESULT_LAT;
      if (stage_cycle(recs[j], recs[j].d_decide) < arrival && start > arrival) staying++;
      if (recs[j].epoch < recs[i].epoch && start > token_after) token_after = start;
    end
    token_waits = token_after >= arrival;
    $display("EDGE risk %s: %0d staying, token waiting %0d", edge_text(recs[i]), staying, token_waits);
    cover_hit("risk_five_staying_token_waiting", token_waits && staying + 1 == RISK_QUEUE_LIMIT);
    cover_hit("risk_six_staying", staying == RISK_QUEUE_LIMIT);

    // The token counts like a decision. A token that follows a decision
    // which started before this arrival may still wait behind a basket's
    // second cycle, so such arrivals are not judged.
    if (staying + token_waits >= RISK_QUEUE_LIMIT && !rejected)
      fail($sformatf("risk queue: %s with %0d decisions staying and the commit token %s, the rule rejects it",
                     edge_text(recs[i]), staying, token_waits ? "waiting" : "gone"));
    if (staying + 2 <= RISK_QUEUE_LIMIT && rejected)
      fail($sformatf("risk queue: %s with %0d decisions staying, the rule takes it", edge_text(recs[i]),
                     staying));
  end
endfunction

// basket_backlog's traffic, where risk's queue reaches its limit near the
// end of each frame's triggers, with a commit written there so that its
// token waits in the queue among the decisions. The commit's place moves
// by a message every frame.

task automatic test_risk_queue_tokens();
  bring_up("risk_queue_tokens");
  start_traffic();
  for (int f = 0; f < RISK_TOKEN_FRAMES; f++) begin
    tb_frame frame = frame_of(0, stim.get($sformatf("token_seq_%0d", f)));
    int unsigned mark = TOKEN_FIRST_MARK + f % 4;
    if (frame == null || frame.mark_offset.size() <= mark) begin
      fail($sformatf("risk_queue_tokens: frame %0d has too few triggers", f));
      break;
    end
    wait_scheduled(frame);
    wait_until(frame.word_cycle[frame.mark_offset[mark] / 4] - 3);
    commit(0);
    finish_commit();
  end
  finish_basket_case();
  for (int f = 0; f < RISK_TOKEN_FRAMES; f++) cover_risk_edge(stim.get($sformatf("token_seq_%0d", f)));
  expect_cover("risk_five_staying_token_waiting");
  expect_cover("risk_six_staying");
endtask

// ---------------------------------------------------------------------------
// Reports against the queue to risk
// ---------------------------------------------------------------------------

// Ten pairs and two baskets enter on one frame, and the session engine
// answers every leg of the twelve groups, one report a cycle from 40 cycles
// after the burst's last beat: fills, partial fills, short fills and
// refusals, either leg first and leg c first. Meanwhile 32 busy basket
// decisions hold risk's write port, so the queue to risk fills and the
// reports wait for its room; which of them go before the wait, and so which
// groups have ended when the next messages quote their legs, follows from
// the cycle in which an update enters the queue and from what the room
// counts (*Decision, risk and order builder*, Position updates and the
// report port). The report entries' policies hold for their first entry.
localparam int unsigned BURST_ENTRIES = 12;
localparam int unsigned BURST_IN_A_ROW = 24;
// The busy decisions hold risk's write port for longer than this
localparam int unsigned BURST_HOLD = 32;

task automatic test_report_burst();
  int unsigned run = 0;
  int unsigned longest = 0;
  cycle_t last_take = 0;
  bit exited[int unsigned];
  bring_up("report_burst");
  u_session.pair_policy[0] = '{u_session.POL_FILL};
  u_session.pair_policy[1] = '{u_session.POL_PARTIAL};
  u_session.pair_policy[2] = '{u_session.POL_FILL_B_FIRST};
  u_session.pair_policy[3] = '{u_session.POL_PARTIAL_SHORT};
  u_session.pair_policy[4] = '{u_session.POL_REJECT_B};
  u_session.pair_policy[5] = '{u_session.POL_PARTIAL};
  u_session.pair_policy[6] = '{u_session.POL_FILL};
  u_session.pair_policy[7] = '{u_session.POL_REJECT_A_B_FIRST};
  u_session.pair_policy[8] = '{u_session.POL_FILL_B_FIRST};
  u_session.pair_policy[9] = '{u_session.POL_PARTIAL};
  u_session.pair_policy[10] = '{u_session.POL_PARTIAL};
  u_session.pair_policy[11] = '{u_session.POL_FILL_C_FIRST};
  start_traffic();
  finish_basket_case();
  // the longest run of the report entries' reports taken in consecutive cycles
  foreach (reports_cycle[r]) begin
    if (reports_sent[r].order_id[31:24] >= BURST_ENTRIES) continue;
    run = (run != 0 && reports_cycle[r] == last_take + 1) ? run + 1 : 1;
    last_take = reports_cycle[r];
    if (run > longest) longest = run;
  end
  foreach (bursts[b]) begin
    if (bursts[b].flush || bursts[b].abort) continue;
    for (int g = 0; g < bursts[b].groups(); g++) begin
      ord_rec_t rec = bursts[b].leg_rec(g, 0);
      if (rec.pair < BURST_ENTRIES && rec.action == ACT_EXIT) exited[rec.pair] = 1;
    end
  end
  $display("INFO report_burst: the report entries' reports %0d in a row at most, %0d cycles with a report waiting and o_rpt_ready low",
           longest, u_session.ready_low_waiting);
  $display("INFO report_burst: model: %0d cycles a report waited for room in the queue to risk, %0d at most in a row, %0d reports took its last place",
           model.room_waits, model.room_wait_max, model.room_filled);
  cover_hit("reports_in_a_row", longest >= BURST_IN_A_ROW);
  cover_hit("report_ready_low_waiting", u_session.ready_low_waiting != 0);
  cover_hit("report_waits_for_room", model.room_waits != 0);
  cover_hit("report_waits_for_risk", model.room_wait_max >= BURST_HOLD);
  cover_hit("report_takes_last_place", model.room_filled != 0);
  cover_hit("report_entries_exited", exited.size() == BURST_ENTRIES);
  expect_cover("reports_in_a_row");
  expect_cover("report_ready_low_waiting");
  expect_cover("report_waits_for_room");
  expect_cover("report_waits_for_risk");
  expect_cover("report_takes_last_place");
  expect_cover("report_entries_exited");
  expect_cover("leg_c_partial");
endtask

// ---------------------------------------------------------------------------
// Weighted mids
// ---------------------------------------------------------------------------

// Good and aborted groups of weighted and plain entries, by their epochs
function automatic void cover_weighted();
  foreach (bursts[b]) begin
    if (bursts[b].flush) continue;
    for (int g = 0; g < bursts[b].groups(); g++) begin
      ord_rec_t rec = bursts[b].leg_rec(g, 0);
      bit weighted = entry_weighted(rec.epoch, rec.pair);
      bit basket = bursts[b].group_legs[g] == NUM_LEGS;
      if (bursts[b].abort) begin
        cover_hit("weighted_group_aborted", weighted);
        continue;
      end
      cover_hit("weighted_group", weighted);
      cover_hit("plain_group", !weighted);
      cover_hit("weighted_pair_group", weighted && !basket);
      cover_hit("weighted_basket_group", weighted && basket);
      cover_hit("weighted_exit", weighted && rec.action inside {ACT_EXIT, ACT_DRAIN_EXIT});
    end
  end
endfunction

// CTRL of an entry's active bank as the test last committed it
task automatic read_ctrl(tb_pair_cfg cfg);
  logic [APB_DW-1:0] data;
  apb_read(REG_PAIR_ACTIVE + cfg.pair * PAIR_STRIDE + PAIR_CTRL, data);
  if (data != pair_ctrl(cfg))
    fail($sformatf("entry %0d active CTRL reads 0x%08x, committed 0x%08x", cfg.pair, data, pair_ctrl(cfg)));
endtask

task automatic finish_weighted_case();
  finish_basket_case();
  cover_weighted();
  foreach (stim.pair[i]) read_ctrl(stim.pair[i]);
endtask

// Weighted pairs and a plain one, with a band that refuses wide quotes
task automatic test_weighted_pair();
  longint unsigned band_rejects;
  bring_up("weighted_pair");
  start_traffic();
  finish_weighted_case();
  read_counter(ST_REJ_BAND, band_rejects);
  cover_hit("band_reject", band_rejects != 0);
  expect_cover("weighted_pair_group", 4);
  expect_cover("weighted_exit", 2);
  expect_cover("plain_group");
  expect_cover("band_reject");
endtask

task automatic test_weighted_basket();
  bring_up("weighted_basket");
  start_traffic();
  finish_weighted_case();
  expect_cover("weighted_basket_group", 4);
  expect_cover("weighted_exit", 2);
  expect_cover("weighted_pair_group");
  expect_cover("plain_group");
endtask

// One instrument is leg a of plain and weighted entries, so each of its
// BBOs gives both kinds of mid
task automatic test_weighted_shared_leg();
  bit traded[logic [SEQ_W+MSG_IDX_W-1:0]][int unsigned];
  int unsigned plain_only = 0;
  int unsigned weighted_only = 0;
  bring_up("weighted_shared_leg");
  start_traffic();
  finish_weighted_case();
  groups_by_message(traded);
  foreach (traded[key]) begin
    bit plain = traded[key].exists(0) || traded[key].exists(3);
    bit weighted = traded[key].exists(1) || traded[key].exists(2);
    cover_hit("plain_and_weighted_one_message", plain && weighted);
    cover_hit("weighted_only_message", weighted && !plain);
    if (plain && !weighted) plain_only++;
    if (weighted && !plain) weighted_only++;
  end
  $display("INFO messages on which only plain entries traded %0d, only weighted entries %0d", plain_only,
           weighted_only);
  expect_cover("plain_and_weighted_one_message", 2);
  expect_cover("weighted_only_message", 2);
  expect_cover("weighted_basket_group");
  expect_cover("weighted_pair_group");
endtask

// GEN and STATE of an entry's shadow after a change of WEIGHTED against its
// active GEN
task automatic check_weighted_shadow(tb_pair_cfg cfg, logic [APB_DW-1:0] active_gen, bit structural);
  logic [APB_DW-1:0] data;
  logic [APB_AW-1:0] base = REG_PAIR_SHADOW + cfg.pair * PAIR_STRIDE;
  apb_read(base + PAIR_GEN, data);
  if (data[GEN_W-1:0] != gen_t'(active_gen + structural))
    fail($sformatf("entry %0d shadow GEN %0d with WEIGHTED %0d, active GEN %0d", cfg.pair, data[GEN_W-1:0],
                   cfg.weighted, active_gen[GEN_W-1:0]));
  apb_read(base + PAIR_STATE, data);
  if (data[PAIR_STATE_STRUCT] != structural || !data[PAIR_STATE_PENDING])
    fail($sformatf("entry %0d STATE 0x%08x after a WEIGHTED write, STRUCT should be %0d", cfg.pair, data,
                   structural));
endtask

// A WEIGHTED change of an entry that holds a position is refused, and two
// drained entries change WEIGHTED, one each way, right before a frame that
// quotes every leg
localparam cycle_t WEIGHTED_DRAIN_LEAD = 4000;

task automatic test_weighted_change();
  tb_pair_cfg to_weighted;
  tb_pair_cfg held;
  tb_pair_cfg to_plain;
  tb_frame every_leg;
  tb_burst burst;
  int unsigned group;
  int unsigned from = 0;
  logic [APB_DW-1:0] data;
  logic [APB_DW-1:0] gen_held;
  logic [APB_DW-1:0] gen_weighted;
  logic [APB_DW-1:0] gen_plain;
  logic [31:0] drain_word;
  cycle_t base;
  epoch_t epoch;
  commit_rec_t rec;
  bring_up("weighted_change");
  to_weighted = stim.pair[0];
  held = stim.pair[1];
  to_plain = stim.pair[2];
  drain_word = (32'h1 << to_weighted.pair) | (32'h1 << to_plain.pair);
  base = now + 20;
  start_traffic();
  every_leg = frame_of(0, stim.get("struct_seq"));
  if (every_leg == null) begin
    fail("weighted_change: the case has no frame that quotes every leg");
    finish_case();
    return;
  end

  // refused while entry 1 is in its entry
  wait_group(held.pair, 0, from, burst, group, base + every_leg.at - WEIGHTED_DRAIN_LEAD);
  if (burst == null) begin
    fail("weighted_change: entry 1 did not enter before the quiet time");
  end else begin
    apb_read(REG_PAIR_ACTIVE + held.pair * PAIR_STRIDE + PAIR_GEN, gen_held);
    write_weighted(held, 0);
    check_weighted_shadow(held, gen_held, 1);
    refusal_expected = 1;
    commit();
    refusal_expected = 0;
    rec = commits[commits.size()-1];
    cover_hit("weighted_commit_refused", !rec.accepted);
    if (rec.accepted) fail("weighted_change: a WEIGHTED change of entry 1 committed while it held its entry");
    write_weighted(held, 1);
    check_weighted_shadow(held, gen_held, 0);
  end

  // drained entries 0 and 2 change WEIGHTED in the quiet time
  wait_until(base + every_leg.at - WEIGHTED_DRAIN_LEAD);
  apb_write(REG_DRAIN_REQ, drain_word);
  poll(REG_DRAINED, drain_word, drain_word, "drain before the WEIGHTED change", data);
  apb_read(REG_PAIR_ACTIVE + to_weighted.pair * PAIR_STRIDE + PAIR_GEN, gen_weighted);
  apb_read(REG_PAIR_ACTIVE + to_plain.pair * PAIR_STRIDE + PAIR_GEN, gen_plain);
  write_weighted(to_weighted, 1);
  write_weighted(to_plain, 0);
  check_weighted_shadow(to_weighted, gen_weighted, 1);
  check_weighted_shadow(to_plain, gen_plain, 1);
  wait_scheduled(every_leg);
  wait_until(every_leg.start_cycle - STRUCT_COMMIT_LEAD);
  epoch = next_epoch;
  commit();
  rec = commits[commits.size()-1];
  $display("INFO WEIGHTED commit of epoch %0d written %0d, done %0d, frame quoting every leg starts %0d",
           epoch, rec.write_cycle, rec.done_cycle, every_leg.start_cycle);
  cover_hit("weighted_commit_accepted", rec.accepted);
  cover_hit("weighted_commit_right_before_traffic", rec.done_cycle < every_leg.start_cycle);
  apb_read(REG_PAIR_ACTIVE + to_weighted.pair * PAIR_STRIDE + PAIR_GEN, data);
  if (data[GEN_W-1:0] != gen_t'(gen_weighted + 1))
    fail($sformatf("entry 0 active GEN %0d after its WEIGHTED commit, was %0d", data[GEN_W-1:0], gen_weighted[GEN_W-1:0]));
  apb_read(REG_PAIR_ACTIVE + to_plain.pair * PAIR_STRIDE + PAIR_GEN, data);
  if (data[GEN_W-1:0] != gen_t'(gen_plain + 1))
    fail($sformatf("entry 2 active GEN %0d after its WEIGHTED commit, was %0d", data[GEN_W-1:0], gen_plain[GEN_W-1:0]));
  apb_write(REG_DRAIN_REQ, 32'h0);
  finish_weighted_case();
  foreach (bursts[b]) begin
    if (bursts[b].flush || bursts[b].abort) continue;
    for (int g = 0; g < bursts[b].groups(); g++) begin
      ord_rec_t first = bursts[b].leg_rec(g, 0);
      if (first.action inside {ACT_EXIT, ACT_DRAIN_EXIT}) continue;
      if (first.pair == to_weighted.pair) begin
        cover_hit("plain_entry_before_change", first.epoch < epoch);
        cover_hit("weighted_entry_after_change", first.epoch >= epoch);
      end
      if (first.pair == to_plain.pair) begin
        cover_hit("weighted_entry_before_change", first.epoch < epoch);
        cover_hit("plain_entry_after_change", first.epoch >= epoch);
      end
    end
  end
  expect_cover("weighted_commit_refused");
  expect_cover("weighted_commit_accepted");
  expect_cover("weighted_commit_right_before_traffic");
  expect_cover("plain_entry_before_change");
  expect_cover("weighted_entry_after_change");
  expect_cover("weighted_entry_before_change");
  expect_cover("plain_entry_after_change");
endtask

// Frames that turn bad after weighted updates: the model discards their
// mids, so every later decision must be as if they never came
task automatic test_weighted_bad_frame();
  bring_up("weighted_bad_frame");
  start_traffic();
  finish_weighted_case();
  cover_replay();
  expect_cover("weighted_group_aborted", 2);
  expect_cover("weighted_basket_group", 2);
  expect_cover("weighted_pair_group", 2);
  expect_cover("resent_after_abort");
endtask

// Line rate with every instrument a leg of four weighted entries
task automatic test_weighted_line_rate();
  bring_up("weighted_line_rate");
  start_traffic();
  finish_weighted_case();
  check_no_drop();
  report_latency_split("weighted_line_rate");
  expect_cover("weighted_basket_group");
  expect_cover("weighted_pair_group");
endtask

// Random commits at line rate with weighted and plain entries, and WEIGHTED
// toggled on entries that the test keeps drained. The drained set moves
// every 1,000 commits, and a toggle is made only on an entry that reads
// drained.
localparam int unsigned WEIGHTED_DRAINED = 4;
localparam int unsigned WEIGHTED_ROTATE = 1000;

task automatic test_commit_random_weighted();
  int unsigned count = 0;
  int unsigned toggles = 0;
  int unsigned drained_set[$];
  logic [31:0] words[2];
  logic [APB_DW-1:0] data;
  bring_up("commit_random_weighted");
  start_traffic();
  while (!(u_feed_a.idle() && u_feed_b.idle()) && count < RANDOM_COMMITS) begin
    int unsigned pick = $urandom_range(stim.pair.size() - 1);
    tb_pair_cfg cfg = stim.pair[pick];
    if (count % WEIGHTED_ROTATE == 0) begin
      drained_set.delete();
      words = '{32'h0, 32'h0};
      repeat (WEIGHTED_DRAINED) begin
        int unsigned entry = stim.pair[$urandom_range(stim.pair.size() - 1)].pair;
        drained_set.push_back(entry);
        words[entry / 32][entry % 32] = 1'b1;
      end
      foreach (words[w]) apb_write(REG_DRAIN_REQ + 4 * w, words[w]);
    end
    cfg.qty_a = $urandom_range(40, 1);
    write_pair_field(cfg, PAIR_SIZE, cfg.qty_a);
    if ($urandom_range(3) == 0) begin
      cfg.theta_in = $urandom_range(96, 40);
      write_pair_field(cfg, PAIR_THETA, {8'(cfg.theta_out), 8'(cfg.theta_in)});
    end
    if ($urandom_range(7) == 0) begin
      int unsigned entry = drained_set[$urandom_range(drained_set.size() - 1)];
      apb_read(REG_DRAINED + 4 * (entry / 32), data);
      if (data[entry % 32])
        foreach (stim.pair[i])
          if (stim.pair[i].pair == entry) begin
            write_weighted(stim.pair[i], !stim.pair[i].weighted);
            toggles++;
          end
    end
    commit();
    count++;
  end
  apb_write(REG_DRAIN_REQ, 32'h0);
  apb_write(REG_DRAIN_REQ + 4, 32'h0);
  $display("COMMITS %0d, WEIGHTED toggled %0d times", count, toggles);
  cover_hit("commits_under_traffic", count >= RANDOM_COMMITS);
  cover_hit("weighted_toggles", toggles >= 50);
  finish_weighted_case();
  check_commit_lag();
  expect_cover("commits_under_traffic");
  expect_cover("weighted_toggles");
  expect_cover("weighted_basket_group");
  expect_cover("weighted_pair_group");
  expect_cover("plain_group");
endtask

// Whether the log shows the decisive field of message key held in the skid,
// and whether its groups carry the epoch of the commit timed on it. Timed
// trigger n must have decided, and a held trigger must carry that epoch.
function automatic void skid_of_trigger(string test, int unsigned n, logic [SEQ_W+MSG_IDX_W-1:0] key,
                                        epoch_t epoch, output bit held, output bit ahead);
  bit decided = 0;
  held = u_log.field_held.exists(key);
  ahead = 0;
  foreach (bursts[b]) begin
    if (bursts[b].flush || bursts[b].abort) continue;
    for (int g = 0; g < bursts[b].groups(); g++) begin
      ord_rec_t rec = bursts[b].leg_rec(g, 0);
      if (msg_key(rec.seq, rec.msg_idx) != key) continue;
      decided = 1;
      ahead = rec.epoch == epoch;
    end
  end
  if (!decided) fail($sformatf("%s: timed trigger %0d decided nothing", test, n));
  if (held && !ahead)
    fail($sformatf("%s: timed trigger %0d held in the skid without the new epoch", test, n));
endfunction

// A commit whose COMMIT write completes offset cycles from the decisive byte
// of trigger n. The trigger is skipped when that cycle has already passed.
task automatic commit_on_trigger(string test, int unsigned n, int offset, output bit timed,
                                 output logic [SEQ_W+MSG_IDX_W-1:0] key, output epoch_t epoch);
  tb_frame frame = frame_of(0, stim.get($sformatf("trigger_seq_%0d", n)));
  int unsigned msg_idx = stim.get($sformatf("trigger_msg_%0d", n));
  tb_pair_cfg cfg = stim.pair[n % 4];
  int mark = -1;
  cycle_t decisive;
  cycle_t target;
  timed = 0;
  if (frame == null) begin
    fail($sformatf("%s: trigger %0d has no frame on line A", test, n));
    return;
  end
  foreach (frame.mark_idx[m]) if (frame.mark_idx[m] == msg_idx) mark = m;
  if (mark < 0) begin
    fail($sformatf("%s: trigger %0d is not a BBO of its frame", test, n));
    return;
  end
  key = msg_key(frame.seq, msg_idx);
  wait_scheduled(frame);
  decisive = frame.word_cycle[frame.mark_offset[mark] / 4];
  target = decisive + longint'(offset);
  cfg.qty_a = 10 + next_epoch % 8;
  write_pair_field(cfg, PAIR_SIZE, cfg.qty_a);
  if (now + 3 > target) return;
  while (now + 3 < target) @(posedge clk);
  commit(0);
  epoch = commits[commits.size()-1].epoch;
  $display("INFO %s trigger %0d: COMMIT write done %0d cycles from the decisive byte", test, n,
           longint'(u_apb.last_done) - longint'(decisive));
  finish_commit();
  timed = 1;
endtask

// latency_mixed with weighted entries and a commit timed on every other
// trigger. The frames come with words back to back, so once a token goes in
// ahead of a message the skid holds every later word of the frame. On the
// mix rounds the COMMIT write completes 4 to 11 cycles before the decisive
// byte, while the message ahead of the trigger is on the port, so the token
// goes in ahead of the trigger. A trigger first in its frame has only
// header words ahead of it, during which the skid empties, so there only
// the write 4 cycles before puts the token in the slot of the trigger's
// first field. On the two rounds of four baskets the write completes with
// the basket message's decisive byte, so the token follows that message and
// the skid holds only the pair's.
task automatic test_latency_weighted();
  int ahead_offsets[] = '{-4, -11, -10, -5, -8, -7};
  int unsigned triggers;
  int unsigned mixed;
  int unsigned timed = 0;
  int unsigned timed_mixed = 0;
  logic [SEQ_W+MSG_IDX_W-1:0] timed_key[$];
  epoch_t timed_epoch[$];
  bring_up("latency_weighted");
  triggers = stim.get("triggers");
  mixed = stim.get("mixed_triggers");
  if (triggers == 0 || mixed == 0) fail("latency_weighted: the case names no trigger");
  start_traffic();
  for (int unsigned n = 0; n < triggers; n += 2) begin
    bit done;
    logic [SEQ_W+MSG_IDX_W-1:0] key;
    epoch_t epoch;
    commit_on_trigger("latency_weighted", n, n < mixed ? ahead_offsets[(n / 2) % ahead_offsets.size()] : 0,
                      done, key, epoch);
    if (!done) continue;
    timed++;
    if (n >= mixed) continue;
    timed_mixed++;
    timed_key.push_back(key);
    timed_epoch.push_back(epoch);
  end
  $display("INFO commits timed on a trigger: %0d, %0d of them on the mix rounds", timed, timed_mixed);
  finish_weighted_case();
  report_latency_split("latency_weighted");

  // the skid ahead of the timed triggers' first groups
  foreach (timed_key[i]) begin
    bit held;
    bit ahead;
    skid_of_trigger("latency_weighted", i, timed_key[i], timed_epoch[i], held, ahead);
    $display("INFO timed trigger %0d of the mix rounds: token ahead %0d, decisive field held %0d", i, ahead,
             held);
    cover_hit("commit_ahead_of_trigger", ahead);
    cover_hit("first_group_skid_held", held);
  end
  foreach (latency_first[i]) begin
    cover_hit("first_group_weighted_basket", latency_first_weighted[i] && latency_first_basket[i]);
    cover_hit("first_group_weighted_pair", latency_first_weighted[i] && !latency_first_basket[i]);
    if (!latency_first_weighted[i]) fail("latency_weighted: a first group of a plain entry");
  end
  check_latency_target();
  expect_cover("commit_ahead_of_trigger", (timed_mixed + 2) / 3);
  expect_cover("first_group_skid_held", (timed_mixed + 2) / 3);
  expect_cover("first_group_weighted_basket", 10);
  expect_cover("first_group_weighted_pair", 10);
endtask

// ---------------------------------------------------------------------------
// Weighted mids at the ends of the widths
// ---------------------------------------------------------------------------

// Ends of the spread of a pair and of a basket, in units of 2^-12 half tick
localparam longint PAIR_S_MIN = -((64'sd1 <<< 47) + (64'sd1 <<< 44));
localparam longint PAIR_S_MAX = (64'sd1 <<< 47) + (64'sd1 <<< 44) - (64'sd1 <<< 13) - (64'sd1 <<< 16);
localparam longint BASKET_S_MIN = -((64'sd1 <<< 48) + (64'sd1 <<< 44));
localparam longint BASKET_S_MAX = ((64'sd1 <<< 32) - 2) * ((64'sd1 <<< 12) + (64'sd1 <<< 16));
// A plain mid of a quote w ticks wide stays w half ticks inside the range,
// because the bid must be below the ask. The captures quote up to three
// ticks wide, which leaves a plain basket's spread up to 51 half ticks
// inside its ends.
localparam longint PLAIN_S_MARGIN = 64 * (64'sd1 <<< 12);
localparam longint WMID_TOP = ((64'sd1 <<< 32) - 2) <<< 12;
localparam longint WMID_BOTTOM = -(64'sd1 <<< 44);
localparam longint E_62_BITS = 64'sd1 <<< 61;
localparam price_t PRICE_TOP = 32'sh7FFF_FFFF;
localparam price_t PRICE_BOTTOM = 32'sh8000_0000;
localparam longint unsigned QTY_TOP = 32'hFFFF_FFFF;
localparam longint unsigned RHS_62_BITS = 64'd1 << 61;

// Cover point prefix of an entry. The names are built with if and else,
// because Verilator pads the shorter literal of a ?: with zero bytes.
function automatic string entry_kind(bit weighted, bit basket);
  string kind;
  if (weighted) kind = "weighted_";
  else kind = "plain_";
  if (basket) kind = {kind, "basket"};
  else kind = {kind, "pair"};
  return kind;
endfunction

function automatic bit seq_in(seq_t seq, string range);
  return seq >= stim.get({range, "_first_seq"}) && seq <= stim.get({range, "_last_seq"});
endfunction

// The model's pair updates replayed through its own estimator function,
// for the reach of s and e. The replay passes every update as tradable,
// which changes only its signals, and those are not used. Messages on
// which an entry's e needed more than 62 bits go to swing.
function automatic void cover_spread_ends(tb_pair_cfg cfg_of[int unsigned],
                                          output bit swing[logic [SEQ_W+MSG_IDX_W-1:0]][int unsigned]);
  ut_ref_pkg::ref_pair_mid_t update;
  ut_ref_pkg::ref_est_state_t state[int unsigned];
  longint low[int unsigned];
  longint high[int unsigned];
  while (model.pop_pair_mid(update)) begin
    tb_pair_cfg cfg = cfg_of[update.pair];
    ut_ref_pkg::ref_pair_cfg_t ref_cfg;
    ut_ref_pkg::ref_est_state_t entry;
    ut_ref_pkg::ref_est_out_t out;
    longint s_min = cfg.basket ? BASKET_S_MIN : PAIR_S_MIN;
    longint s_max = cfg.basket ? BASKET_S_MAX : PAIR_S_MAX;
    string kind = entry_kind(update.weighted, cfg.basket);
    if (update.weighted) begin
      bit whole_range = update.bid == PRICE_BOTTOM && update.ask == PRICE_TOP;
      cover_hit("weighted_mid_top", update.mid == WMID_TOP);
      cover_hit("weighted_mid_bottom", update.mid == WMID_BOTTOM);
      cover_hit("weighted_mid_top_whole_range", whole_range && update.mid == WMID_TOP);
      cover_hit("weighted_mid_bottom_whole_range", whole_range && update.mid == WMID_BOTTOM);
      cover_hit("weighted_book_one_to_max", update.bid_qty == 1 && update.ask_qty == QTY_TOP);
      cover_hit("weighted_book_max_to_one", update.bid_qty == QTY_TOP && update.ask_qty == 1);
      cover_hit("weighted_book_max_to_max", update.bid_qty == QTY_TOP && update.ask_qty == QTY_TOP);
      cover_hit("weighted_book_saturating", update.bid_qty == 1048574 && update.ask_qty == 1);
      cover_hit("weighted_book_saturating_mirror", update.bid_qty == 1 && update.ask_qty == 1048574);
    end
    ref_cfg.basket = cfg.basket;
    ref_cfg.beta = cfg.beta;
    ref_cfg.beta_c = cfg.beta_c;
    ref_cfg.k = cfg.k;
    ref_cfg.theta_in = cfg.theta_in;
    ref_cfg.theta_out = cfg.theta_out;
    ref_cfg.seed_var = cfg.seed_var;
    ref_cfg.warm_len = cfg.warm_len;
    if (state.exists(update.pair)) entry = state[update.pair];
    else ut_ref_pkg::ref_est_clear(entry);
    out = ut_ref_pkg::ref_est_update(entry, ut_ref_pkg::ref_est_cfg(ref_cfg), update.legs, update.mid, 1'b1);
    state[update.pair] = entry;
    if (out.sampled != update.sampled) begin
      fail($sformatf("spread replay: entry %0d, packet %0d message %0d sampled %0d, the model %0d", update.pair,
                     update.seq, update.msg_idx, out.sampled, update.sampled));
      continue;
    end
    if (!out.sampled) continue;
    if (!low.exists(update.pair) || out.s < low[update.pair]) low[update.pair] = out.s;
    if (!high.exists(update.pair) || out.s > high[update.pair]) high[update.pair] = out.s;
    if (update.weighted) begin
      cover_hit({kind, "_s_min"}, out.s == s_min);
      cover_hit({kind, "_s_max"}, out.s == s_max);
    end else begin
      cover_hit({kind, "_s_near_min"}, out.s - s_min <= PLAIN_S_MARGIN);
      cover_hit({kind, "_s_near_max"}, s_max - out.s <= PLAIN_S_MARGIN);
    end
    if (out.seeding) continue;
    cover_hit({kind, "_deviation_saturated"},
              out.d == ut_ref_pkg::D_MAX || out.d == -ut_ref_pkg::D_MAX);
    if (cfg.basket)
      cover_hit({kind, "_thresholds_beyond_61_bits"}, out.rhs_in >= RHS_62_BITS && out.rhs_out >= RHS_62_BITS);
    if (out.e >= E_62_BITS || out.e <= -E_62_BITS) begin
      cover_hit({kind, "_e_beyond_62_bits"});
      swing[msg_key(update.seq, update.msg_idx)][update.pair] = 1;
    end
  end
  foreach (low[pair])
    $display("INFO entry %0d spread from %0d to %0d, the range of its kind %0d to %0d", pair, low[pair], high[pair],
             cfg_of[pair].basket ? BASKET_S_MIN : PAIR_S_MIN, cfg_of[pair].basket ? BASKET_S_MAX : PAIR_S_MAX);
endfunction

// Groups by entry kind, ratio, k, leg price and phase
function automatic void cover_extreme_groups(tb_pair_cfg cfg_of[int unsigned],
                                             bit swing[logic [SEQ_W+MSG_IDX_W-1:0]][int unsigned]);
  foreach (bursts[b]) begin
    if (bursts[b].flush || bursts[b].abort) continue;
    for (int g = 0; g < bursts[b].groups(); g++) begin
      ord_rec_t first = bursts[b].leg_rec(g, 0);
      tb_pair_cfg cfg = cfg_of[first.pair];
      bit weighted = entry_weighted(first.epoch, first.pair);
      string kind = entry_kind(weighted, cfg.basket);
      bit entry = first.action inside {ACT_ENTER_LONG, ACT_ENTER_SHORT};
      for (int leg = 0; leg < bursts[b].group_legs[g]; leg++) begin
        ord_rec_t rec = bursts[b].leg_rec(g, leg);
        cover_hit({kind, "_leg_at_price_top"}, rec.price == PRICE_TOP);
        cover_hit({kind, "_leg_at_price_bottom"}, rec.price == PRICE_BOTTOM);
      end
      cover_hit({kind, "_group_whole_range"}, seq_in(first.seq, "range_two"));
      cover_hit({kind, "_group_band_edge"}, seq_in(first.seq, "range_one_narrow"));
      if (cfg.basket)
        cover_hit({kind, "_entry_on_e_beyond_62_bits"}, entry && swing.exists(msg_key(first.seq, first.msg_idx)) &&
                                                    swing[msg_key(first.seq, first.msg_idx)].exists(first.pair));
      if (!weighted) continue;
      cover_hit($sformatf("weighted_group_k%0d", cfg.k));
      cover_hit($sformatf("%s_beta_%0d", kind, cfg.beta));
      if (cfg.basket) cover_hit($sformatf("weighted_basket_beta_c_%0d", cfg.beta_c));
    end
  end
endfunction

// Quotes at the ends of the price range and across it, books at the ends
// of the weight, ratios at both ends and k of 2 and 16, on weighted entries
// and plain ones on the same instruments. The band of phase one refuses
// only quotes across the whole range, and phase two's band refuses none.
task automatic test_weighted_extremes();
  tb_pair_cfg cfg_of[int unsigned];
  bit swing[logic [SEQ_W+MSG_IDX_W-1:0]][int unsigned];
  string kinds[] = '{"weighted_pair", "weighted_basket", "plain_pair", "plain_basket"};
  string books[] = '{"one_to_max", "max_to_one", "max_to_max", "saturating", "saturating_mirror"};
  string ratios[] = '{"weighted_pair_beta_-32768", "weighted_pair_beta_32767", "weighted_basket_beta_-32768",
                      "weighted_basket_beta_32767", "weighted_basket_beta_c_-32768", "weighted_basket_beta_c_32767"};
  longint unsigned band_rejects;
  cycle_t base;
  bring_up("weighted_extremes");
  foreach (stim.pair[i]) cfg_of[stim.pair[i].pair] = stim.pair[i];
  model.keep_pair_mids(1);
  base = now + 20;
  start_traffic();

  // second band after a quiet time
  wait_until(base + stim.get("phase_two_at"));
  read_counter(ST_REJ_BAND, band_rejects);
  foreach (u_log.kept[i]) begin
    log_rec_t rec = u_log.kept[i];
    if (rec.outcome != OUT_REJECT || rec.reason != REJ_BAND || !seq_in(rec.seq, "range_one")) continue;
    if (entry_weighted(rec.epoch, rec.pair)) cover_hit("weighted_band_reject_whole_range");
    else cover_hit("plain_band_reject_whole_range");
  end
  $display("INFO band rejects before the second band %0d", band_rejects);
  apb_write(REG_RISK_BAND, 32'(stim.get("phase_two_band")));
  commit();

  finish_weighted_case();
  cover_spread_ends(cfg_of, swing);
  cover_extreme_groups(cfg_of, swing);
  expect_cover("weighted_band_reject_whole_range");
  expect_cover("plain_band_reject_whole_range");
  expect_cover("weighted_mid_top_whole_range");
  expect_cover("weighted_mid_bottom_whole_range");
  expect_cover("weighted_mid_top");
  expect_cover("weighted_mid_bottom");
  foreach (books[i]) expect_cover({"weighted_book_", books[i]});
  expect_cover("weighted_pair_s_min");
  expect_cover("weighted_pair_s_max");
  expect_cover("weighted_basket_s_min");
  expect_cover("weighted_basket_s_max");
  expect_cover("plain_pair_s_near_min");
  expect_cover("plain_pair_s_near_max");
  expect_cover("plain_basket_s_near_min");
  expect_cover("plain_basket_s_near_max");
  foreach (kinds[i]) begin
    expect_cover({kinds[i], "_group_whole_range"});
    expect_cover({kinds[i], "_group_band_edge"});
    expect_cover({kinds[i], "_leg_at_price_top"});
    expect_cover({kinds[i], "_leg_at_price_bottom"});
    expect_cover({kinds[i], "_deviation_saturated"});
    if (i % 2 == 0) continue;
    expect_cover({kinds[i], "_e_beyond_62_bits"});
    expect_cover({kinds[i], "_entry_on_e_beyond_62_bits"});
    expect_cover({kinds[i], "_thresholds_beyond_61_bits"});
  end
  expect_cover("weighted_group_k2");
  expect_cover("weighted_group_k16");
  foreach (ratios[i]) expect_cover(ratios[i]);
  expect_cover("weighted_exit");
  expect_cover("plain_group");
endtask

// A commit whose token goes in ahead of a message of four baskets, so that
// the skid holds that message and the next, whose first group is a plain
// pair's in even rounds and a weighted pair's in odd ones. The write
// completes 5 to 11 cycles ahead of the basket message's decisive byte.
task automatic test_latency_skid_long();
  int offsets[] = '{-11, -9, -7, -5};
  int unsigned triggers;
  int unsigned timed = 0;
  logic [SEQ_W+MSG_IDX_W-1:0] timed_key[$];
  epoch_t timed_epoch[$];
  bring_up("latency_skid_long");
  triggers = stim.get("triggers");
  if (triggers == 0) fail("latency_skid_long: the case names no trigger");
  start_traffic();
  for (int unsigned n = 0; n < triggers; n++) begin
    bit done;
    logic [SEQ_W+MSG_IDX_W-1:0] key;
    epoch_t epoch;
    commit_on_trigger("latency_skid_long", n, offsets[n % offsets.size()], done, key, epoch);
    if (!done) continue;
    timed++;
    timed_key.push_back(key);
    timed_epoch.push_back(epoch);
  end
  $display("INFO commits timed ahead of a message of four baskets: %0d", timed);
  finish_weighted_case();
  report_latency_split("latency_skid_long");

  // the skid ahead of the basket messages, and the pairs' first groups behind them
  foreach (timed_key[i]) begin
    bit held;
    bit ahead;
    skid_of_trigger("latency_skid_long", i, timed_key[i], timed_epoch[i], held, ahead);
    cover_hit("basket_message_skid_held", held);
  end
  foreach (latency_first[i]) begin
    bit behind_held = latency_first_behind[i] && latency_first_skid[i] && !latency_first_basket[i];
    cover_hit("plain_pair_behind_long_skid_held", behind_held && !latency_first_weighted[i]);
    cover_hit("weighted_pair_behind_long_skid_held", behind_held && latency_first_weighted[i]);
  end
  check_latency_target();
  expect_cover("basket_message_skid_held", 6);
  expect_cover("plain_pair_behind_long_skid_held", 3);
  expect_cover("weighted_pair_behind_long_skid_held", 3);
endtask

// Instrument-table churn: every slot holds an instrument, and the capture
// lists replacements, each a delete and an insert on one slot in a window
// of its own. Its frames quote only instruments that no replacement touches
// around them, so every lookup must hit.
task automatic lookup_command(input bit remove, input inst_id_t id, input int unsigned slot,
                              output lk_result_e result);
  logic [APB_DW-1:0] data;
  apb_write(REG_LK_KEY, id);
  apb_write(REG_LK_CMD, {6'h0, 10'(slot), 14'h0, 2'(remove)});
  poll(REG_LK_STATUS, 32'h1, 32'h0, remove ? "instrument delete" : "instrument insert", data);
  result = lk_result_e'(data[6:4]);
endtask

task automatic test_lookup_churn();
  inst_id_t id_of[int unsigned];
  longint unsigned misses;
  cycle_t base;
  cycle_t period;
  int unsigned done = 0;
  lk_result_e result;
  bring_up("lookup_churn");
  foreach (stim.inst_slot[i]) id_of[stim.inst_slot[i]] = stim.inst_id[i];
  period = stim.get("churn_period");
  base = now + 20;
  start_traffic(20);

  foreach (stim.replace_slot[step]) begin
    int unsigned slot = stim.replace_slot[step];
    inst_id_t id = stim.replace_id[step];
    cycle_t window = base + stim.get("churn_start") + step * period;
    if (now > window) begin
      fail($sformatf("replacement %0d starts after its window, which began at cycle %0d", step, window));
      break;
    end
    wait_until(window);
    lookup_command(1, id_of[slot], slot, result);
    if (result != LKR_OK) begin
      fail($sformatf("replacement %0d: delete of %08x from slot %0d gives %s", step, id_of[slot], slot,
                     result.name()));
      break;
    end
    lookup_command(0, id, slot, result);
    if (result != LKR_OK) begin
      fail($sformatf("replacement %0d: insert of %08x on slot %0d gives %s with %0d keys in the table",
                     step, id, slot, result.name(), id_of.size() - 1));
      break;
    end
    id_of[slot] = id;
    done++;

    // the capture's frames rely on every replacement staying in its window
    if (now >= window + period) begin
      fail($sformatf("replacement %0d ends at cycle %0d, after its window", step, now));
      break;
    end
  end
  $display("INFO %0d of %0d replacements made", done, stim.replace_slot.size());
  cover_hit("every_replacement_made", done == stim.replace_slot.size());

  // the capture quotes no ID outside the table once every replacement is made
  finish_case(1, 0);
  read_counter(ST_LOOKUP_MISS, misses);
  if (misses != 0 && done == stim.replace_slot.size())
    fail($sformatf("%0d lookup misses, with every quoted instrument in the table", misses));
  expect_cover("every_replacement_made");
endtask

// A frame cut right after the ask price of a BBO on X, whose message before
// it touched a leg of the entry on lane 3 (or X itself). Every lane must be
// checked on the book before the frame end, decide and be aborted with the
// frame, which the first round checks on its own beside the model.
task automatic test_bad_end_ask(string name);
  seq_t trigger;
  bit aborted[int unsigned];
  bring_up(name);
  trigger = stim.get("trigger_seq_0");
  start_traffic();
  finish_case();
  foreach (u_log.kept[i]) begin
    log_rec_t rec = u_log.kept[i];
    if (rec.seq != trigger || rec.msg_idx != 1 || rec.outcome != OUT_ABORT_FRAME) continue;
    if (aborted.exists(rec.pair)) fail($sformatf("entry %0d logged twice as aborted with packet %0d", rec.pair, trigger));
    aborted[rec.pair] = 1;
  end
  for (int pair = 0; pair < FANOUT; pair++) begin
    if (!aborted.exists(pair))
      fail($sformatf("entry %0d on lane %0d has no record aborted with the cut copy of packet %0d", pair, pair,
                     trigger));
    cover_hit("lane_aborted_with_cut_frame", aborted.exists(pair));
  end
  cover_bursts();
  expect_cover("lane_aborted_with_cut_frame", FANOUT);
  expect_cover("burst_aborted");
endtask

// An APB transfer whose access phase meets a reset of one to four cycles.
// The master holds psel and penable through the reset, as a bridge outside
// the block's reset does, and the transfer must complete only after it.
task automatic apb_reset_round(int unsigned length, bit write);
  logic [APB_DW-1:0] data;
  cycle_t setup_cycle;
  string what;
  string kind;
  // Names set apart, because Verilator pads a ?: of string literals with zero bytes
  if (write) begin
    what = "GAP_WINDOW write";
    kind = "write";
  end else begin
    what = "ID read";
    kind = "read";
  end
  fork
    if (write) apb_write(REG_GAP_WINDOW, 32'h1234);
    else apb_read(REG_ID, data);
    begin
      @(posedge clk);
      while (!(psel && !penable)) @(posedge clk);
      setup_cycle = now;
      @(posedge clk);
      reset_dut(length);
    end
  join
  if (u_apb.last_done <= reset_end_cycle)
    fail($sformatf("%s set up in cycle %0d completes in cycle %0d, inside the reset of cycles %0d to %0d", what,
                   setup_cycle, u_apb.last_done, reset_start_cycle, reset_end_cycle));
  cover_hit($sformatf("%s_after_reset_%0d", kind, length), u_apb.last_done > reset_end_cycle);
  if (!write && data != ID_VALUE) fail($sformatf("ID read held across reset gives 0x%08x", data));

  wait_init();
  if (!kill) fail($sformatf("o_kill low after the reset held over the %s", what));
  if (write) begin
    apb_read(REG_GAP_WINDOW, data);
    if (data != 32'h1234) fail($sformatf("GAP_WINDOW reads 0x%08x after a write of 0x1234 held over a %0d-cycle reset",
                                         data, length));
  end
endtask

task automatic test_apb_reset_hold();
  bring_up("main_path");
  for (int length = 1; length <= 4; length++) begin
    apb_reset_round(length, 1);
    apb_reset_round(length, 0);
  end
  configure();
  reload_positions();
  kill_clear();
  start_traffic();
  finish_case();
  for (int length = 1; length <= 4; length++) begin
    expect_cover($sformatf("write_after_reset_%0d", length));
    expect_cover($sformatf("read_after_reset_%0d", length));
  end
endtask

// ---------------------------------------------------------------------------
// Exits and wide limits at risk
// ---------------------------------------------------------------------------

// Risk rejects recorded in the log, by action
function automatic int unsigned log_rejects(reject_e reason, bit exits);
  int unsigned count = 0;
  foreach (u_log.kept[i])
    if (u_log.kept[i].reason == reason && u_log.kept[i].outcome == OUT_REJECT &&
        (u_log.kept[i].action inside {ACT_EXIT, ACT_DRAIN_EXIT}) == exits)
      count++;
  return count;
endfunction

// Two pairs facing opposite ways on one slot, against its limit and then
// against the gross limit, and an exit that closes at the gross limit
task automatic test_exit_limits();
  bring_up("exit_limits");
  start_traffic();
  finish_case();
  cover_hit("exit_position_reject", log_rejects(REJ_POSITION, 1) != 0);
  cover_hit("exit_gross_reject", log_rejects(REJ_GROSS, 1) != 0);
  cover_hit("exit_closed_at_gross_limit", model.exits_closed_at_gross != 0);
  expect_cover("exit_position_reject");
  expect_cover("exit_gross_reject");
  expect_cover("exit_closed_at_gross_limit");
endtask

// A reload while the kill switch is set, as software does it, with the
// session engine holding the same position
task automatic reload_slot(int unsigned index, longint value);
  logic [APB_DW-1:0] data;
  u_session.position[stim.inst_id[index]] = value;
  apb_write(REG_POS_WDATA, 32'(value));
  apb_write(REG_POS_CMD, {1'b1, 21'h0, 10'(stim.inst_slot[index])});
  poll(REG_POS_STATUS, 32'h1, 32'h0, "position reload", data);
endtask

// Gross as the session engine holds it, which a reload may put above the
// gross limit
function automatic longint unsigned session_gross();
  longint unsigned total = 0;
  foreach (u_session.position[id]) total += u_session.position[id] < 0 ? -u_session.position[id] :
                                                                        u_session.position[id];
  return total;
endfunction

localparam longint POS_MAX = 64'sh7FFF_FFFF;

// Limits of 0xFFFF_FFFF with positions reloaded near the ends of the
// signed 32-bit range. Instruments X, Y, V, W and U are entries 0 to 4.
task automatic test_wide_limits();
  cycle_t base;
  logic [APB_DW-1:0] data;
  bring_up("wide_limits");
  kill_set();
  reload_slot(0, POS_MAX - 5);
  kill_clear();
  base = now + 20;
  start_traffic();

  wait_until(base + stim.get("reload_2_at"));
  kill_set();
  reload_slot(0, -POS_MAX - 1);
  reload_slot(1, 0);
  kill_clear();

  wait_until(base + stim.get("reload_3_at"));
  kill_set();
  reload_slot(0, POS_MAX);
  reload_slot(1, -POS_MAX - 1);
  reload_slot(4, 100);
  gross_reloaded = session_gross();
  apb_read(REG_GROSS, data);
  cover_hit("gross_read_saturated", data == 32'hFFFF_FFFF);
  kill_clear();

  finish_case();
  apb_read(REG_GROSS, data);
  cover_hit("gross_read_saturated", data == 32'hFFFF_FFFF);
  cover_hit("entry_position_reject", log_rejects(REJ_POSITION, 0) != 0);
  cover_hit("exit_position_reject", log_rejects(REJ_POSITION, 1) != 0);
  cover_hit("entry_gross_reject", log_rejects(REJ_GROSS, 0) != 0);
  cover_hit("exit_closed_at_gross_limit", model.exits_closed_at_gross != 0);
  expect_cover("gross_read_saturated", 2);
  expect_cover("entry_position_reject");
  expect_cover("exit_position_reject");
  expect_cover("entry_gross_reject");
  expect_cover("exit_closed_at_gross_limit");
endtask

// ---------------------------------------------------------------------------
// Rejects ahead of a message's first order
// ---------------------------------------------------------------------------

// Every trigger makes four entries, and risk rejects the three that reach it
// first, so the fourth sends the message's first order, which must keep the
// latency target
task automatic test_reject_early_start();
  int unsigned rejects[logic [SEQ_W+MSG_IDX_W-1:0]];
  reject_e reason_of[logic [SEQ_W+MSG_IDX_W-1:0]];
  bit basket_of_msg[logic [SEQ_W+MSG_IDX_W-1:0]];
  bit sent[logic [SEQ_W+MSG_IDX_W-1:0]];
  bring_up("reject_early_start");
  start_traffic();
  finish_basket_case();
  foreach (u_log.kept[i]) begin
    log_rec_t rec = u_log.kept[i];
    logic [SEQ_W+MSG_IDX_W-1:0] key = msg_key(rec.seq, rec.msg_idx);
    if (!(rec.action inside {ACT_ENTER_LONG, ACT_ENTER_SHORT})) continue;
    if (!rejects.exists(key)) rejects[key] = 0;
    if (rec.outcome == OUT_SENT) sent[key] = 1;
    if (rec.reason inside {REJ_SIZE, REJ_RATE_PAIR}) begin
      rejects[key]++;
      reason_of[key] = reject_e'(rec.reason);
      basket_of_msg[key] = rec.legs == 3;
    end
  end
  foreach (rejects[key]) begin
    if (rejects[key] != 3 || !sent.exists(key)) continue;
    cover_hit("size_rejects_ahead_pair", reason_of[key] == REJ_SIZE && !basket_of_msg[key]);
    cover_hit("rate_rejects_ahead_pair", reason_of[key] == REJ_RATE_PAIR && !basket_of_msg[key]);
    cover_hit("size_rejects_ahead_basket", reason_of[key] == REJ_SIZE && basket_of_msg[key]);
  end
  report_latency_split("reject_early_start");
  check_latency_target();
  expect_cover("size_rejects_ahead_pair");
  expect_cover("rate_rejects_ahead_pair");
  expect_cover("size_rejects_ahead_basket");
endtask

// ---------------------------------------------------------------------------
// Rejects ahead of a message's first order, with the update engine busy
// ---------------------------------------------------------------------------

// Fill pattern around each trigger frame, from the frame's first word
localparam cycle_t BUSY_LEAD = 150;
localparam cycle_t BUSY_AFTER = 150;
localparam int unsigned BUSY_PERIOD = 9;
localparam int unsigned BUSY_FILLS = 6;
// A report taken in cycle t is processed in t + 1 at the earliest, its
// update is on o_pos four cycles later, and the engine writes it two cycles
// after that, so no fill taken after cycle c - 7 is written by cycle c
localparam int unsigned FILL_WRITE_LAT = 7;

// Cycle of the first beat of a message's first group, or 0 when it sent none
function automatic cycle_t first_beat_of(logic [SEQ_W+MSG_IDX_W-1:0] key);
  foreach (bursts[b]) begin
    if (bursts[b].flush || bursts[b].abort) continue;
    for (int g = 0; g < bursts[b].groups(); g++) begin
      ord_rec_t rec = bursts[b].leg_rec(g, 0);
      if (msg_key(rec.seq, rec.msg_idx) == key) return bursts[b].beat[bursts[b].group_at[g]].cycle;
    end
  end
  return 0;
endfunction

// The holders' orders stay open, and the test fills them one lot at a time,
// six fills every nine cycles over the holders and their legs a and b in
// turn, so that risk's update engine starts an update about every other
// cycle while each trigger's three rejects and its first order pass risk.
// The phase of the pattern against the trigger frame comes from the case.
task automatic test_reject_engine_busy();
  int unsigned holders;
  int unsigned triggers;
  order_id_t held[$];
  bit is_held[order_id_t];
  cycle_t base;
  cycle_t window_first[$];
  bit port_held[cycle_t];
  int unsigned fill_index = 0;
  int unsigned measured = 0;
  int unsigned late = 0;
  int unsigned worst = 0;
  bring_up("reject_engine_busy");
  holders = stim.get("holders");
  triggers = stim.get("triggers");
  if (holders == 0 || triggers == 0) begin
    fail("reject_engine_busy: the case names no holder or no trigger");
    return;
  end
  for (int pair = 0; pair < holders; pair++) u_session.pair_policy[pair] = '{u_session.POL_SILENT};
  base = now + 20;
  start_traffic(20);

  for (int n = 0; n < triggers; n++) begin
    tb_frame frame = frame_of(0, stim.get($sformatf("trigger_seq_%0d", n)));
    cycle_t start;
    cycle_t first;
    if (frame == null) begin
      fail($sformatf("reject_engine_busy: trigger %0d has no frame on line A", n));
      break;
    end

    // the line is idle ahead of every trigger, so its frame starts as captured
    start = base + frame.at + frame.ifg + 1;
    first = start - BUSY_LEAD + stim.get($sformatf("fill_phase_%0d", n));
    if (now + 1 >= first) begin
      fail($sformatf("reject_engine_busy: trigger %0d fills from cycle %0d, which has passed", n, first));
      break;
    end
    wait_until(first - 1);
    if (held.size() == 0) begin
      foreach (u_session.legs[id]) if (id[31:24] < holders) held.push_back(id);
      if (held.size() != holders) begin
        fail($sformatf("reject_engine_busy: %0d of %0d holders have an open order at the first trigger",
                       held.size(), holders));
        break;
      end
      foreach (held[i]) is_held[held[i]] = 1;
    end
    window_first.push_back(first);

    for (cycle_t at = first; at <= start + BUSY_AFTER; at += BUSY_PERIOD)
      for (int i = 0; i < BUSY_FILLS && at + i <= start + BUSY_AFTER; i++) begin
        u_session.push_report(at + i, held[fill_index % holders], (fill_index / holders) % 2, 1, 0, 0);
        fill_index++;
      end
    while (now <= start + BUSY_AFTER) begin
      @(posedge clk);
      if (rpt_valid && !rpt_ready) port_held[now] = 1;
    end
    if (frame.start_cycle != start)
      fail($sformatf("reject_engine_busy: trigger %0d starts in cycle %0d, its fills were placed for %0d", n,
                     frame.start_cycle, start));
  end

  // a fill makes a position update only on an order that is still open
  foreach (held[i])
    if (!u_session.legs.exists(held[i]))
      fail($sformatf("reject_engine_busy: order %08x of a holder closed under the fills", held[i]));
  finish_basket_case();

  // Each trigger's chain in risk, from the log: the rejects on lanes 0 to 2
  // and the pass on lane 3. Fills taken since the window opened that the
  // engine cannot have written by the chain's first start are in flight.
  // The port holds a report only while the report queue is full, which
  // these fills reach only when their updates wait for the engine.
  foreach (window_first[n]) begin
    seq_t seq = stim.get($sformatf("trigger_seq_%0d", n));
    logic [SEQ_W+MSG_IDX_W-1:0] key = msg_key(seq, 0);
    int unsigned refused = 0;
    reject_e reason = REJ_NONE;
    bit passed = 0;
    bit basket = 0;
    cycle_t chain_start = 0;
    cycle_t chain_end = 0;
    cycle_t beat;
    int unsigned taken = 0;
    int unsigned written = 0;
    int unsigned in_flight = 0;
    int unsigned held_cycles = 0;
    int latency = -1;
    string kind;
    string cause;
    foreach (u_log.kept[i]) begin
      log_rec_t rec = u_log.kept[i];
      cycle_t result = stage_cycle(rec, rec.d_risk);
      if (rec.seq != seq || rec.msg_idx != 0) continue;
      if (rec.lane == 3 && rec.outcome == OUT_SENT) begin
        passed = 1;
        basket = rec.legs == 3;
        chain_end = result;
      end else if (rec.lane < 3 && rec.outcome == OUT_REJECT && rec.reason inside {REJ_SIZE, REJ_RATE_PAIR}) begin
        refused++;
        reason = rec.reason;
        if (chain_start == 0 || result - RISK_RESULT_LAT < chain_start) chain_start = result - RISK_RESULT_LAT;
      end
    end
    if (basket) kind = "basket";
    else kind = "pair";
    if (reason == REJ_SIZE) cause = "size";
    else cause = "bucket";

    if (refused == 3 && passed) begin
      foreach (reports_cycle[r])
        if (is_held.exists(reports_sent[r].order_id) && reports_cycle[r] >= window_first[n] &&
            reports_cycle[r] <= chain_start)
          taken++;
      if (chain_start >= window_first[n] + FILL_WRITE_LAT)
        written = (chain_start - window_first[n] - FILL_WRITE_LAT) / 2 + 1;
      in_flight = taken > written ? taken - written : 0;
      for (cycle_t c = chain_start; c <= chain_end; c++) if (port_held.exists(c)) held_cycles++;
      cover_hit("reject_chain");
      cover_hit({kind, "_", cause, "_rejects_ahead"});
      cover_hit("update_in_flight_at_chain", in_flight != 0);
      cover_hit("report_port_held_at_chain", held_cycles != 0);
    end

    beat = first_beat_of(key);
    if (beat != 0 && good_decisive_cycle.exists(key)) begin
      latency = int'(beat - good_decisive_cycle[key]);
      measured++;
      if (latency > LATENCY_TARGET) late++;
      if (latency > worst) worst = latency;
    end
    $display("TRIGGER %0d packet %0d %s %s refused %0d phase %0d chain %0d-%0d fills %0d in_flight %0d port_held %0d first %0d",
             n, seq, kind, cause, refused, stim.get($sformatf("fill_phase_%0d", n)), chain_start, chain_end,
             taken, in_flight, held_cycles, latency);
  end
  $display("INFO reject_engine_busy: %0d of %0d trigger first orders past %0d cycles, the latest at %0d",
           late, measured, LATENCY_TARGET, worst);
  report_latency_split("reject_engine_busy");
  check_latency_target();
  expect_cover("reject_chain", triggers);
  expect_cover("update_in_flight_at_chain", triggers);
  expect_cover("report_port_held_at_chain", triggers);
  expect_cover("pair_bucket_rejects_ahead", triggers / 4);
  expect_cover("pair_size_rejects_ahead", triggers / 4);
  expect_cover("basket_bucket_rejects_ahead", triggers / 4);
  expect_cover("basket_size_rejects_ahead", triggers / 4);
endtask

// ---------------------------------------------------------------------------
// Rejects ahead of a message's first order, with software at risk's engine
// ---------------------------------------------------------------------------

localparam int unsigned ENGINE_SETS = 3;
localparam int unsigned ENGINE_LEAD = 60;
localparam int unsigned ENGINE_TAIL = 40;
// One command of each trigger has its POS_CMD write complete 9 to 17
// cycles after the decisive byte, a step later each round. Lane 0 starts
// in risk about 12 cycles after that byte and lane 3 presents its result
// about 5 later, so the command is outstanding during the chain and its
// engine start sweeps over the three early starts.
localparam int unsigned ENGINE_ALIGN_FIRST = 9;
localparam int unsigned ENGINE_ALIGN_SPAN = 9;
localparam int unsigned ENGINE_POLL_LIMIT = 2000;
localparam int unsigned ENGINE_MIN_CHAINS = 20;
localparam longint ENGINE_RELOAD = 777;

// Position commands: from the POS_CMD write's completion to the first
// access cycle of the POS_STATUS read that found BUSY clear
cycle_t engine_from[$];
cycle_t engine_to[$];
bit engine_reload[$];
longint engine_position[int unsigned];
int unsigned engine_reads;
int unsigned engine_reloads;
cycle_t engine_lag[2];
cycle_t engine_length;

function automatic inst_id_t inst_of_slot(int unsigned slot);
  foreach (stim.inst_slot[i]) if (stim.inst_slot[i] == slot) return stim.inst_id[i];
  fail($sformatf("slot %0d has no instrument in the capture", slot));
  return '0;
endfunction

// A position read or reload. The slots are ones that no decision changes,
// so the answer does not depend on when the engine serves the command.
task automatic engine_access(int unsigned slot, bit reload, longint value);
  logic [APB_DW-1:0] data;
  cycle_t called = now;
  cycle_t from;
  int unsigned polls = 0;
  if (reload) apb_write(REG_POS_WDATA, 32'(value));
  apb_write(REG_POS_CMD, {reload, 21'h0, 10'(slot)});
  from = u_apb.last_done;
  do begin
    apb_read(REG_POS_STATUS, data);
    polls++;
  end while (data[0] && polls < ENGINE_POLL_LIMIT);
  if (data[0]) fail($sformatf("position %s of slot %0d still busy after %0d polls", reload ? "reload" : "read",
                              slot, polls));
  engine_from.push_back(from);
  engine_to.push_back(u_apb.last_done - 1);
  engine_reload.push_back(reload);
  if (from - called > engine_lag[reload]) engine_lag[reload] = from - called;

  if (reload) begin
    engine_position[slot] = value;
    u_session.position[inst_of_slot(slot)] = value;
    engine_reloads++;
  end else begin
    longint want = engine_position.exists(slot) ? engine_position[slot] : 0;
    pos_view_t view = model.position(slot);
    apb_read(REG_POS_POSITION, data);
    if (longint'(pos_t'(data)) != want)
      fail($sformatf("position read of slot %0d gives %0d, %0d expected", slot, pos_t'(data), want));
    if (longint'(view.position) != want)
      fail($sformatf("model holds %0d on slot %0d, %0d expected", view.position, slot, want));
    engine_reads++;
  end
  if (now - called > engine_length) engine_length = now - called;
endtask

// Commands back to back around one trigger. Read rounds read the quiet and
// spare slots in turn. Reload rounds alternate reloads of a spare slot,
// which flip its sign and so leave gross as it was, with reads, and their
// aligned command is a reload.
task automatic engine_storm(int unsigned index, ref int unsigned turn);
  seq_t seq = stim.get($sformatf("trigger_seq_%0d", index));
  tb_frame frame = frame_of(0, seq);
  int unsigned round_index = index / ENGINE_SETS;
  bit reloads = round_index % 2 == 1;
  int unsigned quiet = stim.get("quiet_slots");
  cycle_t decisive;
  cycle_t aligned;
  if (frame == null || frame.mark_offset.size() == 0) begin
    fail($sformatf("trigger %0d (packet %0d) has no BBO frame on line A", index, seq));
    return;
  end
  wait_scheduled(frame);
  decisive = frame.word_cycle[frame.mark_offset[0] / 4];
  aligned = decisive + ENGINE_ALIGN_FIRST + round_index % ENGINE_ALIGN_SPAN;
  wait_until(decisive - ENGINE_LEAD);

  while (1) begin
    bit reload = reloads && turn % 2 == 0;
    int unsigned slot;
    if (reload) begin
      int unsigned spare = (turn / 2) % 2;
      slot = stim.get($sformatf("spare_slot_%0d", spare));
      engine_access(slot, 1, -engine_position[slot]);
    end else begin
      int unsigned pick = turn % (quiet + 2);
      slot = pick < quiet ? stim.get($sformatf("quiet_slot_%0d", pick)) :
                            stim.get($sformatf("spare_slot_%0d", pick - quiet));
      engine_access(slot, 0, 0);
    end
    turn++;
    if (now + engine_length + engine_lag[1] >= aligned) break;
  end

  // the aligned command
  wait_until(aligned - engine_lag[reloads]);
  if (reloads) begin
    int unsigned slot = stim.get($sformatf("spare_slot_%0d", index % 2));
    engine_access(slot, 1, -engine_position[slot]);
  end else begin
    engine_access(stim.get($sformatf("quiet_slot_%0d", index % quiet)), 0, 0);
  end
  if (engine_from[$] != aligned)
    fail($sformatf("trigger %0d: aligned command completed at %0d, %0d wanted", index, engine_from[$], aligned));

  while (now < decisive + ENGINE_TAIL) begin
    int unsigned pick = turn % (quiet + 2);
    engine_access(pick < quiet ? stim.get($sformatf("quiet_slot_%0d", pick)) :
                                 stim.get($sformatf("spare_slot_%0d", pick - quiet)), 0, 0);
    turn++;
  end
endtask

// Chains of three rejects and a sent group on one message, from the log.
// A chain runs from lane 0's start to lane 3's result, and its early
// starts are the starts of lanes 1 to 3.
function automatic void cover_engine_chains();
  log_rec_t by_msg[logic [SEQ_W+MSG_IDX_W-1:0]][$];
  int unsigned latency_pair[$];
  int unsigned latency_basket[$];
  foreach (u_log.kept[i]) by_msg[msg_key(u_log.kept[i].seq, u_log.kept[i].msg_idx)].push_back(u_log.kept[i]);
  foreach (by_msg[key]) begin
    log_rec_t recs[$] = by_msg[key];
    int unsigned rejects = 0;
    int sent = -1;
    cycle_t first_start = '1;
    cycle_t last_result = 0;
    cycle_t early[$];
    bit over = 0;
    bit over_reload = 0;
    bit at_early = 0;
    bit basket;
    int unsigned latency;
    int offset = -1;
    foreach (recs[i]) begin
      cycle_t result = stage_cycle(recs[i], recs[i].d_risk);
      if (recs[i].outcome == OUT_REJECT && recs[i].reason inside {REJ_SIZE, REJ_RATE_PAIR}) rejects++;
      else if (recs[i].outcome == OUT_SENT) sent = i;
      if (result - RISK_RESULT_LAT < first_start) first_start = result - RISK_RESULT_LAT;
      if (result > last_result) last_result = result;
      if (recs[i].lane != 0) early.push_back(result - RISK_RESULT_LAT);
    end
    if (recs.size() != FANOUT || rejects != FANOUT - 1 || sent < 0) continue;
    basket = recs[sent].legs == NUM_LEGS;

    // The lanes reach an idle risk a cycle apart and each one ahead is
    // rejected, so every decision starts in its arrival cycle, early or not
    foreach (recs[i]) begin
      cycle_t result = stage_cycle(recs[i], recs[i].d_risk);
      cycle_t arrival = stage_cycle(recs[i], recs[i].d_decide);
      if (result != arrival + RISK_RESULT_LAT)
        fail($sformatf("lane %0d of packet %0d reaches risk at %0d and presents its result at %0d, %0d expected",
                       recs[i].lane, recs[i].seq, arrival, result, arrival + RISK_RESULT_LAT));
    end
    latency = recs[sent].d_beat - recs[sent].d_field;
    foreach (engine_from[c]) begin
      if (engine_from[c] > last_result || engine_to[c] < first_start) continue;
      over = 1;
      if (engine_reload[c]) over_reload = 1;
      foreach (early[e]) if (engine_from[c] <= early[e] && early[e] <= engine_to[c]) at_early = 1;
      if (good_decisive_cycle.exists(key) && engine_from[c] >= good_decisive_cycle[key] + ENGINE_ALIGN_FIRST &&
          engine_from[c] < good_decisive_cycle[key] + ENGINE_ALIGN_FIRST + ENGINE_ALIGN_SPAN)
        offset = int'(engine_from[c] - good_decisive_cycle[key]);
    end
    $display("CHAIN %s packet %0d %s, lane 0 start %0d, lane 3 result %0d, aligned command at +%0d, %s, latency %0d",
             basket ? "basket" : "pair", recs[sent].seq, recs[0].reason.name(), first_start, last_result, offset,
             over ? (over_reload ? "reload outstanding" : "read outstanding") : "no command outstanding", latency);
    if (basket) latency_basket.push_back(latency);
    else latency_pair.push_back(latency);
    cover_hit(basket ? "reject_chain_basket" : "reject_chain_pair");
    cover_hit(basket ? "engine_command_over_chain_basket" : "engine_command_over_chain_pair", over);
    cover_hit(basket ? "engine_reload_over_chain_basket" : "engine_reload_over_chain_pair", over_reload);
    cover_hit("engine_command_at_early_start", at_early);
  end
  latency_line("reject_engine_apb", "chain_pair", latency_pair);
  latency_line("reject_engine_apb", "chain_basket", latency_basket);
endfunction

// reject_early_start's chains while software keeps risk's update engine
// busy: position reads, and in every other round reloads of slots that no
// entry trades, back to back around each trigger
task automatic test_reject_engine_apb();
  int unsigned turn = 0;
  int unsigned chains_pair;
  int unsigned chains_basket;
  bring_up("reject_engine_apb");
  engine_from.delete();
  engine_to.delete();
  engine_reload.delete();
  engine_position.delete();
  engine_reads = 0;
  engine_reloads = 0;
  engine_lag = '{0, 0};
  engine_length = 0;

  // the spare slots hold +777 and -777 from the start, and every later
  // reload flips a sign, so gross stays put under the traffic
  kill_set();
  for (int spare = 0; spare < 2; spare++) begin
    int unsigned slot = stim.get($sformatf("spare_slot_%0d", spare));
    engine_access(slot, 1, spare == 0 ? ENGINE_RELOAD : -ENGINE_RELOAD);
  end
  kill_clear();

  start_traffic();
  for (int unsigned index = 0; index < stim.get("triggers"); index++) engine_storm(index, turn);
  $display("ENGINE %0d position reads and %0d reloads, write lag %0d/%0d, longest command %0d cycles", engine_reads,
           engine_reloads, engine_lag[0], engine_lag[1], engine_length);
  finish_basket_case();

  cover_engine_chains();
  report_latency_split("reject_engine_apb");
  check_latency_target();
  chains_pair = cover_hits.exists("reject_chain_pair") ? cover_hits["reject_chain_pair"] : 0;
  chains_basket = cover_hits.exists("reject_chain_basket") ? cover_hits["reject_chain_basket"] : 0;
  if (chains_pair + chains_basket != stim.get("triggers"))
    fail($sformatf("%0d triggers made %0d chains of three rejects and a sent group", stim.get("triggers"),
                   chains_pair + chains_basket));
  expect_cover("reject_chain_pair", ENGINE_MIN_CHAINS);
  expect_cover("reject_chain_basket", ENGINE_MIN_CHAINS);
  expect_cover("engine_command_over_chain_pair", chains_pair);
  expect_cover("engine_command_over_chain_basket", chains_basket);
  expect_cover("engine_reload_over_chain_pair");
  expect_cover("engine_reload_over_chain_basket");
  expect_cover("engine_command_at_early_start");
endtask
