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

  function automatic side_e flip_side(side_e side);
    return (side == SIDE_BUY) ? SIDE_SELL : SIDE_BUY;
  endfunction

endpackage
