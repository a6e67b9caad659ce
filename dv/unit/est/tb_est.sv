// Spread estimator unit testbench
`timescale 1ns / 1ps

module tb_est;
  import ut_pkg::*;
  import ut_est_pkg::*;

  localparam int unsigned LATENCY = 8;
  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned NUM_TRAJ_PAIRS = K_MAX - K_MIN + 1;
  localparam int unsigned TRAJ_SAMPLES = 1500;
  localparam int unsigned SPLIT_MODES = 6;

  typedef logic signed [127:0] wide_t;

  // Spread range of a basket with every leg at the price limits and both
  // ratios at -8.0
  localparam wide_t S_LOW = -((wide_t'(1) <<< 48) + (wide_t'(1) <<< 44));
  localparam wide_t S_HIGH = ((wide_t'(1) <<< 32) - 2) * (4096 + 2 * 32768);
  typedef wmid_t [1:0] mid_vec_t;

  // Model state of one entry, kept in plain wide integers
  typedef struct {
    bit valid[NUM_LEGS];
    leg_quote_t quote[NUM_LEGS];
    wide_t mid[NUM_LEGS];
    wide_t mu;
    wide_t v;
    int unsigned w;
    bit seeded;
    gen_t gen;
  } model_pair_t;

  typedef struct {
    est_cfg_t est[NUM_PAIRS];
    cmp_cfg_t cmp[NUM_PAIRS];
  } cfg_table_t;

  typedef struct {
    pupd_t tok;
    int unsigned gap;
  } drive_item_t;

  typedef struct {
    sig_t sig;
    slot_t [NUM_LEGS-1:0] slot;
    longint unsigned arrived;
    longint unsigned cycle;
    bit has_state;
    model_pair_t state;
    bit traj;
    bit weighted;
    wide_t mid_a;
    wide_t mid_b;
    wide_t mid_c;
    est_cfg_t est;
  } expect_t;

  // A token of a timed stream and what the arrival and issue rules need
  typedef struct {
    longint unsigned seq;
    pk_kind_e kind;
    pair_t pair;
    bit good;
  } stream_item_t;

  typedef struct {
    int unsigned theta_in2;
    int unsigned theta_out2;
    int step;
    sig_e expected;
  } boundary_case_t;

  // A stage event and the cycle it is due in
  typedef struct {
    longint unsigned cycle;
    msg_tag_t tag;
    lane_t lane;
  } ev_expect_t;

  // Directed expectations, by trace sequence
  typedef struct {
    bit check_sampled;
    bit sampled;
    bit check_sig;
    sig_e sig;
    bit check_state;
    wide_t mu;
    wide_t v;
    int unsigned w;
  } directed_t;

  logic clk;
  logic rst_n;
  logic pupd_valid;
  logic pupd_credit;
  pupd_t pupd;
  est_cfg_t est_rd_data;
  cmp_cfg_t cmp_rd_data;
  logic fsm_rd_en;
  pair_t fsm_rd_pair;
  logic fsm_commit;
  logic lim_rd_en;
  slot_t [NUM_LEGS-1:0] lim_rd_slot;
  logic bkt_rd_en;
  pair_t bkt_rd_pair;
  logic lim_commit;
  logic sig_valid;
  sig_t sig;
  logic init_done;
  logic stat_stall;
  stage_ev_t ev_estimate;
  stage_ev_t ev_compare;

  ut_spread_est dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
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
      .o_ev_estimate(ev_estimate),
      .o_ev_compare (ev_compare),
      .o_init_done  (init_done),
      .o_stat_stall (stat_stall)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Hedge multiplier on its own: small shapes in full, the plain mid's
  // shape (16 x 33) and the estimator's own (16 x 45) at random
  localparam int unsigned BOOTH_SHAPES = 11;
  localparam int unsigned BOOTH_A_W[BOOTH_SHAPES] = '{1, 2, 3, 4, 5, 6, 7, 8, 13, 16, 16};
  localparam int unsigned BOOTH_B_W[BOOTH_SHAPES] = '{3, 2, 4, 5, 3, 6, 5, 6, 9, 33, 45};
  localparam int unsigned BOOTH_RANDOM = 20_000;
  localparam int unsigned BOOTH_FULL_SHAPES = 8;

  logic [BOOTH_SHAPES-1:0] booth_done;
  int unsigned booth_checks[BOOTH_SHAPES];
  int unsigned booth_errors[BOOTH_SHAPES];
  int unsigned booth_total;

  for (genvar i = 0; i < BOOTH_SHAPES; i++) begin : g_booth
    tb_booth_mult #(
        .A_W(BOOTH_A_W[i]),
        .B_W(BOOTH_B_W[i]),
        .EXHAUSTIVE(i < BOOTH_FULL_SHAPES),
        .RANDOM_COUNT(BOOTH_RANDOM)
    ) u_booth (
        .i_clk   (clk),
        .o_done  (booth_done[i]),
        .o_checks(booth_checks[i]),
        .o_errors(booth_errors[i])
    );
  end

  // Configuration tables as the configuration unit presents them
  cfg_table_t shadow;
  cfg_table_t active;
  cfg_table_t model_cfg;
  cfg_table_t snapshots[int];
  int unsigned num_snapshots;
  int unsigned model_commits;

  // Book side: credits held, tokens sent and not yet issued
  int unsigned credits;
  expect_t waiting_q[$];
  bit early_token;
  longint unsigned tokens_sent;
  // Junk on idle inputs has a generator of its own, so it leaves the
  // stimulus draws alone
  int junk_seed;
  logic [$bits(pupd_t)+31:0] junk;
  longint unsigned tokens_arrived;
  longint unsigned tokens_issued;
  longint unsigned last_issue;
  bit init_prev;

  // Table strobes of the previous cycle, checked against this cycle's output
  logic prev_fsm_rd_en;
  pair_t prev_fsm_rd_pair;
  logic prev_lim_rd_en;
  slot_t [NUM_LEGS-1:0] prev_lim_rd_slot;
  logic prev_bkt_rd_en;
  pair_t prev_bkt_rd_pair;
  logic prev_fsm_commit;
  logic prev_lim_commit;
  int unsigned reads_checked;
  int unsigned commits_checked;
  int unsigned skid_waits;

  // Arrival and issue cycles of the tokens of a timed stream, and the most
  // tokens seen waiting at once
  bit timing_on;
  longint unsigned arrived_at[longint unsigned];
  longint unsigned issued_at[longint unsigned];
  int unsigned skid_peak;
  int unsigned streams_checked;

  // Model and bookkeeping
  model_pair_t committed[NUM_PAIRS];
  model_pair_t spec[NUM_PAIRS];
  expect_t expect_q[$];
  drive_item_t drive_q[$];
  ev_expect_t estimate_q[$];
  ev_expect_t compare_q[$];
  int unsigned events_checked;
  directed_t directed[longint unsigned];
  longint unsigned twin_of[longint unsigned];
  pair_state_t written_state[longint unsigned];
  sig_e written_sig[longint unsigned];
  longint unsigned cycle;
  longint unsigned next_seq;
  int unsigned gap_left;
  bit presenting;
  int unsigned checks;
  int unsigned errors;
  int unsigned stalls_seen;
  int unsigned stall_pulses;
  int unsigned sig_count[4];
  int unsigned sample_count;
  int unsigned basket_sample_count;
  int unsigned basket_saturated_count;
  slot_t [NUM_LEGS-1:0] entry_slots[NUM_PAIRS];
  int unsigned saturated_count;
  wide_t s_max;
  wide_t s_min;
  int traj_fd;
  int wmid_fd;
  bit traj_on;

  // Weighted entries as the book sees them (flipped by a commit token) and as
  // the shadow tables hold them, and the last BBO of every instrument that
  // the weighted phases drive
  bit entry_weighted[NUM_PAIRS];
  bit shadow_weighted[NUM_PAIRS];
  bit tok_weighted[longint unsigned];
  int inst_bid[NUM_INSTRUMENTS];
  int inst_ask[NUM_INSTRUMENTS];
  bbo_qty_t inst_bq[NUM_INSTRUMENTS];
  bbo_qty_t inst_aq[NUM_INSTRUMENTS];
  int unsigned weighted_sample_count;
  int unsigned weighted_basket_sample_count;
  int unsigned tie_count[2];
  int unsigned split_count[SPLIT_MODES];
  int unsigned wrapped_vectors;
  int unsigned wmid_count;
  epoch_t epoch;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) fail(what);
  endtask

  function automatic void phase(input string name);
    $display("phase %s at %0d, stalls %0d, waits %0d", name, cycle, stalls_seen, skid_waits);
  endfunction

  // Estimator arithmetic, written from the specification
  function automatic wide_t mid_of(input mid_vec_t vec);
    wmid_t sum;
    sum = vec[0] + vec[1];
    return wide_t'(sum);
  endfunction

  // r(beta * m), rounded half up
  function automatic wide_t hedge(input logic signed [BETA_W-1:0] beta, input wide_t mid);
    wide_t product;
    product = wide_t'(beta) * mid;
    if (product[11:0] == 12'h800) tie_count[product < 0]++;
    return (product + 2048) >>> 12;
  endfunction

  function automatic void model_reset();
    model_pair_t zero;
    foreach (zero.valid[leg]) begin
      zero.valid[leg] = 1'b0;
      zero.quote[leg] = '0;
      zero.mid[leg] = 0;
    end
    zero.mu = 0;
    zero.v = 0;
    zero.w = 0;
    zero.seeded = 1'b0;
    zero.gen = '0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      committed[p] = zero;
      spec[p] = zero;
    end
  endfunction

  function automatic void model_commit(input cfg_table_t next);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (next.est[p].gen != model_cfg.est[p].gen) begin
        foreach (committed[p].valid[leg]) begin
          committed[p].valid[leg] = 1'b0;
          spec[p].valid[leg] = 1'b0;
        end
        committed[p].seeded = 1'b0;
        spec[p].seeded = 1'b0;
      end
    end
    model_cfg = next;
  endfunction

  function automatic expect_t model_update(input pupd_t tok);
    expect_t x;
    model_pair_t st;
    est_cfg_t est;
    cmp_cfg_t cmp;
    wide_t mid_a;
    wide_t mid_b;
    wide_t mid_c;
    wide_t mid;
    wide_t s;
    wide_t e;
    wide_t d;
    wide_t d2;
    wide_t rhs_in;
    wide_t rhs_out;
    wide_t dev_max;
    bit sample;
    bit warm;

    st = spec[tok.pair];
    est = model_cfg.est[tok.pair];
    cmp = model_cfg.cmp[tok.pair];
    x.sig = '0;
    x.sig.kind = PK_UPD;
    x.sig.pair = tok.pair;
    x.sig.tradable = tok.tradable;
    x.sig.epoch = tok.epoch;
    x.sig.trace = tok.trace;
    x.sig.fend = tok.fend;
    x.sig.sig = SIG_NONE;
    x.slot = tok.slot;
    if (!est.basket) x.slot[LEG_C] = '0;
    x.traj = 1'b0;
    x.est = est;
    x.weighted = tok_weighted.exists(tok.trace.seq);
    if (x.weighted) tok_weighted.delete(tok.trace.seq);
    mid = mid_of(tok.mid_vec);

    st.gen = est.gen;
    for (int leg = 0; leg < NUM_LEGS; leg++) begin
      if (tok.leg_mask[leg] && (leg != LEG_C || est.basket)) begin
        st.quote[leg] = tok.quote;
        st.mid[leg] = mid;
        st.valid[leg] = 1'b1;
      end
    end
    sample = st.valid[LEG_A] && st.valid[LEG_B] && (st.valid[LEG_C] || !est.basket);
    warm = st.seeded && (st.w >= est.warm_len);
    x.sig.warm = warm;
    x.sig.sampled = sample;
    mid_a = st.mid[LEG_A];
    mid_b = st.mid[LEG_B];
    mid_c = est.basket ? st.mid[LEG_C] : 0;
    x.mid_a = mid_a;
    x.mid_b = mid_b;
    x.mid_c = mid_c;

    if (sample) begin
      sample_count++;
      if (est.basket) basket_sample_count++;
      if (x.weighted) weighted_sample_count++;
      if (x.weighted && est.basket) weighted_basket_sample_count++;
      s = mid_a - hedge(est.beta, mid_b);
      if (est.basket) s = s - hedge(est.beta_c, mid_c);
      if (s > s_max) s_max = s;
      if (s < s_min) s_min = s;
      if (!st.seeded) begin
        st.mu = s <<< 12;
        st.v = wide_t'(est.seed_var) <<< 16;
        st.w = 0;
        st.seeded = 1'b1;
      end else begin
        dev_max = (wide_t'(1) <<< 27) - 1;
        e = (s <<< 12) - st.mu;
        d = e >>> 12;
        if (d > dev_max) begin
          d = dev_max;
          saturated_count++;
          if (est.basket) basket_saturated_count++;
        end else if (d < -dev_max) begin
          d = -dev_max;
          saturated_count++;
          if (est.basket) basket_saturated_count++;
        end
        d2 = d * d;
        rhs_in = wide_t'(cmp.theta_in2) * (st.v >>> 8);
        rhs_out = wide_t'(cmp.theta_out2) * (st.v >>> 8);
        if (warm && tok.tradable) begin
          if (d != 0 && d2 >= rhs_in) begin
            x.sig.sig = (d < 0) ? SIG_ENTER_LONG : SIG_ENTER_SHORT;
          end else if (d2 < rhs_out) begin
            x.sig.sig = SIG_EXIT;
          end
        end
        st.mu = st.mu + (e >>> est.k);
        st.v  = st.v + ((d2 - st.v) >>> est.k);
        if (st.w < 65535) st.w++;
      end
      x.traj = traj_on;
    end

    x.sig.leg[LEG_A] = st.quote[LEG_A];
    x.sig.leg[LEG_B] = st.quote[LEG_B];
    if (est.basket) x.sig.leg[LEG_C] = st.quote[LEG_C];
    x.has_state = 1'b1;
    x.state = st;
    spec[tok.pair] = st;
    return x;
  endfunction

  function automatic void model_frame_end(input bit good);
    if (good) committed = spec;
    else spec = committed;
  endfunction

  // Stimulus helpers
  function automatic void push(input pupd_t tok, input int unsigned gap);
    drive_item_t item;
    tok.trace.seq = next_seq;
    next_seq++;
    item.tok = tok;
    item.gap = gap;
    drive_q.push_back(item);
  endfunction

  function automatic leg_quote_t quote_of(input int unsigned slot, input int bid, input int ask);
    leg_quote_t q;
    q.slot = slot_t'(slot);
    q.inst_id = 32'h1000_0000 + slot;
    q.bid = bid;
    q.ask = ask;
    return q;
  endfunction

  function automatic void push_upd(input int unsigned pair, input bit leg_b, input leg_quote_t q,
                                   input bit tradable, input int unsigned gap);
    slot_t [NUM_LEGS-1:0] slots;
    // The other legs' slots vary without a draw, so the stimulus stays that of
    // the earlier runs. Leg c's slot of a pair must not reach the limit read.
    slots[leg_b]  = q.slot;
    slots[!leg_b] = slot_t'(next_seq * 13 + pair);
    slots[LEG_C]  = slot_t'(next_seq * 7 + pair);
    push_legs(pair, leg_mask_t'(1) << leg_b, slots, q, tradable, gap);
  endfunction

  // An update that writes every leg of its mask, with the entry's leg slots
  function automatic void push_legs(input int unsigned pair, input leg_mask_t mask,
                                    input slot_t [NUM_LEGS-1:0] slots, input leg_quote_t q,
                                    input bit tradable, input int unsigned gap);
    push_vec(pair, mask, slots, q, plain_vec(q.bid, q.ask), 1'b0, tradable, gap);
  endfunction

  function automatic mid_vec_t plain_vec(input price_t bid, input price_t ask);
    mid_vec_t vec;
    vec[0] = wmid_t'(bid) <<< MID_FRAC;
    vec[1] = wmid_t'(ask) <<< MID_FRAC;
    return vec;
  endfunction

  function automatic void push_vec(input int unsigned pair, input leg_mask_t mask,
                                   input slot_t [NUM_LEGS-1:0] slots, input leg_quote_t q,
                                   input mid_vec_t vec, input bit weighted, input bit tradable,
                                   input int unsigned gap);
    pupd_t tok;
    tok = '0;
    tok.kind = PK_UPD;
    tok.pair = pair_t'(pair);
    tok.leg_mask = mask;
    tok.slot = slots;
    tok.quote = q;
    tok.mid_vec = vec;
    if (weighted) tok_weighted[next_seq] = 1'b1;
    tok.tradable = tradable;
    tok.epoch = epoch;
    tok.trace.msg_idx = msg_idx_t'($urandom);
    tok.trace.tag = msg_tag_t'($urandom);
    tok.trace.lane = lane_t'($urandom);
    push(tok, gap);
  endfunction

  function automatic void push_fend(input bit good, input int unsigned gap);
    pupd_t tok;
    tok = '0;
    tok.kind = PK_FRAME_END;
    tok.fend.good = good;
    tok.fend.verdict = good ? VRD_GOOD : VRD_FCS;
    tok.epoch = epoch;
    push(tok, gap);
  endfunction

  function automatic void push_commit(input int unsigned gap);
    pupd_t tok;
    snapshots[num_snapshots] = shadow;
    num_snapshots++;
    entry_weighted = shadow_weighted;
    epoch++;
    tok = '0;
    tok.kind = PK_COMMIT;
    tok.epoch = epoch;
    push(tok, gap);
  endfunction

  function automatic void set_pair(input int unsigned p, input int beta, input int unsigned k,
                                   input int unsigned seed_var, input int unsigned warm_len,
                                   input int unsigned theta_in2, input int unsigned theta_out2,
                                   input bit structural);
    set_entry(p, 1'b0, beta, int'($signed(shadow.est[p].beta_c)), k, seed_var, warm_len, theta_in2,
              theta_out2, structural);
  endfunction

  function automatic void set_entry(
      input int unsigned p, input bit basket, input int beta, input int beta_c,
      input int unsigned k, input int unsigned seed_var, input int unsigned warm_len,
      input int unsigned theta_in2, input int unsigned theta_out2, input bit structural);
    // The configuration unit changes the generation with every change of the
    // leg count or either hedge ratio
    if (structural || shadow.est[p].beta != BETA_W'(beta) || shadow.est[p].basket != basket ||
        shadow.est[p].beta_c != BETA_W'(beta_c)) begin
      shadow.est[p].gen = shadow.est[p].gen + 1'b1;
    end
    shadow.est[p].basket = basket;
    shadow.est[p].beta = BETA_W'(beta);
    shadow.est[p].beta_c = BETA_W'(beta_c);
    shadow.est[p].k = K_W'(k);
    shadow.est[p].seed_var = SEED_VAR_W'(seed_var);
    shadow.est[p].warm_len = WARM_W'(warm_len);
    shadow.cmp[p].theta_in2 = THETA2_W'(theta_in2);
    shadow.cmp[p].theta_out2 = THETA2_W'(theta_out2);
  endfunction

  function automatic directed_t directed_none();
    directed_t d;
    d.check_sampled = 1'b0;
    d.sampled = 1'b0;
    d.check_sig = 1'b0;
    d.sig = SIG_NONE;
    d.check_state = 1'b0;
    d.mu = 0;
    d.v = 0;
    d.w = 0;
    return d;
  endfunction

  function automatic void expect_directed(input longint unsigned seq, input directed_t d);
    directed[seq] = d;
  endfunction

  // A stage event against the head of its expected queue
  task automatic check_event(input string name, input stage_ev_t ev, ref ev_expect_t want_q[$]);
    if (ev.valid) begin
      if (want_q.size() == 0) begin
        fail($sformatf("%s event tag %0d with nothing expected", name, ev.tag));
      end else begin
        ev_expect_t want = want_q.pop_front();
        events_checked++;
        check(cycle == want.cycle && ev.tag == want.tag && ev.lane == want.lane && !ev.last,
              $sformatf(
              "%s event at %0d tag %0d lane %0d last %0b, expected at %0d tag %0d lane %0d",
              name,
              cycle,
              ev.tag,
              ev.lane,
              ev.last,
              want.cycle,
              want.tag,
              want.lane
              ));
      end
    end
    while (want_q.size() > 0 && want_q[0].cycle < cycle) begin
      ev_expect_t want = want_q.pop_front();
      fail($sformatf("%s event due at %0d missing", name, want.cycle));
    end
  endtask

  // The pair, limit and bucket reads of an update, and the commit strobes of a
  // commit token, come exactly one cycle before it leaves
  task automatic check_strobes(input expect_t x);
    if (x.sig.kind == PK_UPD) begin
      reads_checked++;
      check(
          prev_fsm_rd_en === 1'b1 && prev_lim_rd_en === 1'b1 && prev_bkt_rd_en === 1'b1 &&
                prev_fsm_rd_pair == x.sig.pair && prev_bkt_rd_pair == x.sig.pair &&
                prev_lim_rd_slot == x.slot,
          $sformatf(
          "seq %0d pair %0d: reads %0b%0b%0b pair %0d/%0d slots %0d,%0d,%0d, expected %0d,%0d,%0d",
          x.sig.trace.seq,
          x.sig.pair,
          prev_fsm_rd_en,
          prev_lim_rd_en,
          prev_bkt_rd_en,
          prev_fsm_rd_pair,
          prev_bkt_rd_pair,
          prev_lim_rd_slot[LEG_A],
          prev_lim_rd_slot[LEG_B],
          prev_lim_rd_slot[LEG_C],
          x.slot[LEG_A],
          x.slot[LEG_B],
          x.slot[LEG_C]
          ));
    end else begin
      check(prev_fsm_rd_en === 1'b0 && prev_lim_rd_en === 1'b0 && prev_bkt_rd_en === 1'b0,
            "table read before a token that is not an update");
    end
    if (x.sig.kind == PK_COMMIT) begin
      commits_checked++;
      check(prev_fsm_commit === 1'b1 && prev_lim_commit === 1'b1, $sformatf(
            "commit of epoch %0d without its table commits", x.sig.epoch));
    end else begin
      check(prev_fsm_commit === 1'b0 && prev_lim_commit === 1'b0,
            "table commit before a token that is not a commit");
    end
  endtask

  // Driver, model feed and output checks
  always @(posedge clk) begin
    bit held;
    bit gap_done;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", cycle);
      $display("%0d passed, %0d failed", checks, errors + 1);
      $fatal(1, "watchdog");
    end

    if (!rst_n) begin
      expect_q.delete();
      waiting_q.delete();
      estimate_q.delete();
      compare_q.delete();
      model_reset();
      credits = PUPD_CREDITS;
      tokens_arrived = tokens_sent;
      tokens_issued = tokens_sent;
      last_issue = cycle;
      init_prev = 1'b0;
      prev_fsm_rd_en = 1'b0;
      prev_lim_rd_en = 1'b0;
      prev_bkt_rd_en = 1'b0;
      prev_fsm_commit = 1'b0;
      prev_lim_commit = 1'b0;
      est_rd_data <= est_cfg_t'({$random(junk_seed), $random(junk_seed), $random(junk_seed)});
      cmp_rd_data <= cmp_cfg_t'($random(junk_seed));
    end else begin
      // A credit means the oldest waiting token issued in the previous cycle.
      // A cycle in which a token waited and none issued is a held cycle, and
      // the stall pulse must follow it one cycle later.
      held = waiting_q.size() > 0 && pupd_credit !== 1'b1 && init_prev;
      if (held) stalls_seen++;
      if (stat_stall === 1'b1) stall_pulses++;
      check(stat_stall === held, $sformatf("stall pulse %0b, held cycle %0b", stat_stall, held));
      if (pupd_credit === 1'b1) begin
        if (waiting_q.size() == 0) begin
          fail("credit with no token waiting");
        end else begin
          expect_t x;
          x = waiting_q.pop_front();
          x.cycle = cycle - 1 + LATENCY;
          tokens_issued++;
          last_issue = cycle - 1;
          if (x.arrived != cycle - 1) skid_waits++;
          if (timing_on) begin
            arrived_at[x.sig.trace.seq] = x.arrived;
            issued_at[x.sig.trace.seq]  = cycle - 1;
          end
          expect_q.push_back(x);
          if (x.sig.kind == PK_UPD) begin
            estimate_q.push_back('{cycle: cycle, tag: x.sig.trace.tag, lane: x.sig.trace.lane});
          end
        end
        credits++;
        check(credits <= PUPD_CREDITS, $sformatf("%0d credits returned", credits));
      end else begin
        check(pupd_credit === 1'b0, "credit unknown");
      end

      // What still waits now sat in the skid through the previous cycle
      if (waiting_q.size() > skid_peak) skid_peak = waiting_q.size();
      if (waiting_q.size() > PUPD_CREDITS) begin
        fail($sformatf("%0d tokens in a skid of %0d", waiting_q.size(), PUPD_CREDITS));
      end

      check_event("ESTIMATE", ev_estimate, estimate_q);
      check_event("COMPARE", ev_compare, compare_q);

      // Arriving token. The book reads both tables with it, and their data
      // arrive in the next cycle; a commit flips them for later reads. Any
      // other cycle presents junk, which no update may use.
      est_rd_data <= est_cfg_t'({$random(junk_seed), $random(junk_seed), $random(junk_seed)});
      cmp_rd_data <= cmp_cfg_t'($random(junk_seed));
      if (pupd_valid) begin
        expect_t x;
        x.has_state = 1'b0;
        x.traj = 1'b0;
        x.slot = pupd.slot;
        case (pupd.kind)
          PK_UPD: begin
            x = model_update(pupd);
            est_rd_data <= active.est[pupd.pair];
            cmp_rd_data <= active.cmp[pupd.pair];
          end
          PK_FRAME_END: begin
            model_frame_end(pupd.fend.good);
            x.sig = '0;
          end
          default: begin
            model_commit(snapshots[model_commits]);
            active = snapshots[model_commits];
            model_commits++;
            x.sig = '0;
          end
        endcase
        if (pupd.kind != PK_UPD) begin
          x.sig.kind = pupd.kind;
          x.sig.pair = pupd.pair;
          x.sig.tradable = pupd.tradable;
          x.sig.epoch = pupd.epoch;
          x.sig.trace = pupd.trace;
          x.sig.fend = pupd.fend;
        end
        x.arrived = cycle;
        waiting_q.push_back(x);
        tokens_arrived++;
      end

      // Output and state write
      if (sig_valid) begin
        expect_t x;
        if (expect_q.size() == 0) begin
          fail("output with nothing expected");
        end else begin
          x = expect_q.pop_front();
          check(cycle == x.cycle, $sformatf("latency: output at %0d, expected %0d", cycle, x.cycle
                ));
          check_strobes(x);
          if (x.sig.kind == PK_UPD) begin
            compare_q.push_back('{cycle: x.cycle + 1, tag: x.sig.trace.tag,
                                lane: x.sig.trace.lane});
          end
          check(sig.kind == x.sig.kind, "kind");
          check(sig.trace == x.sig.trace, "trace");
          check(sig.epoch == x.sig.epoch, "epoch");
          if (x.sig.kind == PK_UPD) begin
            check(sig.pair == x.sig.pair, "pair");
            check(sig.sig == x.sig.sig, $sformatf(
                  "seq %0d pair %0d: sig %s, expected %s",
                  x.sig.trace.seq,
                  x.sig.pair,
                  sig.sig.name(),
                  x.sig.sig.name()
                  ));
            check(sig.sampled == x.sig.sampled, $sformatf(
                  "seq %0d: sampled %0b, expected %0b", x.sig.trace.seq, sig.sampled, x.sig.sampled
                  ));
            check(sig.tradable == x.sig.tradable, "tradable");
            check(sig.warm == x.sig.warm, $sformatf("seq %0d: warm", x.sig.trace.seq));
            check(sig.leg == x.sig.leg, $sformatf("seq %0d: leg quotes", x.sig.trace.seq));
            sig_count[sig.sig]++;
            check(dut.ram_wen === 1'b1, "no state write beside the output");
            check(
                dut.ram_wdata.ctl.leg[LEG_A].valid == x.state.valid[LEG_A] &&
                      dut.ram_wdata.ctl.leg[LEG_B].valid == x.state.valid[LEG_B] &&
                      dut.ram_wdata.ctl.leg[LEG_C].valid == x.state.valid[LEG_C],
                $sformatf("seq %0d: leg valid bits", x.sig.trace.seq));
            check(
                dut.ram_wdata.ctl.leg[LEG_A].quote == x.state.quote[LEG_A] &&
                      dut.ram_wdata.ctl.leg[LEG_B].quote == x.state.quote[LEG_B] &&
                      dut.ram_wdata.ctl.leg[LEG_C].quote == x.state.quote[LEG_C],
                "stored quotes");
            check(dut.ram_wdata.ctl.seeded == x.state.seeded, $sformatf(
                  "seq %0d: seeded", x.sig.trace.seq));
            check(dut.ram_wdata.ctl.gen == x.state.gen, "generation");
            check(dut.ram_wdata.ctl.w == WARM_W'(x.state.w), $sformatf(
                  "seq %0d: w %0d, expected %0d", x.sig.trace.seq, dut.ram_wdata.ctl.w, x.state.w));
            check(wide_t'($signed(dut.ram_wdata.mu)) == x.state.mu, $sformatf(
                  "seq %0d pair %0d: mu %0d, expected %0d",
                  x.sig.trace.seq,
                  x.sig.pair,
                  $signed(
                      dut.ram_wdata.mu
                  ),
                  x.state.mu
                  ));
            check(wide_t'(dut.ram_wdata.variance) == x.state.v, $sformatf(
                  "seq %0d pair %0d: v %0d, expected %0d",
                  x.sig.trace.seq,
                  x.sig.pair,
                  dut.ram_wdata.variance,
                  x.state.v
                  ));
            if (x.traj) begin
              $fdisplay(traj_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", x.sig.pair,
                        x.est.basket ? 3 : 2, x.weighted, x.est.k, wide_t'($signed(x.est.beta)),
                        x.est.basket ? wide_t'($signed(x.est.beta_c)) : wide_t'(0), x.mid_a,
                        x.mid_b, x.mid_c, x.est.seed_var, x.est.warm_len, wide_t'($signed
                        (dut.ram_wdata.mu)), wide_t'(dut.ram_wdata.variance));
            end
          end else if (x.sig.kind == PK_FRAME_END) begin
            check(sig.fend == x.sig.fend, "frame verdict");
          end
          if (x.sig.kind == PK_UPD && twin_of.exists(x.sig.trace.seq)) begin
            written_state[x.sig.trace.seq] = dut.ram_wdata;
            written_sig[x.sig.trace.seq]   = sig.sig;
          end
          if (directed.exists(x.sig.trace.seq)) begin
            directed_t d;
            d = directed[x.sig.trace.seq];
            if (d.check_sampled) begin
              check(sig.sampled == d.sampled, $sformatf(
                    "directed seq %0d: sampled %0b, expected %0b",
                    x.sig.trace.seq,
                    sig.sampled,
                    d.sampled
                    ));
            end
            if (d.check_sig) begin
              check(sig.sig == d.sig, $sformatf(
                    "directed seq %0d: sig %s, expected %s",
                    x.sig.trace.seq,
                    sig.sig.name(),
                    d.sig.name()
                    ));
            end
            if (d.check_state) begin
              check(wide_t'($signed(dut.ram_wdata.mu
                    )) == d.mu && wide_t'(dut.ram_wdata.variance) == d.v &&
                        dut.ram_wdata.ctl.w == WARM_W'(d.w),
                    $sformatf(
                    "directed seq %0d: state mu %0d v %0d w %0d",
                    x.sig.trace.seq,
                    $signed(
                        dut.ram_wdata.mu
                    ),
                    dut.ram_wdata.variance,
                    dut.ram_wdata.ctl.w
                    ));
            end
          end
        end
      end else begin
        check(dut.ram_wen !== 1'b1, "state write without an output");
        check(
            prev_fsm_rd_en === 1'b0 && prev_lim_rd_en === 1'b0 && prev_bkt_rd_en === 1'b0 &&
                  prev_fsm_commit === 1'b0 && prev_lim_commit === 1'b0,
            "table strobe with no output behind it");
      end

      init_prev = init_done === 1'b1;
      prev_fsm_rd_en = fsm_rd_en;
      prev_fsm_rd_pair = fsm_rd_pair;
      prev_lim_rd_en = lim_rd_en;
      prev_lim_rd_slot = lim_rd_slot;
      prev_bkt_rd_en = bkt_rd_en;
      prev_bkt_rd_pair = bkt_rd_pair;
      prev_fsm_commit = fsm_commit;
      prev_lim_commit = lim_commit;
    end

    // Book: send the next token after its gap while it holds a credit. A gap
    // counts idle cycles after the previous token issued, as a book queue that
    // the estimator had held would leave them. The book sends nothing while in
    // reset, except the one token that the reset phase places in the first
    // cycle after it.
    if (!presenting && drive_q.size() > 0) begin
      if (gap_left == 0) gap_left = drive_q[0].gap + 1;
      gap_left--;
      if (gap_left == 0) presenting = 1'b1;
    end
    gap_done = presenting && (drive_q[0].gap == 0 ||
        (tokens_issued == tokens_sent && cycle >= last_issue + drive_q[0].gap));
    if (gap_done && credits > 0 && (rst_n || early_token)) begin
      drive_item_t item;
      item = drive_q.pop_front();
      pupd_valid <= 1'b1;
      pupd <= item.tok;
      credits--;
      tokens_sent++;
      presenting  = 1'b0;
      early_token = 1'b0;
    end else begin
      pupd_valid <= 1'b0;
      for (int w = 0; w <= $bits(pupd_t) / 32; w++) junk[w*32+:32] = $random(junk_seed);
      pupd <= pupd_t'(junk[$bits(pupd_t)-1:0]);
    end
  end

  // Phases
  task automatic wait_idle();
    int unsigned guard;
    guard = 0;
    while ((drive_q.size() > 0 || tokens_sent != tokens_arrived || waiting_q.size() > 0 ||
            expect_q.size() > 0) && guard < 100_000) begin
      @(posedge clk);
      guard++;
    end
    repeat (4) @(posedge clk);
    check(drive_q.size() == 0 && waiting_q.size() == 0 && expect_q.size() == 0,
          "pipeline did not drain");
    check(credits == PUPD_CREDITS, $sformatf("%0d credits held after a drain", credits));
    check(estimate_q.size() == 0 && compare_q.size() == 0, "stage events missing after drain");
  endtask

  task automatic apply_reset(input int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  function automatic void default_cfg();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      set_pair(p, 4096, 4, 400 * 256, 8, 4 * 256, 64, 1'b0);
    end
  endfunction

  // Warm a pair on constant mids with a little noise
  function automatic void warm_pair(input int unsigned p, input int unsigned slot_a,
                                    input int unsigned slot_b, input int mid_a, input int mid_b,
                                    input int unsigned samples);
    for (int i = 0; i < samples; i++) begin
      int noise;
      noise = int'($urandom_range(40)) - 20;
      push_upd(p, i % 2, quote_of(
               (i % 2) ? slot_b : slot_a,
               ((i % 2) ? mid_b : mid_a) + noise,
               ((i % 2) ? mid_b : mid_a) - noise + (i % 3)
               ), 1'b1, 0);
    end
  endfunction

  // A re-enabled or re-legged pair must not pair a new quote with an old one
  task automatic test_reseed();
    directed_t d;
    int unsigned p;
    longint unsigned seq;
    p = 200;
    set_pair(p, 4096, 4, 4 * 256, 2, 4 * 256, 64, 1'b1);
    push_commit(0);
    for (int i = 0; i < 6; i++) begin
      push_upd(p, 1'b0, quote_of(10, 500, 500 + (i % 2)), 1'b1, 0);
      push_upd(p, 1'b1, quote_of(11, 500, 500), 1'b1, 0);
    end
    push_fend(1'b1, 0);

    // Disable, prices move while no update reaches the pair, enable again
    shadow.est[p].gen = shadow.est[p].gen + 1'b1;
    push_commit(2);
    shadow.est[p].gen = shadow.est[p].gen + 1'b1;
    push_commit(2);

    d = directed_none();
    d.check_sampled = 1'b1;
    d.sampled = 1'b0;
    d.check_sig = 1'b1;
    d.sig = SIG_NONE;
    seq = next_seq;
    push_upd(p, 1'b0, quote_of(10, 550, 550), 1'b1, 0);
    expect_directed(seq, d);
    seq = next_seq;
    push_upd(p, 1'b0, quote_of(10, 550, 550), 1'b1, 5);
    expect_directed(seq, d);

    // First new quote on leg b seeds from the two new mids
    d.sampled = 1'b1;
    d.check_state = 1'b1;
    d.mu = 0;
    d.v = wide_t'(4 * 256) <<< 16;
    d.w = 0;
    seq = next_seq;
    push_upd(p, 1'b1, quote_of(11, 550, 550), 1'b1, 0);
    expect_directed(seq, d);
    d.check_state = 1'b0;
    seq = next_seq;
    push_upd(p, 1'b0, quote_of(10, 550, 550), 1'b1, 0);
    expect_directed(seq, d);
    push_fend(1'b1, 0);

    // Leg b replaced by another instrument
    shadow.est[p].gen = shadow.est[p].gen + 1'b1;
    push_commit(1);
    d.sampled = 1'b0;
    seq = next_seq;
    push_upd(p, 1'b1, quote_of(12, 450, 450), 1'b1, 0);
    expect_directed(seq, d);
    d.sampled = 1'b1;
    d.check_state = 1'b1;
    d.mu = (wide_t'(1100 - 900) <<< 24);
    d.w = 0;
    seq = next_seq;
    push_upd(p, 1'b0, quote_of(10, 550, 550), 1'b1, 0);
    expect_directed(seq, d);

    // The same change inside a bad frame is redone on the next good sample
    push_fend(1'b0, 0);
    d.sampled = 1'b0;
    d.check_state = 1'b0;
    seq = next_seq;
    push_upd(p, 1'b1, quote_of(12, 460, 460), 1'b1, 0);
    expect_directed(seq, d);
    d.sampled = 1'b1;
    d.check_state = 1'b1;
    d.mu = (wide_t'(1100 - 920) <<< 24);
    seq = next_seq;
    push_upd(p, 1'b0, quote_of(10, 550, 550), 1'b1, 0);
    expect_directed(seq, d);
    push_fend(1'b1, 0);
    wait_idle();
  endtask

  // Comparator and saturation boundaries: with beta 1.0, the seed at equal
  // mids and v = 1 half tick squared, a one half-tick move gives d2 equal to
  // 256 * (v >> 8), so theta2 of 1.0 sits exactly on the boundary
  task automatic test_boundaries();
    directed_t d;
    longint unsigned seq;
    int unsigned p;
    boundary_case_t cases[7];
    cases[0] = '{256, 64, 1, SIG_ENTER_SHORT};
    cases[1] = '{256, 64, -1, SIG_ENTER_LONG};
    cases[2] = '{257, 256, 1, SIG_NONE};
    cases[3] = '{1024, 257, 1, SIG_EXIT};
    cases[4] = '{0, 64, 0, SIG_EXIT};
    cases[5] = '{0, 0, 0, SIG_NONE};
    cases[6] = '{4, 1, 32768, SIG_ENTER_SHORT};
    p = 210;
    foreach (cases[i]) begin
      set_pair(p, 4096, 5, 256, 0, cases[i].theta_in2, cases[i].theta_out2, 1'b1);
      push_commit(0);
      push_upd(p, 1'b1, quote_of(20, 1000, 1000), 1'b1, 0);
      push_upd(p, 1'b0, quote_of(21, 1000, 1000), 1'b1, 0);
      d = directed_none();
      d.check_sampled = 1'b1;
      d.sampled = 1'b1;
      d.check_sig = 1'b1;
      d.sig = cases[i].expected;
      seq = next_seq;
      push_upd(p, 1'b0, quote_of(21, 1000, 1000 + cases[i].step), 1'b1, 0);
      expect_directed(seq, d);
      push_fend(1'b1, 0);
    end

    // Deviations one step inside and exactly on the saturation limit
    for (int step = -32768; step <= 32768; step += 65536) begin
      for (int short_of = 0; short_of < 2; short_of++) begin
        set_pair(p, 4096, 2, 256, 0, 512, 1, 1'b1);
        push_commit(0);
        push_upd(p, 1'b1, quote_of(20, 0, 0), 1'b1, 0);
        push_upd(p, 1'b0, quote_of(21, 0, 0), 1'b1, 0);
        push_upd(p, 1'b0, quote_of(21, 0, step + (short_of ? -step / 32768 : 0)), 1'b1, 0);
        push_upd(p, 1'b0, quote_of(21, 0, 0), 1'b1, 0);
        push_fend(1'b1, 0);
      end
    end
    wait_idle();
  endtask

  // A bad frame leaves no trace: two pairs see the same good traffic, one of
  // them also a bad frame of close updates, and both must then agree
  task automatic test_bad_frame();
    int unsigned p;
    int unsigned q;
    longint unsigned seq;
    p = 220;
    q = 221;
    set_pair(p, 5000, 3, 100 * 256, 2, 2 * 256, 64, 1'b1);
    set_pair(q, 5000, 3, 100 * 256, 2, 2 * 256, 64, 1'b1);
    push_commit(0);
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 8; i++) begin
        int noise;
        noise = int'($urandom_range(60)) - 30;
        seq   = next_seq;
        push_upd(p, i % 2, quote_of(30 + i % 2, 2000 + noise, 2004 + noise), 1'b1, 0);
        twin_of[seq]   = seq + 1;
        twin_of[seq+1] = seq;
        push_upd(q, i % 2, quote_of(30 + i % 2, 2000 + noise, 2004 + noise), 1'b1, 0);
      end
      push_fend(1'b1, 0);
      for (int i = 0; i < 2 + round; i++) begin
        push_upd(p, round % 2, quote_of(40, 2500 + 100 * i, 2510 + 100 * i), 1'b1, round % 3);
      end
      push_fend(1'b0, 0);
    end
    push_fend(1'b1, 0);
    wait_idle();
    foreach (twin_of[a]) begin
      longint unsigned b;
      b = twin_of[a];
      if (a < b) begin
        check(written_state.exists(a) && written_state.exists(b), "bad-frame twins written");
        if (written_state.exists(a) && written_state.exists(b)) begin
          check(
              written_state[a].mu == written_state[b].mu &&
                    written_state[a].variance == written_state[b].variance &&
                    written_state[a].ctl.w == written_state[b].ctl.w &&
                    written_state[a].ctl.leg == written_state[b].ctl.leg &&
                    written_sig[a] == written_sig[b],
              $sformatf("seq %0d and %0d: state differs after a bad frame", a, b));
        end
      end
    end
  endtask

  // Stall cycles of a same-entry pattern at a distance. The second update
  // waits until it is FWD_MIN behind, the third always follows the second
  // directly.
  task automatic check_forward_stalls(input string name, input int distance,
                                      input int unsigned stalls_before);
    int unsigned expected;
    expected = (distance < FWD_MIN) ? FWD_MIN - distance : 0;
    expected += FWD_MIN - 1;
    check(stalls_seen - stalls_before == expected, $sformatf(
          "%s %0d: %0d stall cycles, expected %0d",
          name,
          distance,
          stalls_seen - stalls_before,
          expected
          ));
  endtask

  // Same-pair updates at every distance through the pipeline and past it
  task automatic test_distance();
    int unsigned stalls_before;
    for (int k = K_MIN; k <= K_MAX; k += 7) begin
      for (int p = 0; p < 12; p++) set_pair(p, 3072 + 512 * p, k, 100 * 256, 0, 2 * 256, 128, 1'b1);
      push_commit(0);
      for (int p = 0; p < 12; p++) warm_pair(p, 2 * p, 2 * p + 1, 1000 + 10 * p, 1200, 4);
      push_fend(1'b1, 0);
      wait_idle();
      for (int distance = 1; distance <= LATENCY + 3; distance++) begin
        for (int rep = 0; rep < 4; rep++) begin
          int jump;
          jump = (rep == 3) ? 400 : int'($urandom_range(60)) - 30;
          stalls_before = stalls_seen;
          push_upd(0, rep % 2, quote_of(rep % 2, 1000 + jump, 1002 + jump), 1'b1, 0);
          for (int f = 1; f < distance; f++) begin
            push_upd(1 + (f % 11), f % 2, quote_of(f, 900 + f, 905 + f), 1'b1, 0);
          end
          push_upd(0, !(rep % 2), quote_of(!(rep % 2), 1190 - jump, 1196 - jump), rep != 1, 0);
          push_upd(0, rep % 2, quote_of(rep % 2, 1010 + jump, 1014 + jump), 1'b1, 0);
          push_fend(rep != 2, 0);
          wait_idle();
          check_forward_stalls("distance", distance, stalls_before);
        end
      end
    end
  endtask

  // Line-rate BBO traffic: a message every 8 cycles, four pairs per instrument
  task automatic test_line_rate();
    int unsigned stalls_before;
    int unsigned slot_pairs[64][4];
    int unsigned pair_legs[64][2];
    int mids[64];
    for (int p = 0; p < 64; p++) begin
      pair_legs[p][0] = p % 32;
      pair_legs[p][1] = (p + 1 + p / 32 * 2) % 32;
      set_pair(64 + p, 4096, K_MIN + p % 15, 50 * 256, 4, 2 * 256, 100, 1'b1);
    end
    for (int s = 0; s < 32; s++) begin
      int n;
      n = 0;
      mids[s] = 5000;
      for (int p = 0; p < 64; p++) begin
        for (int leg = 0; leg < 2; leg++) begin
          if (pair_legs[p][leg] == s && n < 4) begin
            slot_pairs[s][n] = p;
            n++;
          end
        end
      end
      check(n == 4, "line-rate fan-out map");
    end
    push_commit(0);
    wait_idle();
    stalls_before = stalls_seen;
    for (int frame = 0; frame < 12; frame++) begin
      for (int msg = 0; msg < 40; msg++) begin
        int s;
        s = $urandom_range(31);
        mids[s] += int'($urandom_range(16)) - 8;
        for (int lane = 0; lane < 4; lane++) begin
          int unsigned p;
          p = slot_pairs[s][lane];
          push_upd(64 + p, pair_legs[p][1] == s, quote_of(s, mids[s] - 2, mids[s] + 2), 1'b1,
                   (lane == 0 && msg > 0) ? 4 : 0);
        end
      end
      push_fend(frame % 4 != 3, 0);
      if (frame % 3 == 0) push_commit(0);
    end
    wait_idle();
    check(stalls_seen == stalls_before, $sformatf(
          "line-rate traffic stalled %0d cycles", stalls_seen - stalls_before));
  endtask

  // Timed streams
  function automatic void note(ref stream_item_t items[$], input pk_kind_e kind,
                               input int unsigned pair, input bit good);
    items.push_back('{seq: next_seq - 1, kind: kind, pair: pair_t'(pair), good: good});
  endfunction

  function automatic void start_timing();
    arrived_at.delete();
    issued_at.delete();
    skid_peak = 0;
    timing_on = 1'b1;
  endfunction

  // Arrival and issue cycles of a stream sent back to back to an idle
  // estimator by a book that holds every credit. A token arrives a cycle after
  // the one before it, or two cycles after the token PUPD_CREDITS ahead of it
  // issued, whichever is later, because that issue frees its credit. It
  // issues no earlier than it arrives, a cycle after the token before it and
  // FWD_MIN cycles after the youngest live update of its pair. An update is no
  // longer live once the first frame end behind it was bad.
  task automatic check_stream(input string name, input stream_item_t items[$]);
    longint unsigned arrive[$];
    longint unsigned issue [$];
    streams_checked++;
    for (int i = 0; i < items.size(); i++) begin
      longint unsigned a;
      longint unsigned t;
      bit fend_seen;
      bit fend_good;
      if (!arrived_at.exists(items[i].seq) || !issued_at.exists(items[i].seq)) begin
        fail($sformatf("%s: token %0d (seq %0d) never issued", name, i, items[i].seq));
        return;
      end
      a = (i == 0) ? arrived_at[items[0].seq] : arrive[i-1] + 1;
      if (i >= PUPD_CREDITS && issue[i-PUPD_CREDITS] + 2 > a) a = issue[i-PUPD_CREDITS] + 2;
      t = a;
      if (i > 0 && issue[i-1] + 1 > t) t = issue[i-1] + 1;
      fend_seen = 1'b0;
      fend_good = 1'b1;
      for (int j = i - 1; j >= 0 && items[i].kind == PK_UPD; j--) begin
        if (items[j].kind == PK_FRAME_END) begin
          fend_seen = 1'b1;
          fend_good = items[j].good;
        end else if (items[j].kind == PK_UPD && items[j].pair == items[i].pair &&
                     !(fend_seen && !fend_good)) begin
          if (issue[j] + FWD_MIN > t) t = issue[j] + FWD_MIN;
          break;
        end
      end
      arrive.push_back(a);
      issue.push_back(t);
      check(arrived_at[items[i].seq] == a && issued_at[items[i].seq] == t, $sformatf(
            "%s: token %0d %s arrived at +%0d and issued at +%0d, expected +%0d and +%0d",
            name,
            i,
            items[i].kind.name(),
            arrived_at[items[i].seq] - arrive[0],
            issued_at[items[i].seq] - arrive[0],
            a - arrive[0],
            t - arrive[0]
            ));
    end
  endtask

  // Four fan-out lanes on consecutive cycles right behind a commit token,
  // message after message with the tables changing at each commit. The stream
  // must carry one token a cycle and every token must issue as it arrives.
  task automatic test_stream_lanes();
    stream_item_t items[$];
    longint unsigned first;
    for (int lane = 0; lane < 4; lane++) begin
      set_pair(232 + lane, 4096 + 256 * lane, 3 + lane, 50 * 256, 2, 2 * 256, 100, 1'b1);
    end
    push_commit(0);
    for (int lane = 0; lane < 4; lane++) begin
      warm_pair(232 + lane, 50, 51 + lane, 3000, 3000 - 100 * lane, 6);
    end
    push_fend(1'b1, 0);
    wait_idle();

    start_timing();
    for (int msg = 0; msg < 4; msg++) begin
      for (int lane = 0; lane < 4; lane++) begin
        set_pair(232 + lane, 4096 + 256 * lane, 2 + (msg + lane) % 6, 50 * 256, 2, (2 + msg) * 256,
                 100 - 10 * msg, 1'b0);
      end
      push_commit(0);
      note(items, PK_COMMIT, 0, 1'b1);
      for (int lane = 0; lane < 4; lane++) begin
        push_upd(232 + lane, 1'b0, quote_of(50, 2990 + 9 * msg, 3002 + 9 * msg), 1'b1, 0);
        note(items, PK_UPD, 232 + lane, 1'b1);
      end
      push_fend(1'b1, 0);
      note(items, PK_FRAME_END, 0, 1'b1);
    end
    wait_idle();
    timing_on = 1'b0;

    check_stream("lanes behind a commit", items);
    first = arrived_at.exists(items[0].seq) ? arrived_at[items[0].seq] : 0;
    foreach (items[i]) begin
      if (arrived_at.exists(items[i].seq) && issued_at.exists(items[i].seq)) begin
        check(arrived_at[items[i].seq] == first + i && issued_at[items[i].seq] == first + i,
              $sformatf(
              "lanes behind a commit: token %0d arrived at +%0d, issued at +%0d",
              i,
              arrived_at[items[i].seq] - first,
              issued_at[items[i].seq] - first
              ));
      end
    end
  endtask

  // Three updates of one pair a cycle apart, then a frame end and a commit
  // token. The second and third wait on the scoreboard, the book spends the
  // credits as they come back, and the commit token arrives while the skid
  // still holds the third update and the frame end, which fills it. Tokens
  // behind the commit must see the new tables, and those in the skid the old.
  task automatic test_stream_skid();
    stream_item_t items[$];
    int unsigned p;
    int unsigned commits_before;
    p = 240;
    set_pair(p, 4096, 4, 50 * 256, 2, 2 * 256, 100, 1'b1);
    push_commit(0);
    warm_pair(p, 60, 61, 3000, 3000, 8);
    push_fend(1'b1, 0);
    wait_idle();

    for (int round = 0; round < 2; round++) begin
      items.delete();
      start_timing();
      commits_before = commits_checked;
      set_pair(p, 4096, 6 + 4 * round, 50 * 256, 2, (3 + round) * 256, 90, 1'b0);
      for (int i = 0; i < 3; i++) begin
        push_upd(p, 1'(i % 2), quote_of(60 + i % 2, 2990 + 7 * i, 3010 + 7 * i), 1'b1, 0);
        note(items, PK_UPD, p, 1'b1);
      end
      push_fend(round == 0, 0);
      note(items, PK_FRAME_END, 0, round == 0);
      push_commit(0);
      note(items, PK_COMMIT, 0, 1'b1);
      push_upd(p, 1'b1, quote_of(61, 2980, 3020), 1'b1, 0);
      note(items, PK_UPD, p, 1'b1);
      for (int lane = 0; lane < 3; lane++) begin
        push_upd(241 + lane, 1'b0, quote_of(62, 2000, 2002), 1'b1, 0);
        note(items, PK_UPD, 241 + lane, 1'b1);
      end
      push_fend(1'b1, 0);
      note(items, PK_FRAME_END, 0, 1'b1);
      wait_idle();
      timing_on = 1'b0;

      check_stream($sformatf("three close updates, round %0d", round), items);
      check(skid_peak == PUPD_CREDITS, $sformatf(
            "three close updates, round %0d: at most %0d tokens waited, expected a full skid of %0d",
            round,
            skid_peak,
            PUPD_CREDITS
            ));
      check(commits_checked == commits_before + 1, $sformatf(
            "three close updates, round %0d: %0d commits left with their strobes",
            round,
            commits_checked - commits_before
            ));
    end
  endtask

  // Random traffic with frames, verdicts, commits and extreme values
  task automatic test_random(input int unsigned tokens, input int unsigned num_pairs,
                             input bit extreme, input int unsigned reset_at);
    int mids[16];
    int unsigned issued;
    for (int i = 0; i < 16; i++) mids[i] = 10000 + 100 * i;
    issued = 0;
    while (issued < tokens) begin
      int unsigned roll;
      roll = $urandom_range(99);
      if (roll < 4) begin
        push_fend($urandom_range(3) != 0, $urandom_range(2));
      end else if (roll < 6) begin
        for (int c = 0; c < 3; c++) begin
          int unsigned p;
          p = $urandom_range(num_pairs - 1);
          set_pair(p, ($urandom_range(1
                   ) == 0) ? int'(shadow.est[p].beta) : extreme ? int'($urandom_range(65535
                   )) - 32768 : 2048 + int'($urandom_range(4096)), $urandom_range(K_MAX, K_MIN),
                   $urandom_range(2000) * 256, $urandom_range(6), $urandom_range(6 * 256),
                   $urandom_range(256), $urandom_range(2) == 0);
        end
        push_commit($urandom_range(1));
      end else begin
        int unsigned p;
        bit leg_b;
        int s;
        int half;
        p = $urandom_range(num_pairs - 1);
        leg_b = 1'($urandom_range(1));
        s = (p + leg_b) % 16;
        if (extreme && $urandom_range(9) == 0) begin
          push_upd(p, leg_b, quote_of(s, $urandom, $urandom), $urandom_range(9) != 0, 0);
        end else begin
          if ($urandom_range(49) == 0) mids[s] += int'($urandom_range(200_000)) - 100_000;
          else mids[s] += int'($urandom_range(40)) - 20;
          half = mids[s];
          push_upd(p, leg_b, quote_of(s, half - 1, half + 1), $urandom_range(9) != 0,
                   ($urandom_range(3) == 0) ? $urandom_range(3) : 0);
        end
      end
      issued++;
      if (reset_at != 0 && issued % reset_at == 0) begin
        repeat (drive_q.size() / 2 + 1) @(posedge clk);
        apply_reset(3);
      end
    end
    push_fend(1'b1, 0);
    wait_idle();
  endtask

  // Basket stimulus. Each entry that the basket phases drive has its leg slots
  // here, and an update carries the mask of every leg on its instrument, as
  // the book's fan-out builds it.
  function automatic leg_mask_t mask_of(input int unsigned p, input int unsigned slot);
    leg_mask_t mask;
    mask = '0;
    for (int leg = 0; leg < NUM_LEGS; leg++) begin
      if (entry_slots[p][leg] == slot_t'(slot) && (leg != LEG_C || shadow.est[p].basket)) begin
        mask[leg] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic void set_legs(input int unsigned p, input int unsigned slot_a,
                                   input int unsigned slot_b, input int unsigned slot_c);
    entry_slots[p][LEG_A] = slot_t'(slot_a);
    entry_slots[p][LEG_B] = slot_t'(slot_b);
    entry_slots[p][LEG_C] = slot_t'(slot_c);
  endfunction

  // An update of one instrument to one entry, mid = bid + ask
  function automatic void push_inst(input int unsigned p, input int unsigned slot, input int bid,
                                    input int ask, input bit tradable, input int unsigned gap);
    push_legs(p, mask_of(p, slot), entry_slots[p], quote_of(slot, bid, ask), tradable, gap);
  endfunction

  function automatic void push_leg(input int unsigned p, input int unsigned leg, input int mid,
                                   input int unsigned gap);
    push_inst(p, entry_slots[p][leg], mid / 2, mid - mid / 2, 1'b1, gap);
  endfunction

  function automatic void expect_sampled(input bit sampled);
    directed_t d;
    d = directed_none();
    d.check_sampled = 1'b1;
    d.sampled = sampled;
    expect_directed(next_seq, d);
  endfunction

  function automatic void expect_seed(input wide_t s, input int unsigned seed_var);
    directed_t d;
    d = directed_none();
    d.check_sampled = 1'b1;
    d.sampled = 1'b1;
    d.check_sig = 1'b1;
    d.sig = SIG_NONE;
    d.check_state = 1'b1;
    d.mu = s <<< 12;
    d.v = wide_t'(seed_var) <<< 16;
    d.w = 0;
    expect_directed(next_seq, d);
  endfunction

  // The state after a seed at S_LOW with a variance of 256 and one sample at
  // S_HIGH, with k = 2
  function automatic void expect_swing();
    directed_t d;
    wide_t dev_max;
    dev_max = (wide_t'(1) <<< 27) - 1;
    d = directed_none();
    d.check_sampled = 1'b1;
    d.sampled = 1'b1;
    d.check_state = 1'b1;
    d.mu = (S_LOW <<< 12) + (((S_HIGH - S_LOW) <<< 12) >>> 2);
    d.v = (wide_t'(256) <<< 16) + ((dev_max * dev_max - (wide_t'(256) <<< 16)) >>> 2);
    d.w = 1;
    expect_directed(next_seq, d);
  endfunction

  // A new leg's mid is never read before it arrives: no sample after a
  // generation change until every leg of the entry has delivered again
  task automatic test_basket_reseed();
    int unsigned p;
    p = 180;
    set_legs(p, 70, 71, 72);
    set_entry(p, 1'b0, 4096, 0, 4, 4 * 256, 2, 4 * 256, 64, 1'b1);
    push_commit(0);
    for (int i = 0; i < 6; i++) begin
      push_leg(p, LEG_A, 500 + i % 2, 0);
      push_leg(p, LEG_B, 500, 0);
    end
    push_fend(1'b1, 0);

    // Pair to basket. Leg c has traded all along but never reached the entry.
    set_entry(p, 1'b1, 8192, -4096, 4, 4 * 256, 2, 4 * 256, 64, 1'b1);
    push_commit(2);
    expect_sampled(1'b0);
    push_leg(p, LEG_A, 1100, 0);
    expect_sampled(1'b0);
    push_leg(p, LEG_B, 550, 0);
    expect_sampled(1'b0);
    push_leg(p, LEG_A, 1100, 3);
    expect_seed((wide_t'(1100) <<< 12) - 8192 * 550 + 4096 * 500, 4 * 256);
    push_leg(p, LEG_C, 500, 0);
    expect_sampled(1'b1);
    push_leg(p, LEG_B, 560, 0);
    push_fend(1'b1, 0);

    // Only beta_c changes
    set_entry(p, 1'b1, 8192, -2048, 4, 4 * 256, 2, 4 * 256, 64, 1'b0);
    push_commit(1);
    expect_sampled(1'b0);
    push_leg(p, LEG_C, 520, 0);
    expect_sampled(1'b0);
    push_leg(p, LEG_B, 560, 0);
    expect_seed((wide_t'(1100) <<< 12) - 8192 * 560 + 2048 * 520, 4 * 256);
    push_leg(p, LEG_A, 1100, 0);
    push_fend(1'b1, 0);

    // A change of beta_b whose reseed falls in a bad frame is redone
    set_entry(p, 1'b1, 6144, -2048, 4, 4 * 256, 2, 4 * 256, 64, 1'b0);
    push_commit(0);
    expect_sampled(1'b0);
    push_leg(p, LEG_A, 1000, 0);
    expect_sampled(1'b0);
    push_leg(p, LEG_B, 600, 0);
    expect_sampled(1'b1);
    push_leg(p, LEG_C, 540, 0);
    push_fend(1'b0, 0);
    expect_sampled(1'b0);
    push_leg(p, LEG_C, 530, 0);
    expect_sampled(1'b0);
    push_leg(p, LEG_A, 1010, 0);
    expect_seed((wide_t'(1010) <<< 12) - 6144 * 600 + 2048 * 530, 4 * 256);
    push_leg(p, LEG_B, 600, 0);
    push_fend(1'b1, 0);

    // Basket back to a pair, beta_c left set: leg c takes no part
    set_entry(p, 1'b0, 4096, -2048, 4, 4 * 256, 2, 4 * 256, 64, 1'b1);
    push_commit(0);
    expect_sampled(1'b0);
    push_leg(p, LEG_A, 900, 0);
    expect_seed((wide_t'(900) <<< 12) - 4096 * 610, 4 * 256);
    push_leg(p, LEG_B, 610, 0);
    push_fend(1'b1, 0);

    // And a basket again on the same legs: the stored leg-c quote is stale
    set_entry(p, 1'b1, 4096, 4096, 4, 4 * 256, 2, 4 * 256, 64, 1'b1);
    push_commit(0);
    expect_sampled(1'b0);
    push_leg(p, LEG_B, 620, 0);
    expect_sampled(1'b0);
    push_leg(p, LEG_A, 920, 0);
    expect_seed((wide_t'(920) <<< 12) - 4096 * 620 - 4096 * 100, 4 * 256);
    push_leg(p, LEG_C, 100, 0);
    push_fend(1'b1, 0);
    wait_idle();
  endtask

  // Two or three legs on one instrument: one update writes every leg of its
  // mask and is one sample. The last entry is a pair whose update names both
  // legs, which the book does not send (it names leg a alone there), but the
  // estimator must take as it takes any mask, and it has a beta_c to ignore.
  task automatic test_basket_same_inst();
    int unsigned entries[5];
    int beta_b[5];
    int beta_c[5];
    int shared[5];
    int other[5];
    entries = '{185, 186, 187, 188, 189};
    beta_b  = '{4096, 6144, 2048, 4096, 3072};
    beta_c  = '{2048, -4096, -1024, -2048, 4096};
    set_legs(185, 80, 81, 80);
    set_legs(186, 82, 83, 83);
    set_legs(187, 84, 84, 85);
    set_legs(188, 86, 86, 86);
    set_legs(189, 87, 87, 88);
    shared = '{80, 83, 84, 86, 87};
    other  = '{81, 82, 85, -1, -1};
    foreach (entries[i]) begin
      set_entry(entries[i], i < 4, beta_b[i], beta_c[i], 3, 64 * 256, 2, 4 * 256, 100, 1'b1);
    end
    push_commit(0);
    foreach (entries[i]) begin
      wide_t m_shared;
      wide_t m_other;
      wide_t s;
      int unsigned p;
      p = entries[i];
      m_shared = 3000;
      m_other = 2000;
      if (other[i] >= 0) begin
        expect_sampled(1'b0);
        push_inst(p, other[i], 1000, 1000, 1'b1, 0);
      end
      case (i)
        0: s = (m_shared <<< 12) - beta_b[i] * m_other - beta_c[i] * m_shared;
        1: s = (m_other <<< 12) - beta_b[i] * m_shared - beta_c[i] * m_shared;
        2: s = (m_shared <<< 12) - beta_b[i] * m_shared - beta_c[i] * m_other;
        3: s = (m_shared <<< 12) - beta_b[i] * m_shared - beta_c[i] * m_shared;
        default: s = (m_shared <<< 12) - beta_b[i] * m_shared;
      endcase
      expect_seed(s, 64 * 256);
      push_inst(p, shared[i], 1500, 1500, 1'b1, 0);
    end
    for (int round = 0; round < 24; round++) begin
      foreach (entries[i]) begin
        int noise;
        noise = int'($urandom_range(80)) - 40;
        expect_sampled(1'b1);
        if (other[i] >= 0 && round % 3 == 2) begin
          push_inst(entries[i], other[i], 1000 + noise, 1000 - noise / 2, 1'b1, 0);
        end else begin
          push_inst(entries[i], shared[i], 1500 + noise, 1500 + noise / 3, 1'b1, 0);
        end
      end
      if (round % 8 == 7) push_fend(round != 15, 0);
    end
    push_fend(1'b1, 0);
    wait_idle();
  endtask

  // The widest spreads and deviations a basket can make, and the saturation
  // limit of d reached through leg b and leg c
  task automatic test_basket_extremes();
    int unsigned saturated_before;
    int steps[6];
    int unsigned p;
    steps = '{134217727, 134217728, 134217729, -134217727, -134217728, -134217729};
    saturated_before = basket_saturated_count;
    p = 190;
    set_legs(p, 90, 91, 92);
    foreach (steps[i]) begin
      for (int leg = LEG_B; leg <= LEG_C; leg++) begin
        // beta of -2^-12 on the moving leg, so d follows its mid one to one
        set_entry(p, 1'b1, (leg == LEG_B) ? -1 : 4096, (leg == LEG_C) ? -1 : 4096, 2, 256, 0, 512,
                  1, 1'b1);
        push_commit(0);
        push_leg(p, LEG_B, 0, 0);
        push_leg(p, LEG_C, 0, 0);
        expect_seed(0, 256);
        push_leg(p, LEG_A, 0, 0);
        push_leg(p, leg, steps[i], 0);
        push_leg(p, leg, 0, 0);
        push_fend(1'b1, 0);
      end
    end
    wait_idle();
    check(basket_saturated_count - saturated_before == 8, $sformatf(
          "basket saturation limit: %0d saturated deviations, expected 8",
          basket_saturated_count - saturated_before
          ));

    // Every leg at the price limits with both hedge ratios at -8.0. All three
    // legs on one instrument swing s across its whole range in one update.
    p = 191;
    set_legs(p, 93, 93, 93);
    set_entry(p, 1'b1, -32768, -32768, 2, 256, 0, 512, 1, 1'b1);
    push_commit(0);
    expect_seed(S_LOW, 256);
    push_inst(p, 93, -32'sd2147483648, -32'sd2147483648, 1'b1, 0);
    expect_swing();
    push_inst(p, 93, 32'sd2147483647, 32'sd2147483647, 1'b1, 0);
    push_inst(p, 93, -32'sd2147483648, -32'sd2147483648, 1'b1, 0);
    push_fend(1'b1, 0);

    // The same range reached one leg at a time
    p = 192;
    set_legs(p, 94, 95, 96);
    set_entry(p, 1'b1, -32768, -32768, 16, 256, 0, 512, 1, 1'b1);
    push_commit(0);
    for (int round = 0; round < 4; round++) begin
      for (int leg = 0; leg < NUM_LEGS; leg++) begin
        push_inst(p, 94 + leg, (round % 2) ? 32'sd2147483647 : -32'sd2147483648,
                  (round % 2) ? 32'sd2147483647 : -32'sd2147483648, 1'b1, 0);
      end
    end
    push_fend(1'b1, 0);
    wait_idle();
    check(S_LOW == s_min && S_HIGH == s_max, $sformatf(
          "spread range seen [%0d, %0d], expected [%0d, %0d]", s_min, s_max, S_LOW, S_HIGH));
  endtask

  // Same-entry basket updates at every distance through the pipeline and
  // past it, leg after leg, so that both stored products are forwarded.
  // With weighted set a pair (entry 0) and a basket (entry 13) take the
  // patterns, plain and weighted entries lie in between, and after every
  // pattern a lone update of leg b samples with the stored leg a mid, so a
  // bad frame that left its own leg a mid behind is caught.
  task automatic test_basket_distance(input bit weighted);
    string name;
    int unsigned entries;
    int unsigned slot_base;
    name = weighted ? "weighted distance" : "basket distance";
    entries = weighted ? 14 : 13;
    slot_base = weighted ? 500 : 0;
    for (int k = K_MIN; k <= K_MAX; k += 7) begin
      for (int p = 0; p < entries; p++) begin
        if (p == 12) set_legs(p, slot_base + 36, slot_base + 37, slot_base + 37);
        else set_legs(p, slot_base + 3 * p, slot_base + 3 * p + 1, slot_base + 3 * p + 2);
        set_entry(p, !weighted || p >= 12 || p % 3 == 1, 3072 + 512 * p + weighted,
                  -2048 - 256 * p + weighted, k, 100 * 256, 0, 2 * 256, 128, 1'b1);
        set_weighted(p, weighted && (p == 0 || p >= 12 || p % 2 == 1));
      end
      push_commit(0);
      for (int p = 0; p < entries; p++) begin
        for (int i = 0; i < 6; i++) begin
          if (weighted) push_wleg(p, i % (shadow.est[p].basket ? 3 : 2), 3000 + p, 0);
          else push_leg(p, i % 3, 3000 + 10 * p + i, 0);
        end
      end
      push_fend(1'b1, 0);
      wait_idle();
      for (int distance = 1; distance <= LATENCY + 3; distance++) begin
        for (int rep = 0; rep < 8; rep++) begin
          int jump;
          int unsigned p;
          int unsigned legs;
          int unsigned first;
          int unsigned second;
          bit good;
          jump = (rep == 3) ? 400 : int'($urandom_range(60)) - 30;
          // Entry 12 has legs b and c on one instrument
          p = (rep >= 6) ? 12 : (weighted && rep >= 3) ? 13 : 0;
          legs = shadow.est[p].basket ? 3 : 2;
          first = rep % legs;
          second = (rep + 1) % legs;
          if (p == 12) begin
            first  = (rep == 6) ? LEG_A : LEG_B;
            second = (rep == 6) ? LEG_B : LEG_A;
          end
          good = weighted ? rep % 3 != 2 : rep != 2;
          distance_pattern(name, p, first, second, distance, jump, good, weighted);
          if (weighted) begin
            push_wleg(p, LEG_B, 3005, 0);
            push_fend(1'b1, 0);
            wait_idle();
          end
        end
      end
    end
  endtask

  // Line-rate BBO traffic over pairs and baskets together: a message every 8
  // cycles, its four fan-out updates on consecutive cycles, every instrument a
  // leg of three baskets and one pair. With weighted set every entry takes the
  // weighted mid and the ratios are odd.
  task automatic test_mixed_line_rate(input bit weighted, input int unsigned slot_base);
    string name;
    int unsigned stalls_before;
    int unsigned inst_entries[32][4];
    int center[32];
    name = weighted ? "weighted line-rate" : "mixed line-rate";
    for (int p = 0; p < 32; p++) begin
      set_legs(p, slot_base + p, slot_base + (p + 1) % 32, slot_base + (p + 3) % 32);
      set_entry(p, 1'b1, 4096 + 64 * p + weighted, -2048 + 128 * p + weighted, K_MIN + p % 15,
                50 * 256, 4, 2 * 256, 100, 1'b1);
      set_weighted(p, weighted);
    end
    for (int q = 0; q < 16; q++) begin
      set_legs(32 + q, slot_base + 2 * q, slot_base + 1 + 2 * q, slot_base + (2 * q + 7) % 32);
      set_entry(32 + q, 1'b0, 4096 - 128 * q + weighted, 4096, K_MIN + q % 15, 50 * 256, 4,
                2 * 256, 100, 1'b1);
      set_weighted(32 + q, weighted);
    end
    for (int s = 0; s < 32; s++) begin
      int n;
      n = 0;
      center[s] = 5000 + 10 * s;
      for (int p = 0; p < 48; p++) begin
        if (mask_of(p, slot_base + s) != '0) begin
          if (n < 4) inst_entries[s][n] = p;
          n++;
        end
      end
      check(n == 4, $sformatf("%s fan-out map: instrument %0d in %0d entries", name, s, n));
    end
    push_commit(0);
    wait_idle();
    stalls_before = stalls_seen;
    for (int frame = 0; frame < 12; frame++) begin
      for (int msg = 0; msg < 40; msg++) begin
        int s;
        s = $urandom_range(31);
        center[s] += int'($urandom_range(16)) - 8;
        if (weighted) move_inst(slot_base + s, center[s], 4);
        else set_bbo(slot_base + s, center[s] - 2, center[s] + 2, 1, 1);
        for (int lane = 0; lane < 4; lane++) begin
          push_bbo(inst_entries[s][lane], slot_base + s, 1'b1, (lane == 0 && msg > 0) ? 4 : 0);
        end
      end
      push_fend(frame % 4 != 3, 0);
      if (frame % 3 == 0) begin
        for (int p = 0; p < 48; p++) begin
          set_entry(p, shadow.est[p].basket, int'($signed(shadow.est[p].beta)), int'($signed(
                    shadow.est[p].beta_c)), K_MIN + (p + frame) % 15, 50 * 256, 4,
                    (2 + frame % 3) * 256, 100, 1'b0);
        end
        push_commit(0);
      end
    end
    wait_idle();
    check(stalls_seen == stalls_before, $sformatf(
          "%s traffic stalled %0d cycles", name, stalls_seen - stalls_before));
  endtask

  // Random pairs and baskets with frames, verdicts and commits that change
  // leg counts, legs and both hedge ratios, and extreme values. With weighted
  // set, plain and weighted entries share the instruments and commits also
  // change the kind.
  task automatic test_random_baskets(input int unsigned tokens, input bit extreme,
                                     input int unsigned reset_at, input bit weighted,
                                     input int unsigned slot_base);
    int center[16];
    int unsigned issued;
    for (int i = 0; i < 16; i++) begin
      center[i] = 10000 + 100 * i;
      if (weighted) move_inst(slot_base + i, center[i], 4);
    end
    for (int p = 0; p < 12; p++) begin
      // Entries 0 and 1 have two legs on one instrument while they are baskets
      set_legs(p, slot_base + p % 16, slot_base + (p + 5) % 16,
               slot_base + ((p == 0) ? 0 : (p == 1) ? 6 : (p + 9) % 16));
      set_entry(p, p % 3 != 0, 4096 + weighted, -2048 + weighted, K_MIN + p, 200 * 256, 2, 3 * 256,
                64, 1'b1);
      set_weighted(p, weighted && p % 2 == 0);
    end
    push_commit(0);
    issued = 0;
    while (issued < tokens) begin
      int unsigned roll;
      roll = $urandom_range(99);
      if (roll < 4) begin
        push_fend($urandom_range(3) != 0, $urandom_range(2));
      end else if (roll < 6) begin
        for (int c = 0; c < 3; c++) begin
          int unsigned p;
          bit structural;
          bit basket;
          int beta_b;
          int beta_c;
          int unsigned k;
          int unsigned seed_var;
          p = $urandom_range(11);
          structural = $urandom_range(2) == 0;
          if (structural && $urandom_range(1) == 0) begin
            set_legs(p, slot_base + $urandom_range(15), slot_base + $urandom_range(15),
                     slot_base + $urandom_range(15));
          end
          basket = structural ? 1'($urandom_range(1)) : shadow.est[p].basket;
          beta_b = int'($signed(shadow.est[p].beta));
          beta_c = int'($signed(shadow.est[p].beta_c));
          if ($urandom_range(1) == 0) begin
            beta_b = extreme ? int'($urandom_range(65535)) - 32768 :
                2048 + int'($urandom_range(4096));
          end
          if ($urandom_range(1) == 0) begin
            beta_c = extreme ? int'($urandom_range(65535)) - 32768 :
                int'($urandom_range(8192)) - 4096;
          end
          k = $urandom_range(K_MAX, K_MIN);
          seed_var = $urandom_range(2000) * 256;
          set_entry(p, basket, beta_b, beta_c, k, seed_var, $urandom_range(6), $urandom_range(
                    6 * 256), $urandom_range(256), structural);
          if (weighted && $urandom_range(2) == 0) set_weighted(p, !shadow_weighted[p]);
        end
        push_commit($urandom_range(1));
      end else begin
        int unsigned p;
        int unsigned leg;
        int s;
        p   = $urandom_range(11);
        leg = $urandom_range(shadow.est[p].basket ? 2 : 1);
        s   = entry_slots[p][leg] - slot_base;
        if (extreme && $urandom_range(9) == 0) begin
          int a;
          int b;
          a = $urandom;
          b = $urandom;
          // Crossed quotes only where no weighted mid is taken
          if (weighted) begin
            set_bbo(slot_base + s, (a < b) ? a : b, (a < b) ? b : a, random_qty(), random_qty());
          end else begin
            set_bbo(slot_base + s, a, b, 1, 1);
          end
        end else begin
          if ($urandom_range(49) == 0) center[s] += int'($urandom_range(200_000)) - 100_000;
          else center[s] += int'($urandom_range(40)) - 20;
          if (weighted) move_inst(slot_base + s, center[s], ($urandom_range(7) == 0) ? 5000 : 4);
          else set_bbo(slot_base + s, center[s] - 1, center[s] + 1, 1, 1);
        end
        push_bbo(p, slot_base + s, $urandom_range(9) != 0, ($urandom_range(3) == 0) ?
                 $urandom_range(3) : 0);
      end
      issued++;
      if (reset_at != 0 && issued % reset_at == 0) begin
        repeat (drive_q.size() / 2 + 1) @(posedge clk);
        apply_reset(3);
      end
    end
    push_fend(1'b1, 0);
    wait_idle();
  endtask

  // Weighted mids: the weight and mid of a BBO, written from the specification
  function automatic longint recip_of(input int index);
    longint divisor;
    divisor = 2 * longint'(index) + 1;
    return ((longint'(1) << 25) + divisor) / (2 * divisor);
  endfunction

  // u before its clamp
  function automatic longint weight_raw(input bbo_qty_t bq, input bbo_qty_t aq);
    longint sum;
    longint diff;
    longint sn;
    longint dn;
    bbo_qty_t both;
    int lead;
    int shift;
    sum = longint'({32'd0, bq}) + longint'({32'd0, aq});
    diff = longint'({32'd0, bq}) - longint'({32'd0, aq});
    both = bq | aq;
    lead = 0;
    for (int b = 0; b < BBO_QTY_W; b++) if (both[b]) lead = b;
    shift = lead - 12;
    if (shift >= 0) begin
      sn = sum >> shift;
      dn = diff >>> shift;
    end else begin
      sn = sum << -shift;
      dn = diff <<< -shift;
    end
    return (dn * recip_of(int'(sn >> 3)) + (longint'(1) << 13)) >>> 14;
  endfunction

  function automatic int weight_of(input bbo_qty_t bq, input bbo_qty_t aq);
    longint u;
    u = weight_raw(bq, aq);
    if (u > 4096) u = 4096;
    if (u < -4096) u = -4096;
    return int'(u);
  endfunction

  function automatic longint wmid_of(input int bid, input int ask, input int u);
    return ((longint'(bid) + longint'(ask)) <<< MID_FRAC) + (longint'(ask) - longint'(bid)) * u;
  endfunction

  // Two vectors that add up to m modulo 2^45. The book is free to choose
  // them, so we vary the split: a carry-save form of the three addends, a
  // random first vector, all in one vector, and vectors of large opposite value.
  function automatic mid_vec_t split_mid(input longint m, input int bid, input int ask,
                                         input int u, input int unsigned mode);
    mid_vec_t vec;
    wmid_t bid_term;
    wmid_t ask_term;
    wmid_t row;
    wmid_t first;
    bid_term = wmid_t'(longint'(bid) <<< MID_FRAC);
    ask_term = wmid_t'(longint'(ask) <<< MID_FRAC);
    row = wmid_t'((longint'(ask) - longint'(bid)) * u);
    case (mode)
      0: first = bid_term ^ ask_term ^ row;
      1: first = wmid_t'({$urandom, $urandom});
      2: first = wmid_t'(m);
      3: first = '0;
      4: first = wmid_t'((longint'(1) << (WMID_W - 1)) - 1 - $urandom_range(4095));
      default: first = wmid_t'(-(longint'(1) << (WMID_W - 1)) + $urandom_range(4095));
    endcase
    vec[0] = first;
    if (mode == 0) vec[1] = ((bid_term & ask_term) | (bid_term & row) | (ask_term & row)) << 1;
    else vec[1] = wmid_t'(m) - first;
    split_count[mode]++;
    if (longint'(vec[0]) + longint'(vec[1]) != m) wrapped_vectors++;
    return vec;
  endfunction

  function automatic bbo_qty_t random_qty();
    bbo_qty_t q;
    case ($urandom_range(9))
      0: q = 1;
      1: q = '1;
      default: begin
        q = $urandom >> $urandom_range(31);
        if (q == 0) q = 1;
      end
    endcase
    return q;
  endfunction

  function automatic void set_weighted(input int unsigned p, input bit weighted);
    // Structural, like the hedge ratios
    if (shadow_weighted[p] != weighted) shadow.est[p].gen = shadow.est[p].gen + 1'b1;
    shadow_weighted[p] = weighted;
  endfunction

  // New BBO of an instrument, centred on a price in ticks
  function automatic void move_inst(input int unsigned slot, input int center,
                                    input int unsigned spread_max);
    int spread;
    spread = $urandom_range(spread_max);
    inst_bid[slot] = center - spread / 2;
    inst_ask[slot] = inst_bid[slot] + spread;
    inst_bq[slot] = random_qty();
    inst_aq[slot] = random_qty();
  endfunction

  function automatic void set_bbo(input int unsigned slot, input int bid, input int ask,
                                  input bbo_qty_t bq, input bbo_qty_t aq);
    inst_bid[slot] = bid;
    inst_ask[slot] = ask;
    inst_bq[slot]  = bq;
    inst_aq[slot]  = aq;
  endfunction

  // The instrument's last BBO to one entry, with the mid of the entry's kind
  function automatic void push_bbo(input int unsigned p, input int unsigned slot, input bit tradable,
                                   input int unsigned gap);
    mid_vec_t vec;
    int u;
    longint m;
    if (entry_weighted[p]) begin
      u = weight_of(inst_bq[slot], inst_aq[slot]);
      m = wmid_of(inst_bid[slot], inst_ask[slot], u);
      vec = split_mid(m, inst_bid[slot], inst_ask[slot], u, $urandom_range(SPLIT_MODES - 1));
      check(wmid_t'(vec[0] + vec[1]) == wmid_t'(m), "mid vectors do not add up to the weighted mid");
      $fdisplay(wmid_fd, "%0d %0d %0d %0d %0d %0d", inst_bid[slot], inst_ask[slot], inst_bq[slot],
                inst_aq[slot], u, m);
      wmid_count++;
    end else begin
      vec = plain_vec(inst_bid[slot], inst_ask[slot]);
    end
    push_vec(p, mask_of(p, slot), entry_slots[p], quote_of(slot, inst_bid[slot], inst_ask[slot]),
             vec, entry_weighted[p], tradable, gap);
  endfunction

  function automatic void push_wleg(input int unsigned p, input int unsigned leg, input int center,
                                    input int unsigned gap);
    move_inst(entry_slots[p][leg], center, 8);
    push_bbo(p, entry_slots[p][leg], 1'b1, gap);
  endfunction

  // Runs at every decay shift, each at least three time constants long, dumped
  // for the float64 comparison. Pairs take the entries from pair_first on and
  // baskets those from basket_first on, one entry a shift, and a negative
  // first leaves that kind out. Weighted quotes are mostly narrow, now and
  // then a wide one.
  task automatic test_trajectories(input int pair_first, input int basket_first,
                                   input int unsigned slot_base, input bit weighted);
    int center[2*NUM_TRAJ_PAIRS][NUM_LEGS];
    int beta_b[2*NUM_TRAJ_PAIRS];
    int beta_c[2*NUM_TRAJ_PAIRS];
    int unsigned entry[2*NUM_TRAJ_PAIRS];
    int unsigned target[2*NUM_TRAJ_PAIRS];
    int unsigned done[2*NUM_TRAJ_PAIRS];
    int unsigned pushed;
    bit more;
    traj_on = 1'b1;
    for (int i = 0; i < 2 * NUM_TRAJ_PAIRS; i++) begin
      bit basket;
      int first;
      int unsigned k;
      basket = i >= NUM_TRAJ_PAIRS;
      first = basket ? basket_first : pair_first;
      k = K_MIN + i % NUM_TRAJ_PAIRS;
      target[i] = 0;
      done[i] = 0;
      if (first >= 0) begin
        entry[i] = first + i % NUM_TRAJ_PAIRS;
        beta_b[i] = 2048 + int'($urandom_range(6144));
        beta_c[i] = basket ? int'($urandom_range(8192)) - 4096 : 0;
        if (basket && beta_c[i] == 0) beta_c[i] = -4096;
        set_legs(entry[i], slot_base + 3 * i, slot_base + 1 + 3 * i, slot_base + 2 + 3 * i);
        set_entry(entry[i], basket, beta_b[i], beta_c[i], k, 900 * 256, 16, 9 * 256, 64, 1'b1);
        set_weighted(entry[i], weighted);
        center[i][LEG_B] = 20000 + int'($urandom_range(20000));
        center[i][LEG_C] = basket ? 20000 + int'($urandom_range(20000)) : 0;
        center[i][LEG_A] = (beta_b[i] * center[i][LEG_B] + beta_c[i] * center[i][LEG_C]) / 4096 +
            300;
        target[i] = (TRAJ_SAMPLES > (3 << k)) ? TRAJ_SAMPLES : 3 << k;
      end
    end
    push_commit(0);
    for (int i = 0; i < 2 * NUM_TRAJ_PAIRS; i++) begin
      for (int leg = LEG_B; leg < ((i >= NUM_TRAJ_PAIRS) ? NUM_LEGS : LEG_C); leg++) begin
        if (target[i] > 0) begin
          if (weighted) move_inst(entry_slots[entry[i]][leg], center[i][leg], 8);
          else set_bbo(entry_slots[entry[i]][leg], center[i][leg] - 3, center[i][leg] + 3, 1, 1);
          push_bbo(entry[i], entry_slots[entry[i]][leg], 1'b1, 0);
        end
      end
    end
    pushed = 0;
    more   = 1'b1;
    while (more) begin
      more = 1'b0;
      for (int i = 0; i < 2 * NUM_TRAJ_PAIRS; i++) begin
        int unsigned leg;
        int unsigned slot;
        if (done[i] < target[i]) begin
          more = 1'b1;
          leg  = (done[i] == 0) ? LEG_A : $urandom_range((i >= NUM_TRAJ_PAIRS) ? 2 : 1);
          if (leg == LEG_A) begin
            center[i][LEG_A] = (beta_b[i] * center[i][LEG_B] + beta_c[i] * center[i][LEG_C]) / 4096 +
                300 + int'($urandom_range(120)) - 60;
          end else begin
            center[i][leg] += int'($urandom_range(20)) - 10;
          end
          slot = entry_slots[entry[i]][leg];
          if (weighted) move_inst(slot, center[i][leg], ($urandom_range(15) == 0) ? 64 : 8);
          else set_bbo(slot, center[i][leg] - 3, center[i][leg] + 3, 1, 1);
          push_bbo(entry[i], slot, 1'b1, 0);
          done[i]++;
          pushed++;
          if (pushed % 160 == 0) push_fend(1'b1, 0);
        end
      end
      // Keep the generated queue short
      while (drive_q.size() > 1000) @(posedge clk);
    end
    push_fend(1'b1, 0);
    wait_idle();
    traj_on = 1'b0;
  endtask

  function automatic void push_level(input int unsigned p, input int unsigned leg, input int level,
                                    input bit weighted);
    if (weighted) push_wleg(p, leg, level, 0);
    else push_leg(p, leg, level, 0);
  endfunction

  // Leg first of entry p, distance - 1 updates of entries 1 to 11, leg second
  // and leg first again. Basket phases give mids, weighted ones centres.
  task automatic distance_pattern(input string name, input int unsigned p,
                                  input int unsigned first, input int unsigned second,
                                  input int distance, input int jump, input bit good,
                                  input bit weighted);
    int unsigned stalls_before;
    int unsigned filler;
    stalls_before = stalls_seen;
    push_level(p, first, 3000 + jump, weighted);
    for (int f = 1; f < distance; f++) begin
      filler = 1 + (f % 11);
      push_level(filler, f % (shadow.est[filler].basket ? 3 : 2), 2900 + f, weighted);
    end
    push_level(p, second, 3020 - jump, weighted);
    push_level(p, first, 3010 + jump, weighted);
    push_fend(good, 0);
    wait_idle();
    check_forward_stalls(name, distance, stalls_before);
  endtask

  // The bench's own weight against the examples of the specification and the
  // ends of the reciprocal table
  task automatic test_weight_examples();
    check(recip_of(512) == 16368 && recip_of(2047) == 4097, "reciprocal table ends");
    check(weight_of(255, 1) == 4062, "weight of 255 to 1");
    check(wmid_of(100, 108, weight_of(255, 1)) == 884464, "weighted mid of 100/108, 255 to 1");
    check(weight_raw(1_048_574, 1) == 4097 && weight_of(1_048_574, 1) == 4096,
          "weight of 1,048,574 to 1 saturates");
    check(weight_of(1, 1_048_574) == -4096, "weight of 1 to 1,048,574 saturates");
    check(weight_of(7, 7) == 0 && weight_of('1, '1) == 0, "balanced book");
  endtask

  // Rounding ties of r(): leg b quoted 2048 ticks wide with an odd weight has
  // a mid of 4096 n + 2048, so an odd ratio puts its product exactly on a tie.
  // The seed is worked out by hand from the rule that a tie rounds up.
  function automatic bbo_qty_t odd_weight_ask(input bbo_qty_t bq);
    bbo_qty_t aq;
    aq = 1 + $urandom_range(1000);
    while (weight_of(bq, aq) % 2 == 0) aq++;
    return aq;
  endfunction

  task automatic test_weighted_ties();
    int ratios[8];
    int unsigned p;
    int unsigned tie_before[2];
    ratios = '{1, -1, 32767, -32767, 4095, -4095, 12289, -20481};
    tie_before = tie_count;
    p = 250;
    set_legs(p, 700, 701, 702);
    for (int i = 0; i < 16; i++) begin
      int base;
      int u;
      longint mid_b;
      longint n;
      int beta;
      beta = ratios[i % 8];
      base = (i < 8) ? 50_000 + int'($urandom_range(1000)) : -3_000_000 - int'($urandom_range(1000));
      set_entry(p, 1'b0, beta, 0, 2, 256, 0, 512, 1, 1'b1);
      set_weighted(p, 1'b1);
      push_commit(0);
      // Leg a with a zero mid
      set_bbo(700, 0, 0, 5, 5);
      push_bbo(p, 700, 1'b1, 0);
      set_bbo(701, base, base + 2048, 1 + $urandom_range(5000), 1);
      inst_aq[701] = odd_weight_ask(inst_bq[701]);
      u = weight_of(inst_bq[701], inst_aq[701]);
      mid_b = wmid_of(base, base + 2048, u);
      n = (mid_b - 2048) / 4096;
      check(mid_b - 4096 * n == 2048, "tie stimulus: leg b mid not on 4096 n + 2048");
      expect_seed(-(beta * n + (beta + 1) / 2), 256);
      push_bbo(p, 701, 1'b1, 0);
      // Further samples on ties, through leg b and through leg a
      for (int j = 0; j < 4; j++) begin
        set_bbo(701, base + j, base + j + 2048 * 3, 1 + $urandom_range(100_000), 1);
        inst_aq[701] = odd_weight_ask(inst_bq[701]);
        push_bbo(p, 701, 1'b1, 0);
        move_inst(700, base / 2, 8);
        push_bbo(p, 700, 1'b1, 0);
      end
      push_fend(1'b1, 0);
    end

    // Ties on leg c of a basket, leg b exact
    p = 251;
    set_legs(p, 703, 704, 705);
    for (int i = 0; i < 8; i++) begin
      set_entry(p, 1'b1, 4096, ratios[i], 3, 256, 0, 512, 1, 1'b1);
      set_weighted(p, 1'b1);
      push_commit(0);
      move_inst(703, 70_000, 8);
      push_bbo(p, 703, 1'b1, 0);
      move_inst(704, 20_000, 8);
      push_bbo(p, 704, 1'b1, 0);
      for (int j = 0; j < 6; j++) begin
        int base;
        base = (j % 2) ? 40_000 + j : -40_000 - j;
        set_bbo(705, base, base + 2048, 1 + $urandom_range(100_000), 1);
        inst_aq[705] = odd_weight_ask(inst_bq[705]);
        push_bbo(p, 705, 1'b1, 0);
      end
      push_fend(i % 4 != 3, 0);
    end
    wait_idle();
    check(tie_count[0] - tie_before[0] >= 24 && tie_count[1] - tie_before[1] >= 24, $sformatf(
          "rounding ties seen: %0d positive, %0d negative",
          tie_count[0] - tie_before[0],
          tie_count[1] - tie_before[1]
          ));
  endtask

  // Weighted mids at the price limits, with quotes the whole price range wide
  // and both ratios at their extremes
  task automatic test_weighted_extremes();
    int unsigned p;
    int extremes[4];
    extremes = '{-32768, 32767, -32767, 32766};

    // All three legs on one instrument, ratios at -8.0: a quote from the
    // lowest to the highest price with the weight saturated at -1 and at +1
    // swings s over the basket's whole range
    p = 252;
    set_legs(p, 710, 710, 710);
    set_entry(p, 1'b1, -32768, -32768, 2, 256, 0, 512, 1, 1'b1);
    set_weighted(p, 1'b1);
    push_commit(0);
    set_bbo(710, -32'sd2147483648, 32'sd2147483647, 1, 1_048_574);
    expect_seed(S_LOW, 256);
    push_bbo(p, 710, 1'b1, 0);
    set_bbo(710, -32'sd2147483648, 32'sd2147483647, 1_048_574, 1);
    expect_swing();
    push_bbo(p, 710, 1'b1, 0);
    push_fend(1'b1, 0);

    // Random quotes anywhere in the price range, with every quantity size,
    // on a weighted basket and a plain pair that share the instruments
    p = 253;
    set_legs(p, 711, 712, 713);
    set_legs(254, 712, 711, 0);
    for (int round = 0; round < 16; round++) begin
      set_entry(p, 1'b1, extremes[round % 4], extremes[(round / 4) % 4], 2 + round % 15, 256, 0,
                512, 64, 1'b1);
      set_weighted(p, 1'b1);
      set_entry(254, 1'b0, extremes[(round + 1) % 4], 0, 4, 256, 0, 512, 64, 1'b1);
      set_weighted(254, 1'b0);
      push_commit(0);
      for (int i = 0; i < 40; i++) begin
        int unsigned slot;
        int a;
        int b;
        slot = 711 + $urandom_range(2);
        a = $urandom;
        b = ($urandom_range(3) == 0) ? a : $urandom;
        if ($urandom_range(3) == 0) begin
          a = -32'sd2147483648;
          b = 32'sd2147483647;
        end
        set_bbo(slot, (a < b) ? a : b, (a < b) ? b : a, random_qty(), random_qty());
        push_bbo(p, slot, $urandom_range(3) != 0, 0);
        if (slot != 713) push_bbo(254, slot, 1'b1, 0);
      end
      push_fend(round % 5 != 4, 0);
    end
    wait_idle();
  endtask

  initial begin
    int seed;
    seed = 32'h00e5_7001;
    void'($urandom(seed));
    traj_fd = $fopen("est_traj.txt", "w");
    if (traj_fd == 0) $fatal(1, "cannot open est_traj.txt");
    wmid_fd = $fopen("est_wmid.txt", "w");
    if (wmid_fd == 0) $fatal(1, "cannot open est_wmid.txt");
    cycle = 0;
    next_seq = 1;
    checks = 0;
    errors = 0;
    epoch = '0;
    gap_left = 0;
    presenting = 1'b0;
    credits = PUPD_CREDITS;
    early_token = 1'b0;
    timing_on = 1'b0;
    skid_peak = 0;
    streams_checked = 0;
    s_min = 0;
    s_max = 0;
    weighted_sample_count = 0;
    weighted_basket_sample_count = 0;
    tie_count = '{default: 0};
    split_count = '{default: 0};
    wrapped_vectors = 0;
    wmid_count = 0;
    entry_weighted = '{default: 1'b0};
    shadow_weighted = '{default: 1'b0};
    pupd_valid <= 1'b0;
    pupd <= '0;
    shadow.est = '{default: '0};
    shadow.cmp = '{default: '0};
    default_cfg();
    active = shadow;
    model_cfg = shadow;
    model_reset();

    // Reset, with a token arriving in the first cycle after it, which must
    // wait in the skid until the estimator runs
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    push_upd(3, 1'b0, quote_of(3, 10, 12), 1'b1, 0);
    early_token = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    check(init_done === 1'b0 && pupd_valid === 1'b1 && pupd_credit === 1'b0,
          "token in the first cycle out of reset");
    @(negedge clk);
    check(init_done === 1'b1 && pupd_credit === 1'b0 && dut.issue === 1'b1,
          "waiting token issues in the second cycle out of reset");
    @(negedge clk);
    check(pupd_credit === 1'b1, "credit of the waiting token");
    push_fend(1'b1, 0);
    wait_idle();

    phase("reseed");
    test_reseed();
    phase("boundaries");
    test_boundaries();
    phase("bad frame");
    test_bad_frame();
    phase("distance");
    test_distance();
    phase("trajectories");
    test_trajectories(16, -1, 0, 1'b0);
    phase("line rate");
    test_line_rate();
    phase("random");
    test_random(6000, 6, 1'b0, 0);
    phase("random extreme");
    test_random(3000, 16, 1'b1, 0);
    phase("reset in traffic");
    test_random(3000, 8, 1'b0, 700);
    phase("lanes behind a commit");
    test_stream_lanes();
    phase("close updates in the skid");
    test_stream_skid();
    phase("basket reseed");
    test_basket_reseed();
    phase("basket legs on one instrument");
    test_basket_same_inst();
    phase("basket extremes");
    test_basket_extremes();
    phase("basket distance");
    test_basket_distance(1'b0);
    phase("basket trajectories");
    test_trajectories(-1, 150, 100, 1'b0);
    phase("mixed line rate");
    test_mixed_line_rate(1'b0, 300);
    phase("random baskets");
    test_random_baskets(6000, 1'b0, 0, 1'b0, 0);
    phase("random baskets extreme");
    test_random_baskets(3000, 1'b1, 0, 1'b0, 0);
    phase("random baskets with resets");
    test_random_baskets(3000, 1'b0, 700, 1'b0, 0);
    $display("phase weight examples at %0d", cycle);
    test_weight_examples();
    phase("weighted trajectories");
    test_trajectories(130, 230, 400, 1'b1);
    phase("weighted distance");
    test_basket_distance(1'b1);
    phase("weighted line rate");
    test_mixed_line_rate(1'b1, 600);
    phase("weighted rounding ties");
    test_weighted_ties();
    phase("weighted extremes");
    test_weighted_extremes();
    phase("random weighted");
    test_random_baskets(6000, 1'b0, 0, 1'b1, 800);
    phase("random weighted extreme");
    test_random_baskets(3000, 1'b1, 0, 1'b1, 800);
    phase("random weighted with resets");
    test_random_baskets(3000, 1'b0, 700, 1'b1, 800);

    // Coverage of the signal kinds and counters
    check(sig_count[SIG_ENTER_LONG] > 0 && sig_count[SIG_ENTER_SHORT] > 0, "entries seen");
    check(sig_count[SIG_EXIT] > 0, "exits seen");
    check(saturated_count > 0, "saturated deviations seen");
    check(basket_sample_count > 0 && basket_saturated_count > 0, $sformatf(
          "basket samples %0d, saturated %0d", basket_sample_count, basket_saturated_count));
    check(commits_checked > 0 && reads_checked > 0, $sformatf(
          "table strobes checked: %0d reads, %0d commits", reads_checked, commits_checked));
    check(skid_waits > 0, "no token waited in the skid");
    check(weighted_sample_count > 0 && weighted_basket_sample_count > 0, $sformatf(
          "weighted samples %0d, of them in baskets %0d",
          weighted_sample_count,
          weighted_basket_sample_count
          ));
    foreach (split_count[mode]) begin
      check(split_count[mode] > 0, $sformatf("mid vector split %0d never used", mode));
    end
    check(wrapped_vectors > 0, "no pair of mid vectors wrapped round 2^45");
    check(streams_checked == 3, $sformatf("%0d timed streams checked", streams_checked));
    check(stall_pulses == stalls_seen, $sformatf(
          "stall counter %0d, stalled cycles %0d", stall_pulses, stalls_seen));
    $display("samples %0d, signals none %0d long %0d short %0d exit %0d, saturated %0d, stalls %0d",
             sample_count, sig_count[SIG_NONE], sig_count[SIG_ENTER_LONG],
             sig_count[SIG_ENTER_SHORT], sig_count[SIG_EXIT], saturated_count, stalls_seen);
    $display("basket samples %0d, saturated %0d, spread range seen [%0d, %0d]",
             basket_sample_count, basket_saturated_count, s_min, s_max);
    $display("weighted samples %0d, of them in baskets %0d, weighted mids %0d, wrapped vectors %0d",
             weighted_sample_count, weighted_basket_sample_count, wmid_count, wrapped_vectors);
    $display("rounding ties %0d positive, %0d negative", tie_count[0], tie_count[1]);
    $fclose(traj_fd);
    $fclose(wmid_fd);
    check(booth_done == '1, "hedge multiplier checks unfinished");
    booth_total = 0;
    for (int unsigned i = 0; i < BOOTH_SHAPES; i++) begin
      booth_total += booth_checks[i];
      errors += booth_errors[i];
    end
    checks += booth_total;
    $display("hedge multiplier products checked %0d", booth_total);
    check(events_checked > 0, "no stage event checked");
    $display("stage events checked %0d, table reads %0d, table commits %0d, skid waits %0d",
             events_checked, reads_checked, commits_checked, skid_waits);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors > 0) $fatal(1, "estimator unit test failed");
    $finish;
  end

endmodule
