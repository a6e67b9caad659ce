// Tick-to-trade top level. Two feed lines are parsed and merged into one
// in-order message stream, which updates the book and the pair estimators;
// pair decisions pass risk and leave as order bursts on the session port.
// Configuration, commands and counters sit behind APB in the configuration unit.
// The integrity monitor checks the stage events of every trigger and can trip
// the kill switch, and the decision log streams one record per decision.
module ut_t2t_top
  import ut_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Feed A
    input logic              i_a_valid,
    input logic [FEED_W-1:0] i_a_data,
    input logic [KEEP_W-1:0] i_a_keep,
    input logic              i_a_last,
    input logic              i_a_err,

    // Feed B
    input logic              i_b_valid,
    input logic [FEED_W-1:0] i_b_data,
    input logic [KEEP_W-1:0] i_b_keep,
    input logic              i_b_last,
    input logic              i_b_err,

    // Order port
    output logic             o_ord_valid,
    input  logic             i_ord_ready,
    output logic [ORD_W-1:0] o_ord_data,
    output logic             o_ord_last,
    output logic             o_ord_abort,

    // Session reports
    input  logic             i_rpt_valid,
    output logic             o_rpt_ready,
    input  logic [RPT_W-1:0] i_rpt_data,

    // APB4
    input  logic              i_psel,
    input  logic              i_penable,
    input  logic              i_pwrite,
    input  logic [APB_AW-1:0] i_paddr,
    input  logic [APB_DW-1:0] i_pwdata,
    input  logic [       3:0] i_pstrb,
    input  logic [       2:0] i_pprot,
    output logic [APB_DW-1:0] o_prdata,
    output logic              o_pready,
    output logic              o_pslverr,

    // Decision log
    output logic             o_log_tvalid,
    input  logic             i_log_tready,
    output logic [LOG_W-1:0] o_log_tdata,
    output logic             o_log_tlast,

    // Status
    output logic o_kill,
    output logic o_irq
);

  // Shared configuration and status
  line_cfg_t [1:0] line_cfg;
  logic [23:0] gap_window;
  fsm_global_cfg_t fsm_gcfg;
  risk_global_cfg_t risk_gcfg;
  logic init_done;
  logic cfg_init_done;
  logic lookup_init_done;
  logic book_init_done;
  logic est_init_done;
  logic risk_init_done;
  stat_vec_t stat_ev;
  irq_vec_t irq_ev;

  // Parser outputs, index 0 is line A
  logic [1:0] hdr_valid;
  pkt_hdr_t [1:0] hdr;
  logic [1:0] field_valid;
  line_field_t [1:0] field;
  logic [1:0] vrd_valid;
  line_verdict_t [1:0] vrd;
  logic [1:0] drop_valid;
  drop_e [1:0] drop_reason;
  logic [1:0] frame_done;
  logic [1:0] frame_bad;

  // Message stream and commit insertion
  logic tok_valid;
  msg_tok_t tok;
  logic commit_req;
  epoch_t commit_epoch;
  logic commit_ack;
  logic lost_valid;
  seq_t lost_count;
  logic [7:0] arb_stat;

  // Lookup
  logic lk_valid;
  lk_res_t lk_res;
  logic lk_cmd_valid;
  lk_cmd_t lk_cmd;
  logic lk_cmd_busy;
  logic lk_cmd_done;
  lk_result_e lk_cmd_result;
  logic lk_stat_miss;

  // Book and fan-out
  logic leg_rd_en;
  pair_t leg_rd_pair;
  leg_cfg_t leg_rd_data;
  logic leg_commit;
  logic fo_wr_valid;
  slot_t fo_wr_slot;
  lane_t fo_wr_lane;
  pair_t fo_wr_pair;
  logic fo_wr_enable;
  logic fo_wr_done;
  logic bk_rd_valid;
  slot_t bk_rd_slot;
  logic bk_rd_done;
  book_view_t bk_rd_data;
  logic pupd_valid;
  logic pupd_credit;
  pupd_t pupd;
  logic [1:0] book_stat;

  // Estimator and comparators
  logic est_rd_en;
  pair_t est_rd_pair;
  est_cfg_t est_rd_data;
  logic est_commit;
  logic cmp_rd_en;
  pair_t cmp_rd_pair;
  cmp_cfg_t cmp_rd_data;
  logic cmp_commit;
  logic sig_valid;
  sig_t sig;
  logic est_stat_stall;

  // Pair FSM
  logic fsm_rd_en;
  pair_t fsm_rd_pair;
  fsm_cfg_t fsm_rd_data;
  logic fsm_commit;
  logic [NUM_PAIRS-1:0] drain_req;
  logic [NUM_PAIRS-1:0] drained;
  logic fsm_dec_valid;
  dec_t fsm_dec;
  logic pos_upd_valid;
  logic pos_upd_ready;
  pos_upd_t pos_upd;
  logic fsm_kill_req;
  logic [3:0] fsm_stat;
  logic [1:0] fsm_irq;

  // Risk
  logic lim_rd_en;
  slot_t [NUM_LEGS-1:0] lim_rd_slot;
  inst_limit_t [NUM_LEGS-1:0] lim_rd_data;
  logic lim_commit;
  logic bkt_rd_en;
  pair_t bkt_rd_pair;
  bucket_cfg_t bkt_rd_data;
  logic risk_commit;
  logic risk_dec_valid;
  dec_t risk_dec;
  logic rej_valid;
  risk_rej_t rej;
  logic kill_set;
  logic kill_clr;
  logic kill;
  logic pos_rd_valid;
  slot_t pos_rd_slot;
  logic pos_rd_done;
  pos_view_t pos_rd_data;
  logic pos_wr_valid;
  slot_t pos_wr_slot;
  pos_t pos_wr_data;
  logic pos_wr_done;
  logic [POS_W-1:0] gross;

  // Order builder
  logic out_valid;
  bld_out_t out;
  logic sent_valid;
  logic [NUM_PAIRS-1:0] sent_pairs;
  logic [4:0] bld_stat;
  logic [1:0] frame_long;

  // Message tags held by the builder and the log
  msg_tag_vec_t bld_tag_held;
  msg_tag_vec_t log_tag_held;
  msg_tag_vec_t tag_held;

  // Stage events, integrity monitor and decision log
  stage_ev_t [NUM_STAGES-1:0] stage_ev;
  stage_chk_t [NUM_STAGES-1:0] stage_chk;
  logic [TS_W-1:0] chk_through;
  logic [TS_W-1:0] mon_now;
  mon_cfg_t mon_cfg;
  logic mon_cause_clr;
  mon_cause_t mon_cause;
  logic mon_kill_req;
  logic mon_vio;
  log_cfg_t log_cfg;
  logic [LOG_FILL_W-1:0] log_fill;
  logic log_stat_record;
  logic log_stat_overflow;
  logic log_irq;
  logic kill_req;
  logic ord_stall;

  // Line parsers
  ut_rx_parser u_parser_a (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_a_valid),
      .i_data       (i_a_data),
      .i_keep       (i_a_keep),
      .i_last       (i_a_last),
      .i_err        (i_a_err),
      .i_cfg        (line_cfg[0]),
      .i_init_done  (init_done),
      .o_hdr_valid  (hdr_valid[0]),
      .o_hdr        (hdr[0]),
      .o_field_valid(field_valid[0]),
      .o_field      (field[0]),
      .o_vrd_valid  (vrd_valid[0]),
      .o_vrd        (vrd[0]),
      .o_drop_valid (drop_valid[0]),
      .o_drop_reason(drop_reason[0]),
      .o_frame_done (frame_done[0]),
      .o_frame_bad  (frame_bad[0]),
      .o_frame_long (frame_long[0])
  );

  ut_rx_parser u_parser_b (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_b_valid),
      .i_data       (i_b_data),
      .i_keep       (i_b_keep),
      .i_last       (i_b_last),
      .i_err        (i_b_err),
      .i_cfg        (line_cfg[1]),
      .i_init_done  (init_done),
      .o_hdr_valid  (hdr_valid[1]),
      .o_hdr        (hdr[1]),
      .o_field_valid(field_valid[1]),
      .o_field      (field[1]),
      .o_vrd_valid  (vrd_valid[1]),
      .o_vrd        (vrd[1]),
      .o_drop_valid (drop_valid[1]),
      .o_drop_reason(drop_reason[1]),
      .o_frame_done (frame_done[1]),
      .o_frame_bad  (frame_bad[1]),
      .o_frame_long (frame_long[1])
  );

  // Feed arbiter
  ut_feed_arbiter u_arbiter (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_hdr_valid   (hdr_valid),
      .i_hdr         (hdr),
      .i_field_valid (field_valid),
      .i_field       (field),
      .i_vrd_valid   (vrd_valid),
      .i_vrd         (vrd),
      .i_gap_window  (gap_window),
      .i_commit_req  (commit_req),
      .i_commit_epoch(commit_epoch),
      .o_commit_ack  (commit_ack),
      .o_tok_valid   (tok_valid),
      .o_tok         (tok),
      .o_lost_valid  (lost_valid),
      .o_lost_count  (lost_count),
      .o_stat        (arb_stat)
  );

  // Instrument lookup
  ut_inst_lookup u_lookup (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tok_valid (tok_valid),
      .i_tok       (tok),
      .o_res_valid (lk_valid),
      .o_res       (lk_res),
      .i_cmd_valid (lk_cmd_valid),
      .i_cmd       (lk_cmd),
      .o_cmd_busy  (lk_cmd_busy),
      .o_cmd_done  (lk_cmd_done),
      .o_cmd_result(lk_cmd_result),
      .o_init_done (lookup_init_done),
      .o_stat_miss (lk_stat_miss)
  );

  // Book and fan-out
  ut_book u_book (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tok_valid   (tok_valid),
      .i_tok         (tok),
      .i_lk_valid    (lk_valid),
      .i_lk          (lk_res),
      .o_leg_rd_en   (leg_rd_en),
      .o_leg_rd_pair (leg_rd_pair),
      .i_leg_rd_data (leg_rd_data),
      .o_leg_commit  (leg_commit),
      .o_est_rd_en   (est_rd_en),
      .o_est_rd_pair (est_rd_pair),
      .o_est_commit  (est_commit),
      .o_cmp_rd_en   (cmp_rd_en),
      .o_cmp_rd_pair (cmp_rd_pair),
      .o_cmp_commit  (cmp_commit),
      .i_fo_wr_valid (fo_wr_valid),
      .i_fo_wr_slot  (fo_wr_slot),
      .i_fo_wr_lane  (fo_wr_lane),
      .i_fo_wr_pair  (fo_wr_pair),
      .i_fo_wr_enable(fo_wr_enable),
      .o_fo_wr_done  (fo_wr_done),
      .i_bk_rd_valid (bk_rd_valid),
      .i_bk_rd_slot  (bk_rd_slot),
      .o_bk_rd_done  (bk_rd_done),
      .o_bk_rd_data  (bk_rd_data),
      .o_pupd_valid  (pupd_valid),
      .i_pupd_credit (pupd_credit),
      .o_pupd        (pupd),
      .o_init_done   (book_init_done),
      .o_stat        (book_stat),
      .o_ev_ingress  (stage_ev[STG_INGRESS]),
      .o_ev_lookup   (stage_ev[STG_LOOKUP]),
      .o_ev_field    (stage_ev[STG_FIELD]),
      .o_ev_book     (stage_ev[STG_BOOK]),
      .o_ev_fanout   (stage_ev[STG_FANOUT]),
      .i_tag_held    (tag_held)
  );

  // Spread estimator and hysteresis comparators
  ut_spread_est u_est (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_pupd_valid (pupd_valid),
      .o_pupd_credit(pupd_credit),
      .i_pupd       (pupd),
      .i_est_rd_data(est_rd_data),
      .i_cmp_rd_data(cmp_rd_data),
      .o_fsm_rd_en  (fsm_rd_en),
      .o_fsm_rd_pair(fsm_rd_pair),
      .o_fsm_commit (fsm_commit),
      .o_lim_rd_en  (lim_rd_en),
      .o_lim_rd_slot(lim_rd_slot),
      .o_bkt_rd_en  (bkt_rd_en),
      .o_bkt_rd_pair(bkt_rd_pair),
      .o_lim_commit (lim_commit),
      .o_sig_valid  (sig_valid),
      .o_sig        (sig),
      .o_init_done  (est_init_done),
      .o_stat_stall (est_stat_stall),
      .o_ev_estimate(stage_ev[STG_ESTIMATE]),
      .o_ev_compare (stage_ev[STG_COMPARE])
  );

  // Pair decision FSM
  ut_pair_fsm u_fsm (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init_done  (init_done),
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
      .i_rpt_valid  (i_rpt_valid),
      .o_rpt_ready  (o_rpt_ready),
      .i_rpt        (rpt_t'(i_rpt_data)),
      .o_pos_valid  (pos_upd_valid),
      .i_pos_ready  (pos_upd_ready),
      .o_pos        (pos_upd),
      .o_kill_req   (fsm_kill_req),
      .o_irq        (fsm_irq),
      .o_stat       (fsm_stat),
      .o_ev_decide  (stage_ev[STG_DECIDE])
  );

  // Pre-trade risk and kill switch
  ut_risk u_risk (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_dec_valid   (fsm_dec_valid),
      .i_dec         (fsm_dec),
      .o_risk_commit (risk_commit),
      .o_dec_valid   (risk_dec_valid),
      .o_dec         (risk_dec),
      .o_rej_valid   (rej_valid),
      .o_rej         (rej),
      .i_pos_valid   (pos_upd_valid),
      .o_pos_ready   (pos_upd_ready),
      .i_pos         (pos_upd),
      .i_kill_set    (kill_set),
      .i_kill_clr    (kill_clr),
      .i_kill_req    (kill_req),
      .o_kill        (kill),
      .i_pos_rd_valid(pos_rd_valid),
      .i_pos_rd_slot (pos_rd_slot),
      .o_pos_rd_done (pos_rd_done),
      .o_pos_rd_data (pos_rd_data),
      .i_pos_wr_valid(pos_wr_valid),
      .i_pos_wr_slot (pos_wr_slot),
      .i_pos_wr_data (pos_wr_data),
      .o_pos_wr_done (pos_wr_done),
      .o_gross       (gross),
      .o_init_done   (risk_init_done),
      .o_ev_risk     (stage_ev[STG_RISK])
  );

  // Order builder
  ut_order_builder u_builder (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dec_valid (risk_dec_valid),
      .i_dec       (risk_dec),
      .i_kill      (kill),
      .o_ord_valid (o_ord_valid),
      .i_ord_ready (i_ord_ready),
      .o_ord_data  (o_ord_data),
      .o_ord_last  (o_ord_last),
      .o_ord_abort (o_ord_abort),
      .o_out_valid (out_valid),
      .o_out       (out),
      .o_sent_valid(sent_valid),
      .o_sent_pairs(sent_pairs),
      .o_stat      (bld_stat),
      .o_ev_order  (stage_ev[STG_ORDER]),
      .o_ev_beat   (stage_ev[STG_BEAT]),
      .o_ev_verdict(stage_ev[STG_VERDICT]),
      .o_tag_held  (bld_tag_held)
  );

  // Stage-integrity monitor
  ut_integrity_mon u_mon (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ev         (stage_ev),
      .i_ord_stall  (ord_stall),
      .i_cfg        (mon_cfg),
      .i_cause_clr  (mon_cause_clr),
      .o_cause      (mon_cause),
      .o_kill_req   (mon_kill_req),
      .o_vio        (mon_vio),
      .o_now        (mon_now),
      .o_chk        (stage_chk),
      .o_chk_through(chk_through)
  );

  // Decision log
  ut_audit u_audit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (log_cfg),
      .i_rej_valid    (rej_valid),
      .i_rej          (rej),
      .i_out_valid    (out_valid),
      .i_out          (out),
      .i_chk          (stage_chk),
      .i_chk_through  (chk_through),
      .i_now          (mon_now),
      .o_log_tvalid   (o_log_tvalid),
      .i_log_tready   (i_log_tready),
      .o_log_tdata    (o_log_tdata),
      .o_log_tlast    (o_log_tlast),
      .o_fill         (log_fill),
      .o_stat_record  (log_stat_record),
      .o_stat_overflow(log_stat_overflow),
      .o_irq_ev       (log_irq),
      .o_tag_held     (log_tag_held)
  );

  // Statistics, interrupts, initialisation and kill requests
  ut_event_map u_events (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cfg_init_done    (cfg_init_done),
      .i_lookup_init_done (lookup_init_done),
      .i_book_init_done   (book_init_done),
      .i_est_init_done    (est_init_done),
      .i_risk_init_done   (risk_init_done),
      .o_init_done        (init_done),
      .i_frame_done       (frame_done),
      .i_frame_bad        (frame_bad),
      .i_frame_long       (frame_long),
      .i_drop_valid       (drop_valid),
      .i_drop_reason      (drop_reason),
      .i_arb_stat         (arb_stat),
      .i_lk_stat_miss     (lk_stat_miss),
      .i_lk_cmd_done      (lk_cmd_done),
      .i_book_stat        (book_stat),
      .i_fo_wr_done       (fo_wr_done),
      .i_est_stat_stall   (est_stat_stall),
      .i_fsm_stat         (fsm_stat),
      .i_fsm_irq          (fsm_irq),
      .i_rej_valid        (rej_valid),
      .i_rej_reason       (rej.reason),
      .i_bld_stat         (bld_stat),
      .i_mon_vio          (mon_vio),
      .i_log_stat_record  (log_stat_record),
      .i_log_stat_overflow(log_stat_overflow),
      .i_log_irq          (log_irq),
      .i_fsm_kill_req     (fsm_kill_req),
      .i_mon_kill_req     (mon_kill_req),
      .o_kill_req         (kill_req),
      .i_kill             (kill),
      .o_kill             (o_kill),
      .i_ord_valid        (o_ord_valid),
      .i_ord_ready        (i_ord_ready),
      .o_ord_stall        (ord_stall),
      .i_bld_tag_held     (bld_tag_held),
      .i_log_tag_held     (log_tag_held),
      .o_tag_held         (tag_held),
      .o_stat_ev          (stat_ev),
      .o_irq_ev           (irq_ev)
  );

  // Configuration unit
  ut_cfg u_cfg (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .i_pprot        (i_pprot),
      .o_prdata       (o_prdata),
      .o_pready       (o_pready),
      .o_pslverr      (o_pslverr),
      .i_init_done    (init_done),
      .o_init_done    (cfg_init_done),
      .o_line_cfg     (line_cfg),
      .o_gap_window   (gap_window),
      .o_fsm_gcfg     (fsm_gcfg),
      .o_risk_gcfg    (risk_gcfg),
      .o_commit_req   (commit_req),
      .o_commit_epoch (commit_epoch),
      .i_commit_ack   (commit_ack),
      .i_leg_rd_en    (leg_rd_en),
      .i_leg_rd_pair  (leg_rd_pair),
      .o_leg_rd_data  (leg_rd_data),
      .i_leg_commit   (leg_commit),
      .i_est_rd_en    (est_rd_en),
      .i_est_rd_pair  (est_rd_pair),
      .o_est_rd_data  (est_rd_data),
      .i_est_commit   (est_commit),
      .i_cmp_rd_en    (cmp_rd_en),
      .i_cmp_rd_pair  (cmp_rd_pair),
      .o_cmp_rd_data  (cmp_rd_data),
      .i_cmp_commit   (cmp_commit),
      .i_fsm_rd_en    (fsm_rd_en),
      .i_fsm_rd_pair  (fsm_rd_pair),
      .o_fsm_rd_data  (fsm_rd_data),
      .i_fsm_commit   (fsm_commit),
      .i_lim_rd_en    (lim_rd_en),
      .i_lim_rd_slot  (lim_rd_slot),
      .o_lim_rd_data  (lim_rd_data),
      .i_bkt_rd_en    (bkt_rd_en),
      .i_bkt_rd_pair  (bkt_rd_pair),
      .o_bkt_rd_data  (bkt_rd_data),
      .i_lim_commit   (lim_commit),
      .i_risk_commit  (risk_commit),
      .o_lk_cmd_valid (lk_cmd_valid),
      .o_lk_cmd       (lk_cmd),
      .i_lk_cmd_busy  (lk_cmd_busy),
      .i_lk_cmd_done  (lk_cmd_done),
      .i_lk_cmd_result(lk_cmd_result),
      .o_fo_wr_valid  (fo_wr_valid),
      .o_fo_wr_slot   (fo_wr_slot),
      .o_fo_wr_lane   (fo_wr_lane),
      .o_fo_wr_pair   (fo_wr_pair),
      .o_fo_wr_enable (fo_wr_enable),
      .i_fo_wr_done   (fo_wr_done),
      .o_bk_rd_valid  (bk_rd_valid),
      .o_bk_rd_slot   (bk_rd_slot),
      .i_bk_rd_done   (bk_rd_done),
      .i_bk_rd_data   (bk_rd_data),
      .o_pos_rd_valid (pos_rd_valid),
      .o_pos_rd_slot  (pos_rd_slot),
      .i_pos_rd_done  (pos_rd_done),
      .i_pos_rd_data  (pos_rd_data),
      .o_pos_wr_valid (pos_wr_valid),
      .o_pos_wr_slot  (pos_wr_slot),
      .o_pos_wr_data  (pos_wr_data),
      .i_pos_wr_done  (pos_wr_done),
      .i_gross        (gross),
      .o_drain_req    (drain_req),
      .i_drained      (drained),
      .o_kill_set     (kill_set),
      .o_kill_clr     (kill_clr),
      .i_kill         (kill),
      .i_stat         (stat_ev),
      .i_lost_valid   (lost_valid),
      .i_lost_count   (lost_count),
      .i_drop_valid   (drop_valid),
      .i_drop_reason  (drop_reason),
      .i_irq          (irq_ev),
      .o_irq          (o_irq),
      .o_mon_cfg      (mon_cfg),
      .o_mon_cause_clr(mon_cause_clr),
      .i_mon_cause    (mon_cause),
      .i_mon_now      (mon_now),
      .o_log_cfg      (log_cfg),
      .i_log_fill     (log_fill)
  );

endmodule
