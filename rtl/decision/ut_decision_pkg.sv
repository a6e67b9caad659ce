// Types shared by the pair FSM, risk and the order builder
package ut_decision_pkg;
  import ut_pkg::*;

  // Each unit takes only its own constants from here
  /* verilator lint_off UNUSEDPARAM */
  parameter int unsigned SERIAL_W = ORDER_ID_W - PAIR_W;
  parameter int unsigned TIMER_W = 26;
  parameter int unsigned TIME_W = 64;
  parameter int unsigned COOLDOWN_W = 16;
  /* verilator lint_on UNUSEDPARAM */

  typedef logic [SERIAL_W-1:0] serial_t;

  typedef enum logic [2:0] {
    FS_FLAT = 3'd0,
    FS_LONG = 3'd1,
    FS_SHORT = 3'd2,
    FS_PENDING = 3'd3,
    FS_COOLDOWN = 3'd4
  } fsm_state_e;

  // Held quantities of one pair
  typedef struct packed {
    qty_t a;
    qty_t b;
  } held_t;

  // What the report pipe needs of a pair's outstanding group
  typedef struct packed {
    serial_t serial;
    logic entry;
    qty_t ord_a;
    qty_t ord_b;
    qty_t cfg_qty_a;
    qty_t cfg_qty_b;
    qty_t hedge_tol;
    slot_t slot_a;
    slot_t slot_b;
    side_e side_a;
    side_e side_b;
  } group_ref_t;

  // What a release needs of a group, kept apart from the group record so
  // that the pair's next decision cannot overwrite it
  typedef struct packed {
    qty_t  ord_a;
    qty_t  ord_b;
    slot_t slot_a;
    slot_t slot_b;
    side_e side_a;
    side_e side_b;
  } rel_ref_t;

  // Pair flags the report pipe reads for its item
  typedef struct packed {
    fsm_state_e st;
    logic sent;
    logic fin_a;
    logic fin_b;
  } pair_view_t;

  // Report pipe result, applied to the pair flops
  typedef struct packed {
    pair_t pair;
    logic  release_job;
    logic  accepted;
    logic  leg;
    logic  final_leg;
    logic  group_end;
    logic  held_zero;
    logic  legged;
  } retire_t;

  // One slot of risk's position store. The open quantities include what the
  // latest frame to reserve on the slot added, which is also kept apart so
  // that a bad end of that frame can take it back.
  typedef struct packed {
    pos_view_t view;
    qty_t frame_buy;
    qty_t frame_sell;
  } pos_rec_t;

  // A record as readers see it once its frame is voided: the frame's
  // quantities are no longer open
  function automatic pos_rec_t settled(pos_rec_t rec, logic voided);
    pos_rec_t next;
    next = rec;
    if (voided) begin
      next.view.open_buy = rec.view.open_buy - rec.frame_buy;
      next.view.open_sell = rec.view.open_sell - rec.frame_sell;
      next.frame_buy = '0;
      next.frame_sell = '0;
    end
    return next;
  endfunction

  // Burst outcome waiting for its members to be reported
  typedef struct packed {
    logic [PAIR_W:0] count;
    outcome_e outcome;
  } burst_result_t;

  // A decision as the builder keeps it. Risk's values end at risk, and they
  // sit between the legs and the epoch of dec_t.
  parameter int unsigned DEC_RCFG_W = $bits(risk_cfg_t);
  parameter int unsigned DEC_AFTER_RCFG_W = $bits(epoch_t) + $bits(trace_t) + $bits(frame_end_t);
  parameter int unsigned DEC_STORE_W = $bits(dec_t) - DEC_RCFG_W;

  typedef logic [DEC_STORE_W-1:0] dec_store_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic dec_store_t dec_store(dec_t d);
    return {d[$bits(dec_t)-1:DEC_AFTER_RCFG_W+DEC_RCFG_W], d[DEC_AFTER_RCFG_W-1:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic dec_t dec_load(dec_store_t stored);
    return dec_t'({
      stored[DEC_STORE_W-1:DEC_AFTER_RCFG_W], {DEC_RCFG_W{1'b0}}, stored[DEC_AFTER_RCFG_W-1:0]
    });
  endfunction

  function automatic side_e flip_side(side_e side);
    return (side == SIDE_BUY) ? SIDE_SELL : SIDE_BUY;
  endfunction

endpackage
