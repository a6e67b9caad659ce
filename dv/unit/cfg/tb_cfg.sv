// Unit testbench of the configuration unit, checked against cfg_model_pkg
module tb_cfg;
  import ut_pkg::*;
  import cfg_model_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  longint cyc = 0;
  int passed = 0;
  int failed = 0;
  cfg_model m;

  // DUT ports
  logic psel, penable, pwrite;
  logic [APB_AW-1:0] paddr;
  logic [APB_DW-1:0] pwdata, prdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready, pslverr;
  logic init_done, dut_init_done, others_done;
  line_cfg_t [1:0] line_cfg;
  logic [23:0] gap_window;
  fsm_global_cfg_t fsm_gcfg;
  risk_global_cfg_t risk_gcfg;
  logic commit_req, commit_ack;
  epoch_t commit_epoch;
  logic leg_rd_en, est_rd_en, cmp_rd_en, fsm_rd_en, lim_rd_en, bkt_rd_en;
  pair_t leg_rd_pair, est_rd_pair, cmp_rd_pair, fsm_rd_pair, bkt_rd_pair;
  slot_t [NUM_LEGS-1:0] lim_rd_slot;
  leg_cfg_t leg_rd_data;
  est_cfg_t est_rd_data;
  cmp_cfg_t cmp_rd_data;
  fsm_cfg_t fsm_rd_data;
  inst_limit_t [NUM_LEGS-1:0] lim_rd_data;
  bucket_cfg_t bkt_rd_data;
  logic [5:0] stage_commit;
  logic lk_cmd_valid, lk_cmd_busy, lk_cmd_done;
  lk_cmd_t lk_cmd;
  lk_result_e lk_cmd_result;
  logic fo_wr_valid, fo_wr_enable, fo_wr_done;
  slot_t fo_wr_slot;
  lane_t fo_wr_lane;
  pair_t fo_wr_pair;
  logic bk_rd_valid, bk_rd_done;
  slot_t bk_rd_slot;
  book_view_t bk_rd_data;
  logic pos_rd_valid, pos_rd_done, pos_wr_valid, pos_wr_done;
  slot_t pos_rd_slot, pos_wr_slot;
  pos_view_t pos_rd_data;
  pos_t pos_wr_data;
  logic [POS_W-1:0] gross;
  logic [NUM_PAIRS-1:0] drain_req, drained;
  logic kill_set, kill_clr, kill;
  stat_vec_t stat;
  logic lost_valid;
  seq_t lost_count;
  logic [1:0] drop_valid;
  drop_e [1:0] drop_reason;
  irq_vec_t irq_in;
  logic irq;
  mon_cfg_t mon_cfg;
  logic mon_cause_clr;
  mon_cause_t mon_cause;
  logic [TS_W-1:0] mon_now;
  log_cfg_t log_cfg;
  logic [LOG_FILL_W-1:0] log_fill;

  assign init_done = dut_init_done && others_done;

  ut_cfg u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .i_pstrb        (pstrb),
      .i_pprot        (pprot),
      .o_prdata       (prdata),
      .o_pready       (pready),
      .o_pslverr      (pslverr),
      .i_init_done    (init_done),
      .o_init_done    (dut_init_done),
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
      .i_leg_commit   (stage_commit[0]),
      .i_est_rd_en    (est_rd_en),
      .i_est_rd_pair  (est_rd_pair),
      .o_est_rd_data  (est_rd_data),
      .i_est_commit   (stage_commit[1]),
      .i_cmp_rd_en    (cmp_rd_en),
      .i_cmp_rd_pair  (cmp_rd_pair),
      .o_cmp_rd_data  (cmp_rd_data),
      .i_cmp_commit   (stage_commit[2]),
      .i_fsm_rd_en    (fsm_rd_en),
      .i_fsm_rd_pair  (fsm_rd_pair),
      .o_fsm_rd_data  (fsm_rd_data),
      .i_fsm_commit   (stage_commit[3]),
      .i_lim_rd_en    (lim_rd_en),
      .i_lim_rd_slot  (lim_rd_slot),
      .o_lim_rd_data  (lim_rd_data),
      .i_bkt_rd_en    (bkt_rd_en),
      .i_bkt_rd_pair  (bkt_rd_pair),
      .o_bkt_rd_data  (bkt_rd_data),
      .i_lim_commit   (stage_commit[4]),
      .i_risk_commit  (stage_commit[5]),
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
      .i_stat         (stat),
      .i_lost_valid   (lost_valid),
      .i_lost_count   (lost_count),
      .i_drop_valid   (drop_valid),
      .i_drop_reason  (drop_reason),
      .i_irq          (irq_in),
      .o_irq          (irq),
      .o_mon_cfg      (mon_cfg),
      .o_mon_cause_clr(mon_cause_clr),
      .i_mon_cause    (mon_cause),
      .i_mon_now      (mon_now),
      .o_log_cfg      (log_cfg),
      .i_log_fill     (log_fill)
  );

  // ---------------------------------------------------------------------------
  // Checking helpers
  // ---------------------------------------------------------------------------
  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $error("cycle %0d: %s", cyc, what);
    end
  endfunction

  // Watchdog
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG_CYCLES) begin
      $error("watchdog: test hung at cycle %0d", cyc);
      $fatal(1, "%0d passed, %0d failed", passed, failed + 1);
    end
  end

  // No transfer completes in reset
  always @(posedge clk) begin
    if (!rst_n && pready) check(0, "pready while i_rst_n is low");
  end

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  longint last_done_cycle;
  bit check_waits = 1;

  task automatic apb_raw(input bit wr, input bit [19:0] a, input bit [31:0] d, input bit [3:0] strb,
                         output bit [31:0] rd, output bit err, output int waits,
                         input bit first_cycle = 0);
    if (!first_cycle) @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = wr;
    paddr = a;
    pwdata = d;
    pstrb = wr ? strb : 4'h0;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1;
    waits   = 0;
    while (!pready) begin
      waits++;
      @(negedge clk);
    end
    rd = prdata;
    err = pslverr;
    last_done_cycle = cyc;
  endtask

  task automatic apb_idle();
    @(negedge clk);
    psel = 0;
    penable = 0;
  endtask

  // The monitor and log inputs as the DUT sees them in a transfer's first
  // access cycle, which is the cycle its read data comes from
  bit setup_seen;
  mon_cause_t acc_cause;
  logic [TS_W-1:0] acc_now;
  logic [LOG_FILL_W-1:0] acc_fill;

  always @(posedge clk) begin
    if (psel && !penable) setup_seen <= 1;
    if (psel && penable && setup_seen) begin
      setup_seen <= 0;
      acc_cause <= mon_cause;
      acc_now <= mon_now;
      acc_fill <= log_fill;
    end
  end

  task automatic model_inputs();
    m.cause_valid = acc_cause.valid;
    m.cause_kind = acc_cause.kind;
    m.cause_stage = acc_cause.stage;
    m.cause_tag = acc_cause.tag;
    m.cause_lane = acc_cause.lane;
    m.cause_ts_prev = acc_cause.ts_prev;
    m.cause_ts_event = acc_cause.ts_event;
    m.mon_now = acc_now;
    m.log_fill = acc_fill;
  endtask

  // A checked transfer: the model gives data, pslverr and the wait states
  task automatic apb(input bit wr, input bit [19:0] a, input bit [31:0] d = 0,
                     input bit [3:0] strb = 4'hF, output bit [31:0] rd_out,
                     input bit back_to_back = 0, input bit first_cycle = 0);
    bit [31:0] rd, exp_rd;
    bit err, exp_err, ro;
    int waits;
    cls_e cls, cls0;
    bit held_init, held_commit, busy_at_end;
    cls0 = m.classify(wr, a, ro);
    held_init = !init_done && m.waits_init(cls0, wr);
    held_commit = m.busy && m.waits_commit(cls0, wr);
    apb_raw(wr, a, d, strb, rd, err, waits, first_cycle);
    busy_at_end = m.busy;
    model_inputs();
    m.access(wr, a, d, strb, exp_rd, exp_err, cls);
    check(err == exp_err, $sformatf(
          "%s 0x%05h: pslverr %0b, expected %0b", wr ? "write" : "read", a, err, exp_err));
    if (!wr && !exp_err) begin
      check(rd == exp_rd, $sformatf("read 0x%05h: 0x%08h, expected 0x%08h", a, rd, exp_rd));
    end
    if (exp_err) begin
      check(rd == 0, $sformatf("read 0x%05h with pslverr returned 0x%08h", a, rd));
    end
    if (cls != C_ERR && m.waits_init(cls, wr)) begin
      check(init_done, $sformatf("0x%05h completed before the initialisation walk ended", a));
    end
    if (cls != C_ERR && m.waits_commit(cls, wr)) begin
      check(!busy_at_end, $sformatf("0x%05h completed while a commit was in flight", a));
    end
    if (check_waits && (cls == C_ERR || (!held_init && !held_commit))) begin
      check(waits == m.waits_of(cls), $sformatf(
            "0x%05h: %0d wait states, expected %0d", a, waits, m.waits_of(cls)));
    end
    rd_out = rd;
    if (!back_to_back) apb_idle();
  endtask

  task automatic wr(input bit [19:0] a, input bit [31:0] d);
    bit [31:0] rd;
    apb(1, a, d, 4'hF, rd);
  endtask

  task automatic rd(input bit [19:0] a);
    bit [31:0] data;
    apb(0, a, 0, 4'hF, data);
  endtask

  // ---------------------------------------------------------------------------
  // Commit responder: the arbiter's ack and the six stage pulses
  // ---------------------------------------------------------------------------
  bit auto_commit = 1;
  longint risk_pulse_cycle;

  task automatic pulse_stage(int t);
    @(negedge clk);
    stage_commit[t] = 1;
    @(negedge clk);
    stage_commit[t] = 0;
  endtask

  task automatic pulse_mask(bit [5:0] mask);
    @(negedge clk);
    stage_commit = mask;
    @(negedge clk);
    stage_commit = 0;
  endtask

  task automatic ack_commit();
    while (!commit_req) @(negedge clk);
    commit_ack = 1;
    @(negedge clk);
    commit_ack = 0;
  endtask

  task automatic run_stages(int max_gap);
    for (int t = 0; t < 6; t++) begin
      repeat ($urandom_range(max_gap, 0)) @(negedge clk);
      pulse_stage(t);
    end
  endtask

  initial begin
    forever begin
      @(negedge clk);
      if (auto_commit && rst_n && commit_req) begin
        repeat ($urandom_range(4, 0)) @(negedge clk);
        ack_commit();
        run_stages(6);
      end
    end
  end

  task automatic wait_commit_idle();
    while (m.busy) @(negedge clk);
    repeat (2) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Command responders
  // ---------------------------------------------------------------------------
  int cmd_latency = 3;

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && lk_cmd_valid) begin
        lk_cmd_t seen;
        seen = lk_cmd;
        @(posedge clk);
        check(m.cmd_busy[0], "command 0 started by software");
        check(
            seen.op == lk_op_e'(m.lk_cmd[1:0]) && seen.slot == m.lk_cmd[25:16] &&
              seen.key == m.lk_issued_key,
            "lookup command fields");
        @(negedge clk);
        lk_cmd_busy = 1;
        repeat (cmd_latency) @(negedge clk);
        lk_cmd_done   = 1;
        lk_cmd_result = lk_result_e'($urandom_range(4, 0));
        m.lk_result   = lk_cmd_result;
        @(negedge clk);
        lk_cmd_busy = 0;
        lk_cmd_done = 0;
      end
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && fo_wr_valid) begin
        @(posedge clk);
        check(m.cmd_busy[1], "command 1 started by software");
        check(
            fo_wr_slot == m.fo_cmd[9:0] && fo_wr_lane == m.fo_cmd[13:12] &&
              fo_wr_pair == m.fo_cmd[23:16] && fo_wr_enable == m.fo_cmd[31],
            "fan-out fields");
        repeat (cmd_latency) @(negedge clk);
        fo_wr_done = 1;
        @(negedge clk);
        fo_wr_done = 0;
        check(!fo_wr_valid, "fan-out valid dropped after done");
      end
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && bk_rd_valid) begin
        @(posedge clk);
        check(m.cmd_busy[2], "command 2 started by software");
        check(bk_rd_slot == m.bk_cmd[9:0], "book read slot");
        repeat (cmd_latency) @(negedge clk);
        bk_rd_done = 1;
        bk_rd_data = {
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        };
        m.bk_data[0] = bk_rd_data.inst_id;
        m.bk_data[1] = bk_rd_data.bid;
        m.bk_data[2] = bk_rd_data.ask;
        m.bk_data[3] = bk_rd_data.bid_qty;
        m.bk_data[4] = bk_rd_data.ask_qty;
        m.bk_data[5] = {29'b0, bk_rd_data.stale, bk_rd_data.state};
        m.bk_data[6] = bk_rd_data.seq[31:0];
        m.bk_data[7] = bk_rd_data.seq[63:32];
        @(negedge clk);
        bk_rd_done = 0;
        check(!bk_rd_valid, "book valid dropped after done");
      end
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && (pos_rd_valid || pos_wr_valid)) begin
        @(posedge clk);
        check(m.cmd_busy[3], "command 3 started by software");
        if (pos_wr_valid) begin
          check(
              !pos_rd_valid && pos_wr_slot == m.pos_cmd[9:0] && m.pos_cmd[31] &&
                pos_wr_data == m.pos_issued_wdata,
              "position reload fields");
        end else begin
          check(pos_rd_slot == m.pos_cmd[9:0] && !m.pos_cmd[31], "position read fields");
        end
        repeat (cmd_latency) @(negedge clk);
        if (pos_wr_valid) pos_wr_done = 1;
        else begin
          pos_rd_done   = 1;
          pos_rd_data   = {$urandom, $urandom, $urandom};
          m.pos_data[0] = pos_rd_data.position;
          m.pos_data[1] = {8'b0, pos_rd_data.open_buy};
          m.pos_data[2] = {8'b0, pos_rd_data.open_sell};
        end
        @(negedge clk);
        pos_rd_done = 0;
        pos_wr_done = 0;
        check(!pos_rd_valid && !pos_wr_valid, "position valid dropped after done");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage read ports, counters, interrupts and unbanked outputs
  // ---------------------------------------------------------------------------
  bit stage_reads_on = 0;
  int focus_pair = -1;
  int focus_slot[NUM_LEGS] = '{-1, -1, -1};
  bit stats_on = 0;
  bit irq_events_on = 0;
  bit [4:0] exp_valid;
  bit exp_lim_valid;
  pair_m exp_pair[5];
  bit [31:0] exp_lim[NUM_LEGS];
  int lim_c_distinct = 0;
  bit kill_prev;
  bit [255:0] drain_seen;
  int kill_set_seen, kill_clr_seen;
  bit stats_new_only = 0;
  longint unsigned lost_prev;
  int cause_clr_seen;
  longint cause_clr_cycle;

  function automatic bit pair_tbl_match(int t, pair_m e);
    case (t)
      0:
      return leg_rd_data.enable == e.enable && leg_rd_data.weighted == e.weighted &&
          leg_rd_data.slot_a == e.slot_a &&
          leg_rd_data.slot_b == e.slot_b && leg_rd_data.basket == e.basket &&
          leg_rd_data.slot_c == e.slot_c;
      1:
      return est_rd_data.beta == e.beta && est_rd_data.k == e.k &&
          est_rd_data.seed_var == e.seed && est_rd_data.warm_len == e.warm &&
          est_rd_data.gen == e.gen && est_rd_data.basket == e.basket &&
          est_rd_data.beta_c == e.beta_c;
      2: return cmp_rd_data.theta_in2 == e.th_in2 && cmp_rd_data.theta_out2 == e.th_out2;
      3:
      return fsm_rd_data.qty_a == e.size && fsm_rd_data.qty_b == e.qty_b &&
          fsm_rd_data.beta_neg == e.beta_neg && fsm_rd_data.hedge_tol == e.hedge &&
          fsm_rd_data.cooldown == e.cool && fsm_rd_data.basket == e.basket &&
          fsm_rd_data.qty_c == e.qty_c && fsm_rd_data.beta_c_neg == e.beta_c_neg;
      default: return bkt_rd_data.rate == e.rate && bkt_rd_data.burst == e.burst;
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      exp_valid <= 0;
      exp_lim_valid <= 0;
      kill_prev  = 1;
      drain_seen = 0;
    end else begin
      bit [NIRQ-1:0] ev;
      bit [255:0] both;
      bit [4:0] issued;
      pair_t rp[5];

      // Outputs against the model
      check(o_unbanked_ok(), "unbanked outputs");
      check(
          risk_gcfg.band == m.risk_tbl[0] && risk_gcfg.max_qty == m.risk_tbl[1][23:0] &&
            risk_gcfg.gross_limit == m.risk_tbl[2] &&
            {risk_gcfg.bucket.burst, risk_gcfg.bucket.rate} == m.risk_tbl[3],
          "active global risk values");
      check(irq == |(m.irq_status & m.irq_enable), "interrupt line");
      check(mon_cfg_ok(), "monitor configuration");
      check(log_cfg.enable == m.log_enable && log_cfg.irq_level == m.log_level,
            "decision log configuration");
      if (mon_cause_clr) begin
        cause_clr_seen++;
        cause_clr_cycle = cyc;
      end
      check(commit_req == m.req, "commit request");
      if (commit_req) check(commit_epoch == m.commit_epoch, "commit epoch");

      // Stage reads issued last cycle
      for (int t = 0; t < 5; t++) begin
        if (exp_valid[t])
          check(pair_tbl_match(t, exp_pair[t]), $sformatf("stage %0d read data", t));
      end
      if (exp_lim_valid) begin
        check(lim_rd_data[0] == exp_lim[0], "limit read data, leg a");
        check(lim_rd_data[1] == exp_lim[1], "limit read data, leg b");
        check(lim_rd_data[2] == exp_lim[2], "limit read data, leg c");
        if (exp_lim[2] != exp_lim[0] && exp_lim[2] != exp_lim[1]) lim_c_distinct++;
      end

      // Stage reads issued this cycle see the bank active now
      issued = {bkt_rd_en, fsm_rd_en, cmp_rd_en, est_rd_en, leg_rd_en};
      rp = '{leg_rd_pair, est_rd_pair, cmp_rd_pair, fsm_rd_pair, bkt_rd_pair};
      for (int t = 0; t < 5; t++) begin
        exp_valid[t] <= stage_reads_on && issued[t];
        exp_pair[t] = m.tbl[t][rp[t]];
      end
      exp_lim_valid <= stage_reads_on && lim_rd_en;
      for (int l = 0; l < NUM_LEGS; l++) exp_lim[l] = m.lim_tbl[lim_rd_slot[l]];

      // Commit progress
      if (commit_ack) m.req = 0;
      for (int t = 0; t < 6; t++) if (stage_commit[t]) m.stage_pulse(t);

      // Interrupt events
      both = drain_req & drained;
      ev   = irq_in;
      if (kill && !kill_prev) ev[M_IRQ_KILL] = 1;
      if (|(both & ~drain_seen)) ev[M_IRQ_DRAINED] = 1;
      m.irq_status = (m.irq_status & ~m.irq_clear_now) | ev;
      m.irq_clear_now = 0;
      kill_prev = kill;
      drain_seen = both;
      if (kill_set) kill_set_seen++;
      if (kill_clr) kill_clr_seen++;

      // Command completion
      if (lk_cmd_done) m.cmd_busy[0] = 0;
      if (fo_wr_done) m.cmd_busy[1] = 0;
      if (bk_rd_done) m.cmd_busy[2] = 0;
      if (pos_rd_done || pos_wr_done) m.cmd_busy[3] = 0;

      // Counters. A read takes the counts of the cycle before its setup cycle,
      // and the lost count of the cycle before that.
      if (psel && !penable) begin
        m.cnt_snap  = m.cnt;
        m.drop_snap = m.drop;
        m.lost_snap = lost_prev;
      end
      if (m.stat_clear_now) begin
        foreach (m.cnt[i]) m.cnt[i] = 0;
        m.lost = 0;
        lost_prev = 0;
        foreach (m.drop[l, r]) m.drop[l][r] = 0;
        m.stat_clear_now = 0;
      end else begin
        lost_prev = m.lost;
        for (int i = 0; i < NSTAT; i++) if (stat[i]) m.cnt[i]++;
        if (lost_valid) m.lost += lost_count;
        for (int l = 0; l < 2; l++) if (drop_valid[l]) m.drop[l][drop_reason[l]]++;
      end
    end
  end

  function automatic bit o_unbanked_ok();
    for (int l = 0; l < 2; l++) begin
      if (line_cfg[l].enable != m.line_ctrl[l][0]) return 0;
      if (line_cfg[l].vlan_mode != vlan_mode_e'(m.line_ctrl[l][2:1])) return 0;
      if (line_cfg[l].vlan_id != m.line_ctrl[l][27:16]) return 0;
      if (line_cfg[l].udp_port != m.line_port[l][15:0]) return 0;
      if (line_cfg[l].group_valid != m.line_gv[l][7:0]) return 0;
      for (int g = 0; g < 8; g++) if (line_cfg[l].group_addr[g] != m.line_group[l][g]) return 0;
    end
    return gap_window == m.gap && fsm_gcfg.pend_timeout == m.pend_to &&
        fsm_gcfg.kill_on_legged == m.kill_on_legged && drain_req == m.drain_req;
  endfunction

  function automatic bit mon_cfg_ok();
    if (mon_cfg.enable != m.mon_enable) return 0;
    for (int st = 0; st < NSTAGE; st++) begin
      if (mon_cfg.map[st].prev_ok != m.mon_map[st][11:0]) return 0;
      if (mon_cfg.map[st].end_ok != m.mon_map[st][16]) return 0;
      if (mon_cfg.win[st].min != m.mon_win[st][15:0]) return 0;
      if (mon_cfg.win[st].max != m.mon_win[st][31:16]) return 0;
    end
    return 1;
  endfunction

  // The monitor's timestamp, stepped so that its high word moves every few
  // cycles
  always @(posedge clk) begin
    if (!rst_n) mon_now <= 0;
    else mon_now <= mon_now + 64'h0000_0000_4000_0001;
  end

  // Stimulus at the negative edge
  always @(negedge clk) begin
    if ($urandom_range(15) == 0) begin
      mon_cause = {$urandom, $urandom, $urandom, $urandom, $urandom};
    end
    if ($urandom_range(3) == 0) log_fill = LOG_FILL_W'($urandom_range(LOG_DEPTH));
    m.init_done = init_done;
    m.kill = kill;
    m.gross = gross;
    m.drained = drained;
    leg_rd_en = stage_reads_on && (focus_pair >= 0 || $urandom_range(1));
    est_rd_en = stage_reads_on && (focus_pair >= 0 || $urandom_range(1));
    cmp_rd_en = stage_reads_on && (focus_pair >= 0 || $urandom_range(1));
    fsm_rd_en = stage_reads_on && (focus_pair >= 0 || $urandom_range(1));
    bkt_rd_en = stage_reads_on && (focus_pair >= 0 || $urandom_range(1));
    lim_rd_en = stage_reads_on && (focus_slot[0] >= 0 || $urandom_range(1));
    leg_rd_pair = pick_pair();
    est_rd_pair = pick_pair();
    cmp_rd_pair = pick_pair();
    fsm_rd_pair = pick_pair();
    bkt_rd_pair = pick_pair();
    for (int l = 0; l < NUM_LEGS; l++) begin
      if (focus_slot[l] >= 0) lim_rd_slot[l] = slot_t'(focus_slot[l]);
      else lim_rd_slot[l] = $urandom_range(3) == 0 ? slot_t'($urandom) : slot_t'($urandom_range(7));
    end
    if (stats_on) begin
      stat = {$urandom, $urandom} & {$urandom, $urandom};
      stat[M_ST_COMMITS] = 0;
      stat[M_ST_COMMITS_REFUSED] = 0;
      if (stats_new_only) stat &= stat_vec_t'(4'hF) << 39;
      lost_valid = $urandom_range(3) == 0;
      lost_count = $urandom_range(3) == 0 ? {$urandom, $urandom} >> 8 : $urandom_range(9);
      for (int l = 0; l < 2; l++) begin
        drop_valid[l]  = $urandom_range(1);
        drop_reason[l] = drop_e'($urandom_range(15));
      end
    end else begin
      stat = 0;
      lost_valid = 0;
      drop_valid = 0;
    end
    irq_in = irq_events_on ? irq_vec_t'($urandom & $urandom & $urandom) : '0;
    irq_in[M_IRQ_KILL] = 0;
    irq_in[M_IRQ_COMMIT_DONE] = 0;
    irq_in[M_IRQ_COMMIT_REFUSED] = 0;
    irq_in[M_IRQ_DRAINED] = 0;
  end

  // Stage reads favour the first few pairs, which the tests write, or stay
  // on one pair while a test watches it

  function automatic pair_t pick_pair();
    if (focus_pair >= 0) return pair_t'(focus_pair);
    return $urandom_range(3) == 0 ? pair_t'($urandom) : pair_t'($urandom_range(7));
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // The other units' outputs while they are in reset
  task automatic reset_neighbours();
    others_done = 0;
    kill = 1;
    commit_ack = 0;
    stage_commit = 0;
    lk_cmd_busy = 0;
    lk_cmd_done = 0;
    fo_wr_done = 0;
    bk_rd_done = 0;
    pos_rd_done = 0;
    pos_wr_done = 0;
  endtask

  // Model at its reset values, and the other walks ending a while after ours
  task automatic reset_model(int others_delay);
    m.reset();
    kill_set_seen = 0;
    kill_clr_seen = 0;
    cause_clr_seen = 0;
    m.kill_set_count = 0;
    m.kill_clr_count = 0;
    fork
      begin
        @(negedge clk);
        while (!dut_init_done) @(negedge clk);
        repeat (others_delay) @(negedge clk);
        others_done = 1;
      end
    join_none
  endtask

  task automatic do_reset(int cycles, int others_delay);
    rst_n = 0;
    psel = 0;
    penable = 0;
    reset_neighbours();
    repeat (cycles) @(negedge clk);
    reset_model(others_delay);
  endtask

  function automatic bit [19:0] pair_addr(int p, int w, bit active = 0);
    return (active ? R_PAIR_ACT : R_PAIR_SHD) + 20'(p * 'h40 + w * 4);
  endfunction

  function automatic bit [31:0] rand_pair_value(int w);
    case (w)
      3: return $urandom_range(16, 2);
      default: return $urandom;
    endcase
  endfunction

  task automatic read_pair_all(int p);
    for (int w = 0; w < 15; w++) begin
      rd(pair_addr(p, w));
      rd(pair_addr(p, w, 1));
    end
  endtask

  function automatic bit [19:0] basket_addr(int p, int w, bit active = 0);
    return (active ? R_BASKET_ACT : R_BASKET_SHD) + 20'(p * 'h10 + w * 4);
  endfunction

  // Both windows of an entry, with its generation and flags
  task automatic read_basket_all(int p);
    for (int w = 0; w < 3; w++) begin
      rd(basket_addr(p, w));
      rd(basket_addr(p, w, 1));
    end
    rd(pair_addr(p, 11));
    rd(pair_addr(p, 11, 1));
    rd(pair_addr(p, 14));
  endtask

  task automatic set_drained_all(bit v);
    @(negedge clk);
    drained = v ? '1 : '0;
  endtask

  task automatic commit(bit [15:0] epoch);
    wr(R_COMMIT, epoch);
    wait_commit_idle();
  endtask

  // Reset values and the first cycle after reset
  task automatic test_reset();
    bit [31:0] data;
    bit [31:0] rd_word;
    bit err;
    int waits;
    longint start;
    // A transfer offered during reset never completes
    psel   = 1;
    pwrite = 0;
    paddr  = R_ID;
    repeat (2) @(negedge clk);
    penable = 1;
    repeat (4) begin
      @(negedge clk);
      check(!pready, "pready during reset");
    end
    // Leave reset with a setup phase in the first cycle
    rst_n = 1;
    apb(0, R_ID, 0, 4'hF, data, 0, 1);
    // A table read right away waits for every walk
    start = cyc;
    apb(0, pair_addr(3, 0), 0, 4'hF, data);
    check(last_done_cycle - start > 2 * NUM_PAIRS, "pair read waited for the walk");
    for (bit [19:0] a = 'h000; a < 'h100; a += 4) rd(a);
    for (bit [19:0] a = R_MON_CTRL; a < R_MON_CTRL + 'h100; a += 4) rd(a);
    for (int l = 0; l < 2; l++) for (int off = 0; off < 'h40; off += 4) rd(R_LINE + l * 'h40 + off);
    for (int w = 0; w < 8; w++) rd(R_DRAIN_REQ + 4 * w);
    for (int p = 0; p < 4; p++) read_pair_all(p * 85);
    for (int p = 0; p < 4; p++) read_basket_all(p * 85);
    rd(R_LIM_SHD + 4 * 1023);
    rd(R_LIM_ACT);
    for (int i = 0; i < NSTAT; i++) rd(R_CNT + 8 * i);
    check(kill_set_seen == 0 && kill_clr_seen == 0, "no kill strobes out of reset");
  endtask

  task automatic test_globals();
    bit [19:0] regs[] = '{R_GAP, R_PEND, R_FSM_CTRL, R_IRQ_ENABLE, R_LK_KEY, R_POS_WDATA};
    for (int i = 0; i < 60; i++) begin
      bit [19:0] a;
      int sel = $urandom_range(2);
      if (sel == 0) a = regs[$urandom_range(regs.size()-1)];
      else if (sel == 1) a = R_LINE + $urandom_range(1) * 'h40 + 4 * $urandom_range(15);
      else a = R_DRAIN_REQ + 4 * $urandom_range(7);
      wr(a, (a == R_LINE || a == R_LINE + 'h40) ? ($urandom & ~32'h4) : $urandom);
      rd(a);
    end
    @(negedge clk);
    gross = $urandom;
    rd(R_GROSS);
    // Back-to-back transfers with no idle cycle between them
    begin
      bit [31:0] data;
      for (int i = 0; i < 20; i++) begin
        case ($urandom_range(
            3
        ))
          0: apb(1, R_GAP, $urandom, 4'hF, data, 1);
          1: apb(0, R_GAP, 0, 4'hF, data, 1);
          2: apb(0, R_CNT + 8 * $urandom_range(38), 0, 4'hF, data, 1);
          default: apb(0, pair_addr($urandom_range(7), $urandom_range(14)), 0, 4'hF, data, 1);
        endcase
      end
      apb_idle();
    end
  endtask

  task automatic test_errors();
    bit [31:0] data;
    bit [19:0] bad[] = '{
        'h00C,
        'h002,
        'h0FC,
        'h0E8,
        'h04C,
        'h080 + 1,
        'h10C,
        'h240,
        'h1160 + 8,
        'h1208,
        'h1500,
        R_PAIR_SHD + 'h3C,
        R_PAIR_ACT + 'h7C,
        'h1A00C,
        'h1B0FC,
        'h1C000,
        'hFFFFC,
        'h0C8,
        'h0EC,
        'h1160,
        'h1164,
        'h0FFC,
        'h11FC,
        'h13FC,
        'h0FFFC,
        'h180,
        'h1C0,
        'h08C,
        'h098,
        'h0E8,
        'h0CC,
        'h05C,
        'h09C,
        'h00C,
        'h01C,
        'h02C,
        'h03C,
        'h04C,
        'h0F0,
        'h10C,
        'h11C,
        'h14C
    };
    foreach (bad[i]) begin
      rd(bad[i]);
      wr(bad[i], $urandom);
    end
    // Read-only registers and windows
    wr(R_ID, 1);
    wr(R_EPOCH, 1);
    wr(R_GROSS, 1);
    wr(R_DRAINED + 4, 1);
    wr(R_CNT + 8, 1);
    wr(R_LOST + 4, 1);
    wr(R_RISK_ACT, 1);
    wr(pair_addr(2, 0, 1), 1);
    wr(pair_addr(2, 11), 1);
    wr(pair_addr(2, 14), 1);
    wr(R_LIM_ACT + 8, 1);
    wr(R_LIM_ACT, 1);
    wr(R_LIM_ACT + 4 * 1023, 1);
    wr(basket_addr(2, 0, 1), 1);
    wr(basket_addr(255, 1, 1), 1);
    wr(basket_addr(2, 2), 1);
    wr(basket_addr(2, 3), 1);
    rd(basket_addr(2, 3, 1));
    wr(R_PAIR_ACT, 1);
    wr(R_PAIR_ACT + 'h3FF8, 1);
    wr(R_RISK_ACT + 12, 1);
    wr(R_DRAINED, 1);
    wr(R_DROP, 1);
    wr(R_LOST, 1);
    wr(R_CNT, 1);
    wr(R_BK_DATA + 4, 1);
    // Byte strobes
    apb(1, R_GAP, 7, 4'h3, data);
    apb(1, pair_addr(1, 5), 7, 4'h0, data);
    apb(1, basket_addr(1, 0), 32'h1_0005, 4'h7, data);
    apb(1, basket_addr(1, 1), 7, 4'hE, data);
    // K's range does not apply to the basket word at the same offset
    wr(basket_addr(1, 3), 1);
    read_basket_all(1);
    // Illegal field values
    wr(pair_addr(1, 3), 1);
    wr(pair_addr(1, 3), 17);
    wr(pair_addr(1, 3), 31);
    wr(R_LINE, 32'h6);
    wr(R_LK_CMD, 2);
    wr(R_LK_CMD, 3);
    read_pair_all(1);
    rd(R_GAP);
  endtask

  task automatic test_banking();
    // Random shadow writes to a few pairs, reads of both windows
    set_drained_all(1);
    for (int i = 0; i < 80; i++) begin
      int p = $urandom_range(7);
      int w = $urandom_range(10);
      wr(pair_addr(p, w), rand_pair_value(w));
      rd(pair_addr(p, $urandom_range(14), $urandom_range(1)));
      if ($urandom_range(3) == 0) begin
        w = $urandom_range(1);
        wr(basket_addr(p, w), $urandom);
        rd(basket_addr(p, $urandom_range(2), $urandom_range(1)));
      end
    end
    for (int p = 0; p < 8; p++) read_pair_all(p);
    for (int p = 0; p < 8; p++) read_basket_all(p);
    commit(16'h0011);
    for (int p = 0; p < 8; p++) read_pair_all(p);
    for (int p = 0; p < 8; p++) read_basket_all(p);
    rd(R_EPOCH);
    rd(R_COMMIT);
    rd(R_COMMIT_STATUS);
    // A partial write after a commit starts from the active entry
    for (int r = 0; r < 3; r++) begin
      for (int p = 0; p < 8; p++) begin
        wr(pair_addr(p, $urandom_range(10)), rand_pair_value(3));
        wr(pair_addr(p, 3), rand_pair_value(3));
      end
      commit(16'h0020 + r);
      for (int p = 0; p < 8; p++) read_pair_all(p);
    end
  endtask

  task automatic test_derived();
    bit [31:0] betas[] = '{0, 1, 4096, 32'hF000, 32'h8000, 32'h7FFF, 32'hFFFF, 2048, 6144};
    bit [31:0] sizes[] = '{0, 1, 100, 24'hFFFFFF, 24'h800000, 3};
    set_drained_all(1);
    foreach (betas[i]) begin
      wr(pair_addr(6, 2), betas[i]);
      foreach (sizes[j]) begin
        wr(pair_addr(6, 5), sizes[j]);
        rd(pair_addr(6, 13));
      end
      rd(pair_addr(6, 11));
    end
    foreach (betas[i]) begin
      wr(pair_addr(7, 4), {$urandom_range(255), 8'(betas[i] * 37)});
      rd(pair_addr(7, 12));
    end
    wr(pair_addr(7, 4), 16'hFFFF);
    rd(pair_addr(7, 12));
    // Generation: an enable or leg change and back
    commit(16'h0030);
    rd(pair_addr(6, 11, 1));
    wr(pair_addr(6, 0), 1);
    rd(pair_addr(6, 11));
    wr(pair_addr(6, 0), 0);
    rd(pair_addr(6, 11));
    wr(pair_addr(6, 1), 32'h0005_0004);
    rd(pair_addr(6, 11));
    rd(pair_addr(6, 14));
    commit(16'h0031);
    rd(pair_addr(6, 11, 1));
    // Generation wraps
    for (int i = 0; i < 260; i++) begin
      wr(pair_addr(5, 2), i);
      commit(16'h0100 + i);
    end
    rd(pair_addr(5, 11, 1));
  endtask

  // Stage pulses driven here, in order, with reads on every port
  task automatic test_commit_flow();
    auto_commit = 0;
    set_drained_all(1);
    for (int r = 0; r < 6; r++) begin
      for (int i = 0; i < 12; i++)
      wr(pair_addr($urandom_range(7), $urandom_range(10)), rand_pair_value(3));
      for (int i = 0; i < 4; i++) begin
        int w = $urandom_range(1);
        wr(basket_addr($urandom_range(7), w), $urandom);
      end
      for (int i = 0; i < 4; i++) wr(R_LIM_SHD + 4 * $urandom_range(7), $urandom);
      wr(R_RISK_SHD + 4 * $urandom_range(3), $urandom);
      wr(R_COMMIT, 16'h0200 + r);
      rd(R_COMMIT_STATUS);
      rd(R_STATUS);
      repeat ($urandom_range(5)) @(negedge clk);
      ack_commit();
      for (int t = 0; t < 6; t++) begin
        repeat ($urandom_range(12, 1)) @(negedge clk);
        pulse_stage(t);
        rd(R_EPOCH);
      end
      rd(R_COMMIT_STATUS);
      rd(R_IRQ_STATUS);
      wr(R_IRQ_STATUS, 32'h7FF);
    end
    auto_commit = 1;
  endtask

  // The commit ends with its last pulse, and two pulses may come in one
  // cycle, as the estimator's pair and limit pulses do. The five table
  // pulses keep their stage order and risk's comes in every position among
  // them, so in rounds 0 to 4 the limit pulse ends the commit. Rounds 0 to 5
  // read the status between pulses; rounds 6 to 8 hold a pair write and a
  // limit write until the last pulse.
  task automatic test_commit_any_order();
    longint last_cycle;
    auto_commit = 0;
    set_drained_all(1);
    for (int r = 0; r < 9; r++) begin
      int order[$];
      bit [5:0] masks[$];
      for (int t = 0; t < 5; t++) order.push_back(t);
      order.insert(r % 6, 5);
      while (order.size() > 0) begin
        bit [5:0] mask;
        mask = 0;
        mask[order.pop_front()] = 1;
        if (order.size() > 1 && $urandom_range(2) == 0) mask[order.pop_front()] = 1;
        masks.push_back(mask);
      end
      wr(pair_addr($urandom_range(7), 9), $urandom);
      wr(R_LIM_SHD + 4 * $urandom_range(7), $urandom);
      wr(R_RISK_SHD + 4 * $urandom_range(3), $urandom);
      wr(R_COMMIT, 16'h0800 + r);
      ack_commit();
      if (r < 6) begin
        foreach (masks[i]) begin
          repeat ($urandom_range(4, 1)) @(negedge clk);
          pulse_mask(masks[i]);
          rd(R_COMMIT_STATUS);
          rd(R_EPOCH);
          rd(R_IRQ_STATUS);
        end
        wr(R_IRQ_STATUS, 32'h7FF);
      end else begin
        last_cycle = 0;
        fork
          begin
            foreach (masks[i]) begin
              repeat ($urandom_range(8, 2)) @(negedge clk);
              pulse_mask(masks[i]);
            end
            last_cycle = cyc;
          end
          begin
            wr(pair_addr($urandom_range(7), 9), $urandom);
            check(last_done_cycle > last_cycle && last_cycle != 0,
                  "pair write held until the last pulse");
            wr(R_LIM_SHD + 4 * $urandom_range(7), $urandom);
          end
        join
      end
    end
    for (int p = 0; p < 8; p++) rd(pair_addr(p, 9, 1));
    for (int l = 0; l < 8; l++) rd(R_LIM_ACT + 4 * l);
    rd(R_RISK_ACT);
    auto_commit = 1;
  endtask

  // The global risk values switch with the limit pulse, together with the
  // limit and bucket tables, and risk's pulse only puts the epoch in force.
  // Round 0 sends risk's pulse ahead of the limit pulse, round 1 behind it.
  task automatic test_global_flip();
    auto_commit = 0;
    set_drained_all(1);
    for (int r = 0; r < 2; r++) begin
      bit [31:0] band_old;
      bit [31:0] band_new;
      epoch_t epoch_old;
      band_old  = risk_gcfg.band;
      band_new  = ~band_old;
      epoch_old = u_dut.epoch;
      wr(R_RISK_SHD, band_new);
      wr(R_COMMIT, 16'h0900 + r);
      ack_commit();
      for (int t = 0; t < 4; t++) pulse_stage(t);
      check(risk_gcfg.band == band_old, "global values held until the limit pulse");
      if (r == 0) begin
        pulse_stage(5);
        check(risk_gcfg.band == band_old, "global values held at risk's pulse");
        check(u_dut.epoch == 16'h0900, "epoch in force at risk's pulse");
        pulse_stage(4);
        check(risk_gcfg.band == band_new, "global values switched at the limit pulse");
      end else begin
        pulse_stage(4);
        check(risk_gcfg.band == band_new, "global values switched at the limit pulse");
        check(u_dut.epoch == epoch_old, "epoch held until risk's pulse");
        pulse_stage(5);
        check(u_dut.epoch == 16'h0901, "epoch in force at risk's pulse");
      end
      rd(R_EPOCH);
      rd(R_RISK_ACT);
      rd(R_COMMIT_STATUS);
    end
    auto_commit = 1;
  endtask

  // Shadow writes and a second commit wait until the first has passed risk
  task automatic test_holdoff();
    longint risk_cycle;
    bit [31:0] data;
    auto_commit = 0;
    set_drained_all(1);
    wr(pair_addr(2, 9), 32'h1234_5678);
    wr(R_COMMIT, 16'h0300);
    fork
      begin
        repeat (3) @(negedge clk);
        ack_commit();
        for (int t = 0; t < 6; t++) begin
          repeat (10) @(negedge clk);
          pulse_stage(t);
        end
        risk_cycle = cyc;
      end
      begin
        wr(pair_addr(2, 9), 32'h0BAD_CAFE);
        check(last_done_cycle > risk_cycle && risk_cycle != 0, "pair write held until risk");
        wr(R_LIM_SHD + 12, 99);
        wr(R_RISK_SHD, 5);
      end
    join
    rd(pair_addr(2, 9));
    rd(pair_addr(2, 9, 1));
    // A second commit written while the first is in flight
    wr(R_COMMIT, 16'h0301);
    risk_cycle = 0;
    fork
      begin
        ack_commit();
        for (int t = 0; t < 6; t++) begin
          repeat (6) @(negedge clk);
          pulse_stage(t);
        end
        risk_cycle = cyc;
      end
      begin
        wr(R_COMMIT, 16'h0302);
        check(last_done_cycle > risk_cycle && risk_cycle != 0, "second commit held until risk");
        rd(R_COMMIT_STATUS);
        ack_commit();
        run_stages(3);
      end
    join
    rd(R_EPOCH);
    rd(pair_addr(2, 9, 1));
    auto_commit = 1;
  endtask

  task automatic test_refused();
    set_drained_all(0);
    // k changes need no drain
    wr(pair_addr(3, 3), 9);
    commit(16'h0400);
    rd(R_COMMIT_STATUS);
    rd(pair_addr(3, 3, 1));
    // A leg change on an undrained pair refuses the whole commit
    wr(pair_addr(3, 1), 32'h0022_0011);
    wr(pair_addr(4, 8), 77);
    wr(R_LIM_SHD + 40, 1234);
    rd(pair_addr(3, 14));
    wr(R_COMMIT, 16'h0401);
    check(!m.busy, "refused commit starts nothing");
    rd(R_COMMIT_STATUS);
    rd(R_EPOCH);
    rd(R_IRQ_STATUS);
    read_pair_all(3);
    read_pair_all(4);
    rd(R_LIM_SHD + 40);
    rd(R_LIM_ACT + 40);
    rd(R_CNT + 8 * M_ST_COMMITS_REFUSED);
    // A beta change on another undrained pair, then drain only pair 3
    wr(pair_addr(5, 2), 32'h1111);
    @(negedge clk);
    drained[3] = 1;
    wr(R_COMMIT, 16'h0402);
    rd(R_COMMIT_STATUS);
    @(negedge clk);
    drained[5] = 1;
    commit(16'h0403);
    rd(R_COMMIT_STATUS);
    read_pair_all(3);
    read_pair_all(5);
    rd(R_LIM_ACT + 40);
    rd(R_CNT + 8 * M_ST_COMMITS);
    rd(R_CNT + 8 * M_ST_COMMITS_REFUSED);
    wr(R_IRQ_STATUS, 32'h7FF);
    rd(R_IRQ_STATUS);
    // Reverting the legs clears the structural flag
    wr(pair_addr(3, 1), 0);
    rd(pair_addr(3, 14));
    wr(pair_addr(3, 1), 32'h0022_0011);
    rd(pair_addr(3, 14));
    rd(pair_addr(3, 11));
  endtask

  // A read whose data the test itself looks at, besides the model's check
  task automatic rd_value(input bit [19:0] a, output bit [31:0] data);
    apb(0, a, 0, 4'hF, data);
  endtask

  // Leg c's derived words, and the generation and structural flag that each
  // basket field moves on its own
  task automatic test_basket_derived();
    bit [31:0] betas[] = '{
        0,
        1,
        4096,
        32'hF000,
        32'h8000,
        32'h7FFF,
        32'hFFFF,
        2048,
        6144,
        32'hE000
    };
    bit [31:0] sizes[] = '{0, 1, 100, 24'hFFFFFF, 24'h800000, 3};
    bit [31:0] data;
    bit [31:0] leg_c;
    bit [31:0] beta_c;
    set_drained_all(1);
    foreach (betas[i]) begin
      wr(basket_addr(6, 1), betas[i]);
      wr(pair_addr(6, 2), betas[betas.size()-1-i]);
      foreach (sizes[j]) begin
        wr(pair_addr(6, 5), sizes[j]);
        rd(basket_addr(6, 2));
        rd(pair_addr(6, 13));
      end
      rd(pair_addr(6, 11));
      rd(pair_addr(6, 14));
    end
    wr(basket_addr(6, 0), 32'h0001_0123);
    commit(16'h0420);
    read_basket_all(6);
    leg_c  = m.pair_word(m.act[6], W_LEG_C, 6);
    beta_c = m.pair_word(m.act[6], W_BETA_C, 6);
    for (int f = 0; f < 3; f++) begin
      case (f)
        0: wr(basket_addr(6, 0), leg_c ^ 32'h0001_0000);
        1: wr(basket_addr(6, 0), leg_c ^ 32'h0000_0200);
        default: wr(basket_addr(6, 1), beta_c ^ 32'h0000_0001);
      endcase
      rd(pair_addr(6, 11));
      rd_value(pair_addr(6, 14), data);
      check(data == 32'h3, $sformatf("basket field %0d is structural", f));
      wr(basket_addr(6, 0), leg_c);
      wr(basket_addr(6, 1), beta_c);
      rd(pair_addr(6, 11));
      rd_value(pair_addr(6, 14), data);
      check(data == 32'h1, $sformatf("basket field %0d put back clears STRUCT", f));
    end
    // A size change alone is not structural but moves QTY_C
    wr(pair_addr(6, 5), 4000);
    read_basket_all(6);
    commit(16'h0421);
    read_basket_all(6);
    // The butterfly of the register description's example
    wr(pair_addr(7, 1), 32'h0004_0003);
    wr(pair_addr(7, 2), 32'h2000);
    wr(basket_addr(7, 0), 32'h0001_0005);
    wr(basket_addr(7, 1), 32'hF000);
    wr(pair_addr(7, 5), 100);
    rd_value(pair_addr(7, 13), data);
    check(data == 200, "butterfly QTY_B");
    rd_value(basket_addr(7, 2), data);
    check(data == 32'h8000_0064, "butterfly QTY_C");
    rd_value(pair_addr(7, 14), data);
    check(data == 3, "butterfly STATE");
    commit(16'h0422);
    read_basket_all(7);
  endtask

  // The first write after a commit copies the whole entry, basket fields
  // included, whichever window it goes to
  task automatic test_basket_copy();
    bit [31:0] data;
    set_drained_all(1);
    wr(basket_addr(4, 0), 32'h0001_0155);
    wr(basket_addr(4, 1), 32'h0000_E800);
    wr(pair_addr(4, 5), 1000);
    wr(pair_addr(4, 1), 32'h0002_0001);
    commit(16'h0430);
    wr(pair_addr(4, 8), 55);
    read_basket_all(4);
    rd_value(basket_addr(4, 0), data);
    check(data == 32'h0001_0155, "pair window write copied LEG_C");
    rd_value(basket_addr(4, 1), data);
    check(data == 32'h0000_E800, "pair window write copied BETA_C");
    commit(16'h0431);
    wr(basket_addr(4, 1), 32'h0000_1800);
    read_pair_all(4);
    read_basket_all(4);
    rd_value(pair_addr(4, 5), data);
    check(data == 1000, "basket window write copied SIZE");
    commit(16'h0432);
    read_pair_all(4);
    read_basket_all(4);
    // Later writes to a pending entry keep its pending fields in both windows
    wr(basket_addr(4, 0), 32'h0000_0155);
    wr(pair_addr(4, 2), 32'h0000_2000);
    wr(basket_addr(4, 1), 32'h0000_F000);
    wr(pair_addr(4, 5), 77);
    read_pair_all(4);
    read_basket_all(4);
    commit(16'h0433);
    read_pair_all(4);
    read_basket_all(4);
  endtask

  // A structural basket change on an undrained pair refuses the whole
  // commit, and the same change goes through once the pair is drained
  task automatic test_basket_refused();
    bit [31:0] leg_c;
    bit [31:0] beta_c;
    set_drained_all(0);
    wr(pair_addr(3, 5), 500);
    commit(16'h0440);
    rd(R_COMMIT_STATUS);
    read_basket_all(3);
    leg_c  = m.pair_word(m.act[3], W_LEG_C, 3);
    beta_c = m.pair_word(m.act[3], W_BETA_C, 3);
    for (int f = 0; f < 3; f++) begin
      case (f)
        0: wr(basket_addr(3, 0), leg_c ^ 32'h0001_0000);
        1: wr(basket_addr(3, 0), leg_c ^ 32'h0000_0011);
        default: wr(basket_addr(3, 1), beta_c ^ 32'h0000_8000);
      endcase
      wr(pair_addr(2, 8), $urandom);
      wr(R_LIM_SHD + 4 * 9, $urandom);
      wr(R_COMMIT, 16'h0441 + f);
      check(!m.busy && m.refused, $sformatf("basket field %0d change refused", f));
      rd(R_COMMIT_STATUS);
      rd(R_EPOCH);
      read_basket_all(3);
      rd(pair_addr(2, 8));
      rd(pair_addr(2, 8, 1));
      rd(R_LIM_SHD + 4 * 9);
      rd(R_LIM_ACT + 4 * 9);
      wr(basket_addr(3, 0), leg_c);
      wr(basket_addr(3, 1), beta_c);
      read_basket_all(3);
    end
    // Nothing structural is left, so the next commit goes through undrained
    commit(16'h0444);
    rd(R_COMMIT_STATUS);
    read_basket_all(3);
    rd(pair_addr(2, 8, 1));
    // Pair 3 turns into a basket once drained
    wr(basket_addr(3, 0), 32'h0001_0033);
    wr(basket_addr(3, 1), 32'h0000_F000);
    wr(R_COMMIT, 16'h0445);
    rd(R_COMMIT_STATUS);
    @(negedge clk);
    drained[3] = 1;
    commit(16'h0446);
    check(!m.refused, "drained basket change accepted");
    rd(R_COMMIT_STATUS);
    rd(R_EPOCH);
    read_basket_all(3);
    rd(R_CNT + 8 * M_ST_COMMITS_REFUSED);
    wr(R_IRQ_STATUS, 32'h7FF);
  endtask

  // Leg c's fields switch in each table at that table's own pulse, together
  // with the pair fields of the same entry
  task automatic test_basket_flip();
    pair_m old_e;
    pair_m new_e;
    set_drained_all(1);
    wr(basket_addr(5, 0), 32'h0001_02AA);
    wr(basket_addr(5, 1), 32'h0000_9000);
    wr(pair_addr(5, 1), 32'h0004_0003);
    wr(pair_addr(5, 5), 300);
    commit(16'h0450);
    old_e = m.act[5];
    auto_commit = 0;
    focus_pair = 5;
    wr(basket_addr(5, 0), 32'h0000_0111);
    wr(basket_addr(5, 1), 32'h0000_0800);
    wr(pair_addr(5, 1), 32'h0006_0005);
    wr(pair_addr(5, 5), 301);
    new_e = m.shd[5];
    check(
        new_e.basket != old_e.basket && new_e.slot_c != old_e.slot_c &&
            new_e.beta_c != old_e.beta_c && new_e.qty_c != old_e.qty_c &&
            new_e.beta_c_neg != old_e.beta_c_neg,
        "every basket field changes");
    wr(R_COMMIT, 16'h0451);
    ack_commit();
    for (int t = 0; t <= 6; t++) begin
      pair_m leg_e;
      pair_m est_e;
      pair_m fsm_e;
      repeat (3) @(negedge clk);
      leg_e = (t > 0) ? new_e : old_e;
      est_e = (t > 1) ? new_e : old_e;
      fsm_e = (t > 3) ? new_e : old_e;
      check(
          leg_rd_data.basket == leg_e.basket && leg_rd_data.slot_c == leg_e.slot_c &&
              leg_rd_data.slot_b == leg_e.slot_b,
          $sformatf("leg table before pulse %0d", t));
      check(
          est_rd_data.basket == est_e.basket && est_rd_data.beta_c == est_e.beta_c &&
              est_rd_data.gen == est_e.gen,
          $sformatf("estimator table before pulse %0d", t));
      check(
          fsm_rd_data.basket == fsm_e.basket && fsm_rd_data.qty_c == fsm_e.qty_c &&
              fsm_rd_data.beta_c_neg == fsm_e.beta_c_neg && fsm_rd_data.qty_a == fsm_e.size,
          $sformatf("pair FSM table before pulse %0d", t));
      if (t < 6) pulse_stage(t);
    end
    focus_pair  = -1;
    auto_commit = 1;
    read_basket_all(5);
  endtask

  // WEIGHTED: read back in both banks, structural like BETA, refused on an
  // undrained pair, and switched in the leg table at the fan-out pulse
  task automatic test_weighted();
    bit [31:0] data;
    bit [7:0] gen_act;
    pair_m old_e;
    pair_m new_e;
    set_drained_all(1);
    wr(pair_addr(9, 0), 1);
    wr(pair_addr(9, 1), 32'h0002_0001);
    commit(16'h0460);
    rd_value(pair_addr(9, 11, 1), data);
    gen_act = data[7:0];
    check(gen_act == m.act[9].gen, "active GEN of pair 9");

    // Set and cleared again on its own, with ENABLE held
    wr(pair_addr(9, 0), 3);
    rd(pair_addr(9, 0));
    rd(pair_addr(9, 0, 1));
    rd_value(pair_addr(9, 14), data);
    check(data == 32'h3, "WEIGHTED change is structural");
    rd_value(pair_addr(9, 14, 1), data);
    check(data == 32'h3, "active window shows the same STATE");
    rd_value(pair_addr(9, 11), data);
    check(data == 32'(8'(gen_act + 8'd1)), "WEIGHTED change counts in GEN");
    wr(pair_addr(9, 0), 1);
    rd_value(pair_addr(9, 14), data);
    check(data == 32'h1, "WEIGHTED put back clears STRUCT");
    rd_value(pair_addr(9, 11), data);
    check(data == 32'(gen_act), "WEIGHTED put back restores GEN");

    // ENABLE and WEIGHTED changed together still add one to GEN
    wr(pair_addr(9, 0), 2);
    rd_value(pair_addr(9, 11), data);
    check(data == 32'(8'(gen_act + 8'd1)), "ENABLE and WEIGHTED together add one");
    rd_value(pair_addr(9, 14), data);
    check(data == 32'h3, "ENABLE with WEIGHTED is structural");

    // Bits above [1] are ignored
    wr(pair_addr(9, 0), 32'hFFFF_FFFC | 32'h3);
    rd(pair_addr(9, 0));
    rd(pair_addr(9, 0, 1));

    // Undrained: the commit is refused and nothing switches
    @(negedge clk);
    drained[9] = 0;
    wr(pair_addr(2, 8), $urandom);
    wr(R_COMMIT, 16'h0461);
    check(!m.busy && m.refused, "WEIGHTED change on an undrained pair refused");
    rd(R_COMMIT_STATUS);
    rd(R_EPOCH);
    rd(pair_addr(9, 0));
    rd(pair_addr(9, 0, 1));
    rd(pair_addr(9, 11));
    rd(pair_addr(9, 11, 1));
    rd(pair_addr(9, 14));
    rd(pair_addr(2, 8, 1));

    // Drained: accepted, and each table takes the entry at its own pulse
    @(negedge clk);
    drained[9] = 1;
    old_e = m.act[9];
    new_e = m.shd[9];
    check(!old_e.weighted && new_e.weighted && new_e.gen == 8'(old_e.gen + 8'd1),
          "model holds the WEIGHTED change and its generation");
    auto_commit = 0;
    focus_pair  = 9;
    wr(R_COMMIT, 16'h0462);
    check(m.busy && !m.refused, "drained WEIGHTED change accepted");
    ack_commit();
    for (int t = 0; t <= 6; t++) begin
      pair_m leg_e;
      pair_m est_e;
      repeat (3) @(negedge clk);
      leg_e = (t > 0) ? new_e : old_e;
      est_e = (t > 1) ? new_e : old_e;
      check(leg_rd_data.weighted == leg_e.weighted && leg_rd_data.enable == leg_e.enable,
            $sformatf("leg table WEIGHTED before pulse %0d", t));
      check(est_rd_data.gen == est_e.gen, $sformatf("estimator GEN before pulse %0d", t));
      if (t < 6) pulse_stage(t);
    end
    focus_pair  = -1;
    auto_commit = 1;
    wait_commit_idle();
    rd(R_COMMIT_STATUS);
    rd(R_EPOCH);
    rd_value(pair_addr(9, 0, 1), data);
    check(data == 32'h3, "active CTRL after the commit");
    rd_value(pair_addr(9, 11, 1), data);
    check(data == 32'(8'(gen_act + 8'd1)), "active GEN after the commit");
    rd_value(pair_addr(9, 14), data);
    check(data == 32'h0, "STATE clear after the commit");

    // The register description's example: a drained pair switched to
    // weighted mids, and back to plain ones
    wr(pair_addr(10, 0), 1);
    wr(pair_addr(10, 1), 32'h0004_0003);
    wr(pair_addr(10, 2), 32'h1000);
    commit(16'h0463);
    rd_value(pair_addr(10, 11, 1), data);
    gen_act = data[7:0];
    wr(pair_addr(10, 0), 3);
    rd_value(pair_addr(10, 14), data);
    check(data == 32'h3, "example STATE");
    rd_value(pair_addr(10, 11), data);
    check(data == 32'(8'(gen_act + 8'd1)), "example GEN");
    commit(16'h0464);
    rd_value(pair_addr(10, 0, 1), data);
    check(data == 32'h3, "example active CTRL");
    rd_value(pair_addr(10, 11, 1), data);
    check(data == 32'(8'(gen_act + 8'd1)), "example active GEN");
    wr(pair_addr(10, 0), 1);
    rd_value(pair_addr(10, 11), data);
    check(data == 32'(8'(gen_act + 8'd2)), "back to plain mids counts again");
    commit(16'h0465);
    read_pair_all(9);
    read_pair_all(10);

    // Entries 3 to 5 stay weighted for the tests that follow, so that the
    // entries the property run watches are read as weighted whatever the seed
    set_drained_all(1);
    for (int p = 3; p <= 5; p++) begin
      wr(pair_addr(p, 0), m.pair_word(m.pair_view(p), 0, p) | 32'h2);
    end
    commit(16'h0466);
    for (int p = 3; p <= 5; p++) begin
      rd(pair_addr(p, 0, 1));
      focus_pair = p;
      repeat (4) @(negedge clk);
      check(leg_rd_data.weighted, $sformatf("pair %0d read as weighted", p));
    end
    focus_pair = -1;
  endtask

  // The limit table's third read port: each port on its own slot, all three
  // on one slot, and leg c's port across a commit
  task automatic test_basket_limits();
    bit [31:0] lims[3];
    int slots[3][3] = '{'{10, 11, 12}, '{12, 12, 12}, '{11, 12, 10}};
    for (int l = 0; l < 3; l++) begin
      lims[l] = $urandom;
      wr(R_LIM_SHD + 4 * (10 + l), lims[l]);
    end
    commit(16'h0460);
    foreach (slots[i]) begin
      for (int l = 0; l < 3; l++) focus_slot[l] = slots[i][l];
      repeat (3) @(negedge clk);
      for (int l = 0; l < 3; l++) begin
        check(lim_rd_data[l] == lims[slots[i][l]-10], $sformatf(
              "limit port %0d on slot %0d", l, slots[i][l]));
      end
    end
    auto_commit = 0;
    focus_slot  = '{10, 11, 12};
    wr(R_LIM_SHD + 4 * 12, ~lims[2]);
    wr(R_COMMIT, 16'h0461);
    ack_commit();
    for (int t = 0; t < 6; t++) begin
      repeat (3) @(negedge clk);
      check(lim_rd_data[2] == ((t > 4) ? ~lims[2] : lims[2]), $sformatf(
            "leg c limit before pulse %0d", t));
      pulse_stage(t);
    end
    repeat (3) @(negedge clk);
    check(lim_rd_data[2] == ~lims[2] && lim_rd_data[0] == lims[0], "limits after the commit");
    focus_slot  = '{-1, -1, -1};
    auto_commit = 1;
  endtask

  task automatic test_drain();
    set_drained_all(0);
    wr(R_IRQ_STATUS, 32'h7FF);
    wr(R_IRQ_ENABLE, 1 << M_IRQ_DRAINED);
    wr(R_DRAIN_REQ + 4, 32'h0000_0100);
    rd(R_DRAIN_REQ + 4);
    rd(R_IRQ_STATUS);
    @(negedge clk);
    drained[40] = 1;
    repeat (3) @(negedge clk);
    rd(R_DRAINED + 4);
    rd(R_IRQ_STATUS);
    wr(R_IRQ_STATUS, 1 << M_IRQ_DRAINED);
    rd(R_IRQ_STATUS);
    // Drained without a request raises nothing; a request on it does
    @(negedge clk);
    drained[200] = 1;
    repeat (3) @(negedge clk);
    rd(R_IRQ_STATUS);
    wr(R_DRAIN_REQ + 24, 32'h0000_0100);
    repeat (2) @(negedge clk);
    rd(R_IRQ_STATUS);
    @(negedge clk);
    drained = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    for (int w = 0; w < 8; w++) rd(R_DRAINED + 4 * w);
    wr(R_DRAIN_REQ + 4, 0);
    wr(R_DRAIN_REQ + 24, 0);
    wr(R_IRQ_STATUS, 32'h7FF);
    wr(R_IRQ_ENABLE, 0);
  endtask

  task automatic read_counters();
    for (int i = 0; i < NSTAT; i++) begin
      rd(R_CNT + 8 * i);
      rd(R_CNT + 8 * i + 4);
    end
    rd(R_LOST);
    rd(R_LOST + 4);
    for (int l = 0; l < 2; l++)
      for (int r = 0; r < 16; r++) begin
        rd(R_DROP + 'h80 * l + 8 * r);
        rd(R_DROP + 'h80 * l + 8 * r + 4);
      end
  endtask

  task automatic test_counters();
    stats_on = 1;
    repeat (400) @(negedge clk);
    stats_on = 0;
    repeat (2) @(negedge clk);
    read_counters();
    // A high word read returns the last low read's snapshot
    rd(R_CNT + 4);
    rd(R_LOST + 4);
    rd(R_LOST);
    rd(R_GAP);
    rd(pair_addr(1, 1));
    rd(R_CNT + 8 * 5 + 4);
    rd(R_LOST);
    wr(R_GAP, 77);
    rd(R_DROP + 4);
    // Clear under traffic
    stats_on = 1;
    repeat (50) @(negedge clk);
    wr(R_STAT_CLEAR, 1);
    repeat (30) @(negedge clk);
    stats_on = 0;
    repeat (2) @(negedge clk);
    read_counters();
    wr(R_STAT_CLEAR, 0);
    rd(R_STAT_CLEAR);
    read_counters();
  endtask

  task automatic check_kill_strobes();
    @(negedge clk);
    check(kill_set_seen == m.kill_set_count && kill_clr_seen == m.kill_clr_count, $sformatf(
          "kill strobes %0d/%0d, expected %0d/%0d",
          kill_set_seen,
          kill_clr_seen,
          m.kill_set_count,
          m.kill_clr_count
          ));
  endtask

  task automatic test_kill_irq();
    wr(R_IRQ_STATUS, 32'h7FF);
    wr(R_IRQ_ENABLE, 32'h7FF);
    rd(R_KILL);
    wr(R_KILL, 2);
    check_kill_strobes();
    @(negedge clk);
    kill = 0;
    rd(R_KILL);
    rd(R_STATUS);
    wr(R_KILL, 1);
    check_kill_strobes();
    @(negedge clk);
    kill = 1;
    repeat (2) @(negedge clk);
    rd(R_IRQ_STATUS);
    wr(R_KILL, 3);
    check_kill_strobes();
    wr(R_KILL, 0);
    check_kill_strobes();
    for (int i = 0; i < 8; i++) begin
      wr(R_KILL, $urandom);
      check_kill_strobes();
    end
    // Unit events, enable mask and write-one-to-clear
    irq_events_on = 1;
    repeat (20) @(negedge clk);
    irq_events_on = 0;
    repeat (2) @(negedge clk);
    rd(R_IRQ_STATUS);
    for (int i = 0; i < 8; i++) begin
      wr(R_IRQ_ENABLE, $urandom);
      wr(R_IRQ_STATUS, $urandom);
      rd(R_IRQ_STATUS);
    end
    // Clear while events arrive
    irq_events_on = 1;
    for (int i = 0; i < 10; i++) wr(R_IRQ_STATUS, $urandom);
    irq_events_on = 0;
    repeat (2) @(negedge clk);
    rd(R_IRQ_STATUS);
    wr(R_IRQ_STATUS, 32'h7FF);
    wr(R_IRQ_ENABLE, 0);
  endtask

  task automatic wait_cmd(int i);
    while (m.cmd_busy[i]) @(negedge clk);
    repeat (2) @(negedge clk);
  endtask

  task automatic test_commands();
    for (int r = 0; r < 6; r++) begin
      wr(R_LK_KEY, $urandom);
      wr(R_LK_CMD, {$urandom} & 32'hFFFF_FFF1);
      wr(R_LK_KEY, $urandom);
      wait_cmd(0);
      rd(R_LK_STATUS);
      rd(R_LK_CMD);
      wr(R_FO_CMD, $urandom);
      wait_cmd(1);
      rd(R_FO_STATUS);
      rd(R_FO_CMD);
      wr(R_BK_CMD, $urandom);
      wait_cmd(2);
      for (int w = 0; w < 8; w++) rd(R_BK_DATA + 4 * w);
      wr(R_POS_WDATA, $urandom);
      wr(R_POS_CMD, $urandom);
      wr(R_POS_WDATA, $urandom);
      wait_cmd(3);
      rd(R_POS_STATUS);
      for (int w = 0; w < 3; w++) rd(R_POS_DATA + 4 * w);
    end
    // A start while busy gets pslverr
    cmd_latency = 40;
    wr(R_LK_CMD, 1);
    rd(R_LK_STATUS);
    wr(R_LK_CMD, 0);
    wr(R_FO_CMD, 5);
    wr(R_FO_CMD, 6);
    rd(R_FO_STATUS);
    wr(R_BK_CMD, 7);
    wr(R_BK_CMD, 8);
    wr(R_POS_CMD, 32'h8000_0009);
    wr(R_POS_CMD, 10);
    rd(R_POS_STATUS);
    rd(R_BK_STATUS);
    rd(R_LK_STATUS);
    for (int i = 0; i < 4; i++) wait_cmd(i);
    cmd_latency = 3;
    rd(R_LK_STATUS);
    rd(R_FO_STATUS);
    rd(R_BK_STATUS);
    rd(R_POS_STATUS);
  endtask

  task automatic test_limits_risk();
    for (int i = 0; i < 40; i++) begin
      int s = $urandom_range(3) == 0 ? $urandom_range(1023) : $urandom_range(7);
      wr(R_LIM_SHD + 4 * s, $urandom);
      rd(R_LIM_SHD + 4 * $urandom_range(7));
      rd(R_LIM_ACT + 4 * $urandom_range(7));
      wr(R_RISK_SHD + 4 * $urandom_range(3), $urandom);
      rd(R_RISK_SHD + 4 * $urandom_range(3));
      rd(R_RISK_ACT + 4 * $urandom_range(3));
      if ($urandom_range(7) == 0) commit($urandom);
    end
    commit(16'h0500);
    for (int w = 0; w < 4; w++) begin
      rd(R_RISK_SHD + 4 * w);
      rd(R_RISK_ACT + 4 * w);
    end
    // A partial risk write after a commit keeps the other words
    wr(R_RISK_SHD + 4, 32'hFFFF_FFFF);
    for (int w = 0; w < 4; w++) rd(R_RISK_SHD + 4 * w);
    commit(16'h0501);
    for (int w = 0; w < 4; w++) rd(R_RISK_ACT + 4 * w);
  endtask

  // Reset in the middle of a commit, then a pair write in the first cycle
  task automatic test_reset_mid_commit();
    bit [31:0] data;
    auto_commit = 0;
    set_drained_all(1);
    wr(pair_addr(1, 0), 1);
    wr(basket_addr(1, 0), 32'h0001_0123);
    wr(basket_addr(1, 1), 32'h0000_9000);
    wr(basket_addr(2, 0), 32'h0001_0007);
    for (int st = 0; st < NSTAGE; st++) begin
      wr(R_MON_MAP + 4 * st, $urandom);
      wr(R_MON_WIN + 4 * st, $urandom);
    end
    wr(R_MON_CTRL, 0);
    wr(R_LOG_CTRL, 0);
    wr(R_LOG_LEVEL, 3);
    wr(R_COMMIT, 16'h0600);
    ack_commit();
    pulse_stage(0);
    pulse_stage(1);
    stats_on = 1;
    irq_events_on = 1;
    repeat (20) @(negedge clk);
    stage_reads_on = 0;
    irq_events_on  = 0;
    do_reset(3, 7);
    auto_commit = 1;
    rst_n = 1;
    apb(1, pair_addr(1, 5), 55, 4'hF, data, 0, 1);
    stats_on = 0;
    repeat (2) @(negedge clk);
    stage_reads_on = 1;
    read_pair_all(1);
    read_basket_all(1);
    read_basket_all(2);
    rd(R_EPOCH);
    rd(R_COMMIT_STATUS);
    rd(R_STATUS);
    rd(R_GAP);
    rd(R_IRQ_STATUS);
    for (bit [19:0] a = R_MON_CTRL; a < R_MON_CTRL + 'h100; a += 4) rd(a);
    read_counters();
    test_stray_pulses();
    commit(16'h0601);
    read_pair_all(1);
  endtask

  // Reset from the completion cycle of a transfer that the master holds, as
  // a bridge outside the block's reset does. We drive this reset from the
  // rising edge, so that it covers the whole completion cycle.
  localparam int HOLD_CYCLES = 8192;

  task automatic test_reset_in_completion();
    bit [19:0] addr[3] = '{R_GAP, R_ID, R_LIM_SHD + 4 * 5};
    bit write[3] = '{1, 0, 1};
    bit [31:0] wdata[3] = '{32'h1234, 0, 32'h0BAD_CAFE};
    stage_reads_on = 0;
    for (int len = 1; len <= 4; len++) begin
      for (int i = 0; i < 3; i++) begin
        bit [31:0] rdata, exp_rd;
        bit err, exp_err, ro, done, in_reset;
        int waits, done_at;
        cls_e cls;
        string what;
        what = $sformatf("%s 0x%05h held through a reset of %0d cycles", write[i] ? "write" : "read",
                         addr[i], len);
        while (!init_done) @(negedge clk);
        cls = m.classify(write[i], addr[i], ro);
        waits = m.waits_of(cls);

        // Setup and the access cycles before completion
        @(negedge clk);
        psel = 1;
        penable = 0;
        pwrite = write[i];
        paddr = addr[i];
        pwdata = wdata[i];
        pstrb = write[i] ? 4'hF : 4'h0;
        @(negedge clk);
        penable = 1;
        for (int w = 0; w < waits; w++) begin
          if (w > 0) @(negedge clk);
          check(!pready, {what, ": pready before the completion cycle"});
        end

        // Reset from the completion cycle on
        @(posedge clk);
        rst_n <= 0;
        @(negedge clk);
        reset_neighbours();
        reset_model(20);
        done = 0;
        fork
          begin
            repeat (len) @(posedge clk);
            rst_n <= 1;
          end
          begin
            for (int k = 0; k < HOLD_CYCLES && !done; k++) begin
              if (k > 0) @(negedge clk);
              if (pready) begin
                done = 1;
                done_at = k;
                in_reset = !rst_n;
                rdata = prdata;
                err = pslverr;
                m.access(write[i], addr[i], wdata[i], 4'hF, exp_rd, exp_err, cls);
              end
            end
            @(negedge clk);
            psel = 0;
            penable = 0;
          end
        join

        // Completion after the reset only
        check(done, {what, ": never completed"});
        check(!in_reset, {what, ": completed while i_rst_n was low"});
        check(err == exp_err, {what, ": pslverr"});
        if (!write[i]) begin
          check(rdata == exp_rd, $sformatf("%s: read 0x%08h, expected 0x%08h", what, rdata, exp_rd));
        end
        // Taken again as though set up in the first cycle after reset
        if (m.waits_init(cls, write[i])) begin
          check(done_at > len + 1 + waits && init_done, {what, ": completed before the walks ended"});
        end else begin
          check(done_at == len + 1 + waits, $sformatf(
                "%s: completed %0d cycles after the reset began, expected %0d",
                what,
                done_at,
                len + 1 + waits
                ));
        end

        // The write in effect afterwards
        if (i == 0) check(gap_window == 24'(wdata[i]), {what, ": o_gap_window"});
        rd(addr[i]);
      end
    end
    stage_reads_on = 1;
  endtask

  // Pulses with no commit outstanding for their stage are ignored
  task automatic test_stray_pulses();
    auto_commit = 0;
    set_drained_all(1);
    $assertoff(0, tb_cfg.u_dut.u_commit.a_stage_commit_expected);
    for (int p = 0; p < 8; p++) wr(pair_addr(p, 9), $urandom);
    wr(R_LIM_SHD + 4, $urandom);
    wr(R_RISK_SHD, $urandom);
    for (int t = 0; t < 6; t++) pulse_stage(t);
    rd(R_EPOCH);
    for (int p = 0; p < 8; p++) rd(pair_addr(p, 9, 1));
    wr(R_COMMIT, 16'h0700);
    ack_commit();
    for (int t = 0; t < 6; t++) begin
      pulse_stage(t);
      if (t < 5) pulse_stage(t);
      repeat (3) @(negedge clk);
    end
    for (int t = 0; t < 6; t++) pulse_stage(t);
    $asserton(0, tb_cfg.u_dut.u_commit.a_stage_commit_expected);
    for (int p = 0; p < 8; p++) wr(pair_addr(p, 9), $urandom);
    wr(R_COMMIT, 16'h0701);
    ack_commit();
    run_stages(4);
    for (int p = 0; p < 8; p++) rd(pair_addr(p, 9, 1));
    // Stray pulses after a commit, with new shadows pending
    $assertoff(0, tb_cfg.u_dut.u_commit.a_stage_commit_expected);
    for (int p = 0; p < 8; p++) wr(pair_addr(p, 9), $urandom);
    wr(R_LIM_SHD + 4, $urandom);
    wr(R_RISK_SHD, $urandom);
    for (int t = 0; t < 6; t++) pulse_stage(t);
    repeat (20) @(negedge clk);
    $asserton(0, tb_cfg.u_dut.u_commit.a_stage_commit_expected);
    for (int p = 0; p < 8; p++) rd(pair_addr(p, 9, 1));
    rd(R_LIM_ACT + 4);
    rd(R_RISK_ACT);
    auto_commit = 1;
  endtask

  // Monitor and log registers, the shared 64-bit read rule and the clear strobe
  task automatic test_monitor_regs();
    bit [31:0] data;
    bit [19:0] lows [] = '{R_MON_TS_PREV, R_MON_TS_EVENT, R_MON_NOW, R_CNT + 8 * 39, R_LOST};
    for (int i = 0; i < 300; i++) begin
      case ($urandom_range(
          7
      ))
        0: wr(R_MON_CTRL, $urandom);
        1: wr(R_MON_MAP + 4 * $urandom_range(NSTAGE - 1), $urandom);
        2: wr(R_MON_WIN + 4 * $urandom_range(NSTAGE - 1), $urandom);
        3: wr(R_LOG_CTRL, $urandom);
        4: wr(R_LOG_LEVEL, $urandom);
        default: rd(R_MON_CTRL + 4 * $urandom_range(63));
      endcase
    end
    // A low read latches the high word of the same cycle, and any high read
    // returns it, however late and whichever 64-bit register it names
    for (int i = 0; i < 60; i++) begin
      rd(lows[$urandom_range(lows.size()-1)]);
      repeat ($urandom_range(9)) @(negedge clk);
      if ($urandom_range(1)) rd(R_MON_CAUSE);
      rd(lows[$urandom_range(lows.size()-1)] + 4);
    end
    for (int i = 0; i < 20; i++) begin
      apb(0, R_MON_NOW, 0, 4'hF, data, 1);
      apb(0, R_MON_NOW + 4, 0, 4'hF, data, $urandom_range(1));
    end
    apb_idle();
    // The cause clear leaves in the cycle that completes its write
    for (int i = 0; i < 8; i++) begin
      wr(R_MON_CTRL, 32'h2 | $urandom_range(1));
      check(cause_clr_cycle == last_done_cycle, "cause clear in the completion cycle");
      repeat ($urandom_range(3)) @(negedge clk);
    end
    @(negedge clk);
    check(cause_clr_seen == m.cause_clr_count, $sformatf(
          "cause clears %0d, expected %0d", cause_clr_seen, m.cause_clr_count));
    // Read-only words, byte strobes and holes
    wr(R_MON_CAUSE, 1);
    wr(R_MON_TS_PREV + 4, 1);
    wr(R_MON_TS_EVENT, 1);
    wr(R_MON_NOW, 1);
    wr(R_MON_NOW + 4, 1);
    wr(R_LOG_FILL, 1);
    apb(1, R_MON_WIN, 32'h0010_0001, 4'h7, data);
    apb(1, R_LOG_LEVEL, 5, 4'h1, data);
    foreach (lows[i]) rd(lows[i] + 2);
    for (int i = 0; i < 40; i++) rd(R_MON_CTRL + 4 * $urandom_range(63));
    check(cause_clr_seen == m.cause_clr_count, "no cause clear from refused writes");
  endtask

  // Counts across the carry from the lower to the upper half. The testbench
  // loads a few counters just below the carry (and their model counts)
  // through forced values, with no event in flight, then reads them while
  // events arrive.
  bit [31:0] preload_high, preload_low;
  bit preload_ones;

  task automatic preload_counters();
    @(negedge clk);
    force u_dut.u_stats.stat_low_r[0] = preload_low;
    force u_dut.u_stats.stat_ones_r[0] = preload_ones;
    force u_dut.u_stats.stat_high_r[0] = preload_high;
    force u_dut.u_stats.stat_low_r[21] = preload_low;
    force u_dut.u_stats.stat_ones_r[21] = preload_ones;
    force u_dut.u_stats.stat_high_r[21] = preload_high;
    force u_dut.u_stats.stat_low_r[42] = preload_low;
    force u_dut.u_stats.stat_ones_r[42] = preload_ones;
    force u_dut.u_stats.stat_high_r[42] = preload_high;
    force u_dut.u_stats.drop_low_r[0][3] = preload_low;
    force u_dut.u_stats.drop_ones_r[0][3] = preload_ones;
    force u_dut.u_stats.drop_high_r[0][3] = preload_high;
    force u_dut.u_stats.drop_low_r[1][15] = preload_low;
    force u_dut.u_stats.drop_ones_r[1][15] = preload_ones;
    force u_dut.u_stats.drop_high_r[1][15] = preload_high;
    @(negedge clk);
    release u_dut.u_stats.stat_low_r[0];
    release u_dut.u_stats.stat_ones_r[0];
    release u_dut.u_stats.stat_high_r[0];
    release u_dut.u_stats.stat_low_r[21];
    release u_dut.u_stats.stat_ones_r[21];
    release u_dut.u_stats.stat_high_r[21];
    release u_dut.u_stats.stat_low_r[42];
    release u_dut.u_stats.stat_ones_r[42];
    release u_dut.u_stats.stat_high_r[42];
    release u_dut.u_stats.drop_low_r[0][3];
    release u_dut.u_stats.drop_ones_r[0][3];
    release u_dut.u_stats.drop_high_r[0][3];
    release u_dut.u_stats.drop_low_r[1][15];
    release u_dut.u_stats.drop_ones_r[1][15];
    release u_dut.u_stats.drop_high_r[1][15];
    m.cnt[0] = {preload_high, preload_low};
    m.cnt[21] = {preload_high, preload_low};
    m.cnt[42] = {preload_high, preload_low};
    m.drop[0][3] = {preload_high, preload_low};
    m.drop[1][15] = {preload_high, preload_low};
  endtask

  task automatic test_counter_carry();
    bit [19:0] addrs[] = '{
        R_CNT,
        R_CNT + 8 * 21,
        R_CNT + 8 * 42,
        R_DROP + 8 * 3,
        R_DROP + 'h80 + 8 * 15
    };
    int crossed[5] = '{default: 0};
    for (int r = 0; r < 30; r++) begin
      preload_high = r % 3 == 0 ? 32'hFFFF_FFFF : $urandom;
      preload_low  = 32'hFFFF_FFFF - $urandom_range(2);
      preload_ones = preload_low == 32'hFFFF_FFFF;
      preload_counters();
      stats_on = 1;
      for (int i = 0; i < 8; i++) begin
        bit [19:0] a = addrs[$urandom_range(addrs.size()-1)];
        rd(a);
        rd(a + 4);
      end
      stats_on = 0;
      repeat (2) @(negedge clk);
      foreach (addrs[i]) begin
        rd(addrs[i]);
        rd(addrs[i] + 4);
      end
      if (m.cnt[0][31:0] < preload_low) crossed[0]++;
      if (m.cnt[21][31:0] < preload_low) crossed[1]++;
      if (m.cnt[42][31:0] < preload_low) crossed[2]++;
      if (m.drop[0][3][31:0] < preload_low) crossed[3]++;
      if (m.drop[1][15][31:0] < preload_low) crossed[4]++;
    end
    foreach (crossed[i])
      check(crossed[i] > 0, $sformatf("counter 0x%05h crossed its carry", addrs[i]));
  endtask

  // Events 39 to 42 alone, then every counter
  task automatic test_new_counters();
    stats_new_only = 1;
    stats_on = 1;
    repeat (300) @(negedge clk);
    stats_on = 0;
    stats_new_only = 0;
    repeat (2) @(negedge clk);
    for (int i = 39; i < NSTAT; i++) begin
      check(m.cnt[i] > 0, $sformatf("event %0d was driven", i));
      rd(R_CNT + 8 * i);
      rd(R_CNT + 8 * i + 4);
    end
    read_counters();
  endtask

  // Random accesses of every kind with commits in between
  task automatic test_random(int n);
    set_drained_all(1);
    for (int i = 0; i < n; i++) begin
      int kind = $urandom_range(11);
      int p = $urandom_range(7);
      case (kind)
        0, 1, 2: wr(pair_addr(p, $urandom_range(10)), rand_pair_value(3));
        10: begin
          int w = $urandom_range(1);
          wr(basket_addr(p, w), $urandom);
        end
        11: rd(basket_addr(p, $urandom_range(3), $urandom_range(1)));
        3: rd(pair_addr(p, $urandom_range(14), $urandom_range(1)));
        4: wr(R_LIM_SHD + 4 * $urandom_range(7), $urandom);
        5: rd(R_LIM_SHD + 4 * $urandom_range(7) + ($urandom_range(1) ? 'h1000 : 0));
        6: wr(R_RISK_SHD + 4 * $urandom_range(3), $urandom);
        7: rd(R_RISK_SHD + 4 * $urandom_range(7));
        8: begin
          @(negedge clk);
          drained[$urandom_range(7)] = $urandom_range(3) != 0;
          wr(R_COMMIT, $urandom);
        end
        default: rd(R_COMMIT_STATUS);
      endcase
    end
    wait_commit_idle();
  endtask

  initial begin
    m = new();
    rst_n = 0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    pprot = 0;
    gross = 0;
    drained = 0;
    kill = 1;
    stat = 0;
    lost_valid = 0;
    lost_count = 0;
    drop_valid = 0;
    drop_reason = '{DROP_NONE, DROP_NONE};
    irq_in = 0;
    mon_cause = 0;
    log_fill = 0;
    bk_rd_data = 0;
    pos_rd_data = 0;
    lk_cmd_result = LKR_OK;
    do_reset(5, 20);
    test_reset();
    stage_reads_on = 1;
    test_globals();
    test_errors();
    test_banking();
    test_derived();
    test_commit_flow();
    test_commit_any_order();
    test_global_flip();
    test_holdoff();
    test_refused();
    test_basket_derived();
    test_basket_copy();
    test_basket_refused();
    test_basket_flip();
    test_basket_limits();
    test_weighted();
    test_drain();
    test_counters();
    test_new_counters();
    test_counter_carry();
    test_monitor_regs();
    test_kill_irq();
    test_commands();
    test_limits_risk();
    test_reset_in_completion();
    test_reset_mid_commit();
    test_random(600);
    repeat (5) @(negedge clk);
    check(lim_c_distinct > 100, $sformatf(
          "leg c limit reads that differ from legs a and b: %0d", lim_c_distinct));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_cfg failed");
    $finish;
  end

endmodule
