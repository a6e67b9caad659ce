// Pair decision FSM. A signal is decided in its own cycle from the entry's
// flops and leaves as a decision of two legs, or three for a basket, in the
// next cycle, from the signal's registers and the reads of the entry's
// serial and held quantities. The entry, limit and bucket reads arrive with
// the signal and are registered with it, together with the global risk
// values of that cycle, and all risk values ride on to risk inside the
// decision. Outcomes update the entry flops directly, and a builder reject
// or abort frees the entry at once while its release runs behind, with the
// session reports, through the report pipe. The entry flops and the
// decision rules sit in ut_fsm_entries, the RAMs in ut_fsm_store, and the
// scan in ut_fsm_scan runs cooldowns and pending timeouts.
module ut_pair_fsm
  import ut_pkg::*;
  import ut_decision_pkg::*;
  import ut_fsm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Comparator signals
    input logic i_sig_valid,
    input sig_t i_sig,

    // Table entries of the signal's pair and legs, with the signal
    input fsm_cfg_t                        i_fsm_rd_data,
    input inst_limit_t      [NUM_LEGS-1:0] i_lim_rd_data,
    input bucket_cfg_t                     i_bkt_rd_data,
    input risk_global_cfg_t                i_risk_gcfg,
    input fsm_global_cfg_t                 i_gcfg,

    // Drain
    input  logic [NUM_PAIRS-1:0] i_drain_req,
    output logic [NUM_PAIRS-1:0] o_drained,

    // Decisions to risk
    output logic o_dec_valid,
    output dec_t o_dec,

    // Outcomes
    input logic      i_rej_valid,
    input risk_rej_t i_rej,
    input logic      i_out_valid,
    input bld_out_t  i_out,

    // Pairs whose groups became outstanding at the take of a burst's last
    // beat, named in the cycle after the take
    input logic                 i_sent_valid,
    input logic [NUM_PAIRS-1:0] i_sent_pairs,

    // Session reports
    input  logic i_rpt_valid,
    output logic o_rpt_ready,
    input  rpt_t i_rpt,

    // Position updates to risk
    output logic     o_pos_valid,
    input  logic     i_pos_ready,
    output pos_upd_t o_pos,

    // Status
    output logic       o_kill_req,
    output logic [1:0] o_irq,
    output logic [3:0] o_stat,

    // Stage event
    output stage_ev_t o_ev_decide
);

  // ---------------------------------------------------------------------------
  // Initialisation walk
  // ---------------------------------------------------------------------------
  logic [PAIR_W:0] walk_r;
  logic walk_done;

  assign walk_done = walk_r[PAIR_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r <= '0;
    end else if (!walk_done) begin
      walk_r <= walk_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // S0: the entry flops decide, and the decision's legs are formed here
  // ---------------------------------------------------------------------------
  pair_t pair0;
  logic upd0;
  logic dec0;
  logic enter0;
  action_e act0;
  fsm_state_e st0;
  logic par0;
  logic entry_basket0;
  logic entry_beta_neg0;
  logic entry_beta_c_neg0;
  dk_kind_e kind0;
  logic basket0;
  logic beta_neg0;
  logic beta_c_neg0;
  leg_side_t side0;
  leg_qty_t cfg_qty0;

  assign pair0 = i_sig.pair;
  assign upd0  = i_sig_valid && i_sig.kind == PK_UPD;

  always_comb begin
    case (i_sig.kind)
      PK_FRAME_END: kind0 = DK_FRAME_END;
      PK_COMMIT: kind0 = DK_COMMIT;
      default: kind0 = DK_DEC;
    endcase
  end

  // Sides and legs. An entry takes the basket flag and the signs of beta_b
  // and beta_c from the signal's table entry, an exit those its entry was
  // decided with. A pair's leg c quantities are zero.
  always_comb begin
    basket0 = enter0 ? i_fsm_rd_data.basket : entry_basket0;
    beta_neg0 = enter0 ? i_fsm_rd_data.beta_neg : entry_beta_neg0;
    beta_c_neg0 = enter0 ? i_fsm_rd_data.beta_c_neg : entry_beta_c_neg0;
    if (enter0) side0[0] = (i_sig.sig == SIG_ENTER_LONG) ? SIDE_BUY : SIDE_SELL;
    else side0[0] = (st0 == FS_SHORT) ? SIDE_BUY : SIDE_SELL;
    side0[1] = beta_neg0 ? side0[0] : flip_side(side0[0]);
    side0[2] = beta_c_neg0 ? side0[0] : flip_side(side0[0]);
    cfg_qty0[0] = i_fsm_rd_data.qty_a;
    cfg_qty0[1] = i_fsm_rd_data.qty_b;
    cfg_qty0[2] = basket0 ? i_fsm_rd_data.qty_c : '0;
  end

  // S1 registers
  logic s1_valid_r;
  logic s1_dec_r;
  dk_kind_e s1_kind_r;
  action_e s1_act_r;
  pair_t s1_pair_r;
  logic s1_entry_r;
  logic s1_basket_r;
  logic s1_beta_neg_r;
  logic s1_beta_c_neg_r;
  logic s1_par_r;
  leg_side_t s1_side_r;
  leg_quote_t [NUM_LEGS-1:0] s1_leg_r;
  mid_t [NUM_LEGS-1:0] s1_mid_r;
  epoch_t s1_epoch_r;
  trace_t s1_trace_r;
  frame_end_t s1_fend_r;
  leg_qty_t s1_cfg_qty_r;
  qty_t s1_hedge_tol_r;
  logic [COOLDOWN_W-1:0] s1_cooldown_r;
  risk_cfg_t s1_rcfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_dec_r   <= 1'b0;
    end else begin
      s1_valid_r <= dec0 || (i_sig_valid && i_sig.kind != PK_UPD);
      s1_dec_r   <= dec0;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_kind_r <= kind0;
    s1_act_r <= act0;
    s1_pair_r <= pair0;
    s1_entry_r <= enter0;
    s1_basket_r <= basket0;
    s1_beta_neg_r <= beta_neg0;
    s1_beta_c_neg_r <= beta_c_neg0;
    s1_par_r <= par0;
    s1_side_r <= side0;
    s1_leg_r <= i_sig.leg;
    for (int unsigned l = 0; l < NUM_LEGS; l++) begin
      s1_mid_r[l] <= MID_W'(i_sig.leg[l].bid) + MID_W'(i_sig.leg[l].ask);
    end
    s1_epoch_r <= i_sig.epoch;
    s1_trace_r <= i_sig.trace;
    s1_fend_r <= i_sig.fend;
    s1_cfg_qty_r <= cfg_qty0;
    s1_hedge_tol_r <= i_fsm_rd_data.hedge_tol;
    s1_cooldown_r <= i_fsm_rd_data.cooldown;
    s1_rcfg_r.limit <= i_lim_rd_data;
    s1_rcfg_r.bucket <= i_bkt_rd_data;
    s1_rcfg_r.global_cfg <= i_risk_gcfg;
  end

  // ---------------------------------------------------------------------------
  // Per-entry storage and S1: complete the decision from the registers and
  // the RAM reads
  // ---------------------------------------------------------------------------
  serial_t serial_rdata;
  leg_qty_t held_dec_rdata;
  leg_qty_t held_rpt_rdata;
  logic rpt_held_ren;
  pair_t rpt_held_raddr;
  logic rpt_held_wen;
  pair_t rpt_held_waddr;
  leg_qty_t rpt_held_wdata;
  logic ref_ren;
  pair_t ref_raddr;
  group_rec_t ref_rdata;
  group_rec_t ref_wdata;
  logic rel_ren;
  logic [PAIR_W:0] rel_raddr;
  release_rec_t rel_rdata;
  release_rec_t rel_wdata;
  leg_qty_t ord1;

  ut_fsm_store u_store (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_walk_done (walk_done),
      .i_walk_pair (walk_r[PAIR_W-1:0]),
      .i_dec_ren   (upd0),
      .i_dec_raddr (pair0),
      .o_serial    (serial_rdata),
      .o_dec_held  (held_dec_rdata),
      .i_dec_wen   (s1_dec_r),
      .i_dec_pair  (s1_pair_r),
      .i_dec_par   (s1_par_r),
      .i_ref_wdata (ref_wdata),
      .i_rel_wdata (rel_wdata),
      .i_ref_ren   (ref_ren),
      .i_ref_raddr (ref_raddr),
      .o_ref_rdata (ref_rdata),
      .i_rel_ren   (rel_ren),
      .i_rel_raddr (rel_raddr),
      .o_rel_rdata (rel_rdata),
      .i_held_ren  (rpt_held_ren),
      .i_held_raddr(rpt_held_raddr),
      .o_held_rdata(held_rpt_rdata),
      .i_held_wen  (rpt_held_wen),
      .i_held_waddr(rpt_held_waddr),
      .i_held_wdata(rpt_held_wdata)
  );

  // An exit closes what the entry holds. Leg c is zero in a pair's decision.
  always_comb begin
    for (int unsigned l = 0; l < NUM_LEGS; l++) begin
      ord1[l] = s1_entry_r ? s1_cfg_qty_r[l] : held_dec_rdata[l];
    end
    if (!s1_basket_r) ord1[2] = '0;
  end

  always_comb begin
    o_dec = '0;
    o_dec.kind = s1_kind_r;
    o_dec.order_id = {s1_pair_r, serial_rdata};
    o_dec.pair = s1_pair_r;
    o_dec.action = s1_act_r;
    o_dec.basket = s1_basket_r;
    o_dec.epoch = s1_epoch_r;
    o_dec.trace = s1_trace_r;
    o_dec.fend = s1_fend_r;
    o_dec.rcfg = s1_rcfg_r;
    for (int unsigned l = 0; l < NUM_LEGS; l++) begin
      if (l < 2 || s1_basket_r) begin
        o_dec.leg[l].slot = s1_leg_r[l].slot;
        o_dec.leg[l].inst_id = s1_leg_r[l].inst_id;
        o_dec.leg[l].side = s1_side_r[l];
        o_dec.leg[l].qty = ord1[l];
        o_dec.leg[l].price = (s1_side_r[l] == SIDE_BUY) ? s1_leg_r[l].ask : s1_leg_r[l].bid;
        o_dec.leg[l].mid = s1_mid_r[l];
      end
    end
  end

  assign o_dec_valid = s1_valid_r;

  always_comb begin
    ref_wdata.serial = serial_rdata;
    ref_wdata.entry = s1_entry_r;
    ref_wdata.ord = ord1;
    ref_wdata.cfg_qty = s1_cfg_qty_r;
    ref_wdata.hedge_tol = s1_hedge_tol_r;
    rel_wdata.ord = ord1;
    for (int unsigned l = 0; l < NUM_LEGS; l++) begin
      ref_wdata.slot[l] = s1_leg_r[l].slot;
      ref_wdata.side[l] = s1_side_r[l];
      rel_wdata.slot[l] = s1_leg_r[l].slot;
      rel_wdata.side[l] = s1_side_r[l];
    end
  end

  // ---------------------------------------------------------------------------
  // Entry flops
  // ---------------------------------------------------------------------------
  pair_t view_pair;
  entry_view_t view;
  logic rpt_live;
  logic rel_valid;
  pair_t rel_pair;
  logic rel_par;
  logic rel_basket;
  logic rel_take;
  pair_t rel_take_pair;
  logic rel_take_par;
  logic ret_valid;
  retire_rec_t ret;
  pair_t scan_pair;
  fsm_state_e scan_st;
  logic scan_sent;
  logic scan_timed_out;
  logic scan_armed;
  logic scan_arm;
  logic scan_cool_done;
  logic scan_timeout;
  logic [NUM_PAIRS-1:0] idle;
  logic legged_event;

  ut_fsm_entries u_entries (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_walk_done     (walk_done),
      .i_sig_valid     (i_sig_valid),
      .i_sig           (i_sig),
      .i_drain_req     (i_drain_req),
      .o_dec           (dec0),
      .o_dec_entry     (enter0),
      .o_dec_act       (act0),
      .o_dec_st        (st0),
      .o_dec_par       (par0),
      .o_dec_basket    (entry_basket0),
      .o_dec_beta_neg  (entry_beta_neg0),
      .o_dec_beta_c_neg(entry_beta_c_neg0),
      .i_s1_dec        (s1_dec_r),
      .i_s1_pair       (s1_pair_r),
      .i_s1_par        (s1_par_r),
      .i_s1_basket     (s1_basket_r),
      .i_s1_beta_neg   (s1_beta_neg_r),
      .i_s1_beta_c_neg (s1_beta_c_neg_r),
      .i_s1_ord        (ord1),
      .i_rej_valid     (i_rej_valid),
      .i_rej           (i_rej),
      .i_out_valid     (i_out_valid),
      .i_out           (i_out),
      .i_sent_valid    (i_sent_valid),
      .i_sent_pairs    (i_sent_pairs),
      .i_rpt_pair      (i_rpt.order_id[ORDER_ID_W-1-:PAIR_W]),
      .i_rpt_par       (i_rpt.order_id[0]),
      .o_rpt_live      (rpt_live),
      .i_view_pair     (view_pair),
      .o_view          (view),
      .o_rel_valid     (rel_valid),
      .o_rel_pair      (rel_pair),
      .o_rel_par       (rel_par),
      .o_rel_basket    (rel_basket),
      .i_rel_take      (rel_take),
      .i_rel_take_pair (rel_take_pair),
      .i_rel_take_par  (rel_take_par),
      .i_ret_valid     (ret_valid),
      .i_ret           (ret),
      .i_scan_pair     (scan_pair),
      .o_scan_st       (scan_st),
      .o_scan_sent     (scan_sent),
      .o_scan_timed_out(scan_timed_out),
      .o_scan_armed    (scan_armed),
      .i_scan_arm      (scan_arm),
      .i_scan_cool_done(scan_cool_done),
      .i_scan_timeout  (scan_timeout),
      .o_idle          (idle),
      .o_legged        (legged_event)
  );

  // ---------------------------------------------------------------------------
  // Report pipe
  // ---------------------------------------------------------------------------
  logic rpt_unmatched;

  ut_fsm_reports u_reports (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ready_ok     (i_rst_n && i_init_done && walk_done),
      .i_rpt_valid    (i_rpt_valid),
      .o_rpt_ready    (o_rpt_ready),
      .i_rpt          (i_rpt),
      .i_rpt_live     (rpt_live),
      .o_unmatched    (rpt_unmatched),
      .i_rel_valid    (rel_valid),
      .i_rel_pair     (rel_pair),
      .i_rel_par      (rel_par),
      .i_rel_basket   (rel_basket),
      .o_rel_take     (rel_take),
      .o_rel_take_pair(rel_take_pair),
      .o_rel_take_par (rel_take_par),
      .o_rel_ren      (rel_ren),
      .o_rel_raddr    (rel_raddr),
      .i_rel_rdata    (rel_rdata),
      .o_view_pair    (view_pair),
      .i_view         (view),
      .o_ref_ren      (ref_ren),
      .o_ref_raddr    (ref_raddr),
      .i_ref_rdata    (ref_rdata),
      .o_held_ren     (rpt_held_ren),
      .o_held_raddr   (rpt_held_raddr),
      .i_held_rdata   (held_rpt_rdata),
      .o_held_wen     (rpt_held_wen),
      .o_held_waddr   (rpt_held_waddr),
      .o_held_wdata   (rpt_held_wdata),
      .o_ret_valid    (ret_valid),
      .o_ret          (ret),
      .o_pos_valid    (o_pos_valid),
      .i_pos_ready    (i_pos_ready),
      .o_pos          (o_pos)
  );

  // ---------------------------------------------------------------------------
  // Scan: cooldowns and pending timeouts
  // ---------------------------------------------------------------------------
  logic [23:0] pend_timeout_r;

  // The limit is a register setting, so a cycle's delay keeps the input off
  // the scan's compare
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_timeout_r <= '0;
    end else begin
      pend_timeout_r <= i_gcfg.pend_timeout;
    end
  end

  ut_fsm_scan u_scan (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_walk_done   (walk_done),
      .i_cd_wen      (s1_dec_r),
      .i_cd_pair     (s1_pair_r),
      .i_cd          (s1_cooldown_r),
      .i_pend_timeout(pend_timeout_r),
      .o_pair        (scan_pair),
      .i_st          (scan_st),
      .i_sent        (scan_sent),
      .i_timed_out   (scan_timed_out),
      .i_armed       (scan_armed),
      .o_arm         (scan_arm),
      .o_cool_done   (scan_cool_done),
      .o_timeout     (scan_timeout)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  logic legged_event_r;
  logic timeout_event_r;
  logic unmatched_event_r;
  logic kill_req_r;
  logic [NUM_PAIRS-1:0] drained_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      legged_event_r <= 1'b0;
      timeout_event_r <= 1'b0;
      unmatched_event_r <= 1'b0;
      kill_req_r <= 1'b0;
      drained_r <= '0;
    end else begin
      legged_event_r <= legged_event;
      timeout_event_r <= scan_timeout;
      unmatched_event_r <= rpt_unmatched;
      kill_req_r <= scan_timeout || (legged_event && i_gcfg.kill_on_legged);
      for (int i = 0; i < NUM_PAIRS; i++) begin
        drained_r[i] <= i_drain_req[i] && idle[i];
      end
    end
  end

  assign o_drained = drained_r;
  assign o_irq = {timeout_event_r, legged_event_r};
  assign o_stat = {unmatched_event_r, timeout_event_r, legged_event_r, s1_dec_r};
  assign o_kill_req = kill_req_r;

  // Every pair update raises DECIDE in the decision's output cycle; it ends
  // the trigger's path unless a decision goes on to risk
  stage_ev_t ev_decide_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_decide_r <= '0;
    end else begin
      ev_decide_r <= '{valid: upd0, tag: i_sig.trace.tag, lane: i_sig.trace.lane, last: !dec0};
    end
  end

  assign o_ev_decide = ev_decide_r;

`ifndef SYNTHESIS
  a_no_report_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !walk_done |-> !o_rpt_ready)
  else $error("ut_pair_fsm: reports taken during the walk");

  a_no_report_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_rpt_ready)
  else $error("ut_pair_fsm: reports taken during reset");

  a_decision_after_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_dec_r |-> walk_done)
  else $error("ut_pair_fsm: decision during the walk");

  a_pair_leg_c_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_dec_valid && o_dec.kind == DK_DEC && !o_dec.basket |-> o_dec.leg[2] == '0)
  else $error("ut_pair_fsm: leg c in a pair's decision");
`endif

endmodule
