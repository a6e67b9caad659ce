// Whole-block reference model. Every input carries the cycle it reached the
// block's ports; run_until() handles inputs in cycle order, so add each frame
// before run_until() passes its first word.

class ut_ref_model;

  // Configuration, active and shadow
  ref_pair_cfg_t pair_active[NUM_PAIRS];
  ref_pair_cfg_t pair_shadow[NUM_PAIRS];
  bit pair_pending[NUM_PAIRS];
  longint unsigned limit_active[NUM_INSTRUMENTS];
  longint unsigned limit_shadow[NUM_INSTRUMENTS];
  bit limit_pending[NUM_INSTRUMENTS];
  ref_risk_cfg_t risk_active;
  ref_risk_cfg_t risk_shadow;
  bit risk_pending;
  line_cfg_t line_cfg[NUM_LINES];
  epoch_t epoch;
  int unsigned gap_window;

  // Pair state
  ref_est_state_t est[NUM_PAIRS];
  gen_t gen[NUM_PAIRS];
  pair_state_e fsm[NUM_PAIRS];
  bit drain[NUM_PAIRS];

  // Instruments
  int unsigned lookup[inst_id_t];
  int pair_of_lane[NUM_INSTRUMENTS][FANOUT];
  longint position_of[NUM_INSTRUMENTS];
  longint unsigned open_buy[NUM_INSTRUMENTS];
  longint unsigned open_sell[NUM_INSTRUMENTS];
  bit kill_r;

  // Counters
  longint unsigned stat[ST_COUNT];
  longint unsigned drops[NUM_LINES][NUM_DROP_REASONS];

  // Outputs waiting for the testbench
  ut_ref_msg msg_out[$];
  ut_ref_group group_out[$];
  ut_ref_burst burst_out[$];
  ut_ref_decision decision_out[$];

  // Inputs waiting for their cycle
  ut_ref_frame frame_in[NUM_LINES][$];
  cycle_t now;

  function new();
    reset(0);
  endfunction

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  // Reset state: kill set, every instrument stale, every pair unseeded
  function void reset(cycle_t cycle);
    now = cycle;
    foreach (pair_active[p]) begin
      pair_active[p] = '{default: 0};
      pair_shadow[p] = '{default: 0};
      pair_pending[p] = 1'b0;
      est[p] = '{default: 0};
      gen[p] = '0;
      fsm[p] = PST_FLAT;
      drain[p] = 1'b0;
    end
    foreach (limit_active[i]) begin
      limit_active[i] = 0;
      limit_shadow[i] = 0;
      limit_pending[i] = 1'b0;
      position_of[i] = 0;
      open_buy[i] = 0;
      open_sell[i] = 0;
      for (int lane = 0; lane < FANOUT; lane++) pair_of_lane[i][lane] = -1;
    end
    risk_active = '{default: 0};
    risk_shadow = '{default: 0};
    risk_pending = 1'b0;
    foreach (line_cfg[l]) line_cfg[l] = '0;
    epoch = '0;
    gap_window = 0;
    lookup.delete();
    kill_r = 1'b1;
    foreach (stat[i]) stat[i] = 0;
    foreach (drops[l, r]) drops[l][r] = 0;
    foreach (frame_in[l]) frame_in[l].delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration and commands, each stamped with the cycle of its APB write
  // ---------------------------------------------------------------------------

  function void write_line(cycle_t cycle, int unsigned line, line_cfg_t cfg);
    line_cfg[line] = cfg;
  endfunction

  function void write_gap_window(cycle_t cycle, int unsigned cycles);
    gap_window = cycles;
  endfunction

  // Shadow writes
  function void write_pair(cycle_t cycle, int unsigned pair, ref_pair_cfg_t cfg);
    pair_shadow[pair] = cfg;
    pair_pending[pair] = 1'b1;
  endfunction

  function void write_limit(cycle_t cycle, int unsigned slot, longint unsigned limit);
    limit_shadow[slot] = limit;
    limit_pending[slot] = 1'b1;
  endfunction

  function void write_risk(cycle_t cycle, ref_risk_cfg_t cfg);
    risk_shadow = cfg;
    risk_pending = 1'b1;
  endfunction

  // Commit of every pending shadow entry under a new epoch. Returns 0 when the
  // commit is refused as a whole.
  function bit commit(cycle_t cycle, epoch_t new_epoch);
    return apply_commit(new_epoch);
  endfunction

  function void set_drain(cycle_t cycle, int unsigned pair, bit on);
    drain[pair] = on;
  endfunction

  function bit drained(int unsigned pair);
    return drain[pair] && fsm[pair] == PST_FLAT;
  endfunction

  // Table commands
  function lk_result_e lookup_insert(cycle_t cycle, inst_id_t id, int unsigned slot);
    if (slot >= NUM_INSTRUMENTS) return LKR_SLOT_RANGE;
    if (lookup.exists(id)) return LKR_DUPLICATE;
    lookup[id] = slot;
    return LKR_OK;
  endfunction

  function lk_result_e lookup_delete(cycle_t cycle, inst_id_t id);
    if (!lookup.exists(id)) return LKR_ABSENT;
    lookup.delete(id);
    return LKR_OK;
  endfunction

  // pair < 0 clears the entry
  function void write_fanout(cycle_t cycle, int unsigned slot, int unsigned lane, int pair);
    pair_of_lane[slot][lane] = pair;
  endfunction

  function void set_kill(cycle_t cycle, bit on);
    kill_r = on;
  endfunction

  function void load_position(cycle_t cycle, int unsigned slot, longint position);
    position_of[slot] = position;
  endfunction

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------

  // One frame as bytes from the destination MAC through the FCS, with the
  // port cycle of every 32-bit word
  function void add_frame(int unsigned line, const ref byte unsigned data[$],
                          const ref cycle_t word_cycle[$], input bit mac_err);
    ut_ref_frame frame = new();
    frame.line = line;
    frame.data = data;
    frame.word_cycle = word_cycle;
    frame.mac_err = mac_err;
    frame_in[line].push_back(frame);
  endfunction

  // One session report, stamped with the cycle it was accepted
  function void add_report(cycle_t cycle, rpt_t report);
  endfunction

  // Handle every input stamped before the given cycle
  function void run_until(cycle_t cycle);
    now = cycle;
  endfunction

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

  function int unsigned num_groups();
    return group_out.size();
  endfunction

  function ut_ref_group pop_group();
    return group_out.pop_front();
  endfunction

  // A burst is offered once its abort flag is decided
  function int unsigned num_bursts();
    return burst_out.size();
  endfunction

  function ut_ref_burst pop_burst();
    return burst_out.pop_front();
  endfunction

  function int unsigned num_decisions();
    return decision_out.size();
  endfunction

  function ut_ref_decision pop_decision();
    return decision_out.pop_front();
  endfunction

  // In-order message stream with frame verdicts
  function int unsigned num_messages();
    return msg_out.size();
  endfunction

  function ut_ref_msg pop_message();
    return msg_out.pop_front();
  endfunction

  function pos_view_t position(int unsigned slot);
    pos_view_t view;
    view.position = pos_t'(position_of[slot]);
    view.open_buy = qty_t'(open_buy[slot]);
    view.open_sell = qty_t'(open_sell[slot]);
    return view;
  endfunction

  function longint unsigned counter(stat_e which);
    return stat[which];
  endfunction

  function longint unsigned drop_counter(int unsigned line, drop_e reason);
    return drops[line][reason];
  endfunction

  function pair_state_e pair_state(int unsigned pair);
    return fsm[pair];
  endfunction

  function ref_est_state_t est_state(int unsigned pair);
    return est[pair];
  endfunction

  function bit kill();
    return kill_r;
  endfunction

  function epoch_t active_epoch();
    return epoch;
  endfunction

  // ---------------------------------------------------------------------------
  // Internals
  // ---------------------------------------------------------------------------

  function bit apply_commit(epoch_t new_epoch);
    foreach (pair_pending[p]) begin
      if (pair_pending[p]) begin
        pair_active[p] = pair_shadow[p];
        pair_pending[p] = 1'b0;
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
    epoch = new_epoch;
    return 1'b1;
  endfunction

endclass
