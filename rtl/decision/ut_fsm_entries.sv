// Entry flops of the pair FSM: the state, flags and release bookkeeping of
// every entry. A signal is decided here from its entry's flops, and
// decisions, outcomes, sent groups, report retires and scan results update
// the flops, later events on top of earlier ones. Each entry also decides
// from its own flops through a decode of the signal's entry, so no 256-to-1
// read lies on the paths from the inputs to the flops.
module ut_fsm_entries
  import ut_pkg::*;
  import ut_decision_pkg::*;
  import ut_fsm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_walk_done,

    // Signal in S0 and the decision for its entry
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                       i_sig_valid,
    input  sig_t                       i_sig,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [NUM_PAIRS-1:0] i_drain_req,
    output logic                       o_dec,
    output logic                       o_dec_entry,
    output action_e                    o_dec_act,
    output fsm_state_e                 o_dec_st,
    output logic                       o_dec_par,
    output logic                       o_dec_basket,
    output logic                       o_dec_beta_neg,
    output logic                       o_dec_beta_c_neg,

    // The decision in S1
    input logic     i_s1_dec,
    input pair_t    i_s1_pair,
    input logic     i_s1_par,
    input logic     i_s1_basket,
    input logic     i_s1_beta_neg,
    input logic     i_s1_beta_c_neg,
    input leg_qty_t i_s1_ord,

    // Outcomes. Each names its entry's one group in flight, so the order ID
    // and reason are not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                      i_rej_valid,
    input risk_rej_t                 i_rej,
    input logic                      i_out_valid,
    input bld_out_t                  i_out,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      i_sent_valid,
    input logic      [NUM_PAIRS-1:0] i_sent_pairs,

    // Report pipe
    input  pair_t       i_rpt_pair,
    input  logic        i_rpt_par,
    output logic        o_rpt_live,
    input  pair_t       i_view_pair,
    output entry_view_t o_view,
    output logic        o_rel_valid,
    output pair_t       o_rel_pair,
    output logic        o_rel_par,
    output logic        o_rel_basket,
    input  logic        i_rel_take,
    input  pair_t       i_rel_take_pair,
    input  logic        i_rel_take_par,
    input  logic        i_ret_valid,
    input  retire_rec_t i_ret,

    // Scan
    input  pair_t      i_scan_pair,
    output fsm_state_e o_scan_st,
    output logic       o_scan_sent,
    output logic       o_scan_timed_out,
    output logic       o_scan_armed,
    input  logic       i_scan_arm,
    input  logic       i_scan_cool_done,
    input  logic       i_scan_timeout,

    // Entries with nothing held or in flight, and a group that ended legged
    output logic [NUM_PAIRS-1:0] o_idle,
    output logic                 o_legged
);

  // Entry flops
  fsm_state_e st_r[NUM_PAIRS];
  fsm_state_e prev_r[NUM_PAIRS];
  action_e act_r[NUM_PAIRS];
  logic [NUM_PAIRS-1:0] sent_r;
  logic [NUM_PAIRS-1:0] fin_r[NUM_LEGS];
  logic [NUM_PAIRS-1:0] par_r;
  logic [NUM_PAIRS-1:0] cur_r;
  logic [NUM_PAIRS-1:0] early_r[2];
  logic [NUM_PAIRS-1:0] rel_due_r[2];
  logic [NUM_PAIRS-1:0] rel_hold_r[2];
  logic [NUM_PAIRS-1:0] rel_basket_r[2];
  logic [NUM_PAIRS-1:0] rel_wait_r;
  logic [NUM_PAIRS-1:0] rel_cool_r;
  logic [NUM_PAIRS-1:0] armed_r;
  logic [NUM_PAIRS-1:0] timed_out_r;
  logic [NUM_PAIRS-1:0] legged_r;
  logic [NUM_PAIRS-1:0] beta_neg_r;
  logic [NUM_PAIRS-1:0] beta_c_neg_r;
  logic [NUM_PAIRS-1:0] basket_r;

  fsm_state_e st_nxt[NUM_PAIRS];
  fsm_state_e prev_nxt[NUM_PAIRS];
  action_e act_nxt[NUM_PAIRS];
  logic [NUM_PAIRS-1:0] sent_nxt;
  logic [NUM_PAIRS-1:0] fin_nxt[NUM_LEGS];
  logic [NUM_PAIRS-1:0] par_nxt;
  logic [NUM_PAIRS-1:0] cur_nxt;
  logic [NUM_PAIRS-1:0] early_nxt[2];
  logic [NUM_PAIRS-1:0] rel_due_nxt[2];
  logic [NUM_PAIRS-1:0] rel_hold_nxt[2];
  logic [NUM_PAIRS-1:0] rel_basket_nxt[2];
  logic [NUM_PAIRS-1:0] rel_wait_nxt;
  logic [NUM_PAIRS-1:0] rel_cool_nxt;
  logic [NUM_PAIRS-1:0] armed_nxt;
  logic [NUM_PAIRS-1:0] timed_out_nxt;
  logic [NUM_PAIRS-1:0] legged_nxt;
  logic [NUM_PAIRS-1:0] beta_neg_nxt;
  logic [NUM_PAIRS-1:0] beta_c_neg_nxt;
  logic [NUM_PAIRS-1:0] basket_nxt;

  // ---------------------------------------------------------------------------
  // Decision for the signal's entry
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

  assign pair0 = i_sig.pair;
  assign upd0 = i_sig_valid && i_sig.kind == PK_UPD;
  assign st0 = st_r[pair0];
  assign drain0 = i_drain_req[pair0];
  assign live0 = i_sig.sampled && i_sig.tradable;
  assign ok0 = live0 && i_sig.warm;

  always_comb begin
    enter0 = i_walk_done && upd0 && enters(st0, drain0, i_sig.sig, ok0);
    exit0  = i_walk_done && upd0 && exits(st0, drain0, i_sig.sig, live0, ok0);
    dec0   = enter0 || exit0;
    act0   = action_of(enter0, drain0, i_sig.sig);
  end

  assign o_dec = dec0;
  assign o_dec_entry = enter0;
  assign o_dec_act = act0;
  assign o_dec_st = st0;
  assign o_dec_par = par_r[pair0];
  assign o_dec_basket = basket_r[pair0];
  assign o_dec_beta_neg = beta_neg_r[pair0];
  assign o_dec_beta_c_neg = beta_c_neg_r[pair0];

  // ---------------------------------------------------------------------------
  // Reads for the report pipe and the scan
  // ---------------------------------------------------------------------------
  // Whether the report's group is outstanding is decided in the cycle the
  // report is taken, and the pipe applies that verdict later. The sent pulse
  // comes a cycle after the take, so a report in its cycle reads it directly.
  assign o_rpt_live = (sent_r[i_rpt_pair] || (i_sent_valid && i_sent_pairs[i_rpt_pair])) &&
      i_rpt_par == !par_r[i_rpt_pair];

  always_comb begin
    o_view.st   = st_r[i_view_pair];
    o_view.sent = sent_r[i_view_pair];
    for (int unsigned l = 0; l < NUM_LEGS; l++) o_view.fin[l] = fin_r[l][i_view_pair];
  end

  ut_fsm_release_pick u_release_pick (
      .i_due0   (rel_due_r[0]),
      .i_due1   (rel_due_r[1]),
      .i_basket0(rel_basket_r[0]),
      .i_basket1(rel_basket_r[1]),
      .o_valid  (o_rel_valid),
      .o_pair   (o_rel_pair),
      .o_par    (o_rel_par),
      .o_basket (o_rel_basket)
  );

  assign o_scan_st = st_r[i_scan_pair];
  assign o_scan_sent = sent_r[i_scan_pair];
  assign o_scan_timed_out = timed_out_r[i_scan_pair];
  assign o_scan_armed = armed_r[i_scan_pair];

  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) o_idle[p] = st_r[p] == FS_FLAT || st_r[p] == FS_COOLDOWN;
  end

  // ---------------------------------------------------------------------------
  // Flop updates
  // ---------------------------------------------------------------------------
  logic legged_event;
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
      dec_hit[p] = i_walk_done && upd0 && pair0 == pair_t'(p) &&
          (enter || exits(st_r[p], i_drain_req[p], i_sig.sig, live0, ok0));
      act_hit[p] = action_of(enter, i_drain_req[p], i_sig.sig);
    end
  end

  always_comb begin
    st_nxt = st_r;
    prev_nxt = prev_r;
    act_nxt = act_r;
    sent_nxt = sent_r;
    fin_nxt = fin_r;
    par_nxt = par_r;
    cur_nxt = cur_r;
    early_nxt = early_r;
    rel_due_nxt = rel_due_r;
    rel_hold_nxt = rel_hold_r;
    rel_basket_nxt = rel_basket_r;
    rel_wait_nxt = rel_wait_r;
    rel_cool_nxt = rel_cool_r;
    armed_nxt = armed_r;
    timed_out_nxt = timed_out_r;
    legged_nxt = legged_r;
    beta_neg_nxt = beta_neg_r;
    beta_c_neg_nxt = beta_c_neg_r;
    basket_nxt = basket_r;
    legged_event = 1'b0;

    // Scan
    if (i_scan_arm) armed_nxt[i_scan_pair] = 1'b1;
    if (i_scan_cool_done) st_nxt[i_scan_pair] = FS_FLAT;
    if (i_scan_timeout) timed_out_nxt[i_scan_pair] = 1'b1;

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
    if (i_rel_take) rel_due_nxt[i_rel_take_par][i_rel_take_pair] = 1'b0;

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
    if (i_ret_valid && !i_ret.release_job && i_ret.accepted) begin
      for (int l = 0; l < NUM_LEGS; l++) begin
        if (i_ret.final_leg && i_ret.leg == leg_t'(l)) fin_nxt[l][i_ret.pair] = 1'b1;
      end
      if (i_ret.group_end) begin
        if (i_ret.held_zero) st_nxt[i_ret.pair] = FS_COOLDOWN;
        else if (act_r[i_ret.pair] == ACT_ENTER_LONG) st_nxt[i_ret.pair] = FS_LONG;
        else if (act_r[i_ret.pair] == ACT_ENTER_SHORT) st_nxt[i_ret.pair] = FS_SHORT;
        else st_nxt[i_ret.pair] = prev_r[i_ret.pair];
        legged_nxt[i_ret.pair] = !i_ret.held_zero && i_ret.legged;
        legged_event = !i_ret.held_zero && i_ret.legged;
        sent_nxt[i_ret.pair] = 1'b0;
        armed_nxt[i_ret.pair] = 1'b0;
        timed_out_nxt[i_ret.pair] = 1'b0;
      end
    end

    // New decision
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (dec_hit[p]) begin
        st_nxt[p]   = FS_PENDING;
        prev_nxt[p] = st_r[p];
        act_nxt[p]  = act_hit[p];
        sent_nxt[p] = 1'b0;
        for (int l = 0; l < NUM_LEGS; l++) fin_nxt[l][p] = 1'b0;
        par_nxt[p] = !par_r[p];
        cur_nxt[p] = 1'b1;
        armed_nxt[p] = 1'b0;
        timed_out_nxt[p] = 1'b0;
      end
    end

    // Zero-quantity legs are final from the start, so is a pair's leg c
    if (i_s1_dec) begin
      basket_nxt[i_s1_pair] = i_s1_basket;
      beta_neg_nxt[i_s1_pair] = i_s1_beta_neg;
      beta_c_neg_nxt[i_s1_pair] = i_s1_beta_c_neg;
      rel_basket_nxt[i_s1_par][i_s1_pair] = i_s1_basket;
      for (int l = 0; l < NUM_LEGS; l++) fin_nxt[l][i_s1_pair] = i_s1_ord[l] == '0;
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
      for (int l = 0; l < NUM_LEGS; l++) fin_r[l] <= '0;
      par_r <= '0;
      cur_r <= '0;
      early_r[0] <= '0;
      early_r[1] <= '0;
      rel_due_r[0] <= '0;
      rel_due_r[1] <= '0;
      rel_hold_r[0] <= '0;
      rel_hold_r[1] <= '0;
      rel_basket_r[0] <= '0;
      rel_basket_r[1] <= '0;
      rel_wait_r <= '0;
      rel_cool_r <= '0;
      armed_r <= '0;
      timed_out_r <= '0;
      legged_r <= '0;
      beta_neg_r <= '0;
      beta_c_neg_r <= '0;
      basket_r <= '0;
    end else begin
      st_r <= st_nxt;
      prev_r <= prev_nxt;
      act_r <= act_nxt;
      sent_r <= sent_nxt;
      fin_r <= fin_nxt;
      par_r <= par_nxt;
      cur_r <= cur_nxt;
      early_r <= early_nxt;
      rel_due_r <= rel_due_nxt;
      rel_hold_r <= rel_hold_nxt;
      rel_basket_r <= rel_basket_nxt;
      rel_wait_r <= rel_wait_nxt;
      rel_cool_r <= rel_cool_nxt;
      armed_r <= armed_nxt;
      timed_out_r <= timed_out_nxt;
      legged_r <= legged_nxt;
      beta_neg_r <= beta_neg_nxt;
      beta_c_neg_r <= beta_c_neg_nxt;
      basket_r <= basket_nxt;
    end
  end


  assign o_legged = legged_event;

`ifndef SYNTHESIS
  a_rej_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rej_valid_r && !rej_stale |-> st_r[rej_pair_r] == FS_PENDING &&
                   !sent_r[rej_pair_r] && !rel_wait_r[rej_pair_r] && rej_par_r == !par_r[rej_pair_r])
  else $error("ut_fsm_entries: risk reject for a pair with no group in flight");

  a_out_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   out_act && !out_stale |-> st_r[out_pair] == FS_PENDING &&
                   !sent_r[out_pair] && !rel_wait_r[out_pair] && out_par == !par_r[out_pair])
  else $error("ut_fsm_entries: builder outcome for a pair with no group in flight");

  logic [NUM_PAIRS-1:0] waiting_for_take;

  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      waiting_for_take[p] = st_r[p] == FS_PENDING && !sent_r[p] && !rel_wait_r[p];
    end
  end

  a_sent_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_sent_valid |-> (i_sent_pairs & ~waiting_for_take) == '0)
  else $error("ut_fsm_entries: a group sent for a pair with no group waiting for its take");

  a_one_live_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rej_valid_r && out_act && rej_pair_r == out_pair |-> rej_stale || out_stale)
  else $error("ut_fsm_entries: two outcomes for one group");

  a_release_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   out_act |-> !rel_due_r[out_par][out_pair] && !rel_hold_r[out_par][out_pair])
  else $error("ut_fsm_entries: release record overwritten before its release was taken");

  a_record_free_at_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   dec0 |-> !rel_due_r[par_r[pair0]][pair0] && !rel_hold_r[par_r[pair0]][pair0] &&
                   !early_r[par_r[pair0]][pair0])
  else $error("ut_fsm_entries: decision while its release record is in use");

  a_wait_only_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   upd0 && rel_wait_r[pair0] |-> st_r[pair0] == FS_PENDING)
  else $error("ut_fsm_entries: a waiting pair left its pending state");

  a_decision_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   dec_hit == (dec0 ? (NUM_PAIRS)'(1) << pair0 : '0) &&
                   (!dec0 || act_hit[pair0] == act0))
  else $error("ut_fsm_entries: per-pair decision differs from the signal's pair");

  a_pairs_quiet_after_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !pairs_rst_n_r |-> !out_act && !rej_valid_r && !i_sent_valid && !dec0 &&
                   !i_s1_dec && !i_ret_valid && !i_rel_take && !i_scan_arm && !i_scan_cool_done &&
                   !i_scan_timeout)
  else $error("ut_fsm_entries: a pair flop changes in the first cycle after reset");

`endif

endmodule
