// Spread estimator. Each pair update reads the entry's state from a 1R1W RAM
// (two slots an entry, chosen by the current and dirty vectors while a frame
// is speculative), adds its quote to every leg its mask names, updates mean
// and variance and leaves through the hysteresis comparators eight cycles
// after it was issued. A basket's third leg runs beside leg b, in a second
// hedge multiplier and a second stored product (ut_est_spread), so it costs
// no cycle. The whole state record is forwarded from the youngest live update
// of the same pair still in flight. Every token the book sends is taken, and
// issue is held only when that update is one or two cycles ahead, because its
// new variance is not ready for the threshold products. Tokens wait in a skid
// buffer meanwhile. A cycle before each signal leaves we read the FSM's and
// risk's tables from our own registers.
module ut_spread_est
  import ut_pkg::*;
  import ut_est_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_pupd_valid,
    output logic                     o_pupd_credit,
    input  pupd_t                    i_pupd,
    input  est_cfg_t                 i_est_rd_data,
    input  cmp_cfg_t                 i_cmp_rd_data,
    output logic                     o_fsm_rd_en,
    output pair_t                    o_fsm_rd_pair,
    output logic                     o_fsm_commit,
    output logic                     o_lim_rd_en,
    output slot_t     [NUM_LEGS-1:0] o_lim_rd_slot,
    output logic                     o_bkt_rd_en,
    output pair_t                    o_bkt_rd_pair,
    output logic                     o_lim_commit,
    output logic                     o_sig_valid,
    output sig_t                     o_sig,
    output stage_ev_t                o_ev_estimate,
    output stage_ev_t                o_ev_compare,
    output logic                     o_init_done,
    output logic                     o_stat_stall
);

  typedef logic [DIST_W-1:0] distance_t;
  typedef logic [SKID_PTR_W-1:0] skid_ptr_t;
  typedef logic [SKID_CNT_W-1:0] skid_count_t;
  typedef logic signed [E_W-S_FRAC-1:0] err_shifted_t;

  localparam err_shifted_t DevMax = err_shifted_t'((1 << (D_W - 1)) - 1);
  localparam err_shifted_t DevMin = -DevMax;

  // Issue and speculation state
  logic run_r;
  logic [NUM_PAIRS-1:0] current_r;
  logic [NUM_PAIRS-1:0] dirty_r;
  logic [NUM_PAIRS-1:0][1:0] written_r;
  logic stall_r;
  logic credit_r;

  // Skid buffer. The tables of a waiting token arrive a cycle after it and
  // are kept beside it.
  pupd_t skid_tok_r[SKID_DEPTH];
  est_cfg_t skid_est_r[SKID_DEPTH];
  cmp_cfg_t skid_cmp_r[SKID_DEPTH];
  skid_ptr_t skid_rd_r;
  skid_ptr_t skid_wr_r;
  skid_count_t skid_count_r;
  logic cfg_due_r;
  skid_ptr_t cfg_entry_r;
  logic from_port_r;
  skid_ptr_t issue_entry_r;

  // Table reads for the FSM and risk
  logic read_en_r;
  logic read_commit_r;
  slot_t [NUM_LEGS-1:0] lim_slot_r;

  // Token pipeline
  logic stg_valid_r[ST_CTL:ST_OUT];
  pupd_t tok_r[ST_CTL:ST_OUT];
  logic live_r[ST_CTL:ST_OUT];
  logic open_r[ST_CTL:ST_OUT];
  logic wslot_r[ST_CTL:ST_OUT];
  distance_t distance_r[ST_CTL:ST_MID];
  logic [FWD_MAX:FWD_MIN] fwd_sel_r[ST_SPREAD:ST_MEAN];
  est_cfg_t est_cfg_r[ST_MID:ST_VAR];
  cmp_cfg_t cmp_cfg_r[ST_MID:ST_MEAN];
  logic sample_r[ST_MID:ST_VAR];
  logic seeding_r[ST_MID:ST_VAR];
  logic warm_r[ST_MID:ST_VAR];
  logic arm_r[ST_MID:ST_MEAN];

  // State fields, new values held past the write for forwarding
  logic written_rd_r;
  pair_ctl_t ctl_r[ST_MID:CTL_LAST];
  logic signed [MU_W-1:0] ram_mu_r[ST_MID:ST_SPREAD];
  logic signed [MU_W-1:0] src_mu_r;
  logic [VAR_W-1:0] ram_var_r[ST_MID:ST_MEAN];
  logic signed [MU_W-1:0] mu_r[ST_MEAN+1:MU_LAST];
  logic [VAR_W-1:0] var_r[ST_OUT:VAR_LAST];

  // Arithmetic pipeline
  wmid_t mid_own_r;
  logic signed [S_W-1:0] spread_r;
  logic signed [E_W-1:0] err_r;
  logic signed [MU_W-1:0] mean_base_r;
  logic [VAR_W-1:0] var_prior_r[ST_MEAN+1:ST_VAR];
  sig_t sig_r;
  logic sig_valid_r;

  // Stage events
  stage_ev_t ev_estimate_r;
  stage_ev_t ev_compare_r;

  // Stage 0: skid, hazard, issue and RAM read
  logic skid_empty;
  pupd_t skid_head;
  est_cfg_t skid_est;
  cmp_cfg_t skid_cmp;
  logic head_valid;
  pupd_t head;
  logic push;
  logic pop;
  logic is_upd;
  logic is_fend;
  logic [ST_OUT:ST_CTL] match;
  distance_t distance;
  logic hazard;
  logic issue;
  logic rd_slot;
  logic kill;

  // RAM ports
  logic ram_wen;
  logic [STATE_AW-1:0] ram_waddr;
  pair_state_t ram_wdata;
  logic ram_ren;
  logic [STATE_AW-1:0] ram_raddr;
  pair_state_t ram_rdata;

  // Stage results
  est_cfg_t est_cfg;
  cmp_cfg_t cmp_cfg;
  pair_state_t ram_state;
  pair_ctl_t [FWD_MAX:FWD_MIN] fwd_ctl;
  pair_ctl_t post_ctl;
  logic sample;
  logic seeding;
  logic warm;
  logic [FWD_MAX:FWD_MIN] fwd_sel_mid;
  logic signed [MU_W-1:0] src_mu_spread;
  logic signed [PROD_W-1:0] write_prod_b;
  logic signed [PROD_W-1:0] write_prod_c;
  logic signed [MU_W-1:0] src_mu;
  logic signed [E_W-1:0] err;
  err_shifted_t err_shifted;
  logic signed [D_W-1:0] dev;
  logic signed [MU_W-1:0] post_mu;
  logic [VAR_W-1:0] src_var;
  logic [D2_W-1:0] dev_sq;
  sig_e cmp_sig;
  logic [VAR_W-1:0] var_mask_r;
  logic [VAR_W-1:0] var_prior_low_r;
  logic [VAR_W-1:0] var_prior_shifted_r;
  logic var_borrow;
  // The new variance always fits VAR_W bits; the two extra bits only hold
  // the borrow of the intermediate difference
  /* verilator lint_off UNUSEDSIGNAL */
  logic [VAR_W+1:0] var_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [VAR_W-1:0] post_var;
  sig_t sig_nxt;

  // Skid entries at the read pointers. The select decodes only the entries
  // that exist, so a depth that is not a power of two leaves no undefined
  // index for synthesis to fill in.
  always_comb begin
    skid_head = '0;
    skid_est  = '0;
    skid_cmp  = '0;
    for (int unsigned e = 0; e < SKID_DEPTH; e++) begin
      if (skid_rd_r == skid_ptr_t'(e)) begin
        skid_head = skid_tok_r[e];
      end
      if (issue_entry_r == skid_ptr_t'(e)) begin
        skid_est = skid_est_r[e];
        skid_cmp = skid_cmp_r[e];
      end
    end
  end

  // The oldest waiting token, or the arriving one when none waits
  assign skid_empty = skid_count_r == '0;
  assign head_valid = !skid_empty || i_pupd_valid;
  assign head = skid_empty ? i_pupd : skid_head;
  assign is_upd = head.kind == PK_UPD;
  assign is_fend = head.kind == PK_FRAME_END;

  // Youngest live update of the same pair in flight
  always_comb begin
    for (int unsigned j = ST_CTL; j <= ST_OUT; j++) begin
      match[j] = stg_valid_r[j] && live_r[j] && tok_r[j].kind == PK_UPD &&
          tok_r[j].pair == head.pair;
    end
    distance = '0;
    for (int unsigned j = ST_OUT; j >= ST_CTL; j--) begin
      if (match[j]) begin
        distance = distance_t'(j);
      end
    end
  end

  assign hazard = head_valid && is_upd && (distance != '0) && (distance < distance_t'(FWD_MIN));
  assign issue = run_r && head_valid && !hazard;
  assign push = i_pupd_valid && !(skid_empty && issue);
  assign pop = issue && !skid_empty;
  assign kill = issue && is_fend && !head.fend.good;

  assign rd_slot = current_r[head.pair] ^ dirty_r[head.pair];
  assign ram_ren = issue && is_upd;
  assign ram_raddr = {head.pair, rd_slot};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r    <= 1'b0;
      stall_r  <= 1'b0;
      credit_r <= 1'b0;
    end else begin
      run_r    <= 1'b1;
      stall_r  <= run_r && hazard;
      credit_r <= issue;
    end
  end

  assign o_init_done   = run_r;
  assign o_stat_stall  = stall_r;
  assign o_pupd_credit = credit_r;

  // Skid pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_rd_r <= '0;
      skid_wr_r <= '0;
      skid_count_r <= '0;
      cfg_due_r <= 1'b0;
    end else begin
      if (push) begin
        skid_wr_r <= (skid_wr_r == skid_ptr_t'(SKID_DEPTH - 1)) ? '0 : skid_wr_r + 1'b1;
      end
      if (pop) begin
        skid_rd_r <= (skid_rd_r == skid_ptr_t'(SKID_DEPTH - 1)) ? '0 : skid_rd_r + 1'b1;
      end
      if (push && !pop) begin
        skid_count_r <= skid_count_r + 1'b1;
      end else if (pop && !push) begin
        skid_count_r <= skid_count_r - 1'b1;
      end
      cfg_due_r <= push;
    end
  end

  // A token that issues from the skid finds its tables in its entry. The
  // entry is read in the cycle after the token leaves, which is safe because
  // an entry is only written again once the skid has wrapped round to it, and
  // a full skid means the book holds no credit to send with.
  always_ff @(posedge i_clk) begin
    if (push) begin
      skid_tok_r[skid_wr_r] <= i_pupd;
    end
    if (cfg_due_r) begin
      skid_est_r[cfg_entry_r] <= i_est_rd_data;
      skid_cmp_r[cfg_entry_r] <= i_cmp_rd_data;
    end
    cfg_entry_r   <= skid_wr_r;
    from_port_r   <= skid_empty;
    issue_entry_r <= skid_rd_r;
  end

  // Current and dirty slots, written slots since reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_r <= '0;
      dirty_r   <= '0;
      written_r <= '0;
    end else if (issue && is_upd) begin
      dirty_r[head.pair] <= 1'b1;
      written_r[head.pair][!current_r[head.pair]] <= 1'b1;
    end else if (issue && is_fend) begin
      if (head.fend.good) begin
        current_r <= current_r ^ dirty_r;
      end
      dirty_r <= '0;
    end
  end

  // Token pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned j = ST_CTL; j <= ST_OUT; j++) begin
        stg_valid_r[j] <= 1'b0;
        live_r[j] <= 1'b0;
        open_r[j] <= 1'b0;
      end
    end else begin
      stg_valid_r[ST_CTL] <= issue;
      live_r[ST_CTL] <= 1'b1;
      open_r[ST_CTL] <= 1'b1;
      for (int unsigned j = ST_CTL + 1; j <= ST_OUT; j++) begin
        stg_valid_r[j] <= stg_valid_r[j-1];
        live_r[j] <= live_r[j-1] && !(kill && open_r[j-1]);
        open_r[j] <= open_r[j-1] && !(issue && is_fend);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    tok_r[ST_CTL] <= head;
    wslot_r[ST_CTL] <= !current_r[head.pair];
    distance_r[ST_CTL] <= distance;
    written_rd_r <= written_r[head.pair][rd_slot];
    mid_own_r <= head.mid_vec[0] + head.mid_vec[1];
    for (int unsigned j = ST_CTL + 1; j <= ST_OUT; j++) begin
      tok_r[j]   <= tok_r[j-1];
      wslot_r[j] <= wslot_r[j-1];
    end

    // Forwarding selects, decoded a stage ahead of their first use
    distance_r[ST_MID]   <= distance_r[ST_CTL];
    fwd_sel_r[ST_SPREAD] <= fwd_sel_mid;
    for (int unsigned j = ST_SPREAD + 1; j <= ST_MEAN; j++) begin
      fwd_sel_r[j] <= fwd_sel_r[j-1];
    end
  end

  // Pair state
  ut_ram_1r1w #(
      .DEPTH(STATE_DEPTH),
      .WIDTH(STATE_W)
  ) u_state (
      .i_clk  (i_clk),
      .i_wen  (ram_wen),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_ren  (ram_ren),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  // Stage 1: merge the record, store the legs, apply the generation. The
  // tables come straight from the port for a token that issued as it arrived.
  assign est_cfg   = from_port_r ? i_est_rd_data : skid_est;
  assign cmp_cfg   = from_port_r ? i_cmp_rd_data : skid_cmp;
  assign ram_state = written_rd_r ? ram_rdata : '0;

  always_comb begin
    for (int unsigned dd = FWD_MIN; dd <= FWD_MAX; dd++) begin
      fwd_ctl[dd] = ctl_r[ST_CTL+dd];
    end
  end

  ut_est_merge u_merge (
      .i_ram_ctl (ram_state.ctl),
      .i_fwd_ctl (fwd_ctl),
      .i_distance(distance_r[ST_CTL]),
      .i_gen     (est_cfg.gen),
      .i_basket  (est_cfg.basket),
      .i_warm_len(est_cfg.warm_len),
      .i_leg_mask(tok_r[ST_CTL].leg_mask),
      .i_quote   (tok_r[ST_CTL].quote),
      .i_mid     (mid_own_r),
      .o_ctl     (post_ctl),
      .o_sample  (sample),
      .o_seeding (seeding),
      .o_warm    (warm)
  );

  always_ff @(posedge i_clk) begin
    ctl_r[ST_MID] <= post_ctl;
    sample_r[ST_MID] <= sample;
    seeding_r[ST_MID] <= seeding;
    warm_r[ST_MID] <= warm;
    arm_r[ST_MID] <= sample && !seeding && warm && tok_r[ST_CTL].tradable;
    est_cfg_r[ST_MID] <= est_cfg;
    cmp_cfg_r[ST_MID] <= cmp_cfg;
    ram_mu_r[ST_MID] <= ram_state.mu;
    ram_var_r[ST_MID] <= ram_state.variance;

    for (int unsigned j = ST_MID + 1; j <= CTL_LAST; j++) begin
      ctl_r[j] <= ctl_r[j-1];
    end
    for (int unsigned j = ST_MID + 1; j <= ST_VAR; j++) begin
      sample_r[j] <= sample_r[j-1];
      seeding_r[j] <= seeding_r[j-1];
      warm_r[j] <= warm_r[j-1];
      est_cfg_r[j] <= est_cfg_r[j-1];
    end
    for (int unsigned j = ST_MID + 1; j <= ST_MEAN; j++) begin
      arm_r[j] <= arm_r[j-1];
      cmp_cfg_r[j] <= cmp_cfg_r[j-1];
      ram_var_r[j] <= ram_var_r[j-1];
    end
    ram_mu_r[ST_SPREAD] <= ram_mu_r[ST_MID];
  end

  // Stages 2 and 3: hedge products and spread. The prior mean is chosen from
  // the RAM or from an older update a stage before its use, where that
  // update's value is already final one register further down its pipe.
  always_comb begin
    for (int unsigned dd = FWD_MIN; dd <= FWD_MAX; dd++) begin
      fwd_sel_mid[dd] = distance_r[ST_MID] == distance_t'(dd);
    end
    src_mu_spread = (fwd_sel_r[ST_SPREAD] == '0) ? ram_mu_r[ST_SPREAD] : '0;
    for (int unsigned dd = FWD_MIN; dd <= FWD_MAX; dd++) begin
      src_mu_spread = src_mu_spread | (fwd_sel_r[ST_SPREAD][dd] ? mu_r[ST_SPREAD+dd] : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    src_mu_r <= src_mu_spread;
  end

  ut_est_spread u_spread (
      .i_clk       (i_clk),
      .i_beta      (est_cfg.beta),
      .i_beta_c    (est_cfg.beta_c),
      .i_mid       (mid_own_r),
      .i_ram_prod_b(ram_state.prod_b),
      .i_ram_prod_c(ram_state.prod_c),
      .i_fwd_sel   (fwd_sel_mid),
      .i_own_b     (tok_r[ST_SPREAD].leg_mask[LEG_B]),
      .i_own_c     (tok_r[ST_SPREAD].leg_mask[LEG_C]),
      .i_basket    (est_cfg_r[ST_SPREAD].basket),
      .i_mid_a     (ctl_r[ST_SPREAD].mid_a),
      .o_spread    (spread_r),
      .o_prod_b    (write_prod_b),
      .o_prod_c    (write_prod_c)
  );

  // Stage 4: deviation from the prior mean
  always_comb begin
    src_mu = src_mu_r;
    err = (E_W'(spread_r) <<< S_FRAC) - E_W'(src_mu);
  end

  // The new mean is a base plus a shifted step. We choose the base and decode
  // k into one-hot selects of a radix-4 shifter here, so stage 5 has neither
  // the k decode nor the sample and seeding mux. A step that is not taken
  // has no select set, which makes the shifted step zero.
  logic mean_step;
  logic [3:0] shift_lo_r;
  logic [3:0] shift_mid_r;
  logic [1:0] shift_hi_r;

  assign mean_step = sample_r[ST_DEV] && !seeding_r[ST_DEV];

  always_ff @(posedge i_clk) begin
    err_r <= err;
    if (seeding_r[ST_DEV]) begin
      mean_base_r <= MU_W'(spread_r) <<< S_FRAC;
    end else begin
      mean_base_r <= src_mu;
    end
    for (int unsigned i = 0; i < 4; i++) begin
      shift_lo_r[i]  <= est_cfg_r[ST_DEV].k[1:0] == 2'(i);
      shift_mid_r[i] <= est_cfg_r[ST_DEV].k[3:2] == 2'(i);
    end
    shift_hi_r[0] <= mean_step && !est_cfg_r[ST_DEV].k[4];
    shift_hi_r[1] <= mean_step && est_cfg_r[ST_DEV].k[4];
  end

  // Stage 5: saturate, new mean, prior variance into the comparators
  logic signed [E_W-1:0] err_lo;
  logic signed [E_W-1:0] err_mid;
  logic signed [E_W-1:0] err_hi;

  assign err_shifted = $signed(err_r[E_W-1:S_FRAC]);

  always_comb begin
    if (err_shifted > DevMax) begin
      dev = D_W'(DevMax);
    end else if (err_shifted < DevMin) begin
      dev = D_W'(DevMin);
    end else begin
      dev = D_W'(err_shifted);
    end

    // Step err >>> k, or zero
    err_lo  = '0;
    err_mid = '0;
    err_hi  = '0;
    for (int unsigned i = 0; i < 4; i++) begin
      if (shift_lo_r[i]) begin
        err_lo = err_lo | (err_r >>> i);
      end
    end
    for (int unsigned i = 0; i < 4; i++) begin
      if (shift_mid_r[i]) begin
        err_mid = err_mid | (err_lo >>> (4 * i));
      end
    end
    for (int unsigned i = 0; i < 2; i++) begin
      if (shift_hi_r[i]) begin
        err_hi = err_hi | (err_mid >>> (16 * i));
      end
    end
    post_mu = mean_base_r + MU_W'(err_hi);

    src_var = (fwd_sel_r[ST_MEAN] == '0) ? ram_var_r[ST_MEAN] : '0;
    for (int unsigned dd = FWD_MIN; dd <= FWD_MAX; dd++) begin
      src_var = src_var | (fwd_sel_r[ST_MEAN][dd] ? var_r[ST_MEAN+dd] : '0);
    end
  end

  ut_hyst_cmp u_cmp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (stg_valid_r[ST_MEAN] && tok_r[ST_MEAN].kind == PK_UPD),
      .i_arm       (arm_r[ST_MEAN]),
      .i_d         (dev),
      .i_var_scaled(src_var[VAR_W-1:RHS_SHIFT]),
      .i_theta_in2 (cmp_cfg_r[ST_MEAN].theta_in2),
      .i_theta_out2(cmp_cfg_r[ST_MEAN].theta_out2),
      .o_d2        (dev_sq),
      .o_sig       (cmp_sig)
  );

  always_ff @(posedge i_clk) begin
    mu_r[ST_MEAN+1] <= post_mu;
    for (int unsigned j = ST_MEAN + 2; j <= MU_LAST; j++) begin
      mu_r[j] <= mu_r[j-1];
    end
    var_prior_r[ST_MEAN+1] <= src_var;
    for (int unsigned j = ST_MEAN + 2; j <= ST_VAR; j++) begin
      var_prior_r[j] <= var_prior_r[j-1];
    end
  end

  // The prior's terms of the new variance only need the prior and k, so
  // they are shifted and masked a stage ahead
  always_ff @(posedge i_clk) begin
    var_mask_r <= ~({VAR_W{1'b1}} << est_cfg_r[ST_VAR-1].k);
    var_prior_low_r <= var_prior_r[ST_VAR-1] & ~({VAR_W{1'b1}} << est_cfg_r[ST_VAR-1].k);
    var_prior_shifted_r <= var_prior_r[ST_VAR-1] >> est_cfg_r[ST_VAR-1].k;
  end

  // Stage 7: new variance. The floor of (d2 - v) >> k is taken as the
  // difference of the two shifted terms less a borrow from the low k bits,
  // so the subtract, shift and add fit one cycle as a three-input sum.
  always_comb begin
    var_borrow = (dev_sq & var_mask_r) < var_prior_low_r;
    var_sum = (VAR_W + 2)'(var_prior_r[ST_VAR]) + (VAR_W + 2)'(dev_sq >> est_cfg_r[ST_VAR].k) -
        (VAR_W + 2)'(var_prior_shifted_r) - (VAR_W + 2)'(var_borrow);

    if (seeding_r[ST_VAR]) begin
      post_var = VAR_W'(est_cfg_r[ST_VAR].seed_var) << SEED_SHIFT;
    end else if (sample_r[ST_VAR]) begin
      post_var = var_sum[VAR_W-1:0];
    end else begin
      post_var = var_prior_r[ST_VAR];
    end
  end

  always_ff @(posedge i_clk) begin
    var_r[ST_OUT] <= post_var;
    for (int unsigned j = ST_OUT + 1; j <= VAR_LAST; j++) begin
      var_r[j] <= var_r[j-1];
    end
  end

  // Signal record
  always_comb begin
    sig_nxt = '0;
    sig_nxt.kind = tok_r[ST_VAR].kind;
    sig_nxt.pair = tok_r[ST_VAR].pair;
    sig_nxt.tradable = tok_r[ST_VAR].tradable;
    sig_nxt.epoch = tok_r[ST_VAR].epoch;
    sig_nxt.trace = tok_r[ST_VAR].trace;
    sig_nxt.fend = tok_r[ST_VAR].fend;
    if (tok_r[ST_VAR].kind == PK_UPD) begin
      sig_nxt.sig = cmp_sig;
      sig_nxt.sampled = sample_r[ST_VAR];
      sig_nxt.warm = warm_r[ST_VAR];
      sig_nxt.leg[LEG_A] = ctl_r[ST_VAR].leg[LEG_A].quote;
      sig_nxt.leg[LEG_B] = ctl_r[ST_VAR].leg[LEG_B].quote;
      if (est_cfg_r[ST_VAR].basket) begin
        sig_nxt.leg[LEG_C] = ctl_r[ST_VAR].leg[LEG_C].quote;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sig_valid_r <= 1'b0;
    end else begin
      sig_valid_r <= stg_valid_r[ST_VAR];
    end
  end

  always_ff @(posedge i_clk) begin
    sig_r <= sig_nxt;
  end

  assign o_sig_valid = sig_valid_r;
  assign o_sig = sig_r;

  // Pair, limit and bucket reads, and their commits, a cycle before the
  // signal, so the data reach the FSM with it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_en_r <= 1'b0;
      read_commit_r <= 1'b0;
    end else begin
      read_en_r <= stg_valid_r[ST_READ-1] && tok_r[ST_READ-1].kind == PK_UPD;
      read_commit_r <= stg_valid_r[ST_READ-1] && tok_r[ST_READ-1].kind == PK_COMMIT;
    end
  end

  always_ff @(posedge i_clk) begin
    lim_slot_r <= tok_r[ST_READ-1].slot;
    if (!est_cfg_r[ST_READ-1].basket) begin
      lim_slot_r[LEG_C] <= '0;
    end
  end

  assign o_fsm_rd_en   = read_en_r;
  assign o_fsm_rd_pair = tok_r[ST_READ].pair;
  assign o_lim_rd_en   = read_en_r;
  assign o_lim_rd_slot = lim_slot_r;
  assign o_bkt_rd_en   = read_en_r;
  assign o_bkt_rd_pair = tok_r[ST_READ].pair;
  assign o_fsm_commit  = read_commit_r;
  assign o_lim_commit  = read_commit_r;

  // Events one cycle after the update is issued and after its signal
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_estimate_r <= '0;
      ev_compare_r  <= '0;
    end else begin
      ev_estimate_r <= '{
          valid: issue && is_upd,
          tag: head.trace.tag,
          lane: head.trace.lane,
          last: 1'b0
      };
      ev_compare_r <= '{
          valid: sig_valid_r && (sig_r.kind == PK_UPD),
          tag: sig_r.trace.tag,
          lane: sig_r.trace.lane,
          last: 1'b0
      };
    end
  end

  assign o_ev_estimate = ev_estimate_r;
  assign o_ev_compare = ev_compare_r;

  // Stage 8: state write
  assign ram_wen = stg_valid_r[ST_OUT] && tok_r[ST_OUT].kind == PK_UPD;
  assign ram_waddr = {tok_r[ST_OUT].pair, wslot_r[ST_OUT]};
  assign ram_wdata = '{
          ctl: ctl_r[ST_OUT],
          prod_b: write_prod_b,
          prod_c: write_prod_c,
          mu: mu_r[ST_OUT],
          variance: var_r[ST_OUT]
      };

`ifndef SYNTHESIS
  // The book sends only with a credit, so a token never finds the skid full
  a_skid_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pupd_valid |-> skid_count_r < skid_count_t'(SKID_DEPTH))
  else $error("ut_spread_est: pair token arrived at a full skid, sent without a credit");

  a_skid_pointer_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(skid_rd_r) < SKID_DEPTH && 32'(skid_wr_r) < SKID_DEPTH)
  else $error("ut_spread_est: skid pointer past the buffer's depth");

  a_credit_per_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |=> o_pupd_credit)
  else $error("ut_spread_est: issued token returned no credit");

  a_no_close_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && is_upd |-> (distance == '0) || (distance >= distance_t'(FWD_MIN)))
  else $error("ut_spread_est: issued inside the forwarding gap");

  a_stall_only_on_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_r && head_valid && !issue |-> is_upd && (match[ST_CTL] || match[ST_MID]))
  else $error("ut_spread_est: stall without a close update of the same pair");

  // A read of the slot being written must be covered by forwarding
  a_read_during_write_forwarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_ren && ram_wen && ram_raddr == ram_waddr |-> distance != '0)
  else $error("ut_spread_est: state read meets its own write without a forward");

  a_output_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sig_valid == stg_valid_r[ST_OUT])
  else $error("ut_spread_est: output valid out of step with the pipeline");

  a_read_before_signal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fsm_rd_en |=> o_sig_valid && o_sig.kind == PK_UPD && o_sig.pair == $past(
      o_fsm_rd_pair
  ))
  else $error("ut_spread_est: table read without its signal");

  a_commit_before_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fsm_commit |=> o_sig_valid && o_sig.kind == PK_COMMIT)
  else $error("ut_spread_est: table commit without its token");

  a_leg_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stg_valid_r[ST_CTL] && tok_r[ST_CTL].kind == PK_UPD |->
      tok_r[ST_CTL].leg_mask != '0 && (est_cfg.basket || !tok_r[ST_CTL].leg_mask[LEG_C]))
  else
    $error(
        "ut_spread_est: update with leg mask %b in a %s",
        tok_r[ST_CTL].leg_mask,
        est_cfg.basket ? "basket" : "pair"
    );

  a_decay_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stg_valid_r[ST_CTL] && tok_r[ST_CTL].kind == PK_UPD |->
      est_cfg.k >= K_W'(K_MIN) && est_cfg.k <= K_W'(K_MAX))
  else $error("ut_spread_est: decay shift %0d outside its range", est_cfg.k);

  a_known_outputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        o_pupd_credit,
        o_sig_valid,
        o_fsm_rd_en,
        o_lim_rd_en,
        o_bkt_rd_en,
        o_fsm_commit,
        o_lim_commit
      }
  ))
  else $error("ut_spread_est: control output unknown");

  initial begin
    assert (SKID_DEPTH >= 2)
    else $fatal(1, "ut_spread_est: one update a cycle needs two credits");
  end
`endif

endmodule
