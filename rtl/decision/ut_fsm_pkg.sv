// Types and decision rules of the pair FSM, one field a leg with leg a at 0
package ut_fsm_pkg;
  import ut_pkg::*;
  import ut_decision_pkg::*;

  typedef qty_t [NUM_LEGS-1:0] leg_qty_t;
  typedef slot_t [NUM_LEGS-1:0] leg_slot_t;
  typedef side_e [NUM_LEGS-1:0] leg_side_t;

  // What the report pipe needs of an entry's outstanding group. A pair's
  // group has leg c's order and configured quantities at zero.
  typedef struct packed {
    serial_t serial;
    logic entry;
    leg_qty_t ord;
    leg_qty_t cfg_qty;
    qty_t hedge_tol;
    leg_slot_t slot;
    leg_side_t side;
  } group_rec_t;

  // What a release needs of a group, kept apart from the group record so
  // that the entry's next decision cannot overwrite it
  typedef struct packed {
    leg_qty_t  ord;
    leg_slot_t slot;
    leg_side_t side;
  } release_rec_t;

  // Entry flags the report pipe reads for its item
  typedef struct packed {
    fsm_state_e st;
    logic sent;
    leg_mask_t fin;
  } entry_view_t;

  // Report pipe result, applied to the entry flops
  typedef struct packed {
    pair_t pair;
    logic  release_job;
    logic  accepted;
    leg_t  leg;
    logic  final_leg;
    logic  group_end;
    logic  held_zero;
    logic  legged;
  } retire_rec_t;

  function automatic logic is_entry(action_e act);
    return act == ACT_ENTER_LONG || act == ACT_ENTER_SHORT;
  endfunction

  // A drain exit needs a sampled, tradable update (live), the others also a
  // warm one (ok)
  function automatic logic enters(fsm_state_e st, logic drain, sig_e sig, logic ok);
    return st == FS_FLAT && ok && !drain && (sig == SIG_ENTER_LONG || sig == SIG_ENTER_SHORT);
  endfunction

  function automatic logic exits(fsm_state_e st, logic drain, sig_e sig, logic live, logic ok);
    return (st == FS_LONG || st == FS_SHORT) && (drain ? live : (sig == SIG_EXIT && ok));
  endfunction

  function automatic action_e action_of(logic enter, logic drain, sig_e sig);
    if (enter) return (sig == SIG_ENTER_LONG) ? ACT_ENTER_LONG : ACT_ENTER_SHORT;
    return drain ? ACT_DRAIN_EXIT : ACT_EXIT;
  endfunction

endpackage
