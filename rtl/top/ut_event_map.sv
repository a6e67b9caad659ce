// Block-level status glue. The units' event pulses are mapped onto the
// statistics and interrupt vectors of the configuration unit, the units'
// initialisation flags are joined into one, and the two kill requests are
// merged for risk. It holds no registers: every output follows its inputs in
// the same cycle.
module ut_event_map
  import ut_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Initialisation
    input  logic i_cfg_init_done,
    input  logic i_lookup_init_done,
    input  logic i_book_init_done,
    input  logic i_est_init_done,
    input  logic i_risk_init_done,
    output logic o_init_done,

    // Parsers, index 0 is line A
    input logic  [1:0] i_frame_done,
    input logic  [1:0] i_frame_bad,
    input logic  [1:0] i_frame_long,
    input logic  [1:0] i_drop_valid,
    input drop_e [1:0] i_drop_reason,

    // Unit events
    input logic    [7:0] i_arb_stat,
    input logic          i_lk_stat_miss,
    input logic          i_lk_cmd_done,
    input logic    [1:0] i_book_stat,
    input logic          i_fo_wr_done,
    input logic          i_est_stat_stall,
    input logic    [3:0] i_fsm_stat,
    input logic    [1:0] i_fsm_irq,
    input logic          i_rej_valid,
    input reject_e       i_rej_reason,
    input logic    [4:0] i_bld_stat,
    input logic          i_mon_vio,
    input logic          i_log_stat_record,
    input logic          i_log_stat_overflow,
    input logic          i_log_irq,

    // Kill switch and order port
    input  logic i_fsm_kill_req,
    input  logic i_mon_kill_req,
    output logic o_kill_req,
    input  logic i_kill,
    output logic o_kill,
    input  logic i_ord_valid,
    input  logic i_ord_ready,
    output logic o_ord_stall,

    // Configuration unit
    output stat_vec_t o_stat_ev,
    output irq_vec_t  o_irq_ev
);

  assign o_init_done = i_cfg_init_done & i_lookup_init_done & i_book_init_done &
                       i_est_init_done & i_risk_init_done;

  assign o_kill_req = i_fsm_kill_req | i_mon_kill_req;
  assign o_kill = i_kill;
  assign o_ord_stall = i_ord_valid & ~i_ord_ready;

  // Statistics events
  always_comb begin
    o_stat_ev = '0;
    o_stat_ev[ST_A_FRAMES] = i_frame_done[0];
    o_stat_ev[ST_A_BAD_FRAMES] = i_frame_bad[0];
    o_stat_ev[ST_A_FILTERED] = i_drop_valid[0] && (i_drop_reason[0] != DROP_INIT);
    o_stat_ev[ST_A_INIT_DROPS] = i_drop_valid[0] && (i_drop_reason[0] == DROP_INIT);
    o_stat_ev[ST_B_FRAMES] = i_frame_done[1];
    o_stat_ev[ST_B_BAD_FRAMES] = i_frame_bad[1];
    o_stat_ev[ST_B_FILTERED] = i_drop_valid[1] && (i_drop_reason[1] != DROP_INIT);
    o_stat_ev[ST_B_INIT_DROPS] = i_drop_valid[1] && (i_drop_reason[1] == DROP_INIT);
    o_stat_ev[ST_PKT_FORWARDED] = i_arb_stat[0];
    o_stat_ev[ST_PKT_DUPLICATE] = i_arb_stat[1];
    o_stat_ev[ST_PKT_BUSY_DROP] = i_arb_stat[2];
    o_stat_ev[ST_PKT_WITHDRAWN] = i_arb_stat[3];
    o_stat_ev[ST_PKT_REPLAYED] = i_arb_stat[4];
    o_stat_ev[ST_GAP_OPENED] = i_arb_stat[5];
    o_stat_ev[ST_GAP_FILLED] = i_arb_stat[6];
    o_stat_ev[ST_GAP_EXPIRED] = i_arb_stat[7];
    o_stat_ev[ST_LOOKUP_MISS] = i_lk_stat_miss;
    o_stat_ev[ST_BOOK_INVALID] = i_book_stat[0];
    o_stat_ev[ST_FANOUT_DROP] = i_book_stat[1];
    o_stat_ev[ST_EST_STALL] = i_est_stat_stall;
    o_stat_ev[ST_DECISIONS] = i_fsm_stat[0];
    o_stat_ev[ST_LEGGED] = i_fsm_stat[1];
    o_stat_ev[ST_PEND_TIMEOUT] = i_fsm_stat[2];
    o_stat_ev[ST_REJ_KILL] = i_rej_valid && (i_rej_reason == REJ_KILL);
    o_stat_ev[ST_REJ_BAND] = i_rej_valid && (i_rej_reason == REJ_BAND);
    o_stat_ev[ST_REJ_SIZE] = i_rej_valid && (i_rej_reason == REJ_SIZE);
    o_stat_ev[ST_REJ_POSITION] = i_rej_valid && (i_rej_reason == REJ_POSITION);
    o_stat_ev[ST_REJ_GROSS] = i_rej_valid && (i_rej_reason == REJ_GROSS);
    o_stat_ev[ST_REJ_RATE_GLOBAL] = i_rej_valid && (i_rej_reason == REJ_RATE_GLOBAL);
    o_stat_ev[ST_REJ_RATE_PAIR] = i_rej_valid && (i_rej_reason == REJ_RATE_PAIR);
    o_stat_ev[ST_REJ_RISK_QUEUE] = i_rej_valid && (i_rej_reason == REJ_RISK_QUEUE);
    o_stat_ev[ST_REJ_BUILD_QUEUE] = i_bld_stat[4];
    o_stat_ev[ST_ORDERS_SENT] = i_bld_stat[0];
    o_stat_ev[ST_BURSTS] = i_bld_stat[1];
    o_stat_ev[ST_ABORT_FRAME] = i_bld_stat[2];
    o_stat_ev[ST_ABORT_KILL] = i_bld_stat[3];
    o_stat_ev[ST_MONITOR_TRIPS] = i_mon_vio;
    o_stat_ev[ST_A_LONG_FRAMES] = i_frame_long[0];
    o_stat_ev[ST_B_LONG_FRAMES] = i_frame_long[1];
    o_stat_ev[ST_LOG_RECORDS] = i_log_stat_record;
    o_stat_ev[ST_LOG_OVERFLOW] = i_log_stat_overflow;
    o_stat_ev[ST_RPT_UNMATCHED] = i_fsm_stat[3];
  end

  // Interrupt events
  always_comb begin
    o_irq_ev = '0;
    o_irq_ev[IRQ_GAP_LOSS] = i_arb_stat[7];
    o_irq_ev[IRQ_LEGGED] = i_fsm_irq[0];
    o_irq_ev[IRQ_PEND_TIMEOUT] = i_fsm_irq[1];
    o_irq_ev[IRQ_LOOKUP_DONE] = i_lk_cmd_done;
    o_irq_ev[IRQ_FANOUT_DONE] = i_fo_wr_done;
    o_irq_ev[IRQ_MONITOR] = i_mon_vio;
    o_irq_ev[IRQ_LOG_LEVEL] = i_log_irq;
  end

`ifndef SYNTHESIS
  a_rej_counted_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rej_valid && (i_rej_reason != REJ_NONE) && (i_rej_reason != REJ_BUILD_QUEUE) |->
      $onehot(
      o_stat_ev[ST_REJ_RISK_QUEUE:ST_REJ_KILL]
  ));

  a_drop_counted_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_stat_ev[ST_A_FILTERED], o_stat_ev[ST_A_INIT_DROPS]}
  ) && $onehot0(
      {o_stat_ev[ST_B_FILTERED], o_stat_ev[ST_B_INIT_DROPS]}
  ));
`endif

endmodule
