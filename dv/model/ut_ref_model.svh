// Whole-block reference model. Every input carries the cycle in which it was
// on the block's ports, and the model handles inputs in cycle order as
// advance() moves its time on. A frame must be given (feed_frame) no later
// than its first word, with the word cycles it will have, or announced with
// feed_start() at its first word and given whole at its last.

// Timing the specification leaves to the design, as the model assumes it
parameter int unsigned INIT_CYCLES = 2048;
parameter int unsigned INIT_SLACK = 16;
parameter int unsigned COMMIT_DONE_LAT = 12;
parameter int unsigned FSM_LAT = 12;
parameter int unsigned RISK_LAT = 2;
parameter int unsigned FEND_LAT = 14;
// A frame end reaches the FSM behind its frame's updates, as a pair update
// of the same arbiter cycle would
parameter int unsigned FEND_FSM_LAT = FSM_LAT - PARSE_LAT - 1;
// A risk reject frees its pair's record two cycles after it leaves risk.
// Signals see the pair's new state from two cycles after a risk reject and
// from the cycle after a builder outcome at the FSM, which is a cycle later
// again in the model's signal stamps.
parameter int unsigned REJ_FREE_LAT = 2;
parameter int unsigned REJ_SIGNAL_LAT = 3;
parameter int unsigned OUT_SIGNAL_LAT = 2;
// The scan visits pair p in cycle p + 1 modulo NUM_PAIRS, counted from the
// first cycle with i_rst_n high (reset_cycle + 1 here), and the visit takes
// effect a cycle later
parameter int unsigned SCAN_PHASE = 3;
// A report item processed in cycle s holds back its pair's next item until
// s + 9, and signals see its effect from s + 9 on. The model stamps a signal
// with the cycle of its decision on o_dec, a cycle after the signal reaches
// the FSM, so stamps from s + 10 see the effect.
parameter int unsigned REPORT_SPACING = 9;
parameter int unsigned REPORT_EFFECT = 9;
// Position updates wait in the FSM's queue to risk and in risk's own queue.
// An update the pipe makes in cycle s enters the FSM's queue in s + 3, is
// taken on i_pos in u = s + 4 at the earliest, and risk's engine writes it
// in u + 2 at the earliest. The room in the FSM's queue counts the items of
// the three cycles before as well, with or without an update.
parameter int unsigned POS_QUEUE_DEPTH = 8;
parameter int unsigned POS_PUSH_LAT = 3;
parameter int unsigned RISK_POS_DEPTH = 4;
parameter int unsigned LOOKUP_CMD_CYCLES = 1024;
parameter int unsigned CMD_CYCLES = 64;
parameter int unsigned OUTCOME_SLACK = 24;
parameter int unsigned COMMIT_READ_SLACK = 400;
parameter int unsigned BUILD_QUEUE_LIMIT = 6;
parameter int unsigned RISK_QUEUE_LIMIT = 6;
parameter int unsigned HOST_LAG = 4;
// o_kill is set from s + 10 for a legged group whose last final report the
// pipe processed in s, from v + 2 for a pending timeout judged by the visit
// in v, and from w + 2 for a position update written in w that finds too
// little open quantity
parameter int unsigned LEGGED_KILL_LAT = 10;
parameter int unsigned TIMEOUT_KILL_LAT = 2;
parameter int unsigned ACCOUNT_KILL_LAT = 2;
// The book judges tag holds in the cycle before a message's ingress stamp,
// which is its header token's arbiter cycle less two; the log takes an
// outcome from its queue CHK_DELAY + 1 cycles after it
parameter int unsigned TAG_JUDGE_LAG = 3;
// A tag given within this many cycles of the end of its holds warns
parameter int unsigned TAG_SLACK = 4;
parameter int unsigned LOG_TAKE_LAT = 6;
parameter cycle_t RECORD_HELD = '1;
parameter longint POS_TOP = 64'sh7FFF_FFFF;
parameter longint OPEN_TOP = 64'sh00FF_FFFF;

// Pair FSM record
class ut_ref_pair;
  pair_state_e state;
  pair_state_e prior;
  int unsigned held[NUM_LEGS];
  bit legged;
  bit beta_neg;
  bit beta_c_neg;
  int unsigned legs;
  int unsigned serial;

  // Outstanding group
  order_id_t order_id;
  frame_id_t frame_id;
  action_e action;
  int unsigned legs_of_group;
  int unsigned qty[NUM_LEGS];
  int unsigned filled[NUM_LEGS];
  bit final_seen[NUM_LEGS];
  side_e side[NUM_LEGS];
  int unsigned slot[NUM_LEGS];
  bit sent;
  int unsigned cfg_qty_a;
  int unsigned cfg_qty_b;
  int unsigned cfg_qty_c;
  int unsigned cfg_tol;
  int unsigned cfg_cooldown;
  cycle_t timer_start;
  cycle_t left_pending;
  bit timed_out;

  // Release records, by the serial's lowest bit: the cycle each is free
  // again, RECORD_HELD while its group's outcome is still to come
  cycle_t record_free[2];
  // An outcome that found the other record held, and the state it gives
  bit deferred;
  pair_state_e deferred_state;
  bit record_wait;

  function new();
    state = PST_FLAT;
    prior = PST_FLAT;
    held = '{0, 0, 0};
    legged = 1'b0;
    beta_neg = 1'b0;
    beta_c_neg = 1'b0;
    legs = 2;
    legs_of_group = 2;
    serial = 0;
    sent = 1'b0;
    timed_out = 1'b0;
    left_pending = 0;
    record_free = '{0, 0};
    deferred = 1'b0;
    deferred_state = PST_FLAT;
    record_wait = 1'b0;
  endfunction
endclass

// Legs of a group whose pair a bad frame end has already freed, or whose
// release waits for its frame's end
class ut_ref_early;
  int unsigned legs;
  int unsigned slot[NUM_LEGS];
  side_e side[NUM_LEGS];
  int unsigned qty[NUM_LEGS];
endclass

// A report or a release waiting for the FSM's report pipe. A report keeps
// what its take cycle decided of it.
class ut_ref_pipe_item;
  cycle_t ready;
  int unsigned pair;
  rpt_t report;
  bit taken_ok;
  order_id_t order_id;
  int unsigned legs;
  int unsigned slot[NUM_LEGS];
  side_e side[NUM_LEGS];
  int unsigned qty[NUM_LEGS];
endclass

// Position update on its way from the report pipe to risk's write port
class ut_ref_pos_upd;
  int unsigned slot;
  side_e side;
  longint unsigned fill;
  longint unsigned release_qty;
  cycle_t cycle;
endclass

// Decisions and frame ends on their way through risk and the builder, with
// the configuration that their epoch gives them
class ut_ref_timed;
  bit frame_end;
  bit signal;
  bit fsm_release;
  cycle_t cycle;
  ut_ref_group group;
  ref_risk_cfg_t risk;
  longint unsigned limit[NUM_LEGS];
  int unsigned pair_rate;
  int unsigned pair_burst;
  frame_id_t frame_id;
  bit good;
  verdict_e verdict;
  bit risk_waits;

  // A comparator signal on its way to the FSM, with its message's context
  int unsigned pair;
  ref_est_out_t out;
  bit tradable;
  int unsigned lane;
  int unsigned fanout_lane;
  msg_tag_t tag;
  cycle_t port_cycle;
  epoch_t epoch;
  seq_t seq;
  int unsigned msg_idx;
  ref_quote_t quote[NUM_LEGS];
  ref_pair_cfg_t cfg;
endclass

// An entry of risk's input queue: a decision with its result item, or a
// token with its frame end's item (null for a commit)
class ut_ref_risk_entry;
  bit token;
  cycle_t arrival;
  ut_ref_timed item;
endclass

// Host inputs waiting for their cycle
typedef enum int {
  HEV_APB_WRITE,
  HEV_REPORT,
  HEV_INIT_DONE,
  HEV_MON_TRIP
} hev_kind_e;

class ut_ref_hev;
  hev_kind_e kind;
  cycle_t cycle;
  logic [31:0] addr;
  logic [31:0] data;
  rpt_t report;
endclass

class ut_ref_model;

  // Units
  ut_ref_arb arb;

  // Configuration, active and shadow
  ref_pair_cfg_t pair_active[NUM_PAIRS];
  ref_pair_cfg_t pair_shadow[NUM_PAIRS];
  bit pair_pending[NUM_PAIRS];
  bit pair_struct[NUM_PAIRS];
  longint unsigned limit_active[NUM_INSTRUMENTS];
  longint unsigned limit_shadow[NUM_INSTRUMENTS];
  bit limit_pending[NUM_INSTRUMENTS];
  ref_risk_cfg_t risk_active;
  ref_risk_cfg_t risk_shadow;
  bit risk_pending;
  line_cfg_t line_cfg[NUM_LINES];
  int unsigned pend_timeout;
  bit kill_on_legged;
  // FSM_CTRL.KILL_ON_LEGGED by the cycle of each write, and legged groups
  // whose kill request waits for the value in force in s + 8
  cycle_t legged_cfg_cycle[$];
  bit legged_cfg_value[$];
  cycle_t legged_judge[$];
  cycle_t stream_horizon;
  bit drain_req[NUM_PAIRS];
  bit drained_seen[NUM_PAIRS];
  bit drain_any;

  // Registers seen by software
  epoch_t epoch;
  epoch_t commit_reg;
  bit commit_busy;
  bit commit_refused;
  cycle_t commit_done_cycle;
  epoch_t commit_new_epoch;
  logic [IRQ_COUNT-1:0] irq_status;
  logic [IRQ_COUNT-1:0] irq_enable;
  logic [31:0] count_hold;
  cycle_t command_cycle;
  logic [31:0] lk_key;
  logic [31:0] lk_cmd;
  lk_result_e lk_result;
  logic [31:0] fo_cmd;
  logic [31:0] bk_cmd;
  logic [31:0] bk_data[8];
  logic [31:0] pos_cmd;
  logic [31:0] pos_wdata;
  logic [31:0] pos_data[3];

  // Stream state
  epoch_t stream_epoch;
  seq_t cur_seq;
  frame_id_t cur_frame_id;
  bit in_frame;
  int unsigned cur_msg;
  logic [31:0] cur_word[8];
  bit cur_hit;
  int unsigned cur_slot;
  epoch_t cur_epoch;
  msg_tag_t cur_tag;
  msg_tag_t next_tag;

  // Held tags: decisions that passed risk and have no outcome yet, and the
  // first cycle in which each tag is free of the holds that have ended
  int unsigned tag_groups[NUM_MSG_TAGS];
  cycle_t tag_free_at[NUM_MSG_TAGS];
  cycle_t log_take_last;
  int unsigned tags_skipped;
  bit waiting[int unsigned];

  // Instruments and book
  int unsigned lookup[inst_id_t];
  int fanout[NUM_INSTRUMENTS][FANOUT];
  inst_id_t book_id[NUM_INSTRUMENTS];
  int book_bid[NUM_INSTRUMENTS];
  int book_ask[NUM_INSTRUMENTS];
  int unsigned book_bid_qty[NUM_INSTRUMENTS];
  int unsigned book_ask_qty[NUM_INSTRUMENTS];
  seq_t book_seq[NUM_INSTRUMENTS];
  bit stale[NUM_INSTRUMENTS];
  trading_state_e status[NUM_INSTRUMENTS];
  bit touched[int unsigned];
  trading_state_e status_saved[int unsigned];

  // Pair estimator state, speculative within a frame
  ref_est_state_t est[NUM_PAIRS];
  ref_quote_t quote[NUM_PAIRS][NUM_LEGS];
  int unsigned est_gen[NUM_PAIRS];
  ref_est_state_t est_saved[int unsigned];
  bit pair_mid_on;
  ref_pair_mid_t pair_mid_q[$];
  ref_quote_t quote_saved[int unsigned][NUM_LEGS];
  int unsigned gen_saved[int unsigned];

  // Decision path
  ut_ref_pair pair[NUM_PAIRS];
  ut_ref_early early_release[order_id_t];

  // Frames as the FSM and risk see their ends: the groups each frame passed
  // at risk, which a bad end takes back, the releases the FSM holds until a
  // frame ends, and how frames ended (1 good, 2 bad)
  ut_ref_group frame_passed[frame_id_t][$];
  ut_ref_early frame_held[frame_id_t][$];
  order_id_t frame_held_id[frame_id_t][$];
  int unsigned frame_ended[frame_id_t];
  bit frame_in_builder[frame_id_t];
  longint position_of[NUM_INSTRUMENTS];
  longint unsigned open_buy[NUM_INSTRUMENTS];
  longint unsigned open_sell[NUM_INSTRUMENTS];
  longint tat_global;
  longint tat_pair[NUM_PAIRS];
  // Risk's input queue in arrival order and the tokens on their way to it.
  // Risk runs a cycle at a time with the update engine: the entry at the
  // head that started early in this cycle until the next one decides it,
  // the decision that stands in S1 in this cycle and the one that will in
  // the next, whether the head started in this cycle, the checked results
  // by cycle, and the queue rejects waiting to leave.
  ut_ref_risk_entry risk_q[$];
  cycle_t risk_token_arrival[$];
  ut_ref_timed risk_token_item[$];
  cycle_t risk_token_last;
  cycle_t signal_last;
  ut_ref_risk_entry risk_early;
  ut_ref_risk_entry risk_s1;
  ut_ref_risk_entry risk_s1_next;
  bit risk_started;
  risk_result_e risk_result_at[cycle_t];
  ut_ref_group risk_qrej_q[$];
  bit kill_r;
  cycle_t kill_cycle[$];
  bit kill_value[$];
  bit kill_from_apb[$];
  ut_ref_burst burst;

  // Report pipe and position updates: reports in take order, releases
  // waiting for the pipe, the release whose leg b comes next, the last cycle
  // the pipe has run, the first cycle each pair's next item may go, the
  // updates queued in the FSM and in risk, the update risk's engine holds
  // with the pair that started early beside it, risk's write cycles that
  // decisions use, the cycles in which decisions start normally, and each
  // slot's take-back with its cycle
  ut_ref_pipe_item pipe_reports[$];
  ut_ref_pipe_item pipe_releases[$];
  ut_ref_pipe_item pipe_release;
  int unsigned pipe_release_next;
  cycle_t pipe_time;
  cycle_t pipe_pair_next[NUM_PAIRS];
  ut_ref_pos_upd pos_fsm_q[$];
  ut_ref_pos_upd pos_risk_q[$];
  cycle_t pipe_item_cycle[$];
  bit risk_write_busy[cycle_t];
  ut_ref_pos_upd engine_update;
  ut_ref_risk_entry engine_beside;
  bit risk_dec_start[cycle_t];
  cycle_t takeback_cycle[int unsigned];
  longint unsigned takeback_buy[int unsigned];
  longint unsigned takeback_sell[int unsigned];
  cycle_t release_wait_max;
  // Cycles in which the next report could have gone, its pair free, but the
  // queue to risk had no room for it, the most of them in a row, and
  // reports processed with one place left, which take the room's last place
  int unsigned room_waits;
  int unsigned room_wait_run;
  int unsigned room_wait_max;
  cycle_t room_wait_last;
  int unsigned room_filled;

  // Builder queue and order port. Each entry is a passed group or a frame
  // end, in stream order; ready changes come from the testbench. The builder
  // has run every cycle before build_time. The port register holds a beat
  // that was not taken before port_scan.
  ut_ref_timed build_q[$];
  cycle_t build_time;
  bit port_busy;
  cycle_t port_scan;
  bit held;
  int unsigned beats_due;
  bit build_qrej[cycle_t];
  bit out_busy[cycle_t];
  ut_ref_group member_q[$];
  cycle_t member_from[$];
  outcome_e member_outcome[$];
  int unsigned member_index[$];
  bit ready_given;
  cycle_t ready_last;
  cycle_t ready_change_cycle[$];
  bit ready_change_value[$];
  bit ready_before;
  ut_ref_burst sent_wait[$];
  cycle_t sent_load[$];

  // Time
  cycle_t now;
  cycle_t reset_cycle;
  cycle_t init_cycle;
  bit init_done_given;
  bit line_open[NUM_LINES];
  cycle_t line_open_cycle[NUM_LINES];

  // Counters
  longint unsigned stat[ST_COUNT];
  longint unsigned lost;
  longint unsigned drops[NUM_LINES][NUM_DROP_REASONS];
  longint unsigned arb_stat_seen[8];
  longint unsigned arb_lost_seen;

  // Inputs waiting for their cycle
  ut_ref_frame frame_q[NUM_LINES][$];
  ut_ref_hev host_q[$];
  ut_ref_timed timed_q[$];

  // Set to print every decision, outcome and burst as the model makes it
  bit verbose;

  // Pairs kept pending for their previous group's release record, and the
  // entries such a pair refused
  int unsigned record_waits;
  int unsigned entries_refused_waiting;

  // Exits that passed with every leg closing and the gross position at or
  // past its limit
  int unsigned exits_closed_at_gross;

  // Results for the testbench
  ut_ref_burst burst_out[$];
  ut_ref_decision decision_out[$];

  // Decision log: records since the last reset, in the order the model made
  // them, and the counts the testbench settles for the ring
  ut_ref_decision log_out[$];
  longint unsigned log_made;
  bit log_enable;
  logic [LOG_FILL_W-1:0] log_level;

  // Integrity monitor registers. The model keeps no stage timing, so it
  // knows the latched cause only while none is expected; a test that trips
  // the monitor states the cause it expects and checks it itself.
  bit mon_enable;
  logic [31:0] mon_map[NUM_STAGES];
  logic [31:0] mon_win[NUM_STAGES];
  bit mon_map_known[NUM_STAGES];
  bit mon_win_known[NUM_STAGES];
  bit mon_trip_expected;

  // Tag and forwarded fan-out lanes of every BBO message, by message key
  msg_tag_t msg_tag[longint unsigned];
  int unsigned msg_lanes[longint unsigned];
  int unsigned msg_first_lane[longint unsigned];
  string warning_out[$];
  epoch_t msg_epoch[longint unsigned];

  // The flush burst belongs to a reset of the design, so construction
  // queues none
  function new();
    arb = new();
    foreach (pair[p]) pair[p] = new();
    reset(0);
    burst_out.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Reset: the cycle in which i_rst_n is first seen high again
  // ---------------------------------------------------------------------------

  function void reset(cycle_t cycle);
    ut_ref_burst flush;

    now = cycle;
    reset_cycle = cycle;
    init_cycle = cycle + INIT_CYCLES;
    init_done_given = 1'b0;
    arb.reset(cycle);
    foreach (pair_active[p]) begin
      pair_active[p] = pair_cfg_zero();
      pair_shadow[p] = pair_cfg_zero();
      pair_pending[p] = 1'b0;
      pair_struct[p] = 1'b0;
      drain_req[p] = 1'b0;
      drained_seen[p] = 1'b0;
      est[p] = '{default: 0};
      for (int leg = 0; leg < NUM_LEGS; leg++) quote[p][leg] = '{default: 0};
      est_gen[p] = 0;
      pair[p] = new();
      tat_pair[p] = longint'(cycle);
    end
    foreach (limit_active[i]) begin
      limit_active[i] = 0;
      limit_shadow[i] = 0;
      limit_pending[i] = 1'b0;
      position_of[i] = 0;
      open_buy[i] = 0;
      open_sell[i] = 0;
      book_id[i] = '0;
      book_bid[i] = 0;
      book_ask[i] = 0;
      book_bid_qty[i] = 0;
      book_ask_qty[i] = 0;
      book_seq[i] = '0;
      stale[i] = 1'b1;
      status[i] = TRD_HALTED;
      for (int lane = 0; lane < FANOUT; lane++) fanout[i][lane] = -1;
    end
    risk_active = '{default: 0};
    risk_shadow = '{default: 0};
    risk_pending = 1'b0;
    // Frames given ahead of time that start after the reset stay queued
    foreach (line_cfg[l]) begin
      line_cfg[l] = '0;
      line_open[l] = 1'b0;
      while (frame_q[l].size() > 0 && frame_q[l][0].word_cycle[0] < cycle) void'(frame_q[l].pop_front());
    end
    drain_any = 1'b0;
    pend_timeout = 24'hff_ffff;
    kill_on_legged = 1'b1;
    legged_cfg_cycle.delete();
    legged_cfg_value.delete();
    legged_judge.delete();
    stream_horizon = 0;
    epoch = '0;
    commit_reg = '0;
    commit_busy = 1'b0;
    commit_refused = 1'b0;
    commit_done_cycle = 0;
    irq_status = '0;
    irq_enable = '0;
    count_hold = '0;
    command_cycle = cycle;
    lk_key = '0;
    lk_cmd = '0;
    lk_result = LKR_OK;
    fo_cmd = '0;
    bk_cmd = '0;
    foreach (bk_data[i]) bk_data[i] = '0;
    pos_cmd = '0;
    pos_wdata = '0;
    foreach (pos_data[i]) pos_data[i] = '0;
    stream_epoch = '0;
    in_frame = 1'b0;
    cur_tag = '0;
    next_tag = '0;
    foreach (tag_groups[t]) begin
      tag_groups[t] = 0;
      tag_free_at[t] = 0;
    end
    log_take_last = 0;
    log_out.delete();
    log_enable = 1'b1;
    log_level = LOG_FILL_W'(128);
    mon_enable = 1'b1;
    mon_trip_expected = 1'b0;
    mon_reset_cfg();
    msg_tag.delete();
    msg_lanes.delete();
    msg_first_lane.delete();
    lookup.delete();
    touched.delete();
    status_saved.delete();
    est_saved.delete();
    quote_saved.delete();
    gen_saved.delete();
    tat_global = longint'(cycle);
    pipe_reports.delete();
    pipe_releases.delete();
    pipe_release = null;
    pipe_release_next = 0;
    pipe_time = cycle;
    foreach (pipe_pair_next[p]) pipe_pair_next[p] = 0;
    pos_fsm_q.delete();
    pos_risk_q.delete();
    pipe_item_cycle.delete();
    risk_write_busy.delete();
    engine_update = null;
    engine_beside = null;
    risk_dec_start.delete();
    takeback_cycle.delete();
    takeback_buy.delete();
    takeback_sell.delete();
    release_wait_max = 0;
    room_waits = 0;
    room_wait_run = 0;
    room_wait_max = 0;
    room_wait_last = 0;
    room_filled = 0;
    risk_q.delete();
    risk_token_arrival.delete();
    risk_token_item.delete();
    risk_token_last = 0;
    signal_last = 0;
    risk_early = null;
    risk_s1 = null;
    risk_s1_next = null;
    risk_started = 1'b0;
    risk_result_at.delete();
    risk_qrej_q.delete();
    kill_r = 1'b1;
    kill_cycle.delete();
    kill_value.delete();
    kill_from_apb.delete();
    burst = null;
    build_q.delete();
    // The reset flush beat is loaded in the first cycle
    build_time = cycle + 1;
    port_busy = 1'b1;
    port_scan = cycle + 1;
    held = 1'b0;
    beats_due = 0;
    build_qrej.delete();
    out_busy.delete();
    member_q.delete();
    member_from.delete();
    member_outcome.delete();
    member_index.delete();
    ready_given = 1'b0;
    ready_last = 0;
    ready_change_cycle.delete();
    ready_change_value.delete();
    ready_before = 1'b1;
    sent_wait.delete();
    sent_load.delete();
    foreach (stat[i]) stat[i] = 0;
    lost = 0;
    foreach (drops[l, r]) drops[l][r] = 0;
    foreach (arb_stat_seen[i]) arb_stat_seen[i] = 0;
    arb_lost_seen = 0;
    host_q.delete();
    timed_q.delete();
    waiting.delete();
    msg_epoch.delete();
    early_release.delete();
    frame_passed.delete();
    frame_held.delete();
    frame_held_id.delete();
    frame_ended.delete();
    frame_in_builder.delete();

    flush = new();
    flush.flush = 1'b1;
    flush.abort = 1'b1;
    flush.killed = 1'b0;
    flush.verdict = VRD_RESET;
    burst_out.push_back(flush);
  endfunction

  // The walks end at most INIT_CYCLES after reset. A testbench that watches
  // STATUS.INIT_DONE can give the exact cycle.
  function void init_done(cycle_t cycle);
    init_cycle = cycle;
    init_done_given = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------

  function void feed_start(int unsigned line, cycle_t cycle);
    line_open[line] = 1'b1;
    line_open_cycle[line] = cycle;
  endfunction

  function void feed_frame(ut_ref_frame frame);
    frame_q[frame.line].push_back(frame);
    line_open[frame.line] = 1'b0;
  endfunction

  // Accepted APB write in its pready cycle. Returns the expected pslverr.
  function bit apb_write(logic [31:0] addr, logic [31:0] data, cycle_t cycle,
                         logic [3:0] strb = 4'hf);
    ut_ref_hev host;
    bit error = write_error(addr, data, strb);
    if (error) return 1'b1;
    host = new();
    host.kind = HEV_APB_WRITE;
    host.cycle = cycle;
    host.addr = addr;
    host.data = data;
    host_q.push_back(host);
    return 1'b0;
  endfunction

  // Session report in its handshake cycle
  function void report(rpt_t report_in, cycle_t cycle);
    ut_ref_hev host = new();
    if ($isunknown(report_in)) begin
      warning_out.push_back($sformatf("report at cycle %0d has unknown bits and is ignored", cycle));
      return;
    end
    host.kind = HEV_REPORT;
    host.cycle = cycle;
    host.report = report_in;
    host_q.push_back(host);
  endfunction

  // i_ord_ready from the given cycle on. Without any call the port is taken
  // as always ready. Changes must come in cycle order.
  function void ord_ready(cycle_t cycle, bit ready);
    ready_given = 1'b1;
    if (cycle > ready_last) ready_last = cycle;
    if (ready_change_value.size() > 0 && ready_change_value[$] == ready) return;
    if (ready_change_value.size() == 0 && ready == ready_before) return;
    ready_change_cycle.push_back(cycle);
    ready_change_value.push_back(ready);
  endfunction

  // Handle everything a few cycles before the given one. The lag lets a
  // testbench pass an APB access in its pready cycle after its own
  // per-cycle advance() has already gone past that cycle.
  function void advance(cycle_t cycle);
    advance_to(cycle > HOST_LAG ? cycle - HOST_LAG : 0);
  endfunction

  function void advance_to(cycle_t cycle);
    cycle_t horizon = cycle;
    foreach (line_open[l]) if (line_open[l] && line_open_cycle[l] < horizon) horizon = line_open_cycle[l];
    while (host_q.size() > 0 && host_q[0].cycle < horizon) begin
      ut_ref_hev host = host_q.pop_front();
      run_stream(host.cycle);
      apply_host(host);
    end
    run_stream(horizon);
  endfunction

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

  // Bursts in port order, each once its last beat is decided
  function bit pop_burst(output ut_ref_burst burst_item);
    if (burst_out.size() == 0) return 1'b0;
    burst_item = burst_out.pop_front();
    return 1'b1;
  endfunction

  function int unsigned num_decisions();
    return decision_out.size();
  endfunction

  // Map rows and windows after reset, as *Integrity monitor*, Reset values
  // lists them: every MIN is 0
  function void mon_reset_cfg();
    int unsigned prev[NUM_STAGES] = '{0, 1 << STG_INGRESS, 1 << STG_LOOKUP,
        (1 << STG_INGRESS) | (1 << STG_LOOKUP) | (1 << STG_FIELD), 1 << STG_BOOK,
        1 << STG_FANOUT, 1 << STG_ESTIMATE, 1 << STG_COMPARE, 1 << STG_DECIDE, 1 << STG_RISK,
        1 << STG_ORDER, (1 << STG_RISK) | (1 << STG_ORDER) | (1 << STG_BEAT)};
    bit end_ok[NUM_STAGES] = '{0, 1, 0, 1, 0, 0, 0, 1, 1, 0, 0, 1};
    int unsigned max[NUM_STAGES] = '{0, 1023, 1023, 1023, 1023, 1023, 255, 255, 1023, 4095, 4095,
                                     16383};
    foreach (mon_map[s]) begin
      mon_map[s] = {15'd0, end_ok[s], 4'd0, 12'(prev[s])};
      mon_win[s] = {16'(max[s]), 16'd0};
      mon_map_known[s] = 1'b1;
      mon_win_known[s] = 1'b1;
    end
  endfunction

  // A monitor trip the testbench provoked and saw as o_kill rising: the
  // kill switch acts from that cycle, and the trips and interrupt count
  function void mon_trip(cycle_t cycle, int unsigned trips);
    ut_ref_hev host = new();
    int index = host_q.size();
    host.kind = HEV_MON_TRIP;
    host.cycle = cycle;
    host.data = trips;
    while (index > 0 && host_q[index-1].cycle > cycle) index--;
    host_q.insert(index, host);
  endfunction

  function void monitor_trip(cycle_t cycle, longint unsigned trips);
    mon_trip_expected = 1'b1;
    stat[ST_MONITOR_TRIPS] += trips;
    if (mon_enable) irq_status[IRQ_MONITOR] = 1'b1;
    set_kill(cycle);
  endfunction

  // The log's fill reached LOG_LEVEL, which the testbench sees because it
  // holds the reader
  function void log_level_reached();
    if (log_level != 0) irq_status[IRQ_LOG_LEVEL] = 1'b1;
  endfunction

  function void monitor_cause_cleared();
    mon_trip_expected = 1'b0;
  endfunction

  function bit message_tag(seq_t seq, int unsigned msg_idx, output msg_tag_t tag,
                           output int unsigned lanes, output int unsigned first_lane);
    longint unsigned key = msg_key(seq, msg_idx);
    if (!msg_tag.exists(key)) return 1'b0;
    tag = msg_tag[key];
    lanes = msg_lanes[key];
    first_lane = msg_first_lane.exists(key) ? msg_first_lane[key] : 0;
    return 1'b1;
  endfunction

  // Decision-log records made since the last reset, taken out
  function void take_log(output ut_ref_decision records[$]);
    records = log_out;
    log_out.delete();
  endfunction

  // Counters the testbench settles: ring overwrites depend on i_log_tready,
  // and monitor trips on the stage timing the model does not keep
  function void set_counter(stat_e which, longint unsigned value);
    stat[which] = value;
  endfunction

  function bit pop_decision(output ut_ref_decision decision);
    if (decision_out.size() == 0) return 1'b0;
    decision = decision_out.pop_front();
    return 1'b1;
  endfunction

  // Places where the specification leaves the outcome to timing that the
  // model cannot know; a test that compares exactly must avoid them
  function bit pop_warning(output string text);
    if (warning_out.size() == 0) return 1'b0;
    text = warning_out.pop_front();
    return 1'b1;
  endfunction

  function pos_view_t position(int unsigned slot);
    pos_view_t view;
    view.position = pos_t'(position_of[slot]);
    view.open_buy = qty_t'(open_buy[slot]);
    view.open_sell = qty_t'(open_sell[slot]);
    return view;
  endfunction

  function longint unsigned limit(int unsigned slot);
    return limit_active[slot];
  endfunction

  function longint unsigned gross_limit();
    return risk_active.gross_limit;
  endfunction

  function longint unsigned gross();
    longint unsigned total = 0;
    foreach (position_of[i]) total += position_of[i] < 0 ? -position_of[i] : position_of[i];
    return total;
  endfunction

  function longint unsigned counter(stat_e which);
    return stat[which];
  endfunction

  function longint unsigned lost_count();
    return lost;
  endfunction

  function longint unsigned drop_counter(int unsigned line, drop_e reason);
    return drops[line][reason];
  endfunction

  function pair_state_e pair_state(int unsigned pair_index);
    return pair[pair_index].state;
  endfunction

  // Pair updates with their mids, kept from the first keep_pair_mids(1) on
  // and taken out in stream order by pop_pair_mid
  function void keep_pair_mids(bit on);
    pair_mid_on = on;
  endfunction

  function bit pop_pair_mid(output ref_pair_mid_t update);
    if (pair_mid_q.size() == 0) return 1'b0;
    update = pair_mid_q.pop_front();
    return 1'b1;
  endfunction

  function ref_est_state_t est_state(int unsigned pair_index);
    return est[pair_index];
  endfunction

  function bit kill();
    return kill_r;
  endfunction

  function epoch_t active_epoch();
    return stream_epoch;
  endfunction

  // Epoch in force at a message. The commit token's place in the stream
  // decides it to the cycle, so the alternative is always the same epoch
  // and is kept only for the callers that pass it.
  function bit message_epoch(seq_t seq, int unsigned msg_idx, output epoch_t in_force,
                             output epoch_t alternative);
    longint unsigned key = msg_key(seq, msg_idx);
    if (!msg_epoch.exists(key)) return 1'b0;
    in_force = msg_epoch[key];
    alternative = in_force;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------

  function bit write_error(logic [31:0] addr, logic [31:0] data, logic [3:0] strb);
    if (!mapped(addr)) return 1'b1;
    if (strb != 4'hf) return 1'b1;
    if (read_only(addr)) return 1'b1;
    if (addr >= 32'h10000 && addr < 32'h14000 && addr[5:0] == 6'h0c &&
        (data[4:0] < K_MIN || data[4:0] > K_MAX))
      return 1'b1;
    if ((addr == 32'h100 || addr == 32'h140) && data[2:1] == 2'd3) return 1'b1;
    if (addr == 32'h084 && data[1:0] > 2'd1) return 1'b1;
    return 1'b0;
  endfunction

  function bit mapped(logic [31:0] addr);
    if (addr[1:0] != 2'b00 || addr >= 32'h100000) return 1'b0;
    if (addr inside {32'h000, 32'h004, 32'h010, 32'h014, 32'h018, 32'h020, 32'h024, 32'h030,
                     32'h034, 32'h038, 32'h040, 32'h044, 32'h048})
      return 1'b1;
    if (addr >= 32'h060 && addr < 32'h080) return 1'b1;
    if (addr inside {32'h080, 32'h084, 32'h088, 32'h090, 32'h094, 32'h0A0, 32'h0A4}) return 1'b1;
    if (addr >= 32'h0A8 && addr <= 32'h0C4) return 1'b1;
    if (addr >= 32'h0D0 && addr <= 32'h0E4) return 1'b1;
    if ((addr >= 32'h100 && addr < 32'h10C) || (addr >= 32'h120 && addr < 32'h140)) return 1'b1;
    if ((addr >= 32'h140 && addr < 32'h14C) || (addr >= 32'h160 && addr < 32'h180)) return 1'b1;
    if (addr >= 32'h200 && addr < 32'h240) return 1'b1;
    if (addr >= 32'h300 && addr < 32'h320) return 1'b1;
    if (addr >= 32'h340 && addr < 32'h340 + 4 * NUM_STAGES) return 1'b1;
    if (addr >= 32'h380 && addr < 32'h380 + 4 * NUM_STAGES) return 1'b1;
    if (addr inside {32'h3C0, 32'h3C4, 32'h3C8}) return 1'b1;
    if (addr >= 32'h1000 && addr < 32'h1000 + 8 * ST_COUNT) return 1'b1;
    if (addr >= 32'h1200 && addr < 32'h1208) return 1'b1;
    if (addr >= 32'h1400 && addr < 32'h1500) return 1'b1;
    if (addr >= 32'h10000 && addr < 32'h18000 && addr[5:0] != 6'h3c) return 1'b1;
    if (addr >= 32'h18000 && addr < 32'h1A000) return 1'b1;
    if (addr >= 32'h1A000 && addr < 32'h1C000 && addr[3:0] != 4'hc) return 1'b1;
    return 1'b0;
  endfunction

  function bit read_only(logic [31:0] addr);
    if (addr inside {32'h000, 32'h004, 32'h024, 32'h034, 32'h038, 32'h088, 32'h094, 32'h0A4,
                     32'h0D8, 32'h0DC, 32'h0E0, 32'h0E4})
      return 1'b1;
    if (addr >= 32'h070 && addr < 32'h080) return 1'b1;
    if (addr >= 32'h0A8 && addr <= 32'h0C4) return 1'b1;
    if (addr >= 32'h220 && addr < 32'h240) return 1'b1;
    if (addr >= 32'h304 && addr < 32'h320) return 1'b1;
    if (addr == 32'h3C8) return 1'b1;
    if (addr >= 32'h1000 && addr < 32'h1500) return 1'b1;
    if (addr >= 32'h10000 && addr < 32'h14000 && addr[5:0] >= 6'h2c) return 1'b1;
    if (addr >= 32'h14000 && addr < 32'h18000) return 1'b1;
    if (addr >= 32'h19000 && addr < 32'h1A000) return 1'b1;
    if (addr >= 32'h1A000 && addr < 32'h1B000 && addr[3:0] == 4'h8) return 1'b1;
    if (addr >= 32'h1B000 && addr < 32'h1C000) return 1'b1;
    return 1'b0;
  endfunction

  // Expected read data in the access's pready cycle. Returns 0 when the
  // value depends on timing the model does not know.
  function bit apb_read(logic [31:0] addr, cycle_t cycle, output logic [31:0] data,
                        output bit slverr);
    bit known = 1'b1;
    advance_to(cycle);
    data = '0;
    slverr = !mapped(addr);
    if (slverr) return 1'b1;
    if (addr >= 32'h10000 && addr < 32'h18000) return read_pair(addr, data);
    if (addr >= 32'h1A000 && addr < 32'h1C000) return read_basket(addr, data);
    if (addr >= 32'h18000 && addr < 32'h19000) begin
      int unsigned slot = (addr - 32'h18000) >> 2;
      data = 32'(limit_pending[slot] ? limit_shadow[slot] : limit_active[slot]);
      return 1'b1;
    end
    if (addr >= 32'h19000 && addr < 32'h1A000) begin
      data = 32'(limit_active[(addr-32'h19000)>>2]);
      return 1'b1;
    end
    if (addr >= 32'h1000 && addr < 32'h1500) return read_counter(addr, data);
    if (addr >= 32'h300 && addr < 32'h3D0) return read_monitor_log(addr, data);
    if (addr >= 32'h100 && addr < 32'h180) return read_line(addr, data);
    if (addr >= 32'h200 && addr < 32'h220) begin
      for (int b = 0; b < 32; b++) data[b] = drain_req[32*((addr-32'h200)>>2)+b];
      return 1'b1;
    end
    if (addr >= 32'h220 && addr < 32'h240) begin
      for (int b = 0; b < 32; b++) begin
        int unsigned index = 32 * ((addr - 32'h220) >> 2) + b;
        data[b] = drained(index);
        // Report handling latency is not stated, so a pair that left
        // PENDING just now is not yet known to be drained
        if (pair[index].left_pending != 0 && cycle < pair[index].left_pending + OUTCOME_SLACK)
          known = 1'b0;
      end
      return known;
    end
    if (addr >= 32'h060 && addr < 32'h080) begin
      ref_risk_cfg_t cfg = (addr < 32'h070 && risk_pending) ? risk_shadow : risk_active;
      case (addr[3:0])
        4'h0: data = 32'(cfg.band);
        4'h4: data = 32'(cfg.max_qty);
        4'h8: data = 32'(cfg.gross_limit);
        default: data = {16'(cfg.burst), 16'(cfg.rate)};
      endcase
      return 1'b1;
    end
    case (addr)
      32'h000: data = 32'h5554_3254;
      32'h004: begin
        data = {29'd0, kill_r, commit_busy, now >= init_cycle};
        known = commit_settled(cycle) && (init_done_given || now >= init_cycle + INIT_SLACK ||
                                 now + INIT_SLACK < init_cycle);
      end
      32'h010: data = arb.gap_window;
      32'h014: data = pend_timeout;
      32'h018: data = 32'(kill_on_legged);
      32'h020: data = 32'(kill_r);
      32'h024: data = gross() > 64'hFFFF_FFFF ? 32'hFFFF_FFFF : 32'(gross());
      32'h030: data = 32'(commit_reg);
      32'h034: begin
        data = {30'd0, commit_refused, commit_busy};
        known = commit_settled(cycle);
      end
      32'h038: begin
        data = 32'(epoch);
        known = commit_settled(cycle);
      end
      32'h040: data = 32'(irq_status);
      32'h044: data = 32'(irq_enable);
      32'h080: data = lk_key;
      32'h084: data = lk_cmd;
      32'h088: begin
        data = {25'd0, 3'(lk_result), 4'd0};
        known = cycle >= command_cycle + LOOKUP_CMD_CYCLES;
      end
      32'h094, 32'h0A4, 32'h0D8: known = cycle >= command_cycle + CMD_CYCLES;
      32'h090: data = fo_cmd;
      32'h0A0: data = bk_cmd;
      32'h0D0: data = pos_cmd;
      32'h0D4: data = pos_wdata;
      32'h0DC, 32'h0E0, 32'h0E4: begin
        data = pos_data[(addr-32'h0DC)>>2];
        known = cycle >= command_cycle + CMD_CYCLES;
      end
      default: begin
        if (addr >= 32'h0A8 && addr <= 32'h0C4) data = bk_data[(addr-32'h0A8)>>2];
        known = cycle >= command_cycle + CMD_CYCLES;
      end
    endcase
    return known;
  endfunction

  // How long a commit takes to pass risk depends on the traffic in front of
  // its token, so its status is left open for a while around the model's
  // own estimate
  function bit commit_settled(cycle_t cycle);
    if (commit_busy) return 1'b0;
    return commit_done_cycle == 0 || cycle >= commit_done_cycle + COMMIT_READ_SLACK;
  endfunction

  function bit read_pair(logic [31:0] addr, output logic [31:0] data);
    bit active_window = addr >= 32'h14000;
    int unsigned index = ((addr - (active_window ? 32'h14000 : 32'h10000)) >> 6);
    ref_pair_cfg_t cfg = (!active_window && pair_pending[index]) ? pair_shadow[index] :
                                                                     pair_active[index];
    data = '0;
    case (addr[5:0])
      6'h00: data = {30'd0, cfg.weighted, cfg.enable};
      6'h04: data = {6'd0, 10'(cfg.slot_b), 6'd0, 10'(cfg.slot_a)};
      6'h08: data = {16'd0, 16'(cfg.beta)};
      6'h0c: data = 32'(cfg.k);
      6'h10: data = {16'd0, 8'(cfg.theta_out), 8'(cfg.theta_in)};
      6'h14: data = 32'(cfg.size);
      6'h18: data = 32'(cfg.hedge_tol);
      6'h1c: data = 32'(cfg.warm_len);
      6'h20: data = 32'(cfg.cooldown);
      6'h24: data = 32'(cfg.seed_var);
      6'h28: data = {16'(cfg.burst), 16'(cfg.rate)};
      6'h2c: data = 32'(cfg.gen);
      6'h30: data = {16'(cfg.theta_out * cfg.theta_out), 16'(cfg.theta_in * cfg.theta_in)};
      6'h34: data = {cfg.beta_neg, 7'd0, 24'(cfg.qty_b)};
      default: data = {30'd0, pair_struct[index], pair_pending[index]};
    endcase
    return 1'b1;
  endfunction

  // Basket window: leg c's fields of the same entry and banks
  function bit read_basket(logic [31:0] addr, output logic [31:0] data);
    bit active_window = addr >= 32'h1B000;
    int unsigned index = (addr - (active_window ? 32'h1B000 : 32'h1A000)) >> 4;
    ref_pair_cfg_t cfg = (!active_window && pair_pending[index]) ? pair_shadow[index] :
                                                                     pair_active[index];
    data = '0;
    case (addr[3:0])
      4'h0: data = {15'd0, cfg.basket, 6'd0, 10'(cfg.slot_c)};
      4'h4: data = {16'd0, 16'(cfg.beta_c)};
      default: data = {cfg.beta_c_neg, 7'd0, 24'(cfg.qty_c)};
    endcase
    return 1'b1;
  endfunction

  function bit read_counter(logic [31:0] addr, output logic [31:0] data);
    longint unsigned value;
    if (addr >= 32'h1400) begin
      value = drops[(addr-32'h1400)>>7][addr[6:3]];
    end else if (addr >= 32'h1200) begin
      value = lost;
    end else begin
      value = stat[(addr-32'h1000)>>3];
    end
    if (addr[2]) begin
      data = count_hold;
    end else begin
      data = value[31:0];
      count_hold = value[63:32];
    end
    return 1'b1;
  endfunction

  // Monitor and log registers. The cause and its timestamps are zero while no
  // trip is expected; the free-running timestamp, the fill level and the
  // reset values of the map and windows are left to the testbench.
  function bit read_monitor_log(logic [31:0] addr, output logic [31:0] data);
    data = '0;
    if (addr >= 32'h340 && addr < 32'h340 + 4 * NUM_STAGES) begin
      data = mon_map[(addr-32'h340)>>2];
      return mon_map_known[(addr-32'h340)>>2];
    end
    if (addr >= 32'h380 && addr < 32'h380 + 4 * NUM_STAGES) begin
      data = mon_win[(addr-32'h380)>>2];
      return mon_win_known[(addr-32'h380)>>2];
    end
    case (addr)
      32'h300: data = 32'(mon_enable);
      32'h304, 32'h308, 32'h310: begin
        if (addr[2] == 1'b0) count_hold = '0;
        return !mon_trip_expected;
      end
      32'h30C, 32'h314: begin
        data = count_hold;
        return !mon_trip_expected;
      end
      32'h3C0: data = 32'(log_enable);
      32'h3C4: data = 32'(log_level);
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function bit read_line(logic [31:0] addr, output logic [31:0] data);
    int unsigned line = addr >= 32'h140;
    int unsigned offset = addr - (line ? 32'h140 : 32'h100);
    line_cfg_t cfg = line_cfg[line];
    data = '0;
    case (offset)
      32'h00: data = {4'd0, cfg.vlan_id, 13'd0, cfg.vlan_mode, cfg.enable};
      32'h04: data = 32'(cfg.udp_port);
      32'h08: data = 32'(cfg.group_valid);
      default: data = cfg.group_addr[(offset-32'h20)>>2];
    endcase
    return 1'b1;
  endfunction

  function void apply_host(ut_ref_hev host);
    now = host.cycle;
    fire_timeouts(host.cycle);
    case (host.kind)
      HEV_APB_WRITE: apply_write(host.addr, host.data, host.cycle);
      HEV_REPORT: apply_report(host.report, host.cycle);
      HEV_MON_TRIP: monitor_trip(host.cycle, host.data);
      default: ;
    endcase
    check_drained();
  endfunction

  // IRQ_DRAINED rises when some pair newly has its request and its drained
  // status both set
  function void check_drained();
    if (!drain_any) return;
    drain_any = 1'b0;
    foreach (drained_seen[p]) begin
      bit both = drained(p);
      if (both && !drained_seen[p]) irq_status[IRQ_DRAINED] = 1'b1;
      drained_seen[p] = both;
      if (drain_req[p]) drain_any = 1'b1;
    end
  endfunction

  function void apply_write(logic [31:0] addr, logic [31:0] data, cycle_t cycle);
    if (addr >= 32'h10000 && addr < 32'h14000) begin
      write_pair((addr - 32'h10000) >> 6, {1'b0, addr[5:0]}, data);
      return;
    end
    if (addr >= 32'h1A000 && addr < 32'h1B000) begin
      write_pair((addr - 32'h1A000) >> 4, {3'b100, addr[3:0]}, data);
      return;
    end
    if (addr >= 32'h18000 && addr < 32'h19000) begin
      limit_shadow[(addr-32'h18000)>>2] = data;
      limit_pending[(addr-32'h18000)>>2] = 1'b1;
      return;
    end
    if (addr >= 32'h060 && addr < 32'h070) begin
      if (!risk_pending) risk_shadow = risk_active;
      risk_pending = 1'b1;
      case (addr[3:0])
        4'h0: risk_shadow.band = data;
        4'h4: risk_shadow.max_qty = data[23:0];
        4'h8: risk_shadow.gross_limit = data;
        default: begin
          risk_shadow.rate = data[15:0];
          risk_shadow.burst = data[31:16];
        end
      endcase
      return;
    end
    if (addr >= 32'h100 && addr < 32'h180) begin
      int unsigned line = addr >= 32'h140;
      int unsigned offset = addr - (line ? 32'h140 : 32'h100);
      case (offset)
        32'h00: begin
          line_cfg[line].enable = data[0];
          line_cfg[line].vlan_mode = vlan_mode_e'(data[2:1]);
          line_cfg[line].vlan_id = data[27:16];
        end
        32'h04: line_cfg[line].udp_port = data[15:0];
        32'h08: line_cfg[line].group_valid = data[7:0];
        default: line_cfg[line].group_addr[(offset-32'h20)>>2] = data;
      endcase
      return;
    end
    if (addr >= 32'h340 && addr < 32'h340 + 4 * NUM_STAGES) begin
      mon_map[(addr-32'h340)>>2] = data & 32'h0001_0FFF;
      mon_map_known[(addr-32'h340)>>2] = 1'b1;
      return;
    end
    if (addr >= 32'h380 && addr < 32'h380 + 4 * NUM_STAGES) begin
      mon_win[(addr-32'h380)>>2] = data;
      mon_win_known[(addr-32'h380)>>2] = 1'b1;
      return;
    end
    if (addr >= 32'h200 && addr < 32'h220) begin
      for (int b = 0; b < 32; b++) drain_req[32*((addr-32'h200)>>2)+b] = data[b];
      drain_any = 1'b1;
      return;
    end
    case (addr)
      32'h010: arb.gap_window = data[23:0];
      32'h014: pend_timeout = data[23:0];
      32'h018: begin
        kill_on_legged = data[0];
        legged_cfg_cycle.push_back(cycle);
        legged_cfg_value.push_back(data[0]);
      end
      32'h020: begin
        if (data[0]) set_kill(cycle + 1, 1'b1);
        else if (data[1]) clear_kill(cycle + 1);
      end
      32'h030: write_commit(data[15:0], cycle);
      32'h040: irq_status &= ~data[IRQ_COUNT-1:0];
      32'h044: irq_enable = data[IRQ_COUNT-1:0];
      32'h048: if (data[0]) clear_counters();
      32'h080: lk_key = data;
      32'h084: begin
        command_cycle = cycle;
        lk_cmd = data;
        lk_result = data[1:0] == 2'd0 ? lookup_insert(lk_key, data[25:16]) : lookup_delete(lk_key);
        irq_status[IRQ_LOOKUP_DONE] = 1'b1;
      end
      32'h090: begin
        command_cycle = cycle;
        fo_cmd = data;
        fanout[data[9:0]][data[13:12]] = data[31] ? int'(data[23:16]) : -1;
        irq_status[IRQ_FANOUT_DONE] = 1'b1;
      end
      32'h0A0: begin
        int unsigned slot = data[9:0];
        command_cycle = cycle;
        bk_cmd = data;
        bk_data[0] = book_id[slot];
        bk_data[1] = book_bid[slot];
        bk_data[2] = book_ask[slot];
        bk_data[3] = book_bid_qty[slot];
        bk_data[4] = book_ask_qty[slot];
        bk_data[5] = {29'd0, stale[slot], 2'(status[slot])};
        bk_data[6] = book_seq[slot][31:0];
        bk_data[7] = book_seq[slot][63:32];
      end
      32'h0D0: begin
        int unsigned slot = data[9:0];
        command_cycle = cycle;
        pos_cmd = data;
        if (data[31]) position_of[slot] = longint'(signed'(pos_wdata));
        pos_data[0] = 32'(position_of[slot]);
        pos_data[1] = 32'(open_buy[slot]);
        pos_data[2] = 32'(open_sell[slot]);
      end
      32'h0D4: pos_wdata = data;
      32'h300: begin
        mon_enable = data[0];
        if (data[1]) mon_trip_expected = 1'b0;
      end
      32'h3C0: log_enable = data[0];
      32'h3C4: log_level = data[LOG_FILL_W-1:0];
      default: ;
    endcase
  endfunction

  function void clear_counters();
    foreach (stat[i]) stat[i] = 0;
    foreach (drops[l, r]) drops[l][r] = 0;
    lost = 0;
  endfunction

  function ref_pair_cfg_t pair_cfg_zero();
    ref_pair_cfg_t cfg;
    cfg = '{default: 0};
    return cfg;
  endfunction

  // Shadow write with the derived words. Offsets from 0x40 on are the
  // basket window's, which shares the entry's banks and flags.
  function void write_pair(int unsigned index, logic [6:0] offset, logic [31:0] data);
    ref_pair_cfg_t cfg;
    ref_pair_cfg_t active = pair_active[index];
    bit structural;

    cfg = pair_pending[index] ? pair_shadow[index] : active;
    case (offset)
      7'h00: begin
        cfg.enable = data[0];
        cfg.weighted = data[1];
      end
      7'h04: begin
        cfg.slot_a = data[9:0];
        cfg.slot_b = data[25:16];
      end
      7'h08: cfg.beta = int'(signed'(data[15:0]));
      7'h0c: cfg.k = data[4:0];
      7'h10: begin
        cfg.theta_in = data[7:0];
        cfg.theta_out = data[15:8];
      end
      7'h14: cfg.size = data[23:0];
      7'h18: cfg.hedge_tol = data[23:0];
      7'h1c: cfg.warm_len = data[15:0];
      7'h20: cfg.cooldown = data[15:0];
      7'h24: cfg.seed_var = data;
      7'h28: begin
        cfg.rate = data[15:0];
        cfg.burst = data[31:16];
      end
      7'h40: begin
        cfg.slot_c = data[9:0];
        cfg.basket = data[16];
      end
      7'h44: cfg.beta_c = int'(signed'(data[15:0]));
      default: ;
    endcase

    cfg.qty_b = hedge_qty(cfg.size, cfg.beta);
    cfg.beta_neg = cfg.beta < 0;
    cfg.qty_c = hedge_qty(cfg.size, cfg.beta_c);
    cfg.beta_c_neg = cfg.beta_c < 0;
    structural = cfg.slot_a != active.slot_a || cfg.slot_b != active.slot_b ||
                 cfg.beta != active.beta || cfg.slot_c != active.slot_c ||
                 cfg.basket != active.basket || cfg.beta_c != active.beta_c ||
                 cfg.weighted != active.weighted;
    cfg.gen = (structural || cfg.enable != active.enable) ? (active.gen + 1) % 256 : active.gen;
    pair_shadow[index] = cfg;
    pair_pending[index] = 1'b1;
    pair_struct[index] = structural;
  endfunction

  // Order quantity of a hedged leg, SIZE * |beta| rounded and saturated
  function int unsigned hedge_qty(int unsigned size, int beta);
    longint unsigned qty = (longint'(size) * (beta < 0 ? -beta : beta) + 2048) >> 12;
    return qty > 24'hff_ffff ? 24'hff_ffff : int'(qty);
  endfunction

  function bit drained(int unsigned index);
    return drain_req[index] && (pair[index].state == PST_FLAT || pair[index].state == PST_COOLDOWN);
  endfunction

  function void write_commit(epoch_t new_epoch, cycle_t cycle);
    commit_reg = new_epoch;
    foreach (pair_pending[p]) begin
      if (pair_pending[p] && pair_struct[p] && !drained(p)) begin
        commit_refused = 1'b1;
        irq_status[IRQ_COMMIT_REFUSED] = 1'b1;
        stat[ST_COMMITS_REFUSED]++;
        return;
      end
    end
    commit_refused = 1'b0;
    commit_busy = 1'b1;
    commit_new_epoch = new_epoch;
    commit_done_cycle = '1;

    // The request rises in the cycle the write completes, and the arbiter
    // acts on it from that cycle
    run_stream(cycle);
    if (arb.now > cycle)
      warning_out.push_back($sformatf("COMMIT at cycle %0d given after the model reached %0d",
                                      cycle, arb.now));
    if (arb.commit_req)
      warning_out.push_back($sformatf("COMMIT at cycle %0d while the model's previous token waits",
                                      cycle));
    arb.request_commit(new_epoch);

  endfunction

  function lk_result_e lookup_insert(inst_id_t id, int unsigned slot);
    if (slot >= NUM_INSTRUMENTS) return LKR_SLOT_RANGE;
    if (lookup.exists(id)) return LKR_DUPLICATE;
    lookup[id] = slot;
    return LKR_OK;
  endfunction

  function lk_result_e lookup_delete(inst_id_t id);
    if (!lookup.exists(id)) return LKR_ABSENT;
    lookup.delete(id);
    return LKR_OK;
  endfunction

  // ---------------------------------------------------------------------------
  // Kill switch
  // ---------------------------------------------------------------------------

  // Every change is kept with the first cycle in which o_kill has its new
  // value, and risk and the builder look it up by cycle as they get there
  function void set_kill(cycle_t cycle, bit from_apb = 1'b0);
    if (verbose) $display("model: kill set from cycle %0d", cycle);
    if (!kill_r) irq_status[IRQ_KILL] = 1'b1;
    kill_r = 1'b1;
    kill_change(cycle, 1'b1, from_apb);
  endfunction

  function void clear_kill(cycle_t cycle);
    if (verbose) $display("model: kill clear from cycle %0d", cycle);
    kill_r = 1'b0;
    kill_change(cycle, 1'b0, 1'b1);
  endfunction

  // A change that a KILL write made, for the testbench to hold o_kill to
  function bit kill_apb_change(cycle_t cycle, output bit value);
    foreach (kill_cycle[i]) begin
      if (kill_cycle[i] == cycle && kill_from_apb[i]) begin
        value = kill_value[i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void kill_change(cycle_t cycle, bit value, bit from_apb);
    int index = kill_cycle.size();
    if (cycle < build_time) begin
      warning_out.push_back($sformatf("kill change at cycle %0d given after the builder reached %0d",
                                      cycle, build_time));
      cycle = build_time;
    end
    while (index > 0 && kill_cycle[index-1] > cycle) index--;
    kill_cycle.insert(index, cycle);
    kill_value.insert(index, value);
    kill_from_apb.insert(index, from_apb);
  endfunction

  // o_kill in a cycle; reset leaves it set
  function bit kill_at(cycle_t cycle);
    bit value = 1'b1;
    foreach (kill_cycle[i]) begin
      if (kill_cycle[i] > cycle) break;
      value = kill_value[i];
    end
    return value;
  endfunction

  // First cycle after the given one in which o_kill changes, or 0
  function cycle_t kill_next(cycle_t cycle);
    foreach (kill_cycle[i]) if (kill_cycle[i] > cycle) return kill_cycle[i];
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Message stream
  // ---------------------------------------------------------------------------

  // Parse frames that start before the horizon, run the arbiter, and follow
  // its tokens through the rest of the path
  function void run_stream(cycle_t horizon);
    stream_horizon = horizon;
    legged_kills(horizon);
    settle_sent(horizon);
    foreach (frame_q[l]) begin
      while (frame_q[l].size() > 0 && frame_q[l][0].word_cycle[0] < horizon) begin
        ut_ref_frame frame = frame_q[l].pop_front();
        take_frame(frame);
      end
    end
    arb.run_until(horizon);
    while (arb.tok_out.size() > 0) begin
      ut_ref_tok tok = arb.tok_out.pop_front();
      fire_timeouts(tok.cycle);
      take_token(tok);
    end
    drain_timed(horizon);
    pipe_run_before(horizon);
    fire_timeouts(horizon);
    build_step(horizon);
    settle_sent(horizon);
    check_drained();
    collect_arb_stats();
    if (commit_busy && !arb.commit_req && horizon >= commit_done_cycle) begin
      commit_busy = 1'b0;
      epoch = commit_new_epoch;
      irq_status[IRQ_COMMIT_DONE] = 1'b1;
      stat[ST_COMMITS]++;
    end
    if (horizon > now) now = horizon;
  endfunction

  // Risk and the pipe run up to the cycle before each item. A cycle of risk
  // can place a result two cycles on, which comes ahead of the item.
  function void drain_timed(cycle_t horizon);
    forever begin
      ut_ref_timed item;
      cycle_t next = horizon;
      if (timed_q.size() > 0 && timed_q[0].cycle < horizon) next = timed_q[0].cycle;
      pipe_run_before(next);
      if (timed_q.size() > 0 && timed_q[0].cycle < next) continue;
      if (next == horizon) break;
      item = timed_q.pop_front();
      fire_timeouts(item.cycle);

      // A frame end whose token has not started leaves two cycles after the
      // earliest start still open
      if (item.frame_end && item.risk_waits) begin
        item.cycle = pipe_time + 1 + RISK_LAT;
        insert_timed(item);
        continue;
      end
      if (item.frame_end) begin
        risk_frame_end(item.frame_id, item.good, item.cycle);

        // A frame none of whose decisions got into the builder needs no
        // beat, and its end is dropped on arrival
        build_step(item.cycle);
        if (frame_in_builder.exists(item.frame_id)) begin
          frame_in_builder.delete(item.frame_id);
          build_q.push_back(item);
        end
        build_step(item.cycle + 1);
      end else if (item.fsm_release) begin
        frame_done(item.frame_id, item.good, item.cycle);
        if (!item.good) fsm_frame_end(item.frame_id, item.cycle);
      end else if (item.signal) begin
        fsm_signal(item);
      end else begin
        risk_check(item);
      end
    end
  endfunction

  function void collect_arb_stats();
    stat_e map[8] = '{ST_PKT_FORWARDED, ST_PKT_DUPLICATE, ST_PKT_BUSY_DROP, ST_PKT_WITHDRAWN,
                      ST_PKT_REPLAYED, ST_GAP_OPENED, ST_GAP_FILLED, ST_GAP_EXPIRED};
    foreach (map[i]) begin
      stat[map[i]] += arb.stat[i] - arb_stat_seen[i];
      arb_stat_seen[i] = arb.stat[i];
    end
    if (arb.lost != arb_lost_seen) irq_status[IRQ_GAP_LOSS] = 1'b1;
    lost += arb.lost - arb_lost_seen;
    arb_lost_seen = arb.lost;
  endfunction

  function void take_frame(ut_ref_frame frame);
    ut_ref_parsed parsed;
    int unsigned line = frame.line;
    stat_e frames = line == 0 ? ST_A_FRAMES : ST_B_FRAMES;
    stat_e bad = line == 0 ? ST_A_BAD_FRAMES : ST_B_BAD_FRAMES;
    stat_e filtered = line == 0 ? ST_A_FILTERED : ST_B_FILTERED;
    stat_e init_drops = line == 0 ? ST_A_INIT_DROPS : ST_B_INIT_DROPS;

    if (!init_done_given && frame.word_cycle[0] >= init_cycle &&
        frame.word_cycle[0] < init_cycle + INIT_SLACK)
      warning_out.push_back($sformatf("frame on line %0d at cycle %0d close to the walk's end",
                                      line, frame.word_cycle[0]));
    stat[frames]++;
    if (frame.word_cycle[0] < init_cycle) begin
      if (!init_done_given && frame.word_cycle[0] + INIT_SLACK >= init_cycle)
        warning_out.push_back($sformatf("frame on line %0d at cycle %0d may fall in the walk",
                                        line, frame.word_cycle[0]));
      stat[init_drops]++;
      drops[line][DROP_INIT]++;
      return;
    end
    parsed = ut_ref_parser::parse(frame, line_cfg[line]);
    if (parsed.drop != DROP_NONE) begin
      stat[filtered]++;
      drops[line][parsed.drop]++;
      return;
    end
    if (parsed.event_q[$].verdict != VRD_GOOD) stat[bad]++;
    if (parsed.event_q[$].verdict == VRD_LONG) stat[line == 0 ? ST_A_LONG_FRAMES : ST_B_LONG_FRAMES]++;
    foreach (parsed.event_q[i]) arb.add_event(line, parsed.event_q[i]);
  endfunction

  function longint unsigned msg_key(seq_t seq, int unsigned msg_idx);
    return {seq[47:0], 16'(msg_idx)};
  endfunction

  function void take_token(ut_ref_tok tok);
    case (tok.kind)
      TOK_FRAME_START: begin
        in_frame = 1'b1;
        cur_seq = tok.data;
        cur_frame_id = tok.frame_id;
        touched.delete();
        status_saved.delete();
        est_saved.delete();
        quote_saved.delete();
        gen_saved.delete();
      end
      TOK_FIELD: take_field(tok);
      TOK_FRAME_END: take_frame_end(tok);
      TOK_COMMIT: take_commit(tok);
      TOK_LOSS: begin
        foreach (stale[i]) stale[i] = 1'b1;
      end
      default: ;
    endcase
  endfunction

  // The book gives each BBO message the first tag after the previous one
  // that no decision holds in the cycle before the message's ingress stamp
  // (*Interface specification*, Decision log, Message tags). When every
  // other tag is held, the next one is taken anyway.
  function msg_tag_t allocate_tag(cycle_t cycle);
    msg_tag_t tag = next_tag;
    for (int i = 0; i + 1 < NUM_MSG_TAGS; i++) begin
      if (tag_free_at[tag] != 0 && tag_free_at[tag] + TAG_SLACK > cycle && tag_free_at[tag] <= cycle)
        warning_out.push_back($sformatf("tag %0d given at cycle %0d, free of its holds from %0d",
                                        tag, cycle, tag_free_at[tag]));
      if (tag_groups[tag] == 0 && tag_free_at[tag] <= cycle) return tag;
      tags_skipped++;
      tag++;
    end
    return next_tag;
  endfunction

  // A decision that passes risk holds its tag from the cycle after its
  // result
  function void tag_hold(msg_tag_t tag);
    tag_groups[tag]++;
  endfunction

  // Cycle in which the log takes an outcome of the given cycle out of its
  // queue: CHK_DELAY and one more, and one outcome a cycle
  function cycle_t log_take(cycle_t outcome);
    cycle_t take = outcome + LOG_TAKE_LAT;
    if (take <= log_take_last) take = log_take_last + 1;
    log_take_last = take;
    return take;
  endfunction

  // A held tag is free from the cycle after the log has taken the outcome,
  // or after the outcome itself when the log is disabled
  function void tag_release(msg_tag_t tag, cycle_t outcome);
    cycle_t free = (log_enable ? log_take(outcome) : outcome) + 1;
    if (tag_groups[tag] != 0) tag_groups[tag]--;
    if (free > tag_free_at[tag]) tag_free_at[tag] = free;
  endfunction

  // A risk reject holds its tag from two cycles after its outcome until the
  // log takes it, and a builder reject at once holds it from risk's pass
  function void tag_until_logged(msg_tag_t tag, cycle_t outcome);
    cycle_t free;
    if (!log_enable) return;
    free = log_take(outcome) + 1;
    if (free > tag_free_at[tag]) tag_free_at[tag] = free;
  endfunction

  function void take_commit(ut_ref_tok tok);
    foreach (pair_pending[p]) begin
      if (pair_pending[p]) begin
        pair_active[p] = pair_shadow[p];
        pair_pending[p] = 1'b0;
        pair_struct[p] = 1'b0;
      end
    end
    foreach (limit_pending[i]) begin
      if (limit_pending[i]) begin
        limit_active[i] = limit_shadow[i];
        limit_pending[i] = 1'b0;
      end
    end
    if (risk_pending) begin
      risk_active = risk_shadow;
      risk_pending = 1'b0;
    end
    stream_epoch = epoch_t'(tok.data);
    commit_done_cycle = tok.cycle + COMMIT_DONE_LAT;
    risk_token(tok, null);
  endfunction

  function void take_field(ut_ref_tok tok);
    if (tok.field == 0) begin
      longint unsigned key = msg_key(cur_seq, tok.msg_idx);
      cur_msg = tok.msg_idx;
      cur_hit = 1'b0;
      cur_epoch = stream_epoch;
      msg_epoch[key] = stream_epoch;
      if (tok.mtype == MSG_BBO) begin
        cur_tag = allocate_tag(tok.cycle - TAG_JUDGE_LAG);
        next_tag = cur_tag + 1'b1;
        msg_tag[key] = cur_tag;
        msg_lanes[key] = 0;
      end
    end
    if (tok.field < 8) cur_word[tok.field] = tok.data[31:0];

    // Lookup at the instrument field
    if (tok.field == FLD_INST && tok.mtype != MSG_HEARTBEAT) begin
      inst_id_t id = tok.data[31:0];
      cur_hit = lookup.exists(id) && tok.cycle >= init_cycle;
      if (cur_hit) cur_slot = lookup[id];
      else stat[ST_LOOKUP_MISS]++;
    end

    if (!cur_hit) return;
    if (tok.mtype == MSG_BBO && tok.field == FLD_BBO_ASK_PX) take_bbo(tok);
    if (tok.mtype == MSG_STATUS && tok.field == FLD_STATUS_STATE) begin
      if (!status_saved.exists(cur_slot)) status_saved[cur_slot] = status[cur_slot];
      // The feed reads any state above 3 as halted
      status[cur_slot] = tok.data[7:0] > 8'd3 ? TRD_HALTED : trading_state_e'(tok.data[1:0]);
      touched[cur_slot] = 1'b1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Book, fan-out and estimator
  // ---------------------------------------------------------------------------

  function void take_bbo(ut_ref_tok tok);
    int unsigned slot = cur_slot;
    int unsigned lane_count = 0;
    int unsigned lanes_read = 0;
    bit valid;

    book_id[slot] = cur_word[FLD_INST];
    book_bid_qty[slot] = cur_word[FLD_BBO_BID_QTY];
    book_ask_qty[slot] = cur_word[FLD_BBO_ASK_QTY];
    book_bid[slot] = int'(signed'(cur_word[FLD_BBO_BID_PX]));
    book_ask[slot] = int'(signed'(cur_word[FLD_BBO_ASK_PX]));
    book_seq[slot] = cur_seq;
    touched[slot] = 1'b1;
    valid = book_bid_qty[slot] != 0 && book_ask_qty[slot] != 0 && book_bid[slot] < book_ask[slot];
    stale[slot] = !valid;
    if (!valid) begin
      stat[ST_BOOK_INVALID]++;
      return;
    end

    // One update an entry, with every leg whose slot is this one in its mask.
    // A pair whose legs share the slot updates leg a alone, as before
    // baskets, so a two-leg entry sends what it always did. The book reads
    // one valid lane's leg entry a cycle, so an update waits behind every
    // valid lane ahead of it, forwarded or not.
    for (int lane = 0; lane < FANOUT; lane++) begin
      int index = fanout[slot][lane];
      ref_pair_cfg_t cfg;
      leg_mask_t legs;
      int unsigned leg_slot[NUM_LEGS];
      bit tradable = 1'b1;
      if (index < 0) continue;
      lanes_read++;
      cfg = pair_active[index];
      leg_slot = '{cfg.slot_a, cfg.slot_b, cfg.slot_c};
      legs = '0;
      for (int leg = 0; leg < entry_legs(cfg); leg++) legs[leg] = leg_slot[leg] == slot;
      if (!cfg.basket && legs == 3'b011) legs = 3'b001;
      if (!cfg.enable || legs == '0) continue;
      for (int leg = 0; leg < entry_legs(cfg); leg++)
        if (status[leg_slot[leg]] != TRD_OPEN || stale[leg_slot[leg]]) tradable = 1'b0;
      if (lane_count == 0) msg_first_lane[msg_key(cur_seq, cur_msg)] = lane;
      pair_update(index, legs, tradable, tok, lanes_read - 1, lane);
      lane_count++;
      msg_lanes[msg_key(cur_seq, cur_msg)] = lane_count;
    end
  endfunction

  function void save_pair(int unsigned index);
    if (est_saved.exists(index)) return;
    est_saved[index] = est[index];
    quote_saved[index] = quote[index];
    gen_saved[index] = est_gen[index];
  endfunction

  function int unsigned entry_legs(ref_pair_cfg_t cfg);
    return cfg.basket ? 3 : 2;
  endfunction

  function void pair_update(int unsigned index, leg_mask_t legs, bit tradable, ut_ref_tok tok,
                            int unsigned lane, int unsigned fanout_lane);
    ref_pair_cfg_t cfg = pair_active[index];
    ref_est_out_t out;
    int unsigned slot = cur_slot;
    longint mid;

    save_pair(index);
    if (est_gen[index] != cfg.gen) begin
      ref_est_clear(est[index]);
      est_gen[index] = cfg.gen;
    end
    for (int leg = 0; leg < NUM_LEGS; leg++) begin
      if (!legs[leg]) continue;
      quote[index][leg].slot = slot;
      quote[index][leg].inst_id = book_id[slot];
      quote[index][leg].bid = book_bid[slot];
      quote[index][leg].ask = book_ask[slot];
      quote[index][leg].bid_qty = book_bid_qty[slot];
      quote[index][leg].ask_qty = book_ask_qty[slot];
    end
    mid = ref_entry_mid(cfg.weighted, book_bid[slot], book_ask[slot], book_bid_qty[slot],
                        book_ask_qty[slot]);
    out = ref_est_update(est[index], ref_est_cfg(cfg), legs, mid, tradable);

    if (pair_mid_on) begin
      ref_pair_mid_t update;
      update.seq = cur_seq;
      update.msg_idx = cur_msg;
      update.frame_id = cur_frame_id;
      update.pair = index;
      update.fanout_lane = fanout_lane;
      update.legs = legs;
      update.weighted = cfg.weighted;
      update.bid = book_bid[slot];
      update.ask = book_ask[slot];
      update.bid_qty = book_bid_qty[slot];
      update.ask_qty = book_ask_qty[slot];
      update.mid = mid;
      update.sampled = out.sampled;
      update.cycle = tok.cycle;
      pair_mid_q.push_back(update);
    end
    if (!out.sampled) return;

    // The FSM acts at the signal's own cycle, on the banks of its message
    begin
      ut_ref_timed item = new();
      item.frame_end = 1'b0;
      item.signal = 1'b1;
      item.cycle = tok.cycle - PARSE_LAT - 1 + FSM_LAT + lane;
      item.pair = index;
      item.out = out;
      item.tradable = tradable;
      item.lane = lane;
      item.fanout_lane = fanout_lane;
      item.tag = cur_tag;
      item.port_cycle = tok.port_cycle;
      item.epoch = cur_epoch;
      item.seq = cur_seq;
      item.msg_idx = cur_msg;
      item.frame_id = cur_frame_id;
      item.quote = quote[index];
      item.cfg = cfg;
      item.risk = risk_active;
      foreach (item.limit[leg]) item.limit[leg] = limit_active[quote[index][leg].slot];
      item.pair_rate = cfg.rate;
      item.pair_burst = cfg.burst;
      if (item.cycle > signal_last) signal_last = item.cycle;
      insert_timed(item);
    end
  endfunction

  // Timed items stay in cycle order, ties in arrival order
  function void insert_timed(ut_ref_timed item);
    int index = timed_q.size();
    while (index > 0 && timed_q[index-1].cycle > item.cycle) index--;
    timed_q.insert(index, item);
  endfunction

  function void take_frame_end(ut_ref_tok tok);
    bit good = tok.data[3:0] == VRD_GOOD;
    in_frame = 1'b0;
    begin
      ut_ref_timed release_item = new();
      release_item.frame_end = 1'b0;
      release_item.signal = 1'b0;
      release_item.fsm_release = 1'b1;
      release_item.cycle = tok.cycle + FEND_FSM_LAT;
      release_item.frame_id = tok.frame_id;
      release_item.good = good;
      insert_timed(release_item);
    end
    if (!good) begin
      foreach (touched[slot]) stale[slot] = 1'b1;
      foreach (status_saved[slot]) status[slot] = status_saved[slot];
      foreach (est_saved[index]) begin
        est[index] = est_saved[index];
        quote[index] = quote_saved[index];
        est_gen[index] = gen_saved[index];
      end
    end
    touched.delete();
    status_saved.delete();
    est_saved.delete();
    quote_saved.delete();
    gen_saved.delete();
    begin
      ut_ref_timed item = new();
      item.frame_end = 1'b1;
      item.signal = 1'b0;
      item.frame_id = tok.frame_id;
      item.good = good;
      item.verdict = verdict_e'(tok.data[3:0]);
      risk_token(tok, item);
    end
  endfunction

  // A token reaches risk's queue behind every signal ahead of it in the
  // stream, and a commit takes the same cycles there as a frame end. A frame
  // end leaves risk two cycles after its start, and its timed item waits
  // until the token starts.
  function void risk_token(ut_ref_tok tok, ut_ref_timed item);
    cycle_t arrival = tok.cycle + FEND_LAT - RISK_LAT;
    if (signal_last != 0 && arrival <= signal_last) arrival = signal_last + 1;
    if (risk_token_last != 0 && arrival <= risk_token_last) arrival = risk_token_last + 1;
    risk_token_last = arrival;
    risk_token_arrival.push_back(arrival);
    risk_token_item.push_back(item);
    if (item == null) return;
    item.risk_waits = 1'b1;
    item.cycle = arrival + RISK_LAT;
    insert_timed(item);
  endfunction

  // ---------------------------------------------------------------------------
  // Pair FSM
  // ---------------------------------------------------------------------------

  // First cycle from the given one in which a signal sees the result of a
  // scan visit to the pair
  function cycle_t scan_visit(int unsigned index, cycle_t from);
    cycle_t phase = (from - reset_cycle) % NUM_PAIRS;
    cycle_t want = (index + SCAN_PHASE) % NUM_PAIRS;
    return from + (want + NUM_PAIRS - phase) % NUM_PAIRS;
  endfunction

  // The timer starts at the first visit that finds the pair in COOLDOWN, and
  // later visits come back every NUM_PAIRS cycles
  function void pair_time(int unsigned index, cycle_t cycle);
    ut_ref_pair state = pair[index];
    cycle_t flat;
    if (state.state != PST_COOLDOWN) return;
    flat = scan_visit(index, state.timer_start + 1);
    flat += NUM_PAIRS * ((state.cfg_cooldown + NUM_PAIRS - 1) / NUM_PAIRS);
    if (cycle >= flat) state.state = PST_FLAT;
  endfunction

  function void fsm_signal(ut_ref_timed item);
    int unsigned index = item.pair;
    ut_ref_pair state = pair[index];
    cycle_t decided = item.cycle;
    ref_est_out_t out = item.out;
    bit ok = out.sampled && item.tradable && out.warm;

    // Every outcome that a signal of this stamp sees has been made: risk's
    // results and frame ends of earlier stamps by the timed order, reports
    // by the pipe, and the builder's outcomes, which signals see two stamps
    // later, by running the builder up to the cycle before last
    build_step(decided);
    pair_time(index, decided);
    if (state.left_pending > decided) return;
    if (decided < reset_cycle + 256) return;
    if (verbose && out.sig != SIG_NONE)
      $display("model: pair %0d signal %s at cycle %0d, sampled %0d tradable %0d warm %0d, pair %s",
               index, out.sig.name(), decided, out.sampled, item.tradable, out.warm,
               state.state.name());
    if (state.state == PST_PENDING && state.record_wait && ok &&
        (out.sig == SIG_ENTER_LONG || out.sig == SIG_ENTER_SHORT))
      entries_refused_waiting++;
    case (state.state)
      PST_FLAT: begin
        if (ok && !drain_req[index] && (out.sig == SIG_ENTER_LONG || out.sig == SIG_ENTER_SHORT))
          decide(item, out.sig == SIG_ENTER_LONG ? ACT_ENTER_LONG : ACT_ENTER_SHORT);
      end
      PST_LONG, PST_SHORT: begin
        if (drain_req[index] && out.sampled && item.tradable) decide(item, ACT_DRAIN_EXIT);
        else if (!drain_req[index] && out.sig == SIG_EXIT && ok) decide(item, ACT_EXIT);
      end
      default: ;
    endcase
  endfunction

  function logic [ORD_W-1:0] record(ut_ref_group group, int unsigned leg);
    logic [ORD_W-1:0] data = '0;
    data[0+:32] = group.order_id;
    data[32+:8] = 8'(leg);
    data[40+:8] = 8'(group.side[leg]);
    data[48+:8] = 8'(group.action);
    data[64+:32] = group.inst_id[leg];
    data[96+:32] = 32'(group.qty[leg]);
    data[128+:32] = 32'(group.price[leg]);
    data[160+:16] = 16'(group.pair);
    data[176+:16] = group.epoch;
    data[192+:64] = group.seq;
    data[256+:16] = 16'(group.msg_idx);
    data[272+:16] = group.frame_id;
    data[288+:16] = 16'(group.slot[leg]);
    return data;
  endfunction

  function void decide(ut_ref_timed item, action_e action);
    int unsigned index = item.pair;
    ref_pair_cfg_t cfg = item.cfg;
    ut_ref_pair state = pair[index];
    ut_ref_group group = new();
    bit exit_action = action == ACT_EXIT || action == ACT_DRAIN_EXIT;
    bit from_long = state.state == PST_LONG;

    group.order_id = order_id_t'((index << 24) | (state.serial & 24'hff_ffff));
    group.pair = index;
    group.action = action;
    group.legs = exit_action ? state.legs : entry_legs(cfg);
    group.epoch = item.epoch;
    group.seq = item.seq;
    group.msg_idx = item.msg_idx;
    group.frame_id = item.frame_id;
    group.lane = item.lane;
    group.fanout_lane = item.fanout_lane;
    group.tag = item.tag;
    group.decisive_cycle = item.port_cycle;
    group.decide_cycle = item.cycle;

    // Sides and quantities. Legs b and c take the side opposite to leg a's,
    // or the same side when their beta is negative.
    group.side = '{SIDE_BUY, SIDE_BUY, SIDE_BUY};
    group.qty = '{0, 0, 0};
    if (!exit_action) begin
      bit long_spread = action == ACT_ENTER_LONG;
      group.side[0] = long_spread ? SIDE_BUY : SIDE_SELL;
      group.side[1] = (long_spread ^ cfg.beta_neg) ? SIDE_SELL : SIDE_BUY;
      group.qty[0] = cfg.size;
      group.qty[1] = cfg.qty_b;
      if (group.legs == 3) begin
        group.side[2] = (long_spread ^ cfg.beta_c_neg) ? SIDE_SELL : SIDE_BUY;
        group.qty[2] = cfg.qty_c;
      end
      state.beta_neg = cfg.beta_neg;
      state.beta_c_neg = cfg.beta_c_neg;
      state.legs = group.legs;
    end else begin
      group.side[0] = from_long ? SIDE_SELL : SIDE_BUY;
      group.side[1] = (from_long ^ state.beta_neg) ? SIDE_BUY : SIDE_SELL;
      group.qty[0] = state.held[0];
      group.qty[1] = state.held[1];
      if (group.legs == 3) begin
        group.side[2] = (from_long ^ state.beta_c_neg) ? SIDE_BUY : SIDE_SELL;
        group.qty[2] = state.held[2];
      end
    end
    for (int leg = 0; leg < NUM_LEGS; leg++) begin
      ref_quote_t leg_quote = item.quote[leg];
      if (leg >= group.legs) begin
        group.slot[leg] = 0;
        group.inst_id[leg] = '0;
        group.price[leg] = 0;
        group.mid[leg] = 0;
        group.record[leg] = '0;
        continue;
      end
      group.slot[leg] = leg_quote.slot;
      group.inst_id[leg] = leg_quote.inst_id;
      group.price[leg] = group.side[leg] == SIDE_BUY ? leg_quote.ask : leg_quote.bid;
      group.mid[leg] = longint'(leg_quote.bid) + longint'(leg_quote.ask);
      group.record[leg] = record(group, leg);
    end

    // The pair waits for the outcome, and its group takes a release record
    state.prior = state.state;
    state.state = PST_PENDING;
    state.record_free[state.serial & 1] = RECORD_HELD;
    state.deferred = 1'b0;
    state.serial++;
    state.order_id = group.order_id;
    state.frame_id = group.frame_id;
    state.action = action;
    state.legs_of_group = group.legs;
    state.qty = group.qty;
    state.filled = '{0, 0, 0};
    // A leg of quantity zero in an exit is final from the start, and a pair
    // has no leg c
    foreach (state.final_seen[leg])
      state.final_seen[leg] = leg >= group.legs || (group.qty[leg] == 0 && exit_action);
    state.side = group.side;
    state.slot = group.slot;
    state.sent = 1'b0;
    state.timed_out = 1'b0;
    state.cfg_qty_a = cfg.size;
    state.cfg_qty_b = cfg.qty_b;
    state.cfg_qty_c = cfg.qty_c;
    state.cfg_tol = cfg.hedge_tol;
    state.cfg_cooldown = cfg.cooldown;
    stat[ST_DECISIONS]++;
    queue_decision(group, item);
  endfunction

  // The bank is taken at the arrival, and the checks run at the result
  function void queue_decision(ut_ref_group group, ut_ref_timed signal_item);
    ut_ref_risk_entry entry = new();
    ut_ref_timed item = new();
    int index = risk_q.size();
    item.frame_end = 1'b0;
    item.signal = 1'b0;
    item.group = group;
    item.frame_id = group.frame_id;
    item.risk = signal_item.risk;
    item.limit = signal_item.limit;
    item.pair_rate = signal_item.pair_rate;
    item.pair_burst = signal_item.pair_burst;
    entry.token = 1'b0;
    entry.arrival = signal_item.cycle;
    entry.item = item;
    while (index > 0 && risk_q[index-1].arrival > entry.arrival) index--;
    risk_q.insert(index, entry);
  endfunction

  // A queue reject leaves risk in the given cycle
  function void risk_queue_reject(ut_ref_group group, cycle_t out);
    stat[ST_REJ_RISK_QUEUE]++;
    log_decision(group, OUT_REJECT, REJ_RISK_QUEUE, out, 1'b1, 0);
    tag_until_logged(group.tag, out);
    pair_outcome_reject(group.pair, group.order_id, out + REJ_FREE_LAT, 1'b0, out + REJ_SIGNAL_LAT);
  endfunction

  // ---------------------------------------------------------------------------
  // Risk
  // ---------------------------------------------------------------------------

  // Risk in a cycle, up to the engine's start: tokens that arrive join the
  // queue, an early start of the cycle before stands if the decision ahead
  // presents a reject and is dropped otherwise, and the head starts, early
  // while a decision stands in S1, unless it must wait
  function void risk_start(cycle_t cycle);
    cycle_t old;
    ut_ref_risk_entry head;
    while (risk_result_at.first(old) && old < cycle) risk_result_at.delete(old);
    risk_s1 = risk_s1_next;
    risk_s1_next = null;
    risk_started = 1'b0;

    while (risk_token_arrival.size() > 0 && risk_token_arrival[0] <= cycle) begin
      ut_ref_risk_entry entry = new();
      int index = risk_q.size();
      entry.token = 1'b1;
      entry.arrival = risk_token_arrival.pop_front();
      entry.item = risk_token_item.pop_front();
      while (index > 0 && risk_q[index-1].arrival > entry.arrival) index--;
      risk_q.insert(index, entry);
    end

    if (risk_early != null) begin
      if (risk_result_at.exists(cycle) && risk_result_at[cycle] == RISK_REJECT) begin
        void'(risk_q.pop_front());
        risk_s1 = risk_early;
        risk_result(risk_early, cycle - 1);
      end
      risk_early = null;
    end

    // Tokens start in any cycle but a basket's S1, decisions normally when no
    // decision is in S1 and no passed basket presents its result, and early
    // whenever one is in S1
    if (risk_q.size() == 0 || risk_q[0].arrival > cycle) return;
    head = risk_q[0];
    if (head.token) begin
      if (risk_s1 != null && risk_s1.item.group.legs == 3) return;
      void'(risk_q.pop_front());
      risk_started = 1'b1;
      if (head.item == null) return;
      foreach (timed_q[i]) begin
        if (timed_q[i] == head.item) begin
          timed_q.delete(i);
          break;
        end
      end
      head.item.risk_waits = 1'b0;
      head.item.cycle = cycle + RISK_LAT;
      insert_timed(head.item);
    end else if (risk_s1 == null &&
                 !(risk_result_at.exists(cycle) && risk_result_at[cycle] == RISK_PASS_BASKET)) begin
      void'(risk_q.pop_front());
      risk_started = 1'b1;
      risk_dec_start[cycle] = 1'b1;
      risk_s1_next = head;
      risk_result(head, cycle);
    end else if (risk_s1 != null) begin
      risk_early = head;
    end
  endfunction

  // Risk in a cycle, after the engine's start: a decision that arrived and
  // could not start is refused when six others stay in the queue, and a
  // queue reject leaves in the next cycle if no checked result does
  function void risk_finish(cycle_t cycle);
    int waiting = 0;
    foreach (risk_q[i]) if (risk_q[i].arrival <= cycle) waiting++;
    for (int i = risk_q.size() - 1; i >= 0; i--) begin
      if (risk_q[i].arrival != cycle || risk_q[i].token || risk_q[i] == risk_early) continue;
      if (waiting - 1 >= RISK_QUEUE_LIMIT) begin
        risk_qrej_q.push_back(risk_q[i].item.group);
        risk_q.delete(i);
        waiting--;
      end
    end

    if (risk_s1 == null && risk_qrej_q.size() > 0) risk_queue_reject(risk_qrej_q.pop_front(), cycle + 1);
  endfunction

  function bit risk_idle(cycle_t cycle);
    if (risk_early != null || risk_s1_next != null || risk_qrej_q.size() > 0) return 1'b0;
    if (risk_q.size() > 0 && risk_q[0].arrival <= cycle) return 1'b0;
    return risk_token_arrival.size() == 0 || risk_token_arrival[0] > cycle;
  endfunction

  function void risk_result(ut_ref_risk_entry entry, cycle_t start);
    entry.item.group.result_cycle = start + RISK_LAT;
    entry.item.cycle = start + RISK_LAT;
    insert_timed(entry.item);
  endfunction

  function bit bucket_ok(longint tat, int unsigned rate, int unsigned burst_size, cycle_t cycle);
    if (rate == 0) return 1'b1;
    if (burst_size == 0) return 1'b0;
    return tat - longint'(cycle) <= longint'(burst_size - 1) * longint'(rate);
  endfunction

  // Risk takes a position limit above the signed 32-bit range as its top
  function longint position_limit(longint unsigned limit_value);
    return limit_value > POS_TOP ? POS_TOP : longint'(limit_value);
  endfunction

  // Quantity of a leg with the other legs on its slot and side
  function longint side_qty(ut_ref_group group, int unsigned leg);
    longint qty = 0;
    for (int other = 0; other < group.legs; other++)
      if (group.slot[other] == group.slot[leg] && group.side[other] == group.side[leg])
        qty += group.qty[other];
    return qty;
  endfunction

  // Where a leg would take its slot with every fill it and the open orders
  // on its side can get, the other legs on the slot and side included
  function longint leg_reach(ut_ref_group group, int unsigned leg);
    int unsigned slot = group.slot[leg];
    if (group.side[leg] == SIDE_BUY) return position_of[slot] + longint'(open_buy[slot]) + side_qty(group, leg);
    return position_of[slot] - longint'(open_sell[slot]) - side_qty(group, leg);
  endfunction

  // Open quantity that the leg's side of its slot would hold
  function longint leg_open(ut_ref_group group, int unsigned leg);
    int unsigned slot = group.slot[leg];
    return longint'(group.side[leg] == SIDE_BUY ? open_buy[slot] : open_sell[slot]) + side_qty(group, leg);
  endfunction

  // Quantity that a decision adds to the gross check. An exit leg that
  // closes adds nothing.
  function longint unsigned gross_qty(ut_ref_group group);
    bit entry = group.action == ACT_ENTER_LONG || group.action == ACT_ENTER_SHORT;
    longint unsigned total = 0;
    for (int leg = 0; leg < group.legs; leg++) begin
      longint reach = leg_reach(group, leg);
      if (entry || (group.side[leg] == SIDE_BUY ? reach > 0 : reach < 0)) total += group.qty[leg];
    end
    return total;
  endfunction

  function longint unsigned open_total_now();
    longint unsigned total = 0;
    foreach (open_buy[i]) total += open_buy[i] + open_sell[i];
    return total;
  endfunction

  function reject_e risk_reason(ut_ref_timed item, cycle_t result);
    ut_ref_group group = item.group;
    ref_risk_cfg_t risk_cfg = item.risk;
    bit entry = group.action == ACT_ENTER_LONG || group.action == ACT_ENTER_SHORT;
    if (kill_at(result - 1) || result < init_cycle) return REJ_KILL;
    for (int leg = 0; leg < group.legs; leg++) begin
      if (group.qty[leg] > risk_cfg.max_qty || (entry && group.qty[leg] == 0)) return REJ_SIZE;
    end
    for (int leg = 0; leg < group.legs; leg++) begin
      longint gap = 2 * longint'(group.price[leg]) - group.mid[leg];
      if (gap < 0) gap = -gap;
      if (gap > 2 * longint'(risk_cfg.band)) return REJ_BAND;
    end

    // A leg counts the quantity of every other leg on its slot and side, and
    // the open quantity must stay within its 24 bits
    for (int leg = 0; leg < group.legs; leg++) begin
      longint limit_value = position_limit(item.limit[leg]);
      if (group.side[leg] == SIDE_BUY && leg_reach(group, leg) > limit_value) return REJ_POSITION;
      if (group.side[leg] == SIDE_SELL && leg_reach(group, leg) < -limit_value) return REJ_POSITION;
      if (leg_open(group, leg) > OPEN_TOP) return REJ_POSITION;
    end

    // An exit that counts no quantity passes whatever the gross position
    if ((entry || gross_qty(group) > 0) &&
        gross() + open_total_now() + gross_qty(group) > risk_cfg.gross_limit)
      return REJ_GROSS;
    if (!entry) return REJ_NONE;
    if (!bucket_ok(tat_global, risk_cfg.rate, risk_cfg.burst, result)) return REJ_RATE_GLOBAL;
    if (!bucket_ok(tat_pair[group.pair], item.pair_rate, item.pair_burst, result))
      return REJ_RATE_PAIR;
    return REJ_NONE;
  endfunction

  function void risk_check(ut_ref_timed item);
    ut_ref_group group = item.group;
    cycle_t result = group.result_cycle;
    reject_e reason;
    bit entry = group.action == ACT_ENTER_LONG || group.action == ACT_ENTER_SHORT;

    reason = risk_reason(item, result);
    risk_result_at[result] = reason != REJ_NONE ? RISK_REJECT : group.legs == 3 ? RISK_PASS_BASKET : RISK_PASS;
    if (reason != REJ_NONE) begin
      // A checked reject writes nothing, so its result cycle is free for a
      // position update
      case (reason)
        REJ_KILL: stat[ST_REJ_KILL]++;
        REJ_BAND: stat[ST_REJ_BAND]++;
        REJ_SIZE: stat[ST_REJ_SIZE]++;
        REJ_POSITION: stat[ST_REJ_POSITION]++;
        REJ_GROSS: stat[ST_REJ_GROSS]++;
        REJ_RATE_GLOBAL: stat[ST_REJ_RATE_GLOBAL]++;
        default: stat[ST_REJ_RATE_PAIR]++;
      endcase
      log_decision(group, OUT_REJECT, reason, result, 1'b1, 0);
      tag_until_logged(group.tag, result);
      pair_outcome_reject(group.pair, group.order_id, result + REJ_FREE_LAT, 1'b0,
                          result + REJ_SIGNAL_LAT);
      return;
    end

    if (!entry && gross_qty(group) == 0 && gross() + open_total_now() >= item.risk.gross_limit)
      exits_closed_at_gross++;

    // Each slot of the decision is written once, from the result cycle on
    // in leg order, so legs that share a slot leave a write cycle free
    for (int write = 0; write < reservation_writes(group); write++)
      risk_write_busy[result + write] = 1'b1;

    // Reservation and tokens. A decision is checked ahead of its frame end,
    // which takes the reservation back if the frame ends bad.
    for (int leg = 0; leg < group.legs; leg++) reserve(group.slot[leg], group.side[leg], group.qty[leg]);
    frame_passed[group.frame_id].push_back(group);
    if (entry) begin
      if (item.risk.rate != 0)
        tat_global = (tat_global > longint'(result) ? tat_global : longint'(result)) + item.risk.rate;
      if (item.pair_rate != 0)
        tat_pair[group.pair] = (tat_pair[group.pair] > longint'(result) ? tat_pair[group.pair] :
                                longint'(result)) + item.pair_rate;
    end
    build(group, result + 1);
  endfunction

  function int unsigned reservation_writes(ut_ref_group group);
    int unsigned writes = 0;
    for (int leg = 0; leg < group.legs; leg++) begin
      bit seen = 1'b0;
      for (int other = 0; other < leg; other++) seen |= group.slot[other] == group.slot[leg];
      if (!seen) writes++;
    end
    return writes;
  endfunction

  function void reserve(int unsigned slot, side_e side, int unsigned qty);
    if (side == SIDE_BUY) open_buy[slot] += qty;
    else open_sell[slot] += qty;
  endfunction

  // Position update from the FSM, fill and release on one leg, as risk's
  // engine writes it in the given cycle. A write in the cycle in which a bad
  // frame end leaves risk is judged with that frame's reservations still in
  // the open quantity, because the engine sees the voided flags a cycle
  // later than the checks do.
  function void pos_update(int unsigned slot, side_e side, longint unsigned fill,
                           longint unsigned release_qty, cycle_t cycle);
    longint unsigned taken_back = 0;
    if (fill == 0 && release_qty == 0) return;
    if (takeback_cycle.exists(slot) && takeback_cycle[slot] == cycle)
      taken_back = side == SIDE_BUY ? takeback_buy[slot] : takeback_sell[slot];
    if (side == SIDE_BUY) begin
      position_of[slot] += longint'(fill);
      if (open_buy[slot] + taken_back < fill + release_qty) set_kill(cycle + ACCOUNT_KILL_LAT);
      open_buy[slot] = open_buy[slot] < fill + release_qty ? 0 : open_buy[slot] - fill - release_qty;
    end else begin
      position_of[slot] -= longint'(fill);
      if (open_sell[slot] + taken_back < fill + release_qty) set_kill(cycle + ACCOUNT_KILL_LAT);
      open_sell[slot] = open_sell[slot] < fill + release_qty ? 0 : open_sell[slot] - fill - release_qty;
    end

    // Only a fill beyond the open quantity can leave the signed 32-bit
    // range, and the position stops at its end
    if (position_of[slot] > POS_TOP) position_of[slot] = POS_TOP;
    if (position_of[slot] < -POS_TOP - 1) position_of[slot] = -POS_TOP - 1;
  endfunction

  // A bad frame end on risk's o_dec in cycle e takes back every reservation
  // its frame passed, for checks from S1 in e and engine writes from e + 1.
  // It never sets the kill switch.
  function void risk_frame_end(frame_id_t frame_id, bit good, cycle_t cycle);
    if (!good && frame_passed.exists(frame_id)) begin
      foreach (frame_passed[frame_id][i]) begin
        ut_ref_group group = frame_passed[frame_id][i];
        for (int leg = 0; leg < group.legs; leg++) begin
          int unsigned slot = group.slot[leg];
          longint unsigned qty = group.qty[leg];
          if (!takeback_cycle.exists(slot) || takeback_cycle[slot] != cycle) begin
            takeback_cycle[slot] = cycle;
            takeback_buy[slot] = 0;
            takeback_sell[slot] = 0;
          end
          if (group.side[leg] == SIDE_BUY) begin
            takeback_buy[slot] += qty;
            open_buy[slot] = open_buy[slot] < qty ? 0 : open_buy[slot] - qty;
          end else begin
            takeback_sell[slot] += qty;
            open_sell[slot] = open_sell[slot] < qty ? 0 : open_sell[slot] - qty;
          end
        end
      end
    end
    frame_passed.delete(frame_id);
  endfunction

  // ---------------------------------------------------------------------------
  // Order builder
  // ---------------------------------------------------------------------------

  // A decision that passes risk in cycle r arrives at the builder in r, and
  // its queue entry carries r + 1, the first cycle its first beat can be on
  // the port. Entries that stay in the queue at the end of cycle r count
  // against it, and the head does not when it leaves in r. A queue reject is
  // on o_out in r + 1 and takes the kill removal's slot of cycle r.
  function void build(ut_ref_group group, cycle_t cycle);
    ut_ref_timed item;
    int unsigned staying;
    build_step(cycle);
    staying = build_q.size();
    if (build_time != cycle - 1)
      warning_out.push_back($sformatf("builder queue judged at cycle %0d with the builder at %0d",
                                      cycle - 1, build_time));
    else if (staying > 0 && head_leaves(cycle - 1)) staying--;
    if (staying >= BUILD_QUEUE_LIMIT) begin
      stat[ST_REJ_BUILD_QUEUE]++;
      build_qrej[cycle - 1] = 1'b1;
      out_busy[cycle] = 1'b1;
      log_decision(group, OUT_REJECT, REJ_BUILD_QUEUE, cycle, 1'b0, 0);
      tag_until_logged(group.tag, cycle);
      pair_outcome_reject(group.pair, group.order_id, cycle, 1'b1, cycle + OUT_SIGNAL_LAT);
      return;
    end
    item = new();
    item.frame_end = 1'b0;
    item.cycle = cycle;
    item.group = group;
    build_q.push_back(item);
    frame_in_builder[group.frame_id] = 1'b1;
    tag_hold(group.tag);
    build_step(cycle + 1);
  endfunction

  // Whether the head of the builder's queue leaves it in the given cycle, the
  // next one the builder runs: a group that loads its first beat, a frame
  // end that is taken, or an entry removed for kill. The same choice as
  // build_cycle makes, without its effects.
  function bit head_leaves(cycle_t cycle);
    ut_ref_timed item = build_q[0];
    bit kill = kill_at(cycle);
    if (build_q[0].cycle > cycle + 1) return 1'b0;
    if (burst != null && kill) return 1'b0;
    if (beats_due > 0) return 1'b0;
    if (kill) return 1'b1;
    if (item.frame_end && (burst == null || burst.frame_id != item.frame_id)) return 1'b1;
    if (!port_free_at(cycle)) return 1'b0;
    return item.frame_end || !held;
  endfunction

  // Value of i_ord_ready in a cycle
  function bit ready_at(cycle_t cycle);
    bit value = ready_before;
    if (!ready_given) return 1'b1;
    foreach (ready_change_cycle[i]) begin
      if (ready_change_cycle[i] > cycle) break;
      value = ready_change_value[i];
    end
    return value;
  endfunction

  // Ready changes that no beat still waiting can need
  function void prune_ready();
    cycle_t keep = port_busy ? port_scan : build_time;
    if (sent_load.size() > 0 && sent_load[0] < keep) keep = sent_load[0];
    while (ready_change_cycle.size() >= 2 && ready_change_cycle[1] <= keep) begin
      ready_before = ready_change_value.pop_front();
      void'(ready_change_cycle.pop_front());
    end
  endfunction

  // Whether the port register can load in a cycle: it is empty, or its beat
  // is taken in that cycle
  function bit port_free_at(cycle_t cycle);
    if (!port_busy) return 1'b1;
    for (cycle_t at = port_scan; at <= cycle; at++) begin
      if (ready_at(at)) begin
        port_busy = 1'b0;
        return 1'b1;
      end
    end
    port_scan = cycle + 1;
    return 1'b0;
  endfunction

  function void load_beat(cycle_t cycle);
    port_busy = 1'b1;
    port_scan = cycle + 1;
  endfunction

  // The builder, one cycle at a time up to horizon - 2. Cycle c loads at
  // most one beat into the port register, which offers it from c + 1, or
  // while kill is set and no burst is open removes one queue entry. While
  // the testbench drives i_ord_ready the builder never runs past the cycles
  // it has been told of.
  function void build_step(cycle_t horizon);
    cycle_t last;
    if (horizon < 2) return;
    last = horizon - 2;
    if (ready_given) begin
      cycle_t known = ready_last > now ? ready_last : now;
      if (known < last) last = known;
    end
    prune_ready();
    while (build_time <= last) begin
      cycle_t cycle = build_time;
      bit arrived = build_q.size() > 0 && build_q[0].cycle <= cycle + 1;
      bit kill = kill_at(cycle);

      // Nothing to do until the next arrival or kill change
      if (!arrived && beats_due == 0 && !(burst != null && kill) && member_q.size() == 0) begin
        cycle_t next = last + 1;
        cycle_t change = kill_next(cycle);
        if (build_q.size() > 0 && build_q[0].cycle - 1 < next) next = build_q[0].cycle - 1;
        if (burst != null && change != 0 && change < next) next = change;
        build_time = next > cycle ? next : cycle + 1;
        continue;
      end
      build_cycle(cycle, kill, arrived);
      out_cycle(cycle + 1);
      build_time = cycle + 1;
    end
  endfunction

  // Load order: a kill abort, the rest of the current group, the held beat
  // or the next group's first beat, the frame's last beat. The kill switch
  // is looked at before every beat, so a kill set while a group is under way
  // drops the group's remaining beats with the held one.
  function void build_cycle(cycle_t cycle, bit kill, bit arrived);
    ut_ref_timed item;
    bit free = port_free_at(cycle);

    // Kill abort of the open burst
    if (burst != null && kill) begin
      if (!free) return;
      load_beat(cycle);
      held = 1'b0;
      beats_due = 0;
      end_burst(cycle, 1'b1, 1'b1, VRD_GOOD);
      return;
    end

    // Middle beat of a basket group
    if (beats_due > 0) begin
      if (!free) return;
      load_beat(cycle);
      burst.beats++;
      beats_due--;
      return;
    end
    if (!arrived) return;
    item = build_q[0];

    // Kill removal, one entry a cycle, yielding to a queue reject
    if (kill) begin
      if (build_qrej.exists(cycle)) return;
      void'(build_q.pop_front());
      if (!item.frame_end) kill_reject(item.group, cycle + 1);
      return;
    end

    // Frame end: the held beat goes out last
    if (item.frame_end) begin
      if (burst == null || burst.frame_id != item.frame_id) begin
        void'(build_q.pop_front());
        return;
      end
      if (!free) return;
      void'(build_q.pop_front());
      load_beat(cycle);
      held = 1'b0;
      end_burst(cycle, !item.good, 1'b0, item.verdict);
      return;
    end

    // A new group of the open burst first releases the held beat
    if (!free) return;
    load_beat(cycle);
    if (held) begin
      held = 1'b0;
      burst.beats++;
      return;
    end
    void'(build_q.pop_front());
    held = 1'b1;
    beats_due = item.group.legs - 2;
    if (burst == null) begin
      burst = new();
      burst.seq = item.group.seq;
      burst.frame_id = item.group.frame_id;
      burst.abort = 1'b0;
      burst.killed = 1'b0;
      burst.flush = 1'b0;
      burst.verdict = VRD_GOOD;
      burst.beats = 0;
    end
    burst.group.push_back(item.group);
    burst.beats++;
  endfunction

  // o_out in a cycle: a queue reject or a kill reject if there is one,
  // otherwise the next aborted member that is due
  function void out_cycle(cycle_t cycle);
    ut_ref_group group;
    if (member_q.size() == 0 || member_from[0] > cycle || out_busy.exists(cycle)) return;
    group = member_q.pop_front();
    void'(member_from.pop_front());
    log_decision(group, member_outcome.pop_front(), REJ_NONE, cycle, 1'b0, member_index.pop_front());
    tag_release(group.tag, cycle);
    pair_outcome_abort(group.pair, group.order_id, cycle + 1, cycle + OUT_SIGNAL_LAT);
  endfunction

  // A decision removed for kill in cycle u is on o_out in u + 1
  function void kill_reject(ut_ref_group group, cycle_t cycle);
    out_busy[cycle] = 1'b1;
    log_decision(group, OUT_REJECT, REJ_KILL, cycle, 1'b0, 0);
    tag_release(group.tag, cycle);
    pair_outcome_reject(group.pair, group.order_id, cycle, 1'b1, cycle + OUT_SIGNAL_LAT);
  endfunction

  // A burst ends in the cycle its last beat is loaded. An aborted burst's
  // members are on o_out from two cycles later, one a cycle, in the cycles
  // that no reject takes. A sent burst's members wait for the take of its
  // last beat.
  function void end_burst(cycle_t cycle, bit aborted, bit killed, verdict_e verdict);
    outcome_e outcome = killed ? OUT_ABORT_KILL : (aborted ? OUT_ABORT_FRAME : OUT_SENT);
    burst.abort = aborted;
    burst.killed = killed;
    burst.verdict = verdict;
    burst_out.push_back(burst);
    if (verbose)
      $display("model: burst of packet %0d frame %0d ends at cycle %0d, %0d groups, abort %0d kill %0d",
               burst.seq, burst.frame_id, cycle, burst.group.size(), aborted, killed);
    stat[ST_BURSTS]++;
    if (killed) stat[ST_ABORT_KILL]++;
    else if (aborted) stat[ST_ABORT_FRAME]++;
    foreach (burst.group[i]) begin
      ut_ref_group group = burst.group[i];
      if (outcome == OUT_SENT) begin
        log_decision(group, outcome, REJ_NONE, cycle + i + 3, 1'b0, i);
        stat[ST_ORDERS_SENT]++;
        if (!ready_given) begin
          tag_release(group.tag, cycle + i + 3);
          pair_sent(group.pair, group.order_id, cycle + 2);
        end
      end else begin
        member_q.push_back(group);
        member_from.push_back(cycle + 2);
        member_outcome.push_back(outcome);
        member_index.push_back(i);
      end
    end
    if (outcome == OUT_SENT && ready_given) begin
      sent_wait.push_back(burst);
      sent_load.push_back(cycle + 1);
    end
    burst = null;
  endfunction

  // A sent burst's groups are outstanding from the take of its last beat,
  // once the testbench has told the model enough of i_ord_ready
  function void settle_sent(cycle_t horizon);
    while (sent_wait.size() > 0) begin
      cycle_t at = sent_load[0];
      while (at < horizon && !ready_at(at)) at++;
      if (at >= horizon) break;
      // The take marks every member's pair sent at once, and the members'
      // outcomes follow on o_out one a cycle
      foreach (sent_wait[0].group[i]) begin
        tag_release(sent_wait[0].group[i].tag, at + 2 + i);
        pair_sent(sent_wait[0].group[i].pair, sent_wait[0].group[i].order_id, at + 1);
      end
      void'(sent_wait.pop_front());
      void'(sent_load.pop_front());
    end
  endfunction

  function void log_decision(ut_ref_group group, outcome_e outcome, reject_e reason,
                            cycle_t cycle, bit from_risk, int unsigned member);
    ut_ref_decision decision = new();
    decision.order_id = group.order_id;
    decision.pair = group.pair;
    decision.action = group.action;
    decision.legs = group.legs;
    decision.epoch = group.epoch;
    decision.seq = group.seq;
    decision.msg_idx = group.msg_idx;
    decision.frame_id = group.frame_id;
    decision.lane = group.fanout_lane;
    decision.tag = group.tag;
    decision.outcome = outcome;
    decision.reason = reason;
    decision.from_risk = from_risk;
    decision.member = member;
    decision.decide_cycle = group.decide_cycle;
    decision.cycle = cycle;
    decision.index = log_made++;
    decision_out.push_back(decision);
    if (log_enable) begin
      log_out.push_back(decision);
      stat[ST_LOG_RECORDS]++;
    end
    if (verbose)
      $display("model: pair %0d order %08h %s epoch %0d packet %0d message %0d port cycle %0d: %s %s",
               group.pair, group.order_id, group.action.name(), group.epoch, group.seq,
               group.msg_idx, group.decisive_cycle, outcome.name(), reason.name());
  endfunction

  // ---------------------------------------------------------------------------
  // Outcomes and reports back at the pair
  // ---------------------------------------------------------------------------

  function bit is_entry(action_e action);
    return action == ACT_ENTER_LONG || action == ACT_ENTER_SHORT;
  endfunction

  function void start_cooldown(int unsigned index, cycle_t cycle);
    pair[index].state = PST_COOLDOWN;
    pair[index].timer_start = cycle;
  endfunction

  // A bad frame end at the FSM input returns every pair whose group of that
  // frame has no outcome yet to its state before the decision, for signals
  // from the next cycle, with no cooldown. The group's own outcome then
  // changes no pair state, and a builder outcome still releases its open
  // quantity. A pair whose next decision would need a release record that
  // the previous group still holds is not freed, and waits for its group's
  // own outcome.
  function void fsm_frame_end(frame_id_t frame_id, cycle_t cycle);
    foreach (pair[p]) begin
      ut_ref_pair state = pair[p];
      ut_ref_early early;
      if (state.state != PST_PENDING || state.sent || state.deferred || state.frame_id != frame_id)
        continue;
      if (state.record_free[!state.order_id[0]] > cycle) begin
        record_waits++;
        state.record_wait = 1'b1;
        if (verbose)
          $display("model: pair %0d kept pending at cycle %0d by the release record of its previous group",
                   p, cycle);
        continue;
      end
      early = new();
      early.legs = state.legs_of_group;
      early.slot = state.slot;
      early.side = state.side;
      early.qty = state.qty;
      early_release[state.order_id] = early;
      state.state = is_entry(state.action) ? PST_FLAT : state.prior;
      state.left_pending = cycle + 1;
      if (verbose)
        $display("model: pair %0d freed at cycle %0d by the bad end of frame %0d", p, cycle, frame_id);
    end
  endfunction

  // The outcome of a group that a bad frame end freed changes nothing: risk
  // has taken its reservation back
  function bit late_outcome(order_id_t order_id, cycle_t cycle);
    if (!early_release.exists(order_id)) return 1'b0;
    early_release.delete(order_id);
    record_done(order_id[31:24], order_id, cycle);
    return 1'b1;
  endfunction

  // A builder reject or abort gives its open quantity back once its frame
  // has ended good, and never after a bad end, whose reservations risk takes
  // back. The group's release record is in use until the report pipe has
  // taken both legs of the release.
  function void give_back(int unsigned index, order_id_t order_id, frame_id_t frame_id,
                          cycle_t cycle);
    ut_ref_pair state = pair[index];
    ut_ref_early legs = new();
    legs.legs = state.legs_of_group;
    legs.slot = state.slot;
    legs.side = state.side;
    legs.qty = state.qty;
    if (!frame_ended.exists(frame_id)) begin
      frame_held[frame_id].push_back(legs);
      frame_held_id[frame_id].push_back(order_id);
      record_done(index, order_id, RECORD_HELD);
      return;
    end
    if (frame_ended[frame_id] == 1) begin
      record_done(index, order_id, RECORD_HELD);
      queue_release(index, order_id, legs, cycle + 1);
    end else begin
      record_done(index, order_id, cycle);
    end
  endfunction

  // A frame's end at the FSM: a bad one takes back every reservation its
  // groups made at risk, and the releases held for the frame go ahead after
  // a good end and are dropped after a bad one. Risk takes the reservations
  // back in one step through its per-slot flags, so the take-back leaves its
  // write port free for position updates.
  function void frame_done(frame_id_t frame_id, bit good, cycle_t cycle);
    frame_ended[frame_id] = good ? 1 : 2;
    if (frame_held.exists(frame_id)) begin
      foreach (frame_held[frame_id][i]) begin
        ut_ref_early legs = frame_held[frame_id][i];
        order_id_t order_id = frame_held_id[frame_id][i];
        if (good) queue_release(order_id[31:24], order_id, legs, cycle + 1);
        else record_done(order_id[31:24], order_id, cycle);
      end
      frame_held.delete(frame_id);
      frame_held_id.delete(frame_id);
    end
  endfunction

  // A group's release record is free from the given cycle. A pair whose
  // outcome waited for it is freed in the cycle after.
  function void record_done(int unsigned index, order_id_t order_id, cycle_t free);
    ut_ref_pair state = pair[index];
    state.record_free[order_id[0]] = free;
    if (free == RECORD_HELD) return;
    if (state.deferred && order_id[0] != state.order_id[0]) begin
      state.deferred = 1'b0;
      leave_pending(index, state.deferred_state, free + 1);
    end
  endfunction

  function void leave_pending(int unsigned index, pair_state_e next, cycle_t cycle);
    if (next == PST_COOLDOWN) start_cooldown(index, cycle);
    else pair[index].state = next;
    pair[index].left_pending = cycle;
    pair[index].record_wait = 1'b0;
    if (verbose) $display("model: pair %0d %s from cycle %0d", index, next.name(), cycle);
  endfunction

  // An outcome frees the pair unless the record its next decision would
  // write still belongs to the previous group; then the pair stays pending
  // until that record is free
  function void pair_free(int unsigned index, pair_state_e next, cycle_t cycle);
    ut_ref_pair state = pair[index];
    cycle_t other = state.record_free[!state.order_id[0]];
    if (other == RECORD_HELD) begin
      record_waits++;
      state.record_wait = 1'b1;
      state.deferred = 1'b1;
      state.deferred_state = next;
      if (verbose) $display("model: pair %0d waits at cycle %0d for its previous release record", index, cycle);
      return;
    end
    if (other + 1 > cycle) begin
      record_waits++;
      cycle = other + 1;
    end
    leave_pending(index, next, cycle);
  endfunction

  // Risk reject (released is clear) or builder reject (released is set).
  // The outcome's record and release go by its cycle, and signals see the
  // pair freed from the given stamp.
  function void pair_outcome_reject(int unsigned index, order_id_t order_id, cycle_t cycle,
                                    bit released, cycle_t signals);
    ut_ref_pair state = pair[index];
    if (late_outcome(order_id, cycle)) return;
    if (released) give_back(index, order_id, state.frame_id, cycle);
    else record_done(index, order_id, cycle);
    pair_free(index, is_entry(state.action) ? PST_COOLDOWN : state.prior, signals);
  endfunction

  function void pair_outcome_abort(int unsigned index, order_id_t order_id, cycle_t cycle,
                                   cycle_t signals);
    ut_ref_pair state = pair[index];
    if (late_outcome(order_id, cycle)) return;
    if (state.state != PST_PENDING || state.order_id != order_id) return;
    give_back(index, order_id, state.frame_id, cycle);
    pair_free(index, is_entry(state.action) ? PST_FLAT : state.prior, signals);
  endfunction

  function void pair_sent(int unsigned index, order_id_t order_id, cycle_t cycle);
    ut_ref_pair state = pair[index];
    if (state.state != PST_PENDING || state.order_id != order_id) return;
    record_done(index, order_id, cycle);
    state.sent = 1'b1;
    state.timer_start = cycle;
    waiting[index] = 1'b1;
    if (all_final(state)) pair_finish(index, cycle, cycle);
  endfunction

  // A report taken in cycle t belongs to an outstanding group only if the
  // pair is marked sent in cycle t with the group's serial parity, which
  // settle_sent has already applied for every take before this cycle. The
  // rest of the match is the pipe's, when it processes the report.
  function void apply_report(rpt_t report_in, cycle_t cycle);
    int unsigned index = report_in.order_id[31:24];
    ut_ref_pair state = pair[index];
    ut_ref_pipe_item item = new();

    if (verbose && !$isunknown(report_in))
      $display("model: report at cycle %0d order %08h leg %0d qty %0d final %0d reject %0d (pair %s)",
               cycle, report_in.order_id, rpt_leg(report_in), report_in.qty, report_in.final_rpt,
               report_in.reject, state.state.name());
    item.ready = cycle + 1;
    item.pair = index;
    item.report = report_in;
    item.taken_ok = state.sent && state.order_id[0] == report_in.order_id[0];
    pipe_reports.push_back(item);
  endfunction

  // A release of a group's open quantity waits for the pipe from the given
  // cycle on
  function void queue_release(int unsigned index, order_id_t order_id, ut_ref_early legs,
                              cycle_t ready);
    ut_ref_pipe_item item = new();
    item.ready = ready;
    item.pair = index;
    item.order_id = order_id;
    item.legs = legs.legs;
    item.slot = legs.slot;
    item.side = legs.side;
    item.qty = legs.qty;
    pipe_releases.push_back(item);
  endfunction

  // ---------------------------------------------------------------------------
  // Report pipe and position updates
  // ---------------------------------------------------------------------------

  // The pipe processes one item a cycle: a release ahead of a report, a
  // release's two legs in consecutive cycles, and reports in take order. An
  // item holds back the next item of its pair for REPORT_SPACING cycles, and
  // nothing goes while the queue to risk has no room. The lowest release
  // goes first even while its pair is held back, and nothing passes it.
  // Risk takes the queued updates in the write cycles that its decisions
  // leave free.
  function void pipe_run_before(cycle_t cycle);
    if (cycle > 0) pipe_run(cycle - 1);
  endfunction

  // Risk and the pipe go a cycle at a time, and stop short of a timed item
  // that a cycle of risk placed, which must go first. Idle stretches are
  // skipped up to the next arrival at risk.
  function void pipe_run(cycle_t to);
    while (pipe_time < to) begin
      if (timed_q.size() > 0 && timed_q[0].cycle <= pipe_time + 1) break;
      if (pipe_reports.size() == 0 && pipe_releases.size() == 0 && pipe_release == null &&
          pos_fsm_q.size() == 0 && pos_risk_q.size() == 0 && engine_update == null &&
          risk_idle(pipe_time + 1)) begin
        cycle_t busy;
        cycle_t idle_end = to;
        if (risk_q.size() > 0 && risk_q[0].arrival - 1 < idle_end) idle_end = risk_q[0].arrival - 1;
        if (risk_token_arrival.size() > 0 && risk_token_arrival[0] - 1 < idle_end)
          idle_end = risk_token_arrival[0] - 1;
        while (risk_write_busy.first(busy) && busy <= idle_end) risk_write_busy.delete(busy);
        while (risk_dec_start.first(busy) && busy <= idle_end) risk_dec_start.delete(busy);
        risk_s1 = null;
        pipe_time = idle_end;
        continue;
      end
      pipe_time++;
      risk_start(pipe_time);
      pipe_step(pipe_time);
      risk_finish(pipe_time);
    end
  endfunction

  function void pipe_step(cycle_t cycle);
    int pick = -1;
    int unsigned risk_held = pos_risk_q.size();
    bit handed = 1'b0;
    int unsigned pos_used;

    // Risk's update engine. It starts an update taken on i_pos in u from
    // u + 1 on, in a cycle in which it holds no other update, no decision
    // starts normally and no basket starts early, and writes it in the first
    // later cycle that carries no reservation. Software reads and reloads,
    // which also go through the engine, are not modelled here.
    if (engine_update != null) begin
      // A pair that started early beside the engine and stands in S1 in the
      // next cycle reads the engine's write from a register that is not
      // loaded yet, so the engine holds its write that cycle.
      bit beside_in_s1 = engine_beside != null && risk_s1 == engine_beside;
      engine_beside = null;
      if (!risk_write_busy.exists(cycle) && !beside_in_s1) begin
        pos_update(engine_update.slot, engine_update.side, engine_update.fill,
                   engine_update.release_qty, cycle);
        engine_update = null;
      end
    end else if (pos_risk_q.size() > 0 && pos_risk_q[0].cycle < cycle && !risk_dec_start.exists(cycle) &&
                 !(risk_early != null && risk_early.item.group.legs == 3)) begin
      engine_update = pos_risk_q.pop_front();
      engine_beside = risk_early;
    end
    risk_write_busy.delete(cycle);
    risk_dec_start.delete(cycle);

    // o_pos into risk's queue, whose ready reflects an engine start only
    // from the next cycle
    if (pos_fsm_q.size() > 0 && pos_fsm_q[0].cycle < cycle && risk_held < RISK_POS_DEPTH) begin
      ut_ref_pos_upd update = pos_fsm_q.pop_front();
      update.cycle = cycle;
      pos_risk_q.push_back(update);
      handed = 1'b1;
    end

    // Room in the FSM's queue as the pipe sees it: the entries up to the
    // cycle before, the one handed on in this cycle, and an update for
    // every item of the last three cycles
    while (pipe_item_cycle.size() > 0 && pipe_item_cycle[0] + POS_PUSH_LAT < cycle)
      void'(pipe_item_cycle.pop_front());
    pos_used = pipe_item_cycle.size() + int'(handed);
    foreach (pos_fsm_q[i]) if (pos_fsm_q[i].cycle < cycle) pos_used++;

    // One item of the pipe: a release goes on with its next leg
    if (pipe_release != null) begin
      pipe_release_leg(pipe_release, pipe_release_next, cycle);
      pipe_release_next++;
      if (pipe_release_next == pipe_release.legs) pipe_release = null;
      return;
    end
    foreach (pipe_releases[i]) begin
      ut_ref_pipe_item item = pipe_releases[i];
      if (item.ready > cycle) continue;
      if (pick < 0 || release_key(item) < release_key(pipe_releases[pick])) pick = i;
    end
    if (pick >= 0) begin
      // The lowest release waits for its pair and for room for all its
      // legs, and holds back every other item meanwhile
      if (pipe_pair_next[pipe_releases[pick].pair] > cycle ||
          pos_used + pipe_releases[pick].legs > POS_QUEUE_DEPTH)
        return;
      pipe_release = pipe_releases[pick];
      pipe_releases.delete(pick);
      if (cycle - pipe_release.ready > release_wait_max) release_wait_max = cycle - pipe_release.ready;
      pipe_release_leg(pipe_release, 0, cycle);
      pipe_release_next = 1;
      return;
    end
    if (pipe_reports.size() == 0) return;
    if (pipe_reports[0].ready > cycle || pipe_pair_next[pipe_reports[0].pair] > cycle) return;
    if (pos_used >= POS_QUEUE_DEPTH) begin
      room_waits++;
      room_wait_run = room_waits > 1 && room_wait_last + 1 == cycle ? room_wait_run + 1 : 1;
      room_wait_last = cycle;
      if (room_wait_run > room_wait_max) room_wait_max = room_wait_run;
      return;
    end
    if (pos_used + 1 == POS_QUEUE_DEPTH) room_filled++;
    pipe_report(pipe_reports.pop_front(), cycle);
  endfunction

  // Releases go by pair, and of one pair's two the one in record 0 first
  function longint unsigned release_key(ut_ref_pipe_item item);
    return 2 * item.pair + item.order_id[0];
  endfunction

  function void queue_pos(int unsigned slot, side_e side, longint unsigned fill,
                          longint unsigned release_qty, cycle_t cycle);
    ut_ref_pos_upd update;
    if (fill == 0 && release_qty == 0) return;
    update = new();
    update.slot = slot;
    update.side = side;
    update.fill = fill;
    update.release_qty = release_qty;
    update.cycle = cycle + POS_PUSH_LAT;
    pos_fsm_q.push_back(update);
  endfunction

  // A release takes one cycle a leg, and its record is free once the pipe
  // has taken its last leg
  function void pipe_release_leg(ut_ref_pipe_item item, int unsigned leg, cycle_t cycle);
    pipe_pair_next[item.pair] = cycle + REPORT_SPACING;
    pipe_item_cycle.push_back(cycle);
    queue_pos(item.slot[leg], item.side[leg], 0, item.qty[leg], cycle);
    if (leg + 1 == item.legs) begin
      if (verbose)
        $display("model: release of order %08h done at cycle %0d, waiting since %0d", item.order_id,
                 cycle, item.ready);
      record_done(item.pair, item.order_id, cycle);
    end
  endfunction

  // A report on a leg that has had its final report, a leg of quantity zero
  // included, is dropped and counted too, and so is one on a leg the group
  // does not have
  function void pipe_report(ut_ref_pipe_item item, cycle_t cycle);
    rpt_t report_in = item.report;
    int unsigned index = item.pair;
    ut_ref_pair state = pair[index];
    int unsigned leg = rpt_leg(report_in);
    longint unsigned open;
    longint unsigned fill;
    bit final_report = report_in.final_rpt || report_in.reject;

    pipe_pair_next[index] = cycle + REPORT_SPACING;
    pipe_item_cycle.push_back(cycle);
    if (!item.taken_ok || state.state != PST_PENDING || state.order_id != report_in.order_id ||
        leg >= state.legs_of_group || state.final_seen[leg]) begin
      if (verbose) $display("model: report for order %08h dropped at cycle %0d", report_in.order_id,
                            cycle);
      stat[ST_RPT_UNMATCHED]++;
      return;
    end
    if (verbose) $display("model: report for order %08h leg %0d taken by the pipe at cycle %0d",
                          report_in.order_id, leg, cycle);
    open = state.qty[leg] - state.filled[leg];
    fill = report_in.reject ? 0 : (report_in.qty < open ? report_in.qty : open);
    state.filled[leg] += fill;
    if (is_entry(state.action)) state.held[leg] += fill;
    else state.held[leg] -= fill;
    queue_pos(state.slot[leg], state.side[leg], fill, final_report ? open - fill : 0, cycle);
    if (final_report) state.final_seen[leg] = 1'b1;
    if (all_final(state)) pair_finish(index, cycle, cycle + REPORT_EFFECT + 1);
  endfunction

  function bit all_final(ut_ref_pair state);
    foreach (state.final_seen[leg]) if (!state.final_seen[leg]) return 1'b0;
    return 1'b1;
  endfunction

  // The group ends with the report in the given cycle, and signals see the
  // pair's new state from the settled cycle on
  function void pair_finish(int unsigned index, cycle_t cycle, cycle_t settled);
    ut_ref_pair state = pair[index];
    longint lhs;
    bit long_side;
    time_out_at_end(index, settled);
    state.left_pending = settled;
    if (state.held[0] == 0 && state.held[1] == 0 && state.held[2] == 0) begin
      state.legged = 1'b0;
      start_cooldown(index, settled);
      return;
    end
    long_side = state.action == ACT_ENTER_LONG || (!is_entry(state.action) && state.prior == PST_LONG);
    state.state = long_side ? PST_LONG : PST_SHORT;

    // Legs b and c each against leg a, with the group's own quantities
    state.legged = 1'b0;
    for (int leg = 1; leg < state.legs_of_group; leg++) begin
      longint unsigned qty_x = leg == 1 ? state.cfg_qty_b : state.cfg_qty_c;
      lhs = longint'(state.held[leg]) * state.cfg_qty_a - longint'(state.held[0]) * longint'(qty_x);
      if (lhs < 0) lhs = -lhs;
      if (lhs > longint'(state.cfg_tol) * state.cfg_qty_a) state.legged = 1'b1;
    end
    if (state.legged) begin
      stat[ST_LEGGED]++;
      irq_status[IRQ_LEGGED] = 1'b1;
      legged_judge.push_back(cycle + LEGGED_KILL_LAT - 2);
      legged_kills(stream_horizon);
    end
  endfunction

  // FSM_CTRL.KILL_ON_LEGGED in force in a cycle, from the writes applied so
  // far. A write takes effect in its pready cycle.
  function bit kill_on_legged_at(cycle_t cycle);
    bit value = 1'b1;
    foreach (legged_cfg_cycle[i]) begin
      if (legged_cfg_cycle[i] > cycle) break;
      value = legged_cfg_value[i];
    end
    return value;
  endfunction

  // A legged group's kill request is decided by FSM_CTRL in cycle j = s + 8
  // and sets o_kill from j + 2. It is settled once the stream's horizon has
  // passed j, because host events are applied in cycle order ahead of the
  // stream, so every write up to j has been applied by then.
  function void legged_kills(cycle_t horizon);
    while (legged_judge.size() > 0 && legged_judge[0] < horizon) begin
      cycle_t judge = legged_judge.pop_front();
      if (kill_on_legged_at(judge)) set_kill(judge + 2);
    end
  endfunction

  // Cycle of the scan visit that judges a sent group's timeout. The sent
  // flag is seen from the cycle after timer_start, the timer starts at the
  // first visit from then on, and the judging visit comes whole scans later.
  // The visits of pair p are signal stamps SCAN_PHASE - 1 after p's phase,
  // two cycles ahead of the stamps that see them.
  function cycle_t timeout_visit(int unsigned index);
    cycle_t first = scan_visit(index, pair[index].timer_start + 3) - 2;
    return first + NUM_PAIRS * ((pend_timeout + NUM_PAIRS - 1) / NUM_PAIRS);
  endfunction

  function void time_out(int unsigned index);
    cycle_t visit = timeout_visit(index);
    pair[index].timed_out = 1'b1;
    stat[ST_PEND_TIMEOUT]++;
    irq_status[IRQ_PEND_TIMEOUT] = 1'b1;
    set_kill(visit + TIMEOUT_KILL_LAT);
  endfunction

  // A group ending in the given stamp was still pending at its judging
  // visit when the stamp is later than the visit's own stamp
  function void time_out_at_end(int unsigned index, cycle_t settled);
    ut_ref_pair state = pair[index];
    if (pend_timeout == 0 || !state.sent || state.timed_out || !waiting.exists(index)) return;
    if (settled > timeout_visit(index) + 1) time_out(index);
  endfunction

  // Pending timeouts judged before the given cycle. A group that the pipe
  // may still end in time is left for pair_finish: a report the pipe
  // processes in s ends the group from stamp s + REPORT_EFFECT + 1.
  function void fire_timeouts(cycle_t cycle);
    int unsigned done[$];
    if (pend_timeout == 0) return;
    foreach (waiting[p]) begin
      ut_ref_pair state = pair[p];
      cycle_t visit;
      if (state.state != PST_PENDING || !state.sent || state.timed_out) begin
        done.push_back(p);
        continue;
      end
      visit = timeout_visit(p);
      if (visit + TIMEOUT_KILL_LAT <= cycle && pipe_time + REPORT_EFFECT + 1 > visit + 1) begin
        done.push_back(p);
        time_out(p);
      end
    end
    foreach (done[i]) waiting.delete(done[i]);
  endfunction

endclass
