// Pair decision FSM. A signal is decided in its own cycle from the pair's
// flops and leaves as a two-leg decision in the next cycle, from the signal's
// registers and the reads of the pair's serial and held quantities. The pair,
// limit and bucket entries arrive with the signal and are registered with it,
// together with the global risk values of that cycle, and all risk values
// ride on to risk inside the decision. Outcomes update the pair flops
// directly, and a builder reject or abort frees the pair at once while its
// release runs behind, with the session reports, through the report pipe.
// The scan in ut_fsm_scan runs cooldowns and pending timeouts.
module ut_pair_fsm
  import ut_pkg::*;
  import ut_decision_pkg::*;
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

    // Outcomes. Each names its pair's one group in flight, so the order ID
    // and reason are not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      i_rej_valid,
    input risk_rej_t i_rej,
    input logic      i_out_valid,
    input bld_out_t  i_out,
    /* verilator lint_on UNUSEDSIGNAL */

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
  // Pair flops
  // ---------------------------------------------------------------------------
  fsm_state_e st_r[NUM_PAIRS];
  fsm_state_e prev_r[NUM_PAIRS];
  action_e act_r[NUM_PAIRS];
  logic [NUM_PAIRS-1:0] sent_r;
  logic [NUM_PAIRS-1:0] fin_a_r;
  logic [NUM_PAIRS-1:0] fin_b_r;
  logic [NUM_PAIRS-1:0] par_r;
  logic [NUM_PAIRS-1:0] cur_r;
  logic [NUM_PAIRS-1:0] early_r[2];
  logic [NUM_PAIRS-1:0] rel_due_r[2];
  logic [NUM_PAIRS-1:0] rel_hold_r[2];
  logic [NUM_PAIRS-1:0] rel_wait_r;
  logic [NUM_PAIRS-1:0] rel_cool_r;
  logic [NUM_PAIRS-1:0] armed_r;
  logic [NUM_PAIRS-1:0] timed_out_r;
  logic [NUM_PAIRS-1:0] legged_r;
  logic [NUM_PAIRS-1:0] beta_neg_r;

  fsm_state_e st_nxt[NUM_PAIRS];
  fsm_state_e prev_nxt[NUM_PAIRS];
  action_e act_nxt[NUM_PAIRS];
  logic [NUM_PAIRS-1:0] sent_nxt;
  logic [NUM_PAIRS-1:0] fin_a_nxt;
  logic [NUM_PAIRS-1:0] fin_b_nxt;
  logic [NUM_PAIRS-1:0] par_nxt;
  logic [NUM_PAIRS-1:0] cur_nxt;
  logic [NUM_PAIRS-1:0] early_nxt[2];
  logic [NUM_PAIRS-1:0] rel_due_nxt[2];
  logic [NUM_PAIRS-1:0] rel_hold_nxt[2];
  logic [NUM_PAIRS-1:0] rel_wait_nxt;
  logic [NUM_PAIRS-1:0] rel_cool_nxt;
  logic [NUM_PAIRS-1:0] armed_nxt;
  logic [NUM_PAIRS-1:0] timed_out_nxt;
  logic [NUM_PAIRS-1:0] legged_nxt;
  logic [NUM_PAIRS-1:0] beta_neg_nxt;

  function automatic logic is_entry(action_e act);
    return act == ACT_ENTER_LONG || act == ACT_ENTER_SHORT;
  endfunction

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
  // S0: decide from the pair flops
  // ---------------------------------------------------------------------------
  pair_t pair0;
  logic upd0;
  fsm_state_e st0;
  logic drain0;
  logic live0;
  logic ok0;
  logic enter0;
  logic exit0;
  logic dec0;
  action_e act0;
  dk_kind_e kind0;
  logic beta_neg0;
  side_e [1:0] side0;

  assign pair0 = i_sig.pair;
  assign upd0 = i_sig_valid && i_sig.kind == PK_UPD;
  assign st0 = st_r[pair0];
  assign drain0 = i_drain_req[pair0];
  assign live0 = i_sig.sampled && i_sig.tradable;
  assign ok0 = live0 && i_sig.warm;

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

  always_comb begin
    enter0 = walk_done && upd0 && enters(st0, drain0, i_sig.sig, ok0);
    exit0  = walk_done && upd0 && exits(st0, drain0, i_sig.sig, live0, ok0);
    dec0   = enter0 || exit0;
    act0   = action_of(enter0, drain0, i_sig.sig);
    case (i_sig.kind)
      PK_FRAME_END: kind0 = DK_FRAME_END;
      PK_COMMIT: kind0 = DK_COMMIT;
      default: kind0 = DK_DEC;
    endcase
  end

  // Sides. An entry takes beta_neg from the signal's pair entry, an exit the
  // one its entry was decided with.
  always_comb begin
    beta_neg0 = enter0 ? i_fsm_rd_data.beta_neg : beta_neg_r[pair0];
    if (enter0) side0[0] = (i_sig.sig == SIG_ENTER_LONG) ? SIDE_BUY : SIDE_SELL;
    else side0[0] = (st0 == FS_SHORT) ? SIDE_BUY : SIDE_SELL;
    side0[1] = beta_neg0 ? side0[0] : flip_side(side0[0]);
  end

  // S1 registers
  logic s1_valid_r;
  logic s1_dec_r;
  dk_kind_e s1_kind_r;
  action_e s1_act_r;
  pair_t s1_pair_r;
  logic s1_entry_r;
  logic s1_beta_neg_r;
  logic s1_par_r;
  side_e [1:0] s1_side_r;
  leg_quote_t [1:0] s1_leg_r;
  mid_t [1:0] s1_mid_r;
  epoch_t s1_epoch_r;
  trace_t s1_trace_r;
  frame_end_t s1_fend_r;
  qty_t s1_cfg_qty_a_r;
  qty_t s1_cfg_qty_b_r;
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
    s1_beta_neg_r <= beta_neg0;
    s1_par_r <= par_r[pair0];
    s1_side_r <= side0;
    s1_leg_r <= i_sig.leg[1:0];
    for (int unsigned l = 0; l < 2; l++) begin
      s1_mid_r[l] <= MID_W'(i_sig.leg[l].bid) + MID_W'(i_sig.leg[l].ask);
    end
    s1_epoch_r <= i_sig.epoch;
    s1_trace_r <= i_sig.trace;
    s1_fend_r <= i_sig.fend;
    s1_cfg_qty_a_r <= i_fsm_rd_data.qty_a;
    s1_cfg_qty_b_r <= i_fsm_rd_data.qty_b;
    s1_hedge_tol_r <= i_fsm_rd_data.hedge_tol;
    s1_cooldown_r <= i_fsm_rd_data.cooldown;
    s1_rcfg_r.limit <= i_lim_rd_data;
    s1_rcfg_r.bucket <= i_bkt_rd_data;
    s1_rcfg_r.global_cfg <= i_risk_gcfg;
  end

  // ---------------------------------------------------------------------------
  // Per-pair storage
  // ---------------------------------------------------------------------------
  serial_t serial_rdata;
  logic serial_wen;
  pair_t serial_waddr;
  serial_t serial_wdata;
  held_t held_dec_rdata;
  held_t held_rpt_rdata;
  logic held_wen;
  pair_t held_waddr;
  held_t held_wdata;
  logic rpt_held_ren;
  pair_t rpt_held_raddr;
  logic rpt_held_wen;
  pair_t rpt_held_waddr;
  held_t rpt_held_wdata;
  logic ref_ren;
  pair_t ref_raddr;
  group_ref_t ref_rdata;
  group_ref_t ref_wdata;
  logic rel_ren;
  logic [PAIR_W:0] rel_raddr;
  rel_ref_t rel_rdata;
  rel_ref_t rel_wdata;

  assign serial_wen = walk_done ? s1_dec_r : 1'b1;
  assign serial_waddr = walk_done ? s1_pair_r : walk_r[PAIR_W-1:0];
  assign held_wen = walk_done ? rpt_held_wen : 1'b1;
  assign held_waddr = walk_done ? rpt_held_waddr : walk_r[PAIR_W-1:0];
  assign held_wdata = walk_done ? rpt_held_wdata : '0;

  ut_ram_1r1w #(
      .DEPTH(NUM_PAIRS),
      .WIDTH(SERIAL_W)
  ) u_serial_ram (
      .i_clk  (i_clk),
      .i_wen  (serial_wen && i_rst_n),
      .i_waddr(serial_waddr),
      .i_wdata(serial_wdata),
      .i_ren  (upd0),
      .i_raddr(pair0),
      .o_rdata(serial_rdata)
  );

  // Two copies of the held quantities: one for decisions, one for reports
  ut_ram_1r1w #(
      .DEPTH(NUM_PAIRS),
      .WIDTH($bits(held_t))
  ) u_held_dec_ram (
      .i_clk  (i_clk),
      .i_wen  (held_wen && i_rst_n),
      .i_waddr(held_waddr),
      .i_wdata(held_wdata),
      .i_ren  (upd0),
      .i_raddr(pair0),
      .o_rdata(held_dec_rdata)
  );

  ut_ram_1r1w #(
      .DEPTH(NUM_PAIRS),
      .WIDTH($bits(held_t))
  ) u_held_rpt_ram (
      .i_clk  (i_clk),
      .i_wen  (held_wen && i_rst_n),
      .i_waddr(held_waddr),
      .i_wdata(held_wdata),
      .i_ren  (rpt_held_ren && i_rst_n),
      .i_raddr(rpt_held_raddr),
      .o_rdata(held_rpt_rdata)
  );

  ut_ram_1r1w #(
      .DEPTH(NUM_PAIRS),
      .WIDTH($bits(group_ref_t))
  ) u_ref_ram (
      .i_clk  (i_clk),
      .i_wen  (s1_dec_r && i_rst_n),
      .i_waddr(s1_pair_r),
      .i_wdata(ref_wdata),
      .i_ren  (ref_ren && i_rst_n),
      .i_raddr(ref_raddr),
      .o_rdata(ref_rdata)
  );

  // Release records, two a pair, addressed by the parity of the serial
  ut_ram_1r1w #(
      .DEPTH(2 * NUM_PAIRS),
      .WIDTH($bits(rel_ref_t))
  ) u_rel_ram (
      .i_clk  (i_clk),
      .i_wen  (s1_dec_r && i_rst_n),
      .i_waddr({s1_par_r, s1_pair_r}),
      .i_wdata(rel_wdata),
      .i_ren  (rel_ren && i_rst_n),
      .i_raddr(rel_raddr),
      .o_rdata(rel_rdata)
  );

  // ---------------------------------------------------------------------------
  // S1: complete the decision from the registers and the RAM reads
  // ---------------------------------------------------------------------------
  qty_t qty_a1;
  qty_t qty_b1;

  // An exit closes what the pair holds
  assign qty_a1 = s1_entry_r ? s1_cfg_qty_a_r : held_dec_rdata.a;
  assign qty_b1 = s1_entry_r ? s1_cfg_qty_b_r : held_dec_rdata.b;

  always_comb begin
    o_dec = '0;
    o_dec.kind = s1_kind_r;
    o_dec.order_id = {s1_pair_r, serial_rdata};
    o_dec.pair = s1_pair_r;
    o_dec.action = s1_act_r;
    o_dec.epoch = s1_epoch_r;
    o_dec.trace = s1_trace_r;
    o_dec.fend = s1_fend_r;
    o_dec.rcfg = s1_rcfg_r;
    for (int unsigned l = 0; l < 2; l++) begin
      o_dec.leg[l].slot = s1_leg_r[l].slot;
      o_dec.leg[l].inst_id = s1_leg_r[l].inst_id;
      o_dec.leg[l].side = s1_side_r[l];
      o_dec.leg[l].qty = (l == 0) ? qty_a1 : qty_b1;
      o_dec.leg[l].price = (s1_side_r[l] == SIDE_BUY) ? s1_leg_r[l].ask : s1_leg_r[l].bid;
      o_dec.leg[l].mid = s1_mid_r[l];
    end
  end

  assign o_dec_valid  = s1_valid_r;
  assign serial_wdata = walk_done ? serial_rdata + 1'b1 : '0;

  always_comb begin
    ref_wdata.serial = serial_rdata;
    ref_wdata.entry = s1_entry_r;
    ref_wdata.ord_a = qty_a1;
    ref_wdata.ord_b = qty_b1;
    ref_wdata.cfg_qty_a = s1_cfg_qty_a_r;
    ref_wdata.cfg_qty_b = s1_cfg_qty_b_r;
    ref_wdata.hedge_tol = s1_hedge_tol_r;
    ref_wdata.slot_a = s1_leg_r[0].slot;
    ref_wdata.slot_b = s1_leg_r[1].slot;
    ref_wdata.side_a = s1_side_r[0];
    ref_wdata.side_b = s1_side_r[1];
  end

  assign rel_wdata = '{
          ord_a: qty_a1,
          ord_b: qty_b1,
          slot_a: s1_leg_r[0].slot,
          slot_b: s1_leg_r[1].slot,
          side_a: s1_side_r[0],
          side_b: s1_side_r[1]
      };

  // ---------------------------------------------------------------------------
  // Report pipe
  // ---------------------------------------------------------------------------
  logic rel_valid;
  pair_t rel_pair;
  logic rel_par;
  logic rel_take;
  pair_t view_pair;
  pair_view_t view;
  logic ret_valid;
  retire_t ret;
  pair_t rpt_pair;
  logic rpt_live;
  logic rpt_unmatched;

  // Whether the report's group is outstanding is decided in the cycle the
  // report is taken, and the pipe applies that verdict later. The sent pulse
  // comes a cycle after the take, so a report in its cycle reads it directly.
  assign rpt_pair = i_rpt.order_id[ORDER_ID_W-1-:PAIR_W];
  assign rpt_live = (sent_r[rpt_pair] || (i_sent_valid && i_sent_pairs[rpt_pair])) &&
      i_rpt.order_id[0] == !par_r[rpt_pair];

  ut_fsm_release_pick u_release_pick (
      .i_due0 (rel_due_r[0]),
      .i_due1 (rel_due_r[1]),
      .o_valid(rel_valid),
      .o_pair (rel_pair),
      .o_par  (rel_par)
  );

  assign view.st = st_r[view_pair];
  assign view.sent = sent_r[view_pair];
  assign view.fin_a = fin_a_r[view_pair];
  assign view.fin_b = fin_b_r[view_pair];

  ut_fsm_reports u_reports (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ready_ok  (i_rst_n && i_init_done && walk_done),
      .i_rpt_valid (i_rpt_valid),
      .o_rpt_ready (o_rpt_ready),
      .i_rpt       (i_rpt),
      .i_rpt_live  (rpt_live),
      .o_unmatched (rpt_unmatched),
      .i_rel_valid (rel_valid),
      .i_rel_pair  (rel_pair),
      .i_rel_par   (rel_par),
      .o_rel_take  (rel_take),
      .o_rel_ren   (rel_ren),
      .o_rel_raddr (rel_raddr),
      .i_rel_rdata (rel_rdata),
      .o_view_pair (view_pair),
      .i_view      (view),
      .o_ref_ren   (ref_ren),
      .o_ref_raddr (ref_raddr),
      .i_ref_rdata (ref_rdata),
      .o_held_ren  (rpt_held_ren),
      .o_held_raddr(rpt_held_raddr),
      .i_held_rdata(held_rpt_rdata),
      .o_held_wen  (rpt_held_wen),
      .o_held_waddr(rpt_held_waddr),
      .o_held_wdata(rpt_held_wdata),
      .o_ret_valid (ret_valid),
      .o_ret       (ret),
      .o_pos_valid (o_pos_valid),
      .i_pos_ready (i_pos_ready),
      .o_pos       (o_pos)
  );

  // ---------------------------------------------------------------------------
  // Scan: cooldowns and pending timeouts
  // ---------------------------------------------------------------------------
  pair_t scan_pair;
  logic scan_arm;
  logic scan_cool_done;
  logic scan_timeout;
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
      .i_st          (st_r[scan_pair]),
      .i_sent        (sent_r[scan_pair]),
      .i_timed_out   (timed_out_r[scan_pair]),
      .i_armed       (armed_r[scan_pair]),
      .o_arm         (scan_arm),
      .o_cool_done   (scan_cool_done),
      .o_timeout     (scan_timeout)
  );

  // ---------------------------------------------------------------------------
  // Pair flop updates, later events on top of earlier ones
  // ---------------------------------------------------------------------------
  logic ret_legged_event;
  logic rej_valid_r;
  pair_t rej_pair_r;
  logic rej_par_r;
  logic rej_stale;
  fsm_state_e rej_next;
  logic out_act;
  pair_t out_pair;
  logic out_par;
  logic out_stale;
  logic [NUM_PAIRS-1:0] out_hit;
  logic [NUM_PAIRS-1:0] dec_hit;
  action_e act_hit[NUM_PAIRS];
  logic bad_end;

  // Risk rejects take effect a cycle late. They come from risk's compare
  // logic late in the cycle, and the pair state can wait for them, so the
  // register keeps that path short.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rej_valid_r <= 1'b0;
    end else begin
      rej_valid_r <= i_rej_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    rej_pair_r <= i_rej.pair;
    rej_par_r  <= i_rej.order_id[0];
  end

  // An outcome names its group's serial parity. An outcome for a group that
  // its frame's bad end has already freed only clears that group's record.
  always_comb begin
    rej_stale = early_r[rej_par_r][rej_pair_r];
    rej_next  = is_entry(act_r[rej_pair_r]) ? FS_COOLDOWN : prev_r[rej_pair_r];
    out_act   = i_out_valid && i_out.outcome != OUT_SENT;
    out_pair  = i_out.pair;
    out_par   = i_out.order_id[0];
    out_stale = early_r[out_par][out_pair];
    bad_end   = i_sig_valid && i_sig.kind == PK_FRAME_END && !i_sig.fend.good;
  end

  // Decisions and builder outcomes reach the pair flops through a decode of
  // their pair, and each pair decides from its own flops, so no 256-to-1 read
  // lies on the paths from the inputs to the flops
  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      logic enter;
      out_hit[p] = out_act && out_pair == pair_t'(p);
      enter = enters(st_r[p], i_drain_req[p], i_sig.sig, ok0);
      dec_hit[p] = walk_done && upd0 && pair0 == pair_t'(p) &&
          (enter || exits(st_r[p], i_drain_req[p], i_sig.sig, live0, ok0));
      act_hit[p] = action_of(enter, i_drain_req[p], i_sig.sig);
    end
  end

  always_comb begin
    st_nxt = st_r;
    prev_nxt = prev_r;
    act_nxt = act_r;
    sent_nxt = sent_r;
    fin_a_nxt = fin_a_r;
    fin_b_nxt = fin_b_r;
    par_nxt = par_r;
    cur_nxt = cur_r;
    early_nxt = early_r;
    rel_due_nxt = rel_due_r;
    rel_hold_nxt = rel_hold_r;
    rel_wait_nxt = rel_wait_r;
    rel_cool_nxt = rel_cool_r;
    armed_nxt = armed_r;
    timed_out_nxt = timed_out_r;
    legged_nxt = legged_r;
    beta_neg_nxt = beta_neg_r;
    ret_legged_event = 1'b0;

    // Scan
    if (scan_arm) armed_nxt[scan_pair] = 1'b1;
    if (scan_cool_done) st_nxt[scan_pair] = FS_FLAT;
    if (scan_timeout) timed_out_nxt[scan_pair] = 1'b1;

    // A bad frame end frees every pair whose group was decided in that
    // frame, because no such group can be sent, and risk takes back its
    // reservation, so that group is never released here. A pair that has an
    // outcome in this cycle is left to it.
    if (i_sig_valid && i_sig.kind == PK_FRAME_END) cur_nxt = '0;
    if (bad_end) begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        if (cur_r[p] && !(rej_valid_r && rej_pair_r == pair_t'(p)) && !out_hit[p]) begin
          early_nxt[!par_r[p]][p] = 1'b1;
          rel_cool_nxt[p] = 1'b0;
          rel_wait_nxt[p] = 1'b1;
        end
      end
    end

    // Risk rejects
    if (rej_valid_r) begin
      if (rej_stale) begin
        early_nxt[rej_par_r][rej_pair_r] = 1'b0;
      end else begin
        cur_nxt[rej_pair_r] = 1'b0;
        rel_cool_nxt[rej_pair_r] = rej_next == FS_COOLDOWN;
        rel_wait_nxt[rej_pair_r] = 1'b1;
      end
    end

    // Builder outcomes. OUT_SENT can name a group whose reports have long
    // ended it, so only the other outcomes act here. A group whose frame has
    // not ended keeps its release until the frame end tells whether risk
    // takes the reservation back.
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (out_hit[p]) begin
        if (out_par ? early_r[1][p] : early_r[0][p]) begin
          early_nxt[out_par][p] = 1'b0;
        end else begin
          if (cur_r[p]) rel_hold_nxt[out_par][p] = 1'b1;
          else rel_due_nxt[out_par][p] = 1'b1;
          cur_nxt[p] = 1'b0;
          rel_cool_nxt[p] = i_out.outcome == OUT_REJECT && is_entry(act_r[p]);
          rel_wait_nxt[p] = 1'b1;
        end
      end
    end

    // Groups sent at the take, whose OUT_SENT outcomes follow for the log only
    if (i_sent_valid) begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        if (i_sent_pairs[p]) begin
          sent_nxt[p]  = 1'b1;
          armed_nxt[p] = 1'b0;
          cur_nxt[p]   = 1'b0;
        end
      end
    end

    // Held releases go ahead after a good frame end and are dropped after a
    // bad one
    if (i_sig_valid && i_sig.kind == PK_FRAME_END) begin
      for (int x = 0; x < 2; x++) begin
        if (i_sig.fend.good) rel_due_nxt[x] = rel_due_nxt[x] | rel_hold_nxt[x];
        rel_hold_nxt[x] = '0;
      end
    end

    // Release jobs
    if (rel_take) rel_due_nxt[rel_par][rel_pair] = 1'b0;

    // A pair whose group has its outcome goes on once the release record
    // that its next decision will write is free, which is mostly at once
    for (int p = 0; p < NUM_PAIRS; p++) begin
      logic next_busy;
      next_busy = par_r[p] ? (rel_due_nxt[1][p] || rel_hold_nxt[1][p] || early_nxt[1][p]) :
          (rel_due_nxt[0][p] || rel_hold_nxt[0][p] || early_nxt[0][p]);
      if (rel_wait_nxt[p] && !next_busy) begin
        st_nxt[p] = rel_cool_nxt[p] ? FS_COOLDOWN : prev_r[p];
        rel_wait_nxt[p] = 1'b0;
        armed_nxt[p] = 1'b0;
      end
    end

    // Report pipe retire
    if (ret_valid && !ret.release_job && ret.accepted) begin
      if (ret.final_leg && !ret.leg) fin_a_nxt[ret.pair] = 1'b1;
      if (ret.final_leg && ret.leg) fin_b_nxt[ret.pair] = 1'b1;
      if (ret.group_end) begin
        if (ret.held_zero) st_nxt[ret.pair] = FS_COOLDOWN;
        else if (act_r[ret.pair] == ACT_ENTER_LONG) st_nxt[ret.pair] = FS_LONG;
        else if (act_r[ret.pair] == ACT_ENTER_SHORT) st_nxt[ret.pair] = FS_SHORT;
        else st_nxt[ret.pair] = prev_r[ret.pair];
        legged_nxt[ret.pair] = !ret.held_zero && ret.legged;
        ret_legged_event = !ret.held_zero && ret.legged;
        sent_nxt[ret.pair] = 1'b0;
        armed_nxt[ret.pair] = 1'b0;
        timed_out_nxt[ret.pair] = 1'b0;
      end
    end

    // New decision
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (dec_hit[p]) begin
        st_nxt[p] = FS_PENDING;
        prev_nxt[p] = st_r[p];
        act_nxt[p] = act_hit[p];
        sent_nxt[p] = 1'b0;
        fin_a_nxt[p] = 1'b0;
        fin_b_nxt[p] = 1'b0;
        par_nxt[p] = !par_r[p];
        cur_nxt[p] = 1'b1;
        armed_nxt[p] = 1'b0;
        timed_out_nxt[p] = 1'b0;
      end
    end

    // Zero-quantity legs are final from the start
    if (s1_dec_r) begin
      beta_neg_nxt[s1_pair_r] = s1_beta_neg_r;
      fin_a_nxt[s1_pair_r] = qty_a1 == '0;
      fin_b_nxt[s1_pair_r] = qty_b1 == '0;
    end
  end

  // The pair flops take their reset from a register, a cycle late, to keep
  // the reset input off the paths into some five thousand flops. Nothing
  // can change them in the first cycle after reset, because no outcome,
  // report or decision is possible before the walk.
  logic pairs_rst_n_r;

  always_ff @(posedge i_clk) begin
    pairs_rst_n_r <= i_rst_n;
  end

  always_ff @(posedge i_clk) begin
    if (!pairs_rst_n_r) begin
      for (int i = 0; i < NUM_PAIRS; i++) begin
        st_r[i]   <= FS_FLAT;
        prev_r[i] <= FS_FLAT;
        act_r[i]  <= ACT_ENTER_LONG;
      end
      sent_r <= '0;
      fin_a_r <= '0;
      fin_b_r <= '0;
      par_r <= '0;
      cur_r <= '0;
      early_r[0] <= '0;
      early_r[1] <= '0;
      rel_due_r[0] <= '0;
      rel_due_r[1] <= '0;
      rel_hold_r[0] <= '0;
      rel_hold_r[1] <= '0;
      rel_wait_r <= '0;
      rel_cool_r <= '0;
      armed_r <= '0;
      timed_out_r <= '0;
      legged_r <= '0;
      beta_neg_r <= '0;
    end else begin
      st_r <= st_nxt;
      prev_r <= prev_nxt;
      act_r <= act_nxt;
      sent_r <= sent_nxt;
      fin_a_r <= fin_a_nxt;
      fin_b_r <= fin_b_nxt;
      par_r <= par_nxt;
      cur_r <= cur_nxt;
      early_r <= early_nxt;
      rel_due_r <= rel_due_nxt;
      rel_hold_r <= rel_hold_nxt;
      rel_wait_r <= rel_wait_nxt;
      rel_cool_r <= rel_cool_nxt;
      armed_r <= armed_nxt;
      timed_out_r <= timed_out_nxt;
      legged_r <= legged_nxt;
      beta_neg_r <= beta_neg_nxt;
    end
  end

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
      legged_event_r <= ret_legged_event;
      timeout_event_r <= scan_timeout;
      unmatched_event_r <= rpt_unmatched;
      kill_req_r <= scan_timeout || (ret_legged_event && i_gcfg.kill_on_legged);
      for (int i = 0; i < NUM_PAIRS; i++) begin
        drained_r[i] <= i_drain_req[i] && (st_r[i] == FS_FLAT || st_r[i] == FS_COOLDOWN);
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
  a_rej_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rej_valid_r && !rej_stale |-> st_r[rej_pair_r] == FS_PENDING &&
                   !sent_r[rej_pair_r] && !rel_wait_r[rej_pair_r] && rej_par_r == !par_r[rej_pair_r])
  else $error("ut_pair_fsm: risk reject for a pair with no group in flight");

  a_out_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   out_act && !out_stale |-> st_r[out_pair] == FS_PENDING &&
                   !sent_r[out_pair] && !rel_wait_r[out_pair] && out_par == !par_r[out_pair])
  else $error("ut_pair_fsm: builder outcome for a pair with no group in flight");

  logic [NUM_PAIRS-1:0] waiting_for_take;

  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      waiting_for_take[p] = st_r[p] == FS_PENDING && !sent_r[p] && !rel_wait_r[p];
    end
  end

  a_sent_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_sent_valid |-> (i_sent_pairs & ~waiting_for_take) == '0)
  else $error("ut_pair_fsm: a group sent for a pair with no group waiting for its take");

  a_one_live_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rej_valid_r && out_act && rej_pair_r == out_pair |-> rej_stale || out_stale)
  else $error("ut_pair_fsm: two outcomes for one group");

  a_release_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   out_act |-> !rel_due_r[out_par][out_pair] && !rel_hold_r[out_par][out_pair])
  else $error("ut_pair_fsm: release record overwritten before its release was taken");

  a_record_free_at_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   dec0 |-> !rel_due_r[par_r[pair0]][pair0] && !rel_hold_r[par_r[pair0]][pair0] &&
                   !early_r[par_r[pair0]][pair0])
  else $error("ut_pair_fsm: decision while its release record is in use");

  a_wait_only_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   upd0 && rel_wait_r[pair0] |-> st_r[pair0] == FS_PENDING)
  else $error("ut_pair_fsm: a waiting pair left its pending state");

  a_no_report_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !walk_done |-> !o_rpt_ready)
  else $error("ut_pair_fsm: reports taken during the walk");

  a_no_report_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_rpt_ready)
  else $error("ut_pair_fsm: reports taken during reset");

  a_decision_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   dec_hit == (dec0 ? (NUM_PAIRS)'(1) << pair0 : '0) &&
                   (!dec0 || act_hit[pair0] == act0))
  else $error("ut_pair_fsm: per-pair decision differs from the signal's pair");

  a_pairs_quiet_after_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !pairs_rst_n_r |-> !out_act && !rej_valid_r && !i_sent_valid && !dec0 &&
                   !s1_dec_r && !ret_valid && !rel_take && !scan_arm && !scan_cool_done &&
                   !scan_timeout)
  else $error("ut_pair_fsm: a pair flop changes in the first cycle after reset");

  a_decision_after_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_dec_r |-> walk_done)
  else $error("ut_pair_fsm: decision during the walk");
`endif

endmodule
