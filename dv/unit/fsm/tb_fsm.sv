// Pair FSM unit test: pairs and baskets, decisions, reports, outcomes,
// cooldown, drain, timeout
module tb_fsm;
  import ut_pkg::*;

  localparam int SCAN_SLACK = 2 * NUM_PAIRS + 4;
  localparam int SETTLE = 80;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  logic init_done;
  logic sig_valid;
  sig_t sig;
  fsm_cfg_t fsm_rd_data;
  inst_limit_t [NUM_LEGS-1:0] lim_rd_data;
  bucket_cfg_t bkt_rd_data;
  risk_global_cfg_t risk_gcfg;
  fsm_global_cfg_t gcfg;
  logic [NUM_PAIRS-1:0] drain_req;
  logic [NUM_PAIRS-1:0] drained;
  logic dec_valid;
  dec_t dec;
  logic rej_valid;
  risk_rej_t rej;
  logic out_valid;
  bld_out_t out;
  logic rpt_valid;
  logic rpt_ready;
  rpt_t rpt;
  logic pos_valid;
  logic pos_ready;
  pos_upd_t pos;
  logic kill_req;
  logic [1:0] irq;
  logic [3:0] stat;
  logic take_valid;
  logic [NUM_PAIRS-1:0] take_pairs;
  logic sent_valid = 1'b0;
  logic [NUM_PAIRS-1:0] sent_pairs = '0;
  stage_ev_t ev_decide;

  // The builder names a take's pairs in the cycle after it
  always @(posedge clk) begin
    sent_valid <= take_valid;
    sent_pairs <= take_pairs;
  end

  ut_pair_fsm u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_init_done  (init_done),
      .i_sig_valid  (sig_valid),
      .i_sig        (sig),
      .i_fsm_rd_data(fsm_rd_data),
      .i_lim_rd_data(lim_rd_data),
      .i_bkt_rd_data(bkt_rd_data),
      .i_risk_gcfg  (risk_gcfg),
      .i_gcfg       (gcfg),
      .i_drain_req  (drain_req),
      .o_drained    (drained),
      .o_dec_valid  (dec_valid),
      .o_dec        (dec),
      .i_rej_valid  (rej_valid),
      .i_rej        (rej),
      .i_out_valid  (out_valid),
      .i_out        (out),
      .i_sent_valid (sent_valid),
      .i_sent_pairs (sent_pairs),
      .i_rpt_valid  (rpt_valid),
      .o_rpt_ready  (rpt_ready),
      .i_rpt        (rpt),
      .o_pos_valid  (pos_valid),
      .i_pos_ready  (pos_ready),
      .o_pos        (pos),
      .o_kill_req   (kill_req),
      .o_irq        (irq),
      .o_stat       (stat),
      .o_ev_decide  (ev_decide)
  );

  int passed = 0;
  int failed = 0;
  int cycle = 0;

  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $error("check failed: %s (cycle %0d)", what, cycle);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Configuration table, two banks. The estimator reads it a cycle ahead, so
  // the entry of the signal's pair comes with the signal, from the bank that
  // the model has switched at each commit token.
  // ---------------------------------------------------------------------------
  fsm_cfg_t cfg_bank[2][NUM_PAIRS];

  // Global risk values, two banks. Cfg switches them with the limit pulse,
  // a cycle ahead of the commit token, so they too come from the bank that
  // the model has switched at each token.
  risk_global_cfg_t risk_bank[2];

  function automatic risk_global_cfg_t random_gcfg();
    risk_global_cfg_t g;
    g.band = $urandom;
    g.max_qty = $urandom;
    g.gross_limit = $urandom;
    g.bucket = $urandom;
    return g;
  endfunction

  // Table inputs outside a signal's cycle carry noise, so that a decision
  // that takes them a cycle late is caught
  task automatic scramble_tables();
    fsm_rd_data = {$urandom, $urandom, $urandom, $urandom};
    lim_rd_data = {$urandom, $urandom, $urandom};
    bkt_rd_data = $urandom;
    risk_gcfg = random_gcfg();
  endtask

  // ---------------------------------------------------------------------------
  // Reference model of the pairs, from the pair FSM rules
  // ---------------------------------------------------------------------------
  typedef enum int {
    M_FLAT,
    M_LONG,
    M_SHORT,
    M_PENDING,
    M_COOLDOWN
  } mstate_e;

  localparam int LEGS = 3;

  typedef struct {
    mstate_e st;
    mstate_e prev;
    action_e act;
    bit sent;
    int sent_at;
    bit fin[LEGS];
    longint held[LEGS];
    bit legged;
    bit basket;
    bit bneg;
    bit bcneg;
    int serial;
    longint ord[LEGS];
    side_e side[LEGS];
    int slot[LEGS];
    longint cq[LEGS];
    longint tol;
    int cd;
    int cool_start;
    int settle_until;
    bit releasing;
    bit cur;
    bit early[2];
    bit hold[2];
    longint rec_ord[2][LEGS];
    side_e rec_side[2][LEGS];
    int rec_slot[2][LEGS];
  } mpair_t;

  mpair_t m[NUM_PAIRS];
  int m_bank = 0;
  dec_t expect_dec[$];
  risk_global_cfg_t seen_gcfg[NUM_PAIRS];
  int expect_dec_due[$];
  pos_upd_t expect_pos[$];
  int legged_expected = 0;
  int legged_kills_expected = 0;
  int unmatched_expected = 0;
  int unmatched_seen = 0;
  int legged_seen = 0;
  int timeout_seen = 0;
  int kill_req_seen = 0;
  int decisions_seen = 0;
  int basket_decisions = 0;
  int stat_decisions = 0;
  int timeout_at[$];
  int legged_at[$];
  int kill_req_at[$];
  bit kill_on_legged_prev = 0;
  int releases_waited = 0;
  int early_freed = 0;
  int early_uncertain = 0;
  int stale_outcomes = 0;

  // DECIDE events due: one for every pair update, a cycle after it
  typedef struct {
    int at;
    msg_tag_t tag;
    lane_t lane;
    bit last;
  } ev_due_t;
  ev_due_t expect_ev[$];
  int decide_events = 0;

  // Leg c's slot sits above every pair's two slots
  function automatic int leg_c_slot(int p);
    return 2 * NUM_PAIRS + p;
  endfunction

  function automatic void model_reset();
    foreach (m[p]) begin
      m[p].st = M_FLAT;
      m[p].prev = M_FLAT;
      m[p].sent = 0;
      m[p].fin = '{0, 0, 0};
      m[p].held = '{0, 0, 0};
      m[p].legged = 0;
      m[p].basket = 0;
      m[p].bneg = 0;
      m[p].bcneg = 0;
      m[p].serial = 0;
      m[p].settle_until = 0;
      m[p].releasing = 0;
      m[p].cur = 0;
      m[p].early = '{0, 0};
      m[p].hold = '{0, 0};
      m[p].cool_start = -1000000;
      m[p].cd = 0;
    end
    expect_dec.delete();
    expect_dec_due.delete();
    expect_pos.delete();
  endfunction

  function automatic bit is_entry(action_e a);
    return a == ACT_ENTER_LONG || a == ACT_ENTER_SHORT;
  endfunction

  // The state a signal sees; -1 while a cooldown may or may not have ended
  function automatic int seen_state(int p, int t);
    if (m[p].st != M_COOLDOWN) return m[p].st;
    if (t < m[p].cool_start + m[p].cd) return M_COOLDOWN;
    if (t > m[p].cool_start + m[p].cd + SCAN_SLACK + SETTLE) return M_FLAT;
    return -1;
  endfunction

  // Legs b and c each against leg a; a pair's leg c quantities are zero
  function automatic bit hedged(longint held[LEGS], longint cq[LEGS], longint tol);
    for (int x = 1; x < LEGS; x++) begin
      longint diff;
      diff = held[x] * cq[0] - held[0] * cq[x];
      if (diff < 0) diff = -diff;
      if (diff > tol * cq[0]) return 0;
    end
    return 1;
  endfunction

  function automatic side_e flip(side_e s);
    return (s == SIDE_BUY) ? SIDE_SELL : SIDE_BUY;
  endfunction

  // A signal at cycle t: returns 1 and the decision when the pair decides
  function automatic bit model_signal(sig_t s, int t, output dec_t d);
    int p;
    int st;
    bit ok;
    bit drain;
    action_e act;
    fsm_cfg_t c;
    p = s.pair;
    d = '0;
    if (s.kind == PK_COMMIT) begin
      m_bank = 1 - m_bank;
      d.kind = DK_COMMIT;
    end else if (s.kind == PK_FRAME_END) begin
      d.kind = DK_FRAME_END;
    end
    if (s.kind != PK_UPD) begin
      d.epoch = s.epoch;
      d.trace = s.trace;
      d.fend  = s.fend;
      if (s.kind == PK_FRAME_END) model_frame_end(s.fend.good, t);
      return 1;
    end
    st = seen_state(p, t);
    ok = s.sampled && s.tradable && s.warm;
    drain = drain_req[p];
    c = cfg_bank[m_bank][p];
    if (st == M_FLAT && m[p].st == M_COOLDOWN) m[p].st = M_FLAT;
    if (st == M_FLAT && ok && !drain && (s.sig == SIG_ENTER_LONG || s.sig == SIG_ENTER_SHORT)) begin
      act = (s.sig == SIG_ENTER_LONG) ? ACT_ENTER_LONG : ACT_ENTER_SHORT;
    end else if ((st == M_LONG || st == M_SHORT) &&
                 (drain ? (s.sampled && s.tradable) : (s.sig == SIG_EXIT && ok))) begin
      act = drain ? ACT_DRAIN_EXIT : ACT_EXIT;
    end else begin
      return 0;
    end
    d.kind = DK_DEC;
    d.order_id = {8'(p), 24'(m[p].serial)};
    d.pair = p;
    d.action = act;
    d.epoch = s.epoch;
    d.trace = s.trace;
    d.fend = s.fend;
    if (is_entry(act)) begin
      m[p].basket = c.basket;
      m[p].ord[0] = c.qty_a;
      m[p].ord[1] = c.qty_b;
      m[p].ord[2] = c.basket ? c.qty_c : 0;
      m[p].bneg = c.beta_neg;
      m[p].bcneg = c.beta_c_neg;
      m[p].side[0] = (act == ACT_ENTER_LONG) ? SIDE_BUY : SIDE_SELL;
    end else begin
      for (int l = 0; l < LEGS; l++) m[p].ord[l] = m[p].held[l];
      m[p].side[0] = (st == M_LONG) ? SIDE_SELL : SIDE_BUY;
    end
    m[p].side[1] = m[p].bneg ? m[p].side[0] : flip(m[p].side[0]);
    m[p].side[2] = m[p].bcneg ? m[p].side[0] : flip(m[p].side[0]);
    d.basket = m[p].basket;
    for (int l = 0; l < LEGS; l++) begin
      if (l < 2 || m[p].basket) begin
        d.leg[l].slot = s.leg[l].slot;
        d.leg[l].inst_id = s.leg[l].inst_id;
        d.leg[l].side = m[p].side[l];
        d.leg[l].qty = m[p].ord[l];
        d.leg[l].price = (m[p].side[l] == SIDE_BUY) ? s.leg[l].ask : s.leg[l].bid;
        d.leg[l].mid = MID_W'(s.leg[l].bid) + MID_W'(s.leg[l].ask);
      end
      m[p].slot[l] = s.leg[l].slot;
      m[p].fin[l] = m[p].ord[l] == 0;
      m[p].rec_ord[m[p].serial%2][l] = m[p].ord[l];
      m[p].rec_side[m[p].serial%2][l] = m[p].side[l];
      m[p].rec_slot[m[p].serial%2][l] = s.leg[l].slot;
    end
    m[p].cur = 1;
    m[p].cq[0] = c.qty_a;
    m[p].cq[1] = c.qty_b;
    m[p].cq[2] = m[p].basket ? c.qty_c : 0;
    m[p].tol = c.hedge_tol;
    m[p].cd = c.cooldown;
    m[p].prev = mstate_e'(st);
    m[p].st = M_PENDING;
    m[p].act = act;
    m[p].sent = 0;
    m[p].releasing = 0;
    m[p].serial++;
    return 1;
  endfunction

  function automatic void start_cooldown(int p, int t);
    m[p].st = M_COOLDOWN;
    m[p].cool_start = t;
    m[p].legged = 0;
  endfunction

  // The model cannot see when the report pipe takes a release, so where an
  // older release of the pair may still be waiting it leaves the pair alone
  // for a while
  function automatic bit older_release(int p);
    if (m[p].early[m[p].serial%2] || m[p].hold[m[p].serial%2]) return 1;
    foreach (expect_pos[i]) begin
      if (expect_pos[i].fill_qty == 0 && (expect_pos[i].slot == 2 * p ||
                                          expect_pos[i].slot == 2 * p + 1 ||
                                          expect_pos[i].slot == leg_c_slot(p))) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // A bad frame end frees every pair whose group was decided in that frame.
  // Releases held for the frame go ahead after a good end, and risk takes
  // the reservations back after a bad one.
  function automatic void model_frame_end(bit good, int t);
    foreach (m[p]) begin
      for (int q = 0; q < 2; q++) begin
        if (m[p].hold[q] && good) release_record(p, q);
        m[p].hold[q] = 0;
      end
      if (!good && m[p].cur && m[p].st == M_PENDING) begin
        if (older_release(p)) begin
          m[p].settle_until = t + SETTLE;
          early_uncertain++;
        end else begin
          m[p].settle_until = t + 1;
        end
        m[p].early[(m[p].serial-1)%2] = 1;
        m[p].st = m[p].prev;
        early_freed++;
      end
      m[p].cur = 0;
    end
  endfunction

  function automatic void release_record(int p, int q);
    for (int l = 0; l < LEGS; l++) begin
      if (m[p].rec_ord[q][l] != 0) begin
        pos_upd_t u;
        u.slot = m[p].rec_slot[q][l];
        u.side = m[p].rec_side[q][l];
        u.fill_qty = 0;
        u.release_qty = m[p].rec_ord[q][l];
        expect_pos.push_back(u);
      end
    end
  endfunction

  // Outcome of a group that a bad frame end has already freed: nothing, as
  // risk has taken its reservation back
  function automatic bit model_stale(int p, order_id_t oid);
    int q;
    q = oid[0];
    if (!m[p].early[q]) return 0;
    m[p].early[q] = 0;
    stale_outcomes++;
    return 1;
  endfunction

  function automatic void model_risk_reject(int p, int t, order_id_t oid);
    bit older;
    if (model_stale(p, oid)) return;
    older = older_release(p);
    m[p].cur = 0;
    if (is_entry(m[p].act)) start_cooldown(p, older ? t + SETTLE : t);
    else m[p].st = m[p].prev;
    m[p].settle_until = older ? t + SETTLE : t + 2;
  endfunction

  // A builder reject or abort frees the pair in the cycle after the outcome,
  // unless a release of the pair's group before last is still waiting; the
  // model cannot see when that one is taken, so it leaves the pair alone
  // for a while
  function automatic void model_outcome(int p, outcome_e oc, int t, order_id_t oid);
    bit older;
    bit in_frame;
    if (model_stale(p, oid)) return;
    in_frame = m[p].cur;
    m[p].cur = 0;
    if (oc == OUT_SENT) begin
      m[p].sent = 1;
      m[p].sent_at = t;
      return;
    end
    older = older_release(p);
    if (in_frame) begin
      // Held until the group's frame ends
      m[p].hold[oid[0]] = 1;
    end else begin
      for (int l = 0; l < LEGS; l++) begin
        if (m[p].ord[l] != 0) begin
          pos_upd_t u;
          u.slot = m[p].slot[l];
          u.side = m[p].side[l];
          u.fill_qty = 0;
          u.release_qty = m[p].ord[l];
          expect_pos.push_back(u);
        end
      end
    end
    if (oc == OUT_REJECT && is_entry(m[p].act)) start_cooldown(p, older ? t + SETTLE : t);
    else m[p].st = m[p].prev;
    m[p].settle_until = older ? t + SETTLE : t + 1;
    if (older) releases_waited++;
  endfunction

  function automatic void model_report(rpt_t r, int t);
    int p;
    int l;
    longint open;
    longint fill;
    longint rel;
    bit fin;
    p = r.order_id[31:24];
    l = rpt_leg(r);
    if (l >= LEGS || !(m[p].st == M_PENDING && m[p].sent &&
                    r.order_id[23:0] == 24'(m[p].serial - 1) && !m[p].fin[l])) begin
      unmatched_expected++;
      return;
    end
    open = is_entry(m[p].act) ? m[p].ord[l] - m[p].held[l] : m[p].held[l];
    fill = r.reject ? 0 : ((r.qty < open) ? r.qty : open);
    fin  = r.final_rpt || r.reject;
    rel  = fin ? open - fill : 0;
    m[p].held[l] += is_entry(m[p].act) ? fill : -fill;
    if (fill != 0 || rel != 0) begin
      pos_upd_t u;
      u.slot = m[p].slot[l];
      u.side = m[p].side[l];
      u.fill_qty = fill;
      u.release_qty = rel;
      expect_pos.push_back(u);
    end
    if (fin) m[p].fin[l] = 1;
    if (m[p].fin[0] && m[p].fin[1] && m[p].fin[2]) begin
      if (m[p].held[0] == 0 && m[p].held[1] == 0 && m[p].held[2] == 0) begin
        start_cooldown(p, t);
      end else begin
        if (m[p].act == ACT_ENTER_LONG) m[p].st = M_LONG;
        else if (m[p].act == ACT_ENTER_SHORT) m[p].st = M_SHORT;
        else m[p].st = m[p].prev;
        m[p].legged = !hedged(m[p].held, m[p].cq, m[p].tol);
        if (m[p].legged) legged_expected++;
        if (m[p].legged && gcfg.kill_on_legged) legged_kills_expected++;
      end
      m[p].sent = 0;
      m[p].settle_until = t + SETTLE;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  int apply_rej[$];
  order_id_t apply_rej_oid[$];
  int apply_out_pair[$];
  outcome_e apply_out_kind[$];
  order_id_t apply_out_oid[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      // Outcomes driven in this cycle take effect at this edge
      while (apply_rej.size() > 0) begin
        model_risk_reject(apply_rej.pop_front(), cycle, apply_rej_oid.pop_front());
      end
      while (apply_out_pair.size() > 0) begin
        model_outcome(apply_out_pair.pop_front(), apply_out_kind.pop_front(), cycle,
                      apply_out_oid.pop_front());
      end
      if (dec_valid) begin
        check(expect_dec.size() > 0, $sformatf(
              "decision expected: pair %0d action %s model state %s cool %0d cd %0d",
              dec.pair,
              dec.action.name(),
              m[dec.pair].st.name(),
              m[dec.pair].cool_start,
              m[dec.pair].cd
              ));
        if (expect_dec.size() > 0) begin
          dec_t e;
          e = expect_dec.pop_front();
          check(expect_dec_due.pop_front() == cycle, "decision in the cycle after its signal");
          if (e.kind == DK_DEC) begin
            check(dec == e, $sformatf("decision content: got %p expected %p", dec, e));
          end else begin
            check(
                dec.kind == e.kind && dec.epoch == e.epoch && dec.trace == e.trace &&
                      dec.fend == e.fend,
                "token forwarded with its fields");
          end
          if (dec.kind == DK_DEC) begin
            decisions_seen++;
            if (dec.basket) basket_decisions++;
            seen_gcfg[dec.pair] = dec.rcfg.global_cfg;
          end
        end
      end
      if (!dec_valid && expect_dec_due.size() > 0) begin
        check(expect_dec_due[0] > cycle, $sformatf(
              "expected decision missing: pair %0d action %s, pair state %0d",
              expect_dec[0].pair,
              expect_dec[0].action.name(),
              u_dut.u_entries.st_r[expect_dec[0].pair]
              ));
        if (expect_dec_due[0] <= cycle) begin
          void'(expect_dec.pop_front());
          void'(expect_dec_due.pop_front());
        end
      end
      if (pos_valid && pos_ready) begin
        int hit;
        hit = -1;
        foreach (expect_pos[i]) if (hit < 0 && expect_pos[i] == pos) hit = i;
        check(hit >= 0, $sformatf("position update expected: %p", pos));
        if (hit >= 0) expect_pos.delete(hit);
      end
      if (irq[0]) begin
        legged_seen++;
        legged_at.push_back(cycle);
      end
      if (irq[1]) begin
        timeout_seen++;
        timeout_at.push_back(cycle);
      end
      if (kill_req) begin
        kill_req_seen++;
        kill_req_at.push_back(cycle);
      end

      // The request pulses with a timeout, and with a legged group when
      // kill_on_legged was set in the cycle before
      check(kill_req == (irq[1] || (irq[0] && kill_on_legged_prev)),
            "kill request in the cycle of its timeout or legged group");
      kill_on_legged_prev = gcfg.kill_on_legged;
      begin
        bit due;
        due = expect_ev.size() > 0 && expect_ev[0].at == cycle;
        check(ev_decide.valid == due, "DECIDE event for every pair update");
        if (due) begin
          ev_due_t e;
          e = expect_ev.pop_front();
          decide_events++;
          check(ev_decide.tag == e.tag && ev_decide.lane == e.lane && ev_decide.last == e.last,
                $sformatf("DECIDE event names its trigger, last %0d expected %0d", ev_decide.last,
                          e.last));
        end
      end
      if (stat[0]) stat_decisions++;
      if (stat[3]) unmatched_seen++;
      check(stat[1] == irq[0] && stat[2] == irq[1], "status pulses follow the interrupts");
    end
  end

  // Cycle of each entry's latest release item, read from the report pipe's
  // selection, for the one test that times a pair's freeing from it
  int release_item_at[int];

  always @(posedge clk) begin
    if (rst_n && u_dut.u_reports.o_rel_ren) release_item_at[u_dut.u_reports.sel_pair] = cycle;
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  bit auto_outcome = 1;
  int policy[NUM_PAIRS];
  int policy_delay[NUM_PAIRS];
  typedef struct {
    int at;
    int pair;
    int kind;
    order_id_t oid;
  } event_t;
  event_t events[$];

  localparam int P_SENT = 0;
  localparam int P_RISK = 1;
  localparam int P_FRAME = 2;
  localparam int P_KILL = 3;
  localparam int P_BUILD = 4;
  localparam int P_LATE_SENT = 5;
  localparam int P_MANUAL = 6;

  // Outcomes for every decision the DUT issues, after a short delay
  always @(posedge clk) begin
    if (rst_n && dec_valid && dec.kind == DK_DEC && auto_outcome && policy[dec.pair] != P_MANUAL) begin
      event_t e;
      e.at = cycle +
          ((policy_delay[dec.pair] != 0) ? policy_delay[dec.pair] : $urandom_range(2, 8));
      e.pair = dec.pair;
      e.kind = policy[dec.pair];
      e.oid = dec.order_id;
      events.push_back(e);
    end
  end

  // One risk reject and one builder outcome at most per cycle
  always @(negedge clk) begin
    bit rej_used;
    bit out_used;
    rej_valid = 0;
    out_valid = 0;
    take_valid = 0;
    take_pairs = '0;
    rej_used  = 0;
    out_used  = 0;
    if (rst_n) begin
      for (int i = 0; i < events.size(); i++) begin
        if (events[i].at <= cycle) begin
          if (events[i].kind == P_RISK && !rej_used) begin
            rej_used = 1;
            rej_valid = 1;
            rej.order_id = events[i].oid;
            rej.pair = events[i].pair;
            rej.reason = REJ_POSITION;
            apply_rej.push_back(events[i].pair);
            apply_rej_oid.push_back(events[i].oid);
            events.delete(i);
            i--;
          end else if (events[i].kind == P_SENT) begin
            // Sent at the take; the OUT_SENT outcome follows later and the
            // FSM must not act on it
            event_t late;
            take_valid = 1;
            take_pairs[events[i].pair] = 1'b1;
            apply_out_pair.push_back(events[i].pair);
            apply_out_kind.push_back(OUT_SENT);
            apply_out_oid.push_back(events[i].oid);
            late = events[i];
            late.kind = P_LATE_SENT;
            late.at = cycle + $urandom_range(1, 40);
            events.delete(i);
            i--;
            events.push_back(late);
          end else if (events[i].kind == P_LATE_SENT && !out_used) begin
            out_used = 1;
            out_valid = 1;
            out.order_id = events[i].oid;
            out.pair = events[i].pair;
            out.outcome = OUT_SENT;
            out.reason = REJ_NONE;
            events.delete(i);
            i--;
          end else if (events[i].kind != P_RISK && !out_used) begin
            out_used = 1;
            out_valid = 1;
            out.order_id = events[i].oid;
            out.pair = events[i].pair;
            case (events[i].kind)
              P_FRAME: out.outcome = OUT_ABORT_FRAME;
              P_KILL:  out.outcome = OUT_ABORT_KILL;
              default: out.outcome = OUT_REJECT;
            endcase
            out.reason = (events[i].kind == P_BUILD) ? REJ_BUILD_QUEUE : REJ_NONE;
            apply_out_pair.push_back(events[i].pair);
            apply_out_kind.push_back(out.outcome);
            apply_out_oid.push_back(events[i].oid);
            events.delete(i);
            i--;
          end
        end
      end
    end
  end

  int sig_seq = 0;

  function automatic sig_t make_sig(int p, sig_e s);
    sig_t x;
    x = '0;
    x.kind = PK_UPD;
    x.pair = p;
    x.sig = s;
    x.sampled = 1;
    x.tradable = 1;
    x.warm = 1;
    for (int l = 0; l < 2; l++) begin
      x.leg[l].slot = 2 * p + l;
      x.leg[l].inst_id = 5000 + 2 * p + l;
      x.leg[l].bid = $urandom_range(1000, 2000);
      x.leg[l].ask = x.leg[l].bid + $urandom_range(1, 5);
    end
    // Leg c has a quote of its own; a pair's decision must not show it
    x.leg[2].slot = leg_c_slot(p);
    x.leg[2].inst_id = 7000 + p;
    x.leg[2].bid = $urandom_range(500, 900);
    x.leg[2].ask = x.leg[2].bid + $urandom_range(1, 5);
    x.epoch = $urandom;
    x.trace.seq = sig_seq++;
    x.trace.msg_idx = $urandom;
    x.trace.frame_id = $urandom;
    x.trace.tag = $urandom;
    x.trace.lane = $urandom;
    return x;
  endfunction

  // Every decision's frame ends good in the next cycle unless a test ends
  // its frames itself, so that outcomes normally come after the frame end
  bit auto_end = 1;

  // Drive one signal in the next cycle and tell the model
  task automatic send_sig(sig_t s, bit now = 0);
    dec_t d;
    bit decided;
    if (!now) @(negedge clk);
    // Where the model cannot tell the pair's state, send a signal that no
    // state acts on
    if (s.kind == PK_UPD && (seen_state(s.pair, cycle) < 0 || cycle < m[s.pair].settle_until)) begin
      s.sig = SIG_NONE;
      s.sampled = 0;
    end
    sig_valid = 1;
    sig = s;
    scramble_tables();
    if (s.kind == PK_UPD) begin
      fsm_rd_data = cfg_bank[m_bank][s.pair];
      risk_gcfg   = risk_bank[m_bank];
    end
    decided = 0;
    if (init_done && model_signal(s, cycle, d)) begin
      if (s.kind == PK_UPD) begin
        d.rcfg.limit = lim_rd_data;
        d.rcfg.bucket = bkt_rd_data;
        d.rcfg.global_cfg = risk_gcfg;
      end
      expect_dec.push_back(d);
      expect_dec_due.push_back(cycle + 1);
      decided = s.kind == PK_UPD;
    end
    if (s.kind == PK_UPD) expect_ev.push_back('{cycle + 1, s.trace.tag, s.trace.lane, !decided});
    if (decided && auto_end) begin
      sig_t fe;
      fe = '0;
      fe.kind = PK_FRAME_END;
      fe.fend.good = 1;
      fe.fend.verdict = VRD_GOOD;
      fe.trace.frame_id = s.trace.frame_id;
      @(negedge clk);
      send_sig(fe, 1);
      return;
    end
    @(negedge clk);
    sig_valid = 0;
    scramble_tables();
  endtask

  task automatic send_rpt(int p, int leg, int qty, bit fin, bit reject, int serial_offset = 1);
    rpt_t r;
    r = '0;
    r.order_id = {8'(p), 24'(m[p].serial - serial_offset)};
    {r.leg_hi, r.leg_lo} = LEG_W'(leg);
    r.qty = qty;
    r.final_rpt = fin;
    r.reject = reject;
    @(negedge clk);
    rpt_valid = 1;
    rpt = r;
    @(posedge clk);
    while (!rpt_ready) @(posedge clk);
    model_report(r, cycle);
    @(negedge clk);
    rpt_valid = 0;
  endtask

  task automatic quiet(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic settle();
    quiet(SETTLE + 10);
    check(expect_dec.size() == 0, "no decision outstanding");
    check(expect_pos.size() == 0, $sformatf(
          "all position updates seen (%0d left)", expect_pos.size()));
    check(legged_seen == legged_expected, $sformatf(
          "legged interrupts %0d, model %0d", legged_seen, legged_expected));
    check(unmatched_seen == unmatched_expected, $sformatf(
          "unmatched reports %0d, model %0d", unmatched_seen, unmatched_expected));
    check(kill_req_seen == timeout_seen + legged_kills_expected, $sformatf(
          "kill requests %0d, timeouts %0d and legged groups with kill %0d", kill_req_seen,
          timeout_seen, legged_kills_expected));
  endtask

  function automatic void set_cfg(int p, int qa, int qb, bit bneg, int tol, int cd);
    for (int b = 0; b < 2; b++) begin
      cfg_bank[b][p].qty_a = qa;
      cfg_bank[b][p].qty_b = qb;
      cfg_bank[b][p].beta_neg = bneg;
      cfg_bank[b][p].hedge_tol = tol;
      cfg_bank[b][p].cooldown = cd;
      // A pair's leg c fields hold values that it must ignore
      cfg_bank[b][p].basket = 0;
      cfg_bank[b][p].qty_c = 77 + p;
      cfg_bank[b][p].beta_c_neg = p % 2;
    end
  endfunction

  // Make the entry a basket in both banks
  function automatic void set_basket(int p, int qc, bit bcneg);
    for (int b = 0; b < 2; b++) begin
      cfg_bank[b][p].basket = 1;
      cfg_bank[b][p].qty_c = qc;
      cfg_bank[b][p].beta_c_neg = bcneg;
    end
  endfunction

  task automatic wait_flat(int p);
    while (seen_state(p, cycle) != M_FLAT) @(negedge clk);
  endtask

  task automatic wait_out(int p);
    while (!(m[p].st == M_PENDING && m[p].sent) && m[p].st == M_PENDING) @(negedge clk);
    quiet(2);
  endtask

  // ---------------------------------------------------------------------------
  // Pending timeout timing, from the scan rules of the pair FSM
  // ---------------------------------------------------------------------------
  // First cycle with reset released; the scan judges pair p in the cycles t
  // with (t - rst_cycle) mod NUM_PAIRS == (p + 1) mod NUM_PAIRS
  int rst_cycle = 0;

  function automatic bit visit_of(int p, int t);
    return (t - rst_cycle) % NUM_PAIRS == (p + 1) % NUM_PAIRS;
  endfunction

  // Cycle of the timeout pulse for a group of pair p taken in cycle take:
  // the timer starts at the first visit that sees the sent flag, which the
  // builder's pulse in take + 1 sets from take + 2, and the pulse follows the
  // first visit at least limit cycles after the start
  function automatic int timeout_due(int p, int take, int limit);
    int start;
    int judge;
    start = take + 2;
    while (!visit_of(p, start)) start++;
    judge = start;
    while (judge - start < limit) judge += NUM_PAIRS;
    return judge + 1;
  endfunction

  // First cycle in which signals see pair p FLAT again, for a cooldown that
  // signals see from cycle start on: the timer starts at the first visit from
  // start on, and the pair ends at the first visit at least cd cycles later
  // (the starting visit itself when cd is zero)
  function automatic int cool_end_due(int p, int start, int cd);
    int timer;
    int judge;
    timer = start;
    while (!visit_of(p, timer)) timer++;
    judge = timer;
    while (judge - timer < cd) judge += NUM_PAIRS;
    return judge + 1;
  endfunction

  // Signal in exactly cycle `at`, for a pair whose state the model is told:
  // still in its cooldown (open clear) or FLAT again (open set)
  task automatic probe_at(int p, int at, bit open);
    while (cycle < at) @(negedge clk);
    check(cycle == at, $sformatf("probe driven in cycle %0d, due %0d", cycle, at));
    m[p].settle_until = 0;
    if (open) begin
      m[p].st = M_FLAT;
    end else begin
      m[p].st = M_COOLDOWN;
      m[p].cool_start = cycle + 1;
      m[p].cd = 1_000_000;
    end
    send_sig(make_sig(p, SIG_ENTER_LONG), 1);
  endtask

  // First cycle from `from` on whose take puts pair p's first visit after
  // the take `offset` cycles behind it (1: just before the flag is set)
  function automatic int take_with_offset(int p, int from, int offset);
    int take;
    take = from;
    while (!visit_of(p, take + offset)) take++;
    return take;
  endfunction

  // Take of a pair's burst in exactly cycle `at`
  function automatic void take_at(int p, int at);
    event_t e;
    e.at = at;
    e.pair = p;
    e.kind = P_SENT;
    e.oid = {8'(p), 24'(m[p].serial - 1)};
    events.push_back(e);
  endfunction

  // Report taken in exactly cycle `at`, with the port open
  task automatic rpt_at(int at, int p, int leg, int qty, bit fin, bit reject = 0);
    rpt_t r;
    r = '0;
    r.order_id = {8'(p), 24'(m[p].serial - 1)};
    r.leg_lo = leg;
    r.qty = qty;
    r.final_rpt = fin;
    r.reject = reject;
    while (cycle < at) @(negedge clk);
    check(cycle == at, $sformatf("report driven in cycle %0d, due %0d", cycle, at));
    rpt_valid = 1;
    rpt = r;
    @(posedge clk);
    check(rpt_ready, "report taken in its cycle");
    model_report(r, cycle);
    @(negedge clk);
    rpt_valid = 0;
  endtask

  // Random traffic over 16 entries from base, with outcome mix and
  // backpressure. With baskets set every other entry is a basket, and some
  // reports name leg 3 or leg c of a pair.
  task automatic random_traffic(int base, bit baskets);
    for (int i = 0; i < 16; i++) begin
      set_cfg(base + i, $urandom_range(1, 300), $urandom_range(1, 300), $urandom_range(0, 1),
              $urandom_range(0, 20), $urandom_range(0, 300));
      if (baskets && i % 2 == 0) set_basket(base + i, $urandom_range(1, 300), $urandom_range(0, 1));
    end
    fork
      begin
        repeat (6000) begin
          @(negedge clk);
          pos_ready = $urandom_range(0, 3) != 0;
        end
        pos_ready = 1;
      end
      begin
        for (int step = 0; step < 1500; step++) begin
          int q;
          int st;
          q  = base + $urandom_range(0, 15);
          st = seen_state(q, cycle + 1);
          if (cycle < m[q].settle_until) begin
            send_sig(make_sig(q, SIG_NONE));
          end else if (m[q].st == M_PENDING && m[q].sent) begin
            int l;
            if (!baskets) begin
              l = $urandom_range(0, 1);
              if (m[q].fin[l]) l = 1 - l;
            end else if ($urandom_range(0, 9) == 0) begin
              l = m[q].basket ? 3 : $urandom_range(2, 3);
            end else begin
              l = $urandom_range(0, m[q].basket ? 2 : 1);
              for (int j = 0; j < 3 && m[q].fin[l]; j++) l = (l + 1) % (m[q].basket ? 3 : 2);
            end
            case ($urandom_range(
                0, 4
            ))
              0: send_rpt(q, l, 0, 1, 1);
              1: send_rpt(q, l, $urandom_range(0, 120), 0, 0);
              default: send_rpt(q, l, $urandom_range(0, 320), $urandom_range(0, 1), 0);
            endcase
          end else if (m[q].st == M_PENDING) begin
            send_sig(make_sig(q, sig_e'($urandom_range(0, 3))));
          end else begin
            if (st >= 0) begin
              policy[q] = ($urandom_range(0, 3) != 0) ? P_SENT : $urandom_range(1, 4);
              send_sig(make_sig(q, sig_e'($urandom_range(1, 3))));
            end else begin
              send_sig(make_sig(q, ($urandom_range(0, 1) != 0) ? SIG_EXIT : SIG_NONE));
            end
          end
        end
      end
    join
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  initial begin
    int p;
    void'($urandom(5));
    rst_n = 0;
    init_done = 0;
    sig_valid = 0;
    sig = '0;
    rpt_valid = 0;
    rpt = '0;
    pos_ready = 1;
    drain_req = '0;
    gcfg = '0;
    rej = '0;
    out = '0;
    risk_bank[0] = random_gcfg();
    risk_bank[1] = risk_bank[0];
    scramble_tables();
    foreach (policy[i]) policy[i] = P_SENT;
    foreach (policy_delay[i]) policy_delay[i] = 0;
    for (int i = 0; i < NUM_PAIRS; i++) set_cfg(i, 100, 150, 0, 10, 20);
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1;
    rst_cycle = cycle;

    // Reports wait for the walk and the initialisation of the whole block
    quiet(2);
    check(!rpt_ready, "report port closed during the walk");
    quiet(400);
    check(!rpt_ready, "report port closed until init done");
    init_done = 1;
    quiet(2);
    check(rpt_ready, "report port open after init");

    // Entry, full fills in both orders, exit, cooldown
    p = 3;
    set_cfg(p, 100, 150, 0, 10, 200);
    send_sig(make_sig(p, SIG_ENTER_LONG));
    wait_out(p);
    send_rpt(p, 0, 100, 1, 0);
    send_rpt(p, 1, 150, 1, 0);
    settle();
    check(m[p].st == M_LONG && !m[p].legged, "entry filled leaves the pair long");
    send_sig(make_sig(p, SIG_ENTER_SHORT));
    send_sig(make_sig(p, SIG_EXIT));
    wait_out(p);
    send_rpt(p, 1, 150, 1, 0);
    send_rpt(p, 0, 100, 1, 0);
    settle();
    check(m[p].st == M_COOLDOWN, "exit filled starts the cooldown");
    send_sig(make_sig(p, SIG_ENTER_LONG));
    wait_flat(p);
    send_sig(make_sig(p, SIG_ENTER_SHORT));
    wait_out(p);

    // Partial fills within tolerance, then one leg rejected on the exit
    send_rpt(p, 1, 60, 0, 0);
    send_rpt(p, 0, 30, 0, 0);
    send_rpt(p, 1, 81, 1, 0);
    send_rpt(p, 0, 70, 0, 0);
    send_rpt(p, 0, 0, 1, 0);
    settle();
    check(m[p].st == M_SHORT && m[p].held[0] == 100 && m[p].held[1] == 141 && !m[p].legged,
          "partial fills within tolerance");
    send_sig(make_sig(p, SIG_EXIT));
    wait_out(p);
    send_rpt(p, 0, 100, 1, 0);
    send_rpt(p, 1, 0, 1, 1);
    settle();
    check(m[p].st == M_SHORT && m[p].legged, "exit with one leg refused leaves the pair legged");

    // A legged pair takes no entry and exits exactly what it holds
    send_sig(make_sig(p, SIG_ENTER_LONG));
    send_sig(make_sig(p, SIG_EXIT));
    wait_out(p);
    send_rpt(p, 0, 5, 0, 0);
    send_rpt(p, 1, 141, 1, 0);
    settle();
    send_rpt(p, 0, 5, 1, 0, 1);
    settle();
    check(m[p].st == M_COOLDOWN, "legged pair closed");

    // Entry with one leg refused, in both orders, with the kill request on
    gcfg.kill_on_legged = 1;
    for (int order = 0; order < 2; order++) begin
      int k0;
      int last_at;
      int n0;
      int l0;
      p  = 10 + order;
      k0 = kill_req_seen;
      n0 = kill_req_at.size();
      l0 = legged_at.size();
      send_sig(make_sig(p, SIG_ENTER_SHORT));
      wait_out(p);
      if (order == 0) begin
        send_rpt(p, 0, 100, 1, 0);
      end else begin
        send_rpt(p, 1, 0, 0, 1);
      end
      quiet(20);

      // The last report, with nothing ahead, is processed in last_at + 1 and
      // pulses the interrupt and the request eight cycles later
      last_at = cycle + 2;
      if (order == 0) begin
        rpt_at(last_at, p, 1, 0, 0, 1);
      end else begin
        rpt_at(last_at, p, 0, 100, 1);
      end
      settle();
      check(m[p].legged && kill_req_seen == k0 + 1, "one leg refused: legged, kill requested");
      check(kill_req_at.size() == n0 + 1 && legged_at.size() == l0 + 1,
            "one legged pulse and one kill request");
      if (kill_req_at.size() > n0 && legged_at.size() > l0) begin
        check(kill_req_at[n0] == last_at + 1 + 9 && legged_at[l0] == last_at + 1 + 9, $sformatf(
              "legged kill request %0d cycles after the last report's take, due %0d",
              kill_req_at[n0] - last_at, 1 + 9));
      end
      send_sig(make_sig(p, SIG_EXIT));
      wait_out(p);
      send_rpt(p, 0, 100, 1, 0);
      settle();
    end
    gcfg.kill_on_legged = 0;

    // Both legs refused on entry, and ignored reports
    p = 20;
    policy_delay[p] = 60;
    send_sig(make_sig(p, SIG_ENTER_LONG));
    quiet(1);
    send_rpt(p, 0, 100, 1, 0);
    policy_delay[p] = 0;
    wait_out(p);
    send_rpt(p, 0, 10, 0, 0, 2);
    send_rpt(p, 2, 0, 1, 1);
    send_rpt(p, 3, 100, 1, 0);
    send_rpt(p, 0, 0, 1, 1);
    send_rpt(p, 0, 100, 1, 0);
    send_rpt(p, 1, 0, 1, 1);
    settle();
    check(m[p].st == M_COOLDOWN, "entry refused on both legs cools down");

    // A report taken in the cycle of the take of its burst's last beat is
    // dropped and counted, and the same report a cycle later is applied
    p = 21;
    policy_delay[p] = 30;
    send_sig(make_sig(p, SIG_ENTER_LONG));
    policy_delay[p] = 0;
    do begin
      @(negedge clk);
      #0.5;
    end while (!(take_valid && take_pairs[p]));
    begin
      rpt_t r;
      int u0;
      u0 = unmatched_expected;
      r = '0;
      r.order_id = {8'(p), 24'(m[p].serial - 1)};
      r.leg_lo = 0;
      r.final_rpt = 1;
      r.reject = 1;
      rpt_valid = 1;
      rpt = r;
      @(posedge clk);
      check(rpt_ready, "report taken in the take cycle");
      unmatched_expected++;
      @(posedge clk);
      check(rpt_ready, "report taken in the cycle after the take");
      model_report(r, cycle);
      check(unmatched_expected == u0 + 1, "the later report matches in the model");
      @(negedge clk);
      rpt_valid = 0;
    end
    send_rpt(p, 1, 0, 1, 1);
    settle();
    check(m[p].st == M_COOLDOWN, "the refusals from the cycle after the take count");

    // Outcomes: risk reject, frame abort, kill abort, builder reject
    for (int k = P_RISK; k <= P_BUILD; k++) begin
      p = 30 + k;
      policy[p] = k;
      send_sig(make_sig(p, SIG_ENTER_LONG));
      settle();
      policy[p] = P_SENT;
      wait_flat(p);
      send_sig(make_sig(p, SIG_ENTER_LONG));
      wait_out(p);
      send_rpt(p, 0, 100, 1, 0);
      send_rpt(p, 1, 150, 1, 0);
      settle();
      policy[p] = k;
      send_sig(make_sig(p, SIG_EXIT));
      settle();
      check(m[p].st == M_LONG, "an exit that does not go out keeps the position");
      policy[p] = P_SENT;
    end

    // Negative hedge ratio and a commit that changes the sizes
    p = 40;
    set_cfg(p, 200, 50, 1, 5, 0);
    cfg_bank[1-m_bank][p].qty_a = 300;
    send_sig(make_sig(p, SIG_ENTER_SHORT));
    wait_out(p);
    send_rpt(p, 0, 200, 1, 0);
    send_rpt(p, 1, 50, 1, 0);
    settle();
    begin
      sig_t c;
      c = '0;
      c.kind = PK_COMMIT;
      c.epoch = 9;
      send_sig(c);
      c.kind = PK_FRAME_END;
      c.fend.good = 1;
      c.trace.frame_id = 77;
      send_sig(c);
    end
    send_sig(make_sig(p, SIG_EXIT));
    wait_out(p);
    send_rpt(p, 0, 200, 1, 0);
    send_rpt(p, 1, 50, 1, 0);
    settle();
    wait_flat(p);
    send_sig(make_sig(p, SIG_ENTER_LONG));
    wait_out(p);
    send_rpt(p, 0, 300, 1, 0);
    send_rpt(p, 1, 50, 1, 0);
    settle();

    // Global risk values that change across a commit token. A decision in
    // the cycle before the token carries the old values and one in the
    // cycle after it the new ones, sampled in each signal's cycle.
    begin
      sig_t c;
      sig_t fe;
      risk_global_cfg_t old_gcfg;
      risk_global_cfg_t new_gcfg;
      p = 180;
      set_cfg(p, 100, 150, 0, 10, 0);
      set_cfg(p + 1, 120, 80, 0, 10, 0);
      old_gcfg = risk_bank[m_bank];
      new_gcfg = ~old_gcfg;
      risk_bank[1-m_bank] = new_gcfg;
      seen_gcfg[p] = 'x;
      seen_gcfg[p+1] = 'x;
      c = '0;
      c.kind = PK_COMMIT;
      c.epoch = 10;
      fe = '0;
      fe.kind = PK_FRAME_END;
      fe.fend.good = 1;
      fe.fend.verdict = VRD_GOOD;
      auto_end = 0;
      send_sig(make_sig(p, SIG_ENTER_LONG));
      send_sig(c, 1);
      send_sig(make_sig(p + 1, SIG_ENTER_SHORT), 1);
      send_sig(fe, 1);
      auto_end = 1;
      risk_bank[1-m_bank] = new_gcfg;
      quiet(2);
      check(seen_gcfg[p] === old_gcfg,
            "decision ahead of the token carries the old global risk values");
      check(seen_gcfg[p+1] === new_gcfg,
            "decision behind the token carries the new global risk values");
      wait_out(p);
      wait_out(p + 1);
      send_rpt(p, 0, 100, 1, 0);
      send_rpt(p, 1, 150, 1, 0);
      send_rpt(p + 1, 0, 120, 1, 0);
      send_rpt(p + 1, 1, 80, 1, 0);
      settle();
    end

    // Drain: no entries, forced exit at the next tradable update, drained
    p = 50;
    send_sig(make_sig(p, SIG_ENTER_LONG));
    wait_out(p);
    send_rpt(p, 0, 100, 1, 0);
    send_rpt(p, 1, 150, 1, 0);
    settle();
    drain_req[p]   = 1;
    drain_req[p+1] = 1;
    quiet(3);
    check(!drained[p] && drained[p+1], "drained only when flat");
    begin
      sig_t s;
      s = make_sig(p, SIG_NONE);
      s.tradable = 0;
      send_sig(s);
      s = make_sig(p, SIG_NONE);
      s.warm = 0;
      send_sig(s);
    end
    wait_out(p);
    send_rpt(p, 0, 40, 1, 0);
    send_rpt(p, 1, 150, 1, 0);
    settle();
    send_sig(make_sig(p, SIG_NONE));
    wait_out(p);
    send_rpt(p, 0, 60, 1, 0);
    settle();
    check(drained[p], "drained after the drain exit");
    send_sig(make_sig(p + 1, SIG_ENTER_LONG));
    drain_req[p]   = 0;
    drain_req[p+1] = 0;
    settle();

    // A cooldown longer than two scan rounds holds entries off until it ends
    p = 80;
    set_cfg(p, 100, 150, 0, 10, 700);
    send_sig(make_sig(p, SIG_ENTER_LONG));
    wait_out(p);
    send_rpt(p, 0, 100, 1, 0);
    send_rpt(p, 1, 150, 1, 0);
    settle();
    send_sig(make_sig(p, SIG_EXIT));
    wait_out(p);
    send_rpt(p, 0, 100, 1, 0);
    send_rpt(p, 1, 150, 1, 0);
    begin
      int t0;
      t0 = cycle;
      while (m[p].st != M_PENDING && cycle < t0 + 2000) begin
        send_sig(make_sig(p + 1, SIG_ENTER_SHORT));
        quiet(10);
        send_sig(make_sig(p, SIG_ENTER_LONG));
        quiet(27);
      end
      check(m[p].st == M_PENDING && cycle >= t0 + 700, "entry again only after the cooldown");
      for (int q = p; q <= p + 1; q++) begin
        wait_out(q);
        send_rpt(q, 0, 0, 1, 1);
        send_rpt(q, 1, 0, 1, 1);
      end
      settle();
    end

    // Both ends of the cooldown bound. A builder reject in cycle x starts the
    // cooldown of an entry for signals from x + 1. With the pair's visit in
    // that cycle and a cooldown that is a multiple of NUM_PAIRS the pair is
    // FLAT again at the earliest, cooldown + 1 cycles after the start; with
    // the visit a cycle before it and cooldown mod NUM_PAIRS == 1, at the
    // latest, cooldown + 2 * NUM_PAIRS - 1. A probe in the cycle before the
    // end must not enter, and one in the end cycle must.
    for (int k = 0; k < 4; k++) begin
      int cd;
      int start;
      int due;
      bit latest;
      event_t e;
      p = 170 + k;
      latest = k >= 2;
      cd = (k == 0) ? 0 : (k == 1) ? NUM_PAIRS : (k == 2) ? 1 : NUM_PAIRS + 1;
      set_cfg(p, 100, 150, 0, 10, cd);
      policy[p] = P_MANUAL;
      send_sig(make_sig(p, SIG_ENTER_LONG));
      check(m[p].st == M_PENDING, "cooldown bound entry decided");
      quiet(4);
      start = cycle + 4;
      while (!visit_of(p, latest ? start - 1 : start)) start++;
      e.at = start - 1;
      e.pair = p;
      e.kind = P_BUILD;
      e.oid = {8'(p), 24'(m[p].serial - 1)};
      events.push_back(e);
      due = cool_end_due(p, start, cd);
      if (latest) begin
        check(due == start + cd + 2 * NUM_PAIRS - 1, "latest cooldown case set up");
      end else begin
        check(due == start + cd + 1, "earliest cooldown case set up");
      end
      while (cycle < start) @(negedge clk);
      check(m[p].st == M_COOLDOWN && m[p].cool_start == start - 1,
            "builder reject applied in the cycle before the start");
      probe_at(p, due - 1, 0);
      check(m[p].st == M_COOLDOWN, "no entry in the last cycle of the cooldown");
      policy[p] = P_SENT;
      probe_at(p, due, 1);
      check(m[p].st == M_PENDING, $sformatf(
            "entry in the first cycle after the %s cooldown, %0d cycles after its start",
            latest ? "latest" : "earliest", due - start));
      wait_out(p);
      send_rpt(p, 0, 0, 1, 1);
      send_rpt(p, 1, 0, 1, 1);
      settle();
    end

    // Pending timeout
    gcfg.pend_timeout = 1000;
    p = 60;
    begin
      int t0;
      int k0;
      k0 = kill_req_seen;
      send_sig(make_sig(p, SIG_ENTER_LONG));
      wait_out(p);
      t0 = m[p].sent_at;
      quiet(1000 + SCAN_SLACK + 10);
      check(timeout_seen == 1 && kill_req_seen == k0 + 1, "pending timeout raised once");
      if (timeout_at.size() > 0) begin
        check(timeout_at[0] == timeout_due(p, t0, 1000), $sformatf(
              "timeout %0d cycles after the take, due %0d", timeout_at[0] - t0,
              timeout_due(p, t0, 1000) - t0));
        check(timeout_at[0] >= t0 + 1000 + 3 && timeout_at[0] <= t0 + 1000 + 2 * NUM_PAIRS + 1,
              "timeout within its bound");
      end
      send_rpt(p, 0, 100, 1, 0);
      send_rpt(p, 1, 150, 1, 0);
      settle();
      check(m[p].st == M_LONG, "timed-out pair still ends on its reports");
      // A later group of the same pair can time out again
      send_sig(make_sig(p, SIG_EXIT));
      wait_out(p);
      quiet(1000 + SCAN_SLACK + 10);
      check(timeout_seen == 2 && kill_req_seen == k0 + 2, "second group times out too");
      send_rpt(p, 0, 100, 1, 0);
      send_rpt(p, 1, 150, 1, 0);
      settle();
    end
    gcfg.pend_timeout = 0;

    // Both ends of the timeout bound. Pair 160 is taken in the cycle before
    // its visit, with a limit one past a whole scan round, so it times out
    // at the latest, pend_timeout + 2 * NUM_PAIRS + 1 cycles after the take.
    // Pairs 161 and 162 are taken two cycles before their visits with a
    // limit of one round, the earliest case, pend_timeout + 3. On 161 the
    // last report ends the group a cycle after the judging visit, so the
    // timeout comes at exactly that bound; on 162 it ends the group in the
    // cycle of that visit, a cycle before the earliest timeout, and no
    // timeout comes. A report taken in cycle r reaches the pair in r + 10.
    for (int k = 0; k < 3; k++) begin
      int limit;
      int take;
      int due;
      int n0;
      int k0;
      int kn0;
      p = 160 + k;
      limit = (k == 0) ? NUM_PAIRS + 1 : NUM_PAIRS;
      gcfg.pend_timeout = limit;
      policy[p] = P_MANUAL;
      n0 = timeout_at.size();
      k0 = kill_req_seen;
      kn0 = kill_req_at.size();
      send_sig(make_sig(p, SIG_ENTER_LONG));
      check(m[p].st == M_PENDING, "bound test entry decided");
      take = take_with_offset(p, cycle + 4, (k == 0) ? 1 : 2);
      take_at(p, take);
      due = timeout_due(p, take, limit);
      if (k == 0) begin
        check(due == take + limit + 2 * NUM_PAIRS + 1, "latest case set up");
      end else begin
        check(due == take + limit + 3, "earliest case set up");
      end
      rpt_at(take + 6, p, 0, 100, 1);
      if (k == 0) begin
        while (cycle < due + 20) @(negedge clk);
        check(timeout_at.size() == n0 + 1 && kill_req_seen == k0 + 1,
              "one timeout at the latest position");
        check(kill_req_at.size() == kn0 + 1 && kill_req_at[kn0] == due,
              "kill request in the cycle after the judging visit, latest case");
        if (timeout_at.size() > n0) begin
          check(timeout_at[n0] == take + limit + 2 * NUM_PAIRS + 1, $sformatf(
                "latest timeout %0d cycles after the take, bound %0d", timeout_at[n0] - take,
                limit + 2 * NUM_PAIRS + 1));
        end
        send_rpt(p, 1, 150, 1, 0);
      end else begin
        // Judging visit in due - 1; the group reaches the pair in r + 10
        rpt_at(due - 1 - 10 + (k == 1 ? 1 : 0), p, 1, 150, 1);
        while (cycle < take + limit + 2 * NUM_PAIRS + 20) @(negedge clk);
        if (k == 1) begin
          check(timeout_at.size() == n0 + 1 && kill_req_seen == k0 + 1,
                "a group that ends after the judging visit times out");
          check(kill_req_at.size() == kn0 + 1 && kill_req_at[kn0] == due,
                "kill request in the cycle after the judging visit, earliest case");
          if (timeout_at.size() > n0) begin
            check(timeout_at[n0] == take + limit + 3, $sformatf(
                  "earliest timeout %0d cycles after the take, bound %0d", timeout_at[n0] - take,
                  limit + 3));
          end
        end else begin
          check(timeout_at.size() == n0 && kill_req_seen == k0,
                "no timeout for a group that ends a cycle before the earliest timeout");
        end
      end
      settle();
      check(m[p].st == M_LONG, "bound test group ended on its reports");
      policy[p] = P_SENT;
    end
    gcfg.pend_timeout = 0;

    // Large quantities, and risk holding off position updates for long
    pos_ready = 0;
    for (int i = 0; i < 6; i++) begin
      p = 90 + i;
      set_cfg(p, 10_000_000 + i, 15_000_000, i % 2, 1000, 0);
      send_sig(make_sig(p, SIG_ENTER_LONG));
    end
    fork
      for (int i = 0; i < 6; i++) begin
        wait_out(90 + i);
        send_rpt(90 + i, 0, 4_000_000, 0, 0);
        send_rpt(90 + i, 0, 6_000_000 + i, 1, 0);
        send_rpt(90 + i, 1, 15_000_000 - 1500 * (i % 3), 1, 0);
      end
      begin
        quiet(300);
        check(!rpt_ready, "reports held off while position updates are refused");
        pos_ready = 1;
      end
    join
    settle();
    for (int i = 0; i < 6; i++) begin
      check(m[90+i].legged == (i % 3 != 0), "hedge test on large quantities");
    end

    // A tolerance past 2^23
    for (int i = 0; i < 2; i++) begin
      p = 96 + i;
      set_cfg(p, 10_000_000, 15_000_000, 0, 9_000_000, 0);
      send_sig(make_sig(p, SIG_ENTER_SHORT));
      wait_out(p);
      send_rpt(p, 0, 10_000_000, 1, 0);
      send_rpt(p, 1, (i == 0) ? 5_000_000 : 7_000_000, 1, 0);
    end
    settle();
    check(m[96].legged && !m[97].legged, "hedge test with a large tolerance");

    // Every combination of sampled, tradable and warm, on entries and exits
    p = 98;
    for (int flags = 0; flags < 8; flags++) begin
      sig_t x;
      x = make_sig(p, SIG_ENTER_LONG);
      {x.sampled, x.tradable, x.warm} = 3'(flags);
      send_sig(x);
      if (m[p].st == M_PENDING) begin
        wait_out(p);
        send_rpt(p, 0, 100, 1, 0);
        send_rpt(p, 1, 150, 1, 0);
        settle();
        for (int exit_flags = 0; exit_flags < 8; exit_flags++) begin
          x = make_sig(p, SIG_EXIT);
          {x.sampled, x.tradable, x.warm} = 3'(exit_flags);
          send_sig(x);
        end
        wait_out(p);
        send_rpt(p, 0, 100, 1, 0);
        send_rpt(p, 1, 150, 1, 0);
        settle();
        wait_flat(p);
      end
    end

    // A replayed trigger: a signal in the first cycle after the builder
    // rejects or aborts the pair's group decides as if the group had never
    // been, on entries (frame and kill aborts) and on exits (all three)
    for (int k = P_FRAME; k <= P_BUILD; k++) begin
      p = 120 + k;
      set_cfg(p, 100, 150, 0, 10, 0);
      if (k != P_BUILD) begin
        policy[p] = k;
        policy_delay[p] = 4;
        send_sig(make_sig(p, SIG_ENTER_LONG));
        while (m[p].st == M_PENDING) @(negedge clk);
        policy[p] = P_SENT;
        policy_delay[p] = 0;
        send_sig(make_sig(p, SIG_ENTER_LONG), 1);
        check(m[p].st == M_PENDING, "entry replayed in the cycle after the abort");
        wait_out(p);
      end else begin
        send_sig(make_sig(p, SIG_ENTER_LONG));
        wait_out(p);
      end
      send_rpt(p, 0, 100, 1, 0);
      send_rpt(p, 1, 150, 1, 0);
      settle();
      policy[p] = k;
      policy_delay[p] = 4;
      send_sig(make_sig(p, SIG_EXIT));
      while (m[p].st == M_PENDING) @(negedge clk);
      policy[p] = P_SENT;
      policy_delay[p] = 0;
      send_sig(make_sig(p, SIG_EXIT), 1);
      check(m[p].st == M_PENDING, "exit replayed in the cycle after the outcome");
      wait_out(p);
      send_rpt(p, 0, 100, 1, 0);
      send_rpt(p, 1, 150, 1, 0);
      settle();
      check(m[p].st == M_COOLDOWN, "replayed exit closed the position");
    end

    // Two aborts of one pair while risk refuses position updates: the first
    // release cannot be taken, so the second abort keeps the pair pending
    // until it is
    pos_ready = 0;
    for (int i = 0; i < 5; i++) begin
      p = 130 + i;
      set_cfg(p, 100, 150, 0, 10, 0);
      policy[p] = P_FRAME;
      policy_delay[p] = 4;
      send_sig(make_sig(p, SIG_ENTER_LONG));
      while (m[p].st == M_PENDING) @(negedge clk);
    end
    send_sig(make_sig(p, SIG_ENTER_SHORT), 1);
    check(m[p].st == M_PENDING, "a second entry while the first release waits");
    while (m[p].st == M_PENDING) @(negedge clk);
    quiet(20);
    check(u_dut.u_entries.st_r[p] == ut_decision_pkg::FS_PENDING && u_dut.u_entries.rel_wait_r[p],
          "pair held pending behind its waiting release");
    pos_ready = 1;
    settle();
    for (int i = 0; i < 5; i++) policy[130+i] = P_SENT;
    send_sig(make_sig(p, SIG_ENTER_LONG));
    check(m[p].st == M_PENDING, "entry once the release was taken");
    wait_out(p);
    send_rpt(p, 0, 0, 1, 1);
    send_rpt(p, 1, 0, 1, 1);
    settle();

    // A bad frame end frees its frame's pairs at once, before their
    // outcomes: entries and exits, with the late outcome a frame abort or a
    // risk reject. A good frame end in between keeps the pair pending.
    auto_end = 0;
    for (int k = 0; k < 4; k++) begin
      sig_t fe;
      p = 140 + k;
      set_cfg(p, 100, 150, 0, 10, 0);
      fe = '0;
      fe.kind = PK_FRAME_END;
      fe.fend.good = 0;
      fe.fend.verdict = VRD_FCS;
      if (k >= 2) begin
        send_sig(make_sig(p, SIG_ENTER_SHORT));
        wait_out(p);
        send_rpt(p, 0, 100, 1, 0);
        send_rpt(p, 1, 150, 1, 0);
        settle();
      end
      policy[p] = (k % 2 == 0) ? P_FRAME : P_RISK;
      policy_delay[p] = 30;
      send_sig(make_sig(p, (k < 2) ? SIG_ENTER_LONG : SIG_EXIT));
      quiet(2);
      policy[p] = P_SENT;
      policy_delay[p] = 0;
      send_sig(fe);
      send_sig(make_sig(p, (k < 2) ? SIG_ENTER_LONG : SIG_EXIT), 1);
      check(m[p].st == M_PENDING && m[p].serial == ((k < 2) ? 2 : 3),
            "decision in the cycle after a bad frame end, ahead of the outcome");
      wait_out(p);
      quiet(40);
      send_rpt(p, 0, 100, 1, 0);
      send_rpt(p, 1, 150, 1, 0);
      settle();
      check(m[p].st == ((k < 2) ? M_LONG : M_COOLDOWN) && m[p].early[0] == 0 &&
            m[p].early[1] == 0, "the late outcome left the new group alone");
    end
    begin
      sig_t fe;
      p = 144;
      fe = '0;
      fe.kind = PK_FRAME_END;
      policy[p] = P_FRAME;
      policy_delay[p] = 30;
      send_sig(make_sig(p, SIG_ENTER_LONG));
      quiet(2);
      fe.fend.good = 1;
      send_sig(fe);
      fe.fend.good = 0;
      send_sig(fe);
      send_sig(make_sig(p, SIG_ENTER_LONG), 1);
      check(m[p].st == M_PENDING && m[p].serial == 1,
            "a bad frame end frees no group of an earlier frame");
      quiet(40);
      policy[p] = P_SENT;
      policy_delay[p] = 0;
      settle();
    end

    // A builder reject or kill abort that comes before its frame ends holds
    // the release until the frame end: released after a good end, dropped
    // after a bad one because risk takes the reservation back
    for (int k = 0; k < 4; k++) begin
      sig_t fe;
      int n0;
      p = 150 + k;
      set_cfg(p, 100, 150, 0, 10, 0);
      policy[p] = (k < 2) ? P_BUILD : P_KILL;
      policy_delay[p] = 3;
      send_sig(make_sig(p, SIG_ENTER_LONG));
      quiet(12);
      check(u_dut.u_entries.rel_hold_r[0][p], "release held while the frame is open");
      check(expect_pos.size() == 0, "no release expected before the frame end");
      fe = '0;
      fe.kind = PK_FRAME_END;
      fe.fend.good = k % 2 == 0;
      fe.fend.verdict = (k % 2 == 0) ? VRD_GOOD : VRD_FCS;
      n0 = (k % 2 == 0) ? 2 : 0;
      send_sig(fe);
      check(expect_pos.size() == n0, $sformatf(
            "release after a %s frame end: %0d updates", (k % 2 == 0) ? "good" : "bad", n0));
      policy[p] = P_SENT;
      policy_delay[p] = 0;
      settle();
      wait_flat(p);
    end
    auto_end = 1;

    // Baskets: every order of the three final reports, every leg filling in
    // part first, with no leg refused or leg a, b or c refused at its final.
    // Reports for leg 3, and for a leg after its final, are unmatched.
    begin
      int order[6][3] = '{'{0, 1, 2}, '{0, 2, 1}, '{1, 0, 2}, '{1, 2, 0}, '{2, 0, 1}, '{2, 1, 0}};
      int part[3] = '{30, 40, 20};
      for (int k = 0; k < 6; k++) begin
        for (int refused = 0; refused <= 3; refused++) begin
          p = 200 + 4 * k + refused;
          set_cfg(p, 100, 150, k % 2, 10, 0);
          set_basket(p, 80, refused % 2);
          send_sig(make_sig(p, (k % 2 == 0) ? SIG_ENTER_LONG : SIG_ENTER_SHORT));
          wait_out(p);
          for (int i = 2; i >= 0; i--) send_rpt(p, order[k][i], part[order[k][i]], 0, 0);
          send_rpt(p, 3, 10, 1, 0);
          for (int i = 0; i < 3; i++) begin
            int l;
            l = order[k][i];
            if (l == refused) send_rpt(p, l, 0, 1, 1);
            else send_rpt(p, l, m[p].ord[l] - part[l], 1, 0);
            if (i == 0) send_rpt(p, l, 5, 1, 0);
          end
          settle();
          check(m[p].st == ((k % 2 == 0) ? M_LONG : M_SHORT) && m[p].legged == (refused < 3),
                $sformatf("basket entry, final order %0d, refused leg %0d", k, refused));
          send_sig(make_sig(p, SIG_EXIT));
          wait_out(p);
          for (int i = 2; i >= 0; i--) begin
            int l;
            l = order[k][i];
            if (m[p].held[l] != 0) send_rpt(p, l, m[p].held[l], 1, 0);
          end
          settle();
          check(m[p].st == M_COOLDOWN && m[p].held[0] == 0 && m[p].held[1] == 0 &&
                m[p].held[2] == 0, "basket exit closed all three legs");
        end
      end
    end

    // Legged baskets on leg b and on leg c, at the tolerance and one lot past
    // it, and exactly hedged baskets: fully filled, filled in part in the
    // configured ratio, and one whose leg c quantity is zero
    gcfg.kill_on_legged = 1;
    for (int k = 0; k < 7; k++) begin
      longint fill[3];
      bit legged;
      int k0;
      p = 230 + k;
      set_cfg(p, 100, 200, 0, 10, 0);
      set_basket(p, (k == 6) ? 0 : 100, 1);
      case (k)
        0: begin fill = '{100, 190, 100}; legged = 0; end
        1: begin fill = '{100, 189, 100}; legged = 1; end
        2: begin fill = '{100, 200, 90}; legged = 0; end
        3: begin fill = '{100, 200, 89}; legged = 1; end
        4: begin fill = '{100, 200, 100}; legged = 0; end
        5: begin fill = '{50, 100, 50}; legged = 0; end
        default: begin fill = '{100, 200, 0}; legged = 0; end
      endcase
      k0 = kill_req_seen;
      send_sig(make_sig(p, SIG_ENTER_LONG));
      wait_out(p);
      for (int l = 2; l >= 0; l--) begin
        if (m[p].ord[l] != 0) send_rpt(p, l, fill[l], 1, 0);
      end
      if (k == 6) send_rpt(p, 2, 10, 1, 0);
      settle();
      check(m[p].legged == legged && kill_req_seen == k0 + legged, $sformatf(
            "basket hedge test case %0d: legged %0d, expected %0d", k, m[p].legged, legged));
      send_sig(make_sig(p, SIG_EXIT));
      wait_out(p);
      for (int l = 0; l < 3; l++) begin
        if (m[p].held[l] != 0) send_rpt(p, l, m[p].held[l], 1, 0);
      end
      settle();
      check(m[p].st == M_COOLDOWN, "hedge test basket closed");
    end
    gcfg.kill_on_legged = 0;

    // A commit of new quantities while a basket is pending. The hedge test
    // takes the quantities the group was decided with, (100, 200, 100), so
    // full fills stay hedged and fills in the new ratio (100, 150, 60) are
    // legged.
    for (int k = 0; k < 2; k++) begin
      sig_t c;
      p = 240 + k;
      set_cfg(p, 100, 200, 0, 10, 0);
      set_basket(p, 100, 0);
      cfg_bank[1-m_bank][p].qty_b = 150;
      cfg_bank[1-m_bank][p].qty_c = 60;
      send_sig(make_sig(p, SIG_ENTER_LONG));
      wait_out(p);
      send_rpt(p, 0, 100, 1, 0);
      send_rpt(p, 1, (k == 0) ? 200 : 150, 1, 0);
      c = '0;
      c.kind = PK_COMMIT;
      c.epoch = 11 + k;
      send_sig(c);
      c.kind = PK_FRAME_END;
      c.fend.good = 1;
      send_sig(c);
      check(cfg_bank[m_bank][p].qty_b == 150, "commit switched to the new quantities");
      send_rpt(p, 2, (k == 0) ? 100 : 60, 1, 0);
      settle();
      check(m[p].legged == (k == 1), $sformatf(
            "basket pending across a commit judged with its own quantities (%s fills)",
            (k == 0) ? "full" : "new-ratio"));
      send_sig(make_sig(p, SIG_EXIT));
      wait_out(p);
      for (int l = 0; l < 3; l++) send_rpt(p, l, m[p].held[l], 1, 0);
      settle();
      set_cfg(p, 100, 200, 0, 10, 0);
      set_basket(p, 100, 0);
    end

    // Outcomes of basket groups: each releases all three legs, on entries
    // and exits, and a risk reject releases nothing
    for (int k = P_RISK; k <= P_BUILD; k++) begin
      p = 244 + k;
      set_cfg(p, 100, 150, 1, 10, 0);
      set_basket(p, 70, 1);
      policy[p] = k;
      send_sig(make_sig(p, SIG_ENTER_SHORT));
      settle();
      policy[p] = P_SENT;
      wait_flat(p);
      send_sig(make_sig(p, SIG_ENTER_SHORT));
      wait_out(p);
      send_rpt(p, 2, 70, 1, 0);
      send_rpt(p, 0, 60, 1, 0);
      send_rpt(p, 1, 150, 1, 0);
      settle();
      check(m[p].legged, "basket filled 60 of 100 on leg a is legged");
      policy[p] = k;
      send_sig(make_sig(p, SIG_EXIT));
      settle();
      check(m[p].st == M_SHORT, "a basket exit that does not go out keeps the position");
      policy[p] = P_SENT;
      send_sig(make_sig(p, SIG_EXIT));
      wait_out(p);
      for (int l = 0; l < 3; l++) send_rpt(p, l, m[p].held[l], 1, 0);
      settle();
    end

    // Basket releases held for their frame end, and released after a good
    // one only
    auto_end = 0;
    for (int k = 0; k < 2; k++) begin
      sig_t fe;
      int n0;
      p = 250 + k;
      set_cfg(p, 100, 150, 0, 10, 0);
      set_basket(p, 90, 0);
      policy[p] = P_BUILD;
      policy_delay[p] = 3;
      send_sig(make_sig(p, SIG_ENTER_LONG));
      quiet(12);
      check(u_dut.u_entries.rel_hold_r[0][p], "basket release held while the frame is open");
      fe = '0;
      fe.kind = PK_FRAME_END;
      fe.fend.good = k == 0;
      fe.fend.verdict = (k == 0) ? VRD_GOOD : VRD_FCS;
      n0 = (k == 0) ? 3 : 0;
      send_sig(fe);
      check(expect_pos.size() == n0, $sformatf("basket release after a frame end: %0d updates",
                                               n0));
      policy[p] = P_SENT;
      policy_delay[p] = 0;
      settle();
      wait_flat(p);
    end
    auto_end = 1;

    // Many releases of pairs and baskets while risk holds off position
    // updates: each basket release waits for room for its three updates
    pos_ready = 0;
    for (int i = 0; i < 8; i++) begin
      p = 184 + i;
      set_cfg(p, 100 + i, 150, i % 2, 10, 0);
      if (i % 2 == 0) set_basket(p, 50 + i, i % 4 == 0);
      policy[p] = P_FRAME;
      policy_delay[p] = 4;
      send_sig(make_sig(p, SIG_ENTER_LONG));
    end
    for (int i = 0; i < 8; i++) while (m[184+i].st == M_PENDING) @(negedge clk);
    quiet(30);
    check(expect_pos.size() == 20, $sformatf("releases of four baskets and four pairs waiting (%0d)",
                                             expect_pos.size()));
    pos_ready = 1;
    settle();
    for (int i = 0; i < 8; i++) begin
      policy[184+i] = P_SENT;
      policy_delay[184+i] = 0;
    end

    // Two aborts of one entry while risk refuses position updates, for pairs
    // and for baskets. The second keeps the entry pending until the first
    // group's release record is free, from the cycle in which the release's
    // last leg is processed. A signal in that cycle decides and writes the
    // record right behind the release's last read.
    for (int k = 0; k < 2; k++) begin
      int base;
      base = (k == 0) ? 224 : 193;
      pos_ready = 0;
      for (int i = 0; i < 5; i++) begin
        p = base + i;
        set_cfg(p, 100, 150, 0, 10, 0);
        if (k == 1) set_basket(p, 60, i % 2);
        policy[p] = P_FRAME;
        policy_delay[p] = 4;
        send_sig(make_sig(p, SIG_ENTER_LONG));
        while (m[p].st == M_PENDING) @(negedge clk);
      end
      send_sig(make_sig(p, SIG_ENTER_SHORT), 1);
      check(m[p].st == M_PENDING, "a second entry while the first release waits");
      while (m[p].st == M_PENDING) @(negedge clk);
      quiet(20);
      check(u_dut.u_entries.st_r[p] == ut_decision_pkg::FS_PENDING && u_dut.u_entries.rel_wait_r[p],
            "entry held pending behind its waiting release");
      for (int i = 0; i < 5; i++) begin
        policy[base+i] = P_SENT;
        policy_delay[base+i] = 0;
      end
      pos_ready = 1;
      while (u_dut.u_entries.st_r[p] == ut_decision_pkg::FS_PENDING) @(negedge clk);
      m[p].settle_until = 0;
      begin
        int at;
        at = cycle;
        send_sig(make_sig(p, SIG_ENTER_LONG), 1);
        check(m[p].st == M_PENDING, "entry in the first cycle its record is free");
        check(release_item_at.exists(p) && release_item_at[p] == at, $sformatf(
              "%s freed in the cycle of its release's last leg (signal %0d, last leg %0d)",
              (k == 0) ? "pair" : "basket", at, release_item_at[p]));
      end
      wait_out(p);
      send_rpt(p, 0, 100, 1, 0);
      send_rpt(p, 1, 150, 1, 0);
      if (k == 1) send_rpt(p, 2, 60, 1, 0);
      settle();
      check(m[p].st == M_LONG && !m[p].legged, "entry decided behind its release filled");
    end

    // A drain forces a basket's exit, which closes all three legs
    p = 192;
    set_cfg(p, 100, 150, 0, 10, 0);
    set_basket(p, 120, 1);
    send_sig(make_sig(p, SIG_ENTER_LONG));
    wait_out(p);
    send_rpt(p, 0, 100, 1, 0);
    send_rpt(p, 1, 150, 1, 0);
    send_rpt(p, 2, 120, 1, 0);
    settle();
    drain_req[p] = 1;
    quiet(3);
    check(!drained[p], "a basket in position is not drained");
    send_sig(make_sig(p, SIG_NONE));
    check(m[p].st == M_PENDING && m[p].act == ACT_DRAIN_EXIT, "drain exit of a basket");
    wait_out(p);
    send_rpt(p, 2, 120, 1, 0);
    send_rpt(p, 0, 100, 1, 0);
    send_rpt(p, 1, 150, 1, 0);
    settle();
    check(drained[p] && m[p].st == M_COOLDOWN, "basket drained after its exit");
    drain_req[p] = 0;

    // Random traffic over a few pairs, with outcome mix and backpressure,
    // then over pairs and baskets together
    random_traffic(100, 0);
    settle();
    random_traffic(200, 1);
    settle();
    check(stat_decisions == decisions_seen, "decision status counts every decision");

    // Reset in mid-traffic, then a report and a signal in the first cycle after
    p = 70;
    send_sig(make_sig(p, SIG_ENTER_LONG));
    @(negedge clk);
    rst_n = 0;
    init_done = 0;
    repeat (3) @(negedge clk);
    model_reset();
    events.delete();
    apply_rej.delete();
    apply_rej_oid.delete();
    apply_out_pair.delete();
    apply_out_kind.delete();
    apply_out_oid.delete();
    rst_n = 1;
    rst_cycle = cycle;
    rpt_valid = 1;
    rpt = '{leg_hi: 0, reject: 0, final_rpt: 1, leg_lo: 0, qty: 5, order_id: 32'h4700_0000};
    sig_valid = 1;
    sig = make_sig(p, SIG_ENTER_LONG);
    expect_ev.delete();
    expect_ev.push_back('{cycle + 1, sig.trace.tag, sig.trace.lane, 1});
    @(posedge clk);
    check(!rpt_ready, "no report taken in the first cycle after reset");
    @(negedge clk);
    sig_valid = 0;
    quiet(300);
    init_done = 1;
    @(posedge clk);
    while (!rpt_ready) @(posedge clk);
    unmatched_expected++;
    @(negedge clk);
    rpt_valid = 0;
    quiet(2);
    send_sig(make_sig(p, SIG_ENTER_LONG));
    wait_out(p);
    check(m[p].serial == 1, "serials restart at zero");
    settle();

    $display("fsm: decisions %0d (%0d of baskets), legged %0d, timeouts %0d, kill requests %0d",
             decisions_seen, basket_decisions, legged_seen, timeout_seen, kill_req_seen);
    $display("fsm: DECIDE events %0d, outcomes behind a waiting release %0d", decide_events,
             releases_waited);
    $display("fsm: pairs freed by a bad frame end %0d (%0d not certain), late outcomes %0d",
             early_freed, early_uncertain, stale_outcomes);
    check(expect_ev.size() == 0, "every DECIDE event seen");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "fsm test failed");
    $finish;
  end

  initial begin
    repeat (400000) @(posedge clk);
    $error("watchdog: test hung");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "fsm test hung");
  end

endmodule
