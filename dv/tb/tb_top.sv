`timescale 1ns / 1ps

// Top-level testbench of the tick-to-trade block
module tb_top;
  import ut_pkg::*;
  import ut_tb_pkg::*;

  `include "ut_tb_regs.svh"

  localparam realtime HALF_PERIOD = 1.389ns;
  localparam longint unsigned DEFAULT_MAX_CYCLES = 3_000_000;

  logic clk;
  logic rst_n;

  logic a_valid;
  logic [FEED_W-1:0] a_data;
  logic [KEEP_W-1:0] a_keep;
  logic a_last;
  logic a_err;
  logic b_valid;
  logic [FEED_W-1:0] b_data;
  logic [KEEP_W-1:0] b_keep;
  logic b_last;
  logic b_err;

  logic ord_valid;
  logic ord_ready;
  logic [ORD_W-1:0] ord_data;
  logic ord_last;
  logic ord_abort;

  logic rpt_valid;
  logic rpt_ready;
  logic [RPT_W-1:0] rpt_data;

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_AW-1:0] paddr;
  logic [APB_DW-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DW-1:0] prdata;
  logic pready;
  logic pslverr;

  logic log_tvalid;
  logic log_tready;
  logic [LOG_W-1:0] log_tdata;
  logic log_tlast;

  logic kill;
  logic irq;

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  always @(posedge clk) now <= now + 1;

  // Design
  ut_t2t_top u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_a_valid(a_valid),
      .i_a_data(a_data),
      .i_a_keep(a_keep),
      .i_a_last(a_last),
      .i_a_err(a_err),
      .i_b_valid(b_valid),
      .i_b_data(b_data),
      .i_b_keep(b_keep),
      .i_b_last(b_last),
      .i_b_err(b_err),
      .o_ord_valid(ord_valid),
      .i_ord_ready(ord_ready),
      .o_ord_data(ord_data),
      .o_ord_last(ord_last),
      .o_ord_abort(ord_abort),
      .i_rpt_valid(rpt_valid),
      .o_rpt_ready(rpt_ready),
      .i_rpt_data(rpt_data),
      .i_psel(psel),
      .i_penable(penable),
      .i_pwrite(pwrite),
      .i_paddr(paddr),
      .i_pwdata(pwdata),
      .i_pstrb(pstrb),
      .i_pprot(pprot),
      .o_prdata(prdata),
      .o_pready(pready),
      .o_pslverr(pslverr),
      .o_log_tvalid(log_tvalid),
      .i_log_tready(log_tready),
      .o_log_tdata(log_tdata),
      .o_log_tlast(log_tlast),
      .o_kill(kill),
      .o_irq(irq)
  );

  // Bus-functional models
  ut_feed_bfm #(
      .LINE(0)
  ) u_feed_a (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_valid(a_valid),
      .o_data(a_data),
      .o_keep(a_keep),
      .o_last(a_last),
      .o_err(a_err)
  );

  ut_feed_bfm #(
      .LINE(1)
  ) u_feed_b (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_valid(b_valid),
      .o_data(b_data),
      .o_keep(b_keep),
      .o_last(b_last),
      .o_err(b_err)
  );

  ut_session_bfm u_session (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_ord_valid(ord_valid),
      .o_ord_ready(ord_ready),
      .i_ord_data(ord_data),
      .i_ord_last(ord_last),
      .i_ord_abort(ord_abort),
      .o_rpt_valid(rpt_valid),
      .i_rpt_ready(rpt_ready),
      .o_rpt_data(rpt_data)
  );

  ut_apb_bfm u_apb (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_psel(psel),
      .o_penable(penable),
      .o_pwrite(pwrite),
      .o_paddr(paddr),
      .o_pwdata(pwdata),
      .o_pstrb(pstrb),
      .o_pprot(pprot),
      .i_prdata(prdata),
      .i_pready(pready),
      .i_pslverr(pslverr)
  );

  // Checkers
  ut_tb_invariants u_invariants (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_ord_valid(ord_valid),
      .i_ord_ready(ord_ready),
      .i_ord_last(ord_last),
      .i_ord_abort(ord_abort),
      .i_kill(kill)
  );

  ut_tb_scoreboard u_scoreboard (
      .i_clk(clk),
      .i_rst_n(rst_n)
  );

  ut_tb_log u_log (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_tvalid(log_tvalid),
      .o_tready(log_tready),
      .i_tdata(log_tdata),
      .i_tlast(log_tlast)
  );

  // The model places beats and kill rejects by the port's ready
  always @(posedge clk) if (rst_n && u_scoreboard.running) model.ord_ready(now, ord_ready);

  // Kill switch rises, for the monitor tests
  logic kill_before;
  cycle_t kill_rise_cycle;
  int unsigned kill_rises;
  initial kill_rises = 0;
  always @(posedge clk) begin
    kill_before <= kill;
    if (rst_n && kill && !kill_before) begin
      kill_rise_cycle <= now;
      kill_rises <= kill_rises + 1;
    end
  end

  // Port protocol assertions
  property p_ord_hold;
    @(posedge clk) disable iff (!rst_n)
    ord_valid && !ord_ready |=> ord_valid && $stable(ord_data) && $stable(ord_last) &&
        $stable(ord_abort);
  endproperty
  a_ord_hold : assert property (p_ord_hold)
  else fail("order beat changed while held");

  a_ord_abort_last : assert property (@(posedge clk) disable iff (!rst_n)
      ord_valid && ord_abort |-> ord_last)
  else fail("o_ord_abort without o_ord_last");

  // Registered outputs reach their reset value one edge after i_rst_n falls,
  // so the first reset cycle is noted but not failed. An edge counts only
  // once it has been seen with reset low: $past has no earlier edge to look
  // at in the first cycle of the run, and its value there differs between
  // simulators.
  logic reset_edge_seen = 1'b0;

  always @(posedge clk) reset_edge_seen <= !rst_n;

  a_rpt_ready_reset : assert property (@(posedge clk) !rst_n && reset_edge_seen |-> !rpt_ready)
  else fail("o_rpt_ready high in reset");

  always @(posedge clk)
    if (!rst_n && !reset_edge_seen && rpt_ready) $display("NOTE o_rpt_ready high in the first reset cycle");

  a_ord_reset : assert property (@(posedge clk) !rst_n && reset_edge_seen |-> !ord_valid)
  else fail("order beat offered in reset");

  a_pready_reset : assert property (@(posedge clk) !rst_n && psel && penable |-> !pready)
  else fail("APB transfer completes in reset");

  a_kill_level : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(kill))
  else fail("o_kill unknown");

  // Cycle watchdog
  longint unsigned max_cycles;
  initial begin
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = DEFAULT_MAX_CYCLES;
    while (now < max_cycles) @(posedge clk);
    fail($sformatf("watchdog: test still running after %0d cycles", max_cycles));
    $display("watchdog: feeds idle %0d %0d, session quiet %0d (reports pending %0d, valid %0d, ready %0d), order valid %0d ready %0d",
             u_feed_a.idle(), u_feed_b.idle(), u_session.quiet(), u_session.pending.size(), rpt_valid,
             rpt_ready, ord_valid, ord_ready);
    $display("watchdog: APB psel %0d penable %0d pwrite %0d paddr 0x%05x pready %0d", psel, penable,
             pwrite, paddr, pready);
    report_and_finish();
  end

  // ---------------------------------------------------------------------------
  // Test library
  // ---------------------------------------------------------------------------
  string test_name;
  string case_dir;
  tb_stim stim;
  epoch_t next_epoch;
  bit refusal_expected;
  bit log_checked;
  longint unsigned log_loss_expected;
  int unsigned unknown_reads;
  int unsigned cover_hits[string];

  function automatic void cover_hit(string name, bit hit = 1);
    if (!cover_hits.exists(name)) cover_hits[name] = 0;
    if (hit) cover_hits[name]++;
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Every access also goes to the model, in its pready cycle
  task automatic apb_write(logic [APB_AW-1:0] addr, logic [APB_DW-1:0] data,
                           bit expect_error = 0);
    bit err;
    bit want;
    u_apb.write(addr, data, err);
    want = model.apb_write(32'(addr), data, u_apb.last_done);
    if (err != want)
      fail($sformatf("APB write of 0x%08x to 0x%05x: pslverr %0d, model %0d", data, addr, err,
                     want));
    else if (err != expect_error)
      fail($sformatf("APB write of 0x%08x to 0x%05x: pslverr %0d", data, addr, err));
  endtask

  task automatic apb_read(input logic [APB_AW-1:0] addr, output logic [APB_DW-1:0] data);
    bit err;
    bit want_err;
    logic [31:0] want;
    u_apb.read(addr, data, err);
    if (model.apb_read(32'(addr), u_apb.last_done, want, want_err)) begin
      if (err != want_err || data != want)
        fail($sformatf("APB read of 0x%05x: 0x%08x pslverr %0d, model 0x%08x pslverr %0d", addr,
                       data, err, want, want_err));
    end else begin
      unknown_reads++;
      if (err) fail($sformatf("APB read of 0x%05x gets pslverr", addr));
    end
  endtask

  task automatic apb_read64(input logic [APB_AW-1:0] addr, output longint unsigned value);
    logic [APB_DW-1:0] low;
    logic [APB_DW-1:0] high;
    apb_read(addr, low);
    apb_read(addr + 4, high);
    value = {high, low};
  endtask

  task automatic poll(input logic [APB_AW-1:0] addr, input logic [APB_DW-1:0] mask,
                      input logic [APB_DW-1:0] want, input string what,
                      output logic [APB_DW-1:0] data);
    for (int i = 0; i < 2000; i++) begin
      apb_read(addr, data);
      if ((data & mask) == want) return;
    end
    fail($sformatf("%s: 0x%05x stays 0x%08x", what, addr, data));
  endtask

  // Reset: the model learns its end cycle when it starts, so that frames
  // scheduled during the reset reach the model after its reset
  task automatic reset_dut(int unsigned cycles = 16);
    ut_ref_pkg::ut_ref_decision records[$];
    int unsigned epoch_before = reset_epoch;
    cycle_t release_before = reset_end_cycle + 1;
    model.take_log(records);
    reset_epoch++;
    rst_n <= 1'b0;
    reset_start_cycle = now + 1;
    reset_end_cycle = now + cycles;
    model.reset(reset_end_cycle + 1);
    u_scoreboard.after_reset();
    u_session.block_reset();
    repeat (cycles) @(posedge clk);

    // Records read before the reset are a prefix of the model's
    if (log_checked) void'(u_log.compare(records, 1, commits.size(), epoch_before, release_before));
    rst_n <= 1'b1;
  endtask

  // The walk's end is known to within one STATUS read
  task automatic wait_init();
    logic [APB_DW-1:0] data;
    poll(REG_STATUS, 32'h1, 32'h1, "initialisation walk", data);
    model.init_done(u_apb.last_done);
  endtask

  task automatic program_lines();
    for (int line = 0; line < NUM_LINES; line++) begin
      logic [APB_AW-1:0] base = REG_LINE_BASE + line * REG_LINE_STRIDE;
      tb_line_cfg cfg = stim.line[line];
      logic [7:0] valid = '0;
      apb_write(base + LINE_CTRL, 32'h0);
      apb_write(base + LINE_UDP_PORT, cfg.udp_port);
      foreach (cfg.group[g]) begin
        apb_write(base + LINE_GROUP0 + 4 * g, cfg.group[g]);
        valid[g] = 1'b1;
      end
      apb_write(base + LINE_GROUP_VALID, valid);
      apb_write(base + LINE_CTRL, {4'h0, 12'(cfg.vlan_id), 13'h0, 2'(cfg.vlan_mode), cfg.enable});
    end
  endtask

  task automatic program_globals();
    apb_write(REG_GAP_WINDOW, stim.get("gap_window", 1024));
    apb_write(REG_PEND_TIMEOUT, stim.get("pend_timeout", 24'hFFFFFF));
    apb_write(REG_FSM_CTRL, stim.get("kill_on_legged", 1));
    program_risk();
  endtask

  task automatic program_risk();
    apb_write(REG_RISK_BAND, stim.get("band"));
    apb_write(REG_RISK_MAX_QTY, stim.get("max_qty"));
    apb_write(REG_RISK_GROSS_LIMIT, stim.get("gross_limit"));
    apb_write(REG_RISK_BUCKET, {16'(stim.get("burst")), 16'(stim.get("rate"))});
    gross_limit = stim.get("gross_limit");
  endtask

  task automatic program_instruments();
    logic [APB_DW-1:0] data;
    foreach (stim.inst_id[i]) begin
      apb_write(REG_LK_KEY, stim.inst_id[i]);
      apb_write(REG_LK_CMD, {6'h0, 10'(stim.inst_slot[i]), 14'h0, 2'd0});
      poll(REG_LK_STATUS, 32'h1, 32'h0, "instrument insert", data);
      if (data[6:4] != 3'(LKR_OK))
        fail($sformatf("instrument %08x insert result %0d", stim.inst_id[i], data[6:4]));
      apb_write(REG_LIMIT_SHADOW + 4 * stim.inst_slot[i], 32'(stim.inst_limit[i]));
      limit_of[stim.inst_id[i]] = stim.inst_limit[i];
    end
  endtask

  task automatic program_fanout();
    logic [APB_DW-1:0] data;
    foreach (stim.fanout_slot[i]) begin
      apb_write(REG_FO_CMD, {1'b1, 7'h0, 8'(stim.fanout_pair[i]), 2'h0, 2'(stim.fanout_lane[i]),
                             2'h0, 10'(stim.fanout_slot[i])});
      poll(REG_FO_STATUS, 32'h1, 32'h0, "fan-out write", data);
    end
  endtask

  // Leg b size, as the configuration unit derives it
  function automatic int unsigned qty_b_of(int unsigned size, int beta);
    longint unsigned magnitude = beta < 0 ? -beta : beta;
    longint unsigned value = (longint'(size) * magnitude + 2048) >> 12;
    return value > 24'hFFFFFF ? 24'hFFFFFF : int'(value);
  endfunction

  task automatic program_pair(tb_pair_cfg cfg);
    logic [APB_AW-1:0] base = REG_PAIR_SHADOW + cfg.pair * PAIR_STRIDE;
    apb_write(base + PAIR_LEGS, {6'h0, 10'(cfg.slot_b), 6'h0, 10'(cfg.slot_a)});
    apb_write(base + PAIR_BETA, 16'(cfg.beta));
    apb_write(base + PAIR_K, cfg.k);
    apb_write(base + PAIR_THETA, {8'(cfg.theta_out), 8'(cfg.theta_in)});
    apb_write(base + PAIR_SIZE, cfg.qty_a);
    apb_write(base + PAIR_HEDGE_TOL, cfg.hedge_tol);
    apb_write(base + PAIR_WARM, cfg.warm_len);
    apb_write(base + PAIR_COOLDOWN, cfg.cooldown);
    apb_write(base + PAIR_SEED_VAR, 32'(cfg.seed_var));
    apb_write(base + PAIR_BUCKET, {16'(cfg.burst), 16'(cfg.rate)});
    apb_write(base + PAIR_CTRL, pair_ctrl(cfg));
    if (cfg.basket) program_basket(cfg);
  endtask

  function automatic logic [APB_DW-1:0] pair_ctrl(tb_pair_cfg cfg);
    return (32'(cfg.weighted) << PAIR_CTRL_WEIGHTED) | (32'(cfg.enable) << PAIR_CTRL_ENABLE);
  endfunction

  // WEIGHTED of an entry's shadow, which the next commit makes active
  task automatic write_weighted(tb_pair_cfg cfg, bit on);
    cfg.weighted = on;
    write_pair_field(cfg, PAIR_CTRL, pair_ctrl(cfg));
  endtask

  // Leg c of an entry. Pairs never write the window, so that their bring-up
  // is the same as before baskets.
  task automatic program_basket(tb_pair_cfg cfg);
    logic [APB_AW-1:0] base = REG_BASKET_SHADOW + cfg.pair * BASKET_STRIDE;
    apb_write(base + BASKET_LEG_C, (32'(cfg.basket) << BASKET_BIT) | 32'(10'(cfg.slot_c)));
    apb_write(base + BASKET_BETA_C, 16'(cfg.beta_c));
  endtask

  // The basket window of an entry as the test last wrote it. QTY_C is
  // checked against SIZE and BETA_C as the register map derives it, and the
  // model compares every read it knows.
  task automatic read_basket_window(tb_pair_cfg cfg, bit active);
    logic [APB_AW-1:0] base = (active ? REG_BASKET_ACTIVE : REG_BASKET_SHADOW) + cfg.pair * BASKET_STRIDE;
    logic [APB_DW-1:0] data;
    logic [APB_DW-1:0] want;
    string bank = active ? "active" : "shadow";
    apb_read(base + BASKET_LEG_C, data);
    want = (32'(cfg.basket) << BASKET_BIT) | 32'(10'(cfg.slot_c));
    if (data != want) fail($sformatf("entry %0d %s LEG_C reads 0x%08x, written 0x%08x", cfg.pair, bank, data, want));
    apb_read(base + BASKET_BETA_C, data);
    if (data[15:0] != 16'(cfg.beta_c))
      fail($sformatf("entry %0d %s BETA_C reads 0x%04x, written 0x%04x", cfg.pair, bank, data[15:0], 16'(cfg.beta_c)));
    apb_read(base + BASKET_QTY_C, data);
    want = {cfg.beta_c < 0, 7'h0, 24'(qty_b_of(cfg.qty_a, cfg.beta_c))};
    if (data != want) fail($sformatf("entry %0d %s QTY_C reads 0x%08x, SIZE %0d and BETA_C %0d give 0x%08x",
                                     cfg.pair, bank, data, cfg.qty_a, cfg.beta_c, want));
  endtask

  task automatic write_pair_field(tb_pair_cfg cfg, logic [APB_AW-1:0] offset,
                                  logic [APB_DW-1:0] value);
    apb_write(REG_PAIR_SHADOW + cfg.pair * PAIR_STRIDE + offset, value);
  endtask

  task automatic program_pairs();
    foreach (stim.pair[i]) program_pair(stim.pair[i]);
  endtask

  // Sizes each pair trades under the next epoch, for the one-epoch check
  function automatic void note_sizes(epoch_t epoch);
    foreach (stim.pair[i]) begin
      size_a_of[epoch][stim.pair[i].pair] = stim.pair[i].qty_a;
      size_b_of[epoch][stim.pair[i].pair] = qty_b_of(stim.pair[i].qty_a, stim.pair[i].beta);
      basket_of[epoch][stim.pair[i].pair] = stim.pair[i].basket;
      weighted_of[epoch][stim.pair[i].pair] = stim.pair[i].weighted;
      if (stim.pair[i].basket)
        size_c_of[epoch][stim.pair[i].pair] = qty_b_of(stim.pair[i].qty_a, stim.pair[i].beta_c);
    end
  endfunction

  task automatic commit(input bit wait_done = 1);
    commit_rec_t rec;
    logic [APB_DW-1:0] data;
    rec.epoch = next_epoch++;
    note_sizes(rec.epoch);
    apb_write(REG_COMMIT, rec.epoch);
    rec.write_cycle = now;
    rec.done_cycle = 0;
    rec.accepted = 1;
    commits.push_back(rec);
    if (wait_done) finish_commit();
  endtask

  task automatic finish_commit();
    logic [APB_DW-1:0] data;
    poll(REG_COMMIT_STATUS, 32'h1, 32'h0, "commit", data);
    commits[commits.size()-1].done_cycle = now;
    commits[commits.size()-1].accepted = !data[1];
    if (data[1] && !refusal_expected)
      fail($sformatf("commit of epoch %0d refused", commits[commits.size()-1].epoch));
  endtask

  task automatic kill_clear();
    apb_write(REG_KILL, 32'h2);
  endtask

  task automatic kill_set();
    apb_write(REG_KILL, 32'h1);
  endtask

  // Software reloads what the session engine holds after a reset
  task automatic reload_positions();
    logic [APB_DW-1:0] data;
    foreach (stim.inst_id[i]) begin
      inst_id_t id = stim.inst_id[i];
      longint value = u_session.position.exists(id) ? u_session.position[id] : 0;
      if (value == 0) continue;
      apb_write(REG_POS_WDATA, 32'(value));
      apb_write(REG_POS_CMD, {1'b1, 21'h0, 10'(stim.inst_slot[i])});
      poll(REG_POS_STATUS, 32'h1, 32'h0, "position reload", data);
    end
  endtask

  // A structural change commits only for drained pairs, so the pairs being
  // set up are drained around the first commit
  task automatic drain_pairs(bit on);
    logic [31:0] words[8];
    logic [APB_DW-1:0] data;
    foreach (words[w]) words[w] = '0;
    foreach (stim.pair[i]) words[stim.pair[i].pair / 32][stim.pair[i].pair % 32] = on;
    foreach (words[w]) begin
      if (on && words[w] == '0) continue;
      apb_write(REG_DRAIN_REQ + 4 * w, words[w]);
      if (on) poll(REG_DRAINED + 4 * w, words[w], words[w], "drain", data);
    end
  endtask

  task automatic configure();
    program_lines();
    program_globals();
    program_instruments();
    program_fanout();
    program_pairs();
    drain_pairs(1);
    commit();
    drain_pairs(0);
  endtask

  // With bring_up_held set, the last pair, the instruments of its legs and
  // their fan-out entries are held back for the test to add under traffic
  bit bring_up_held;
  tb_pair_cfg held_pair;
  int unsigned held_inst_slot[$];
  inst_id_t held_inst_id[$];
  longint unsigned held_inst_limit[$];
  int unsigned held_fanout_slot[$];
  int unsigned held_fanout_lane[$];
  int unsigned held_fanout_pair[$];

  function automatic void hold_back();
    held_pair = stim.pair.pop_back();
    for (int i = stim.inst_slot.size() - 1; i >= 0; i--) begin
      if (stim.inst_slot[i] == held_pair.slot_a || stim.inst_slot[i] == held_pair.slot_b ||
          (held_pair.basket && stim.inst_slot[i] == held_pair.slot_c)) begin
        held_inst_slot.push_front(stim.inst_slot[i]);
        held_inst_id.push_front(stim.inst_id[i]);
        held_inst_limit.push_front(stim.inst_limit[i]);
        stim.inst_slot.delete(i);
        stim.inst_id.delete(i);
        stim.inst_limit.delete(i);
      end
    end
    for (int i = stim.fanout_pair.size() - 1; i >= 0; i--) begin
      if (stim.fanout_pair[i] == held_pair.pair) begin
        held_fanout_slot.push_front(stim.fanout_slot[i]);
        held_fanout_lane.push_front(stim.fanout_lane[i]);
        held_fanout_pair.push_front(stim.fanout_pair[i]);
        stim.fanout_slot.delete(i);
        stim.fanout_lane.delete(i);
        stim.fanout_pair.delete(i);
      end
    end
  endfunction

  // Bring the block up on the stimulus file's settings
  task automatic bring_up(string name);
    logic [APB_DW-1:0] data;
    string path = {case_dir, "/", name, ".stim"};
    stim = new();
    if (!stim.read(path)) begin
      fail($sformatf("no stimulus from %s", path));
      report_and_finish();
    end
    if (bring_up_held) hold_back();
    clear_run_state();
    note_books();
    model = new();
    model.verbose = $test$plusargs("MODEL_VERBOSE");
    u_scoreboard.restart();
    u_scoreboard.running = 1;
    u_invariants.restart();
    u_log.restart();
    u_session.clear();
    // the session engine's report timing, where the capture sets it
    u_session.report_latency = stim.get("report_latency", u_session.report_latency);
    u_session.report_spacing = stim.get("report_spacing", u_session.report_spacing);
    u_session.report_jitter = stim.get("report_jitter", u_session.report_jitter);
    next_epoch = 1;
    reset_dut();
    wait_init();
    apb_read(REG_ID, data);
    if (data != ID_VALUE) fail($sformatf("ID reads 0x%08x", data));
    configure();
    reload_positions();
    kill_clear();
  endtask

  task automatic start_traffic(int unsigned lead = 20);
    u_feed_a.load(stim.frame[0], now + lead);
    u_feed_b.load(stim.frame[1], now + lead);
  endtask

  task automatic wait_quiet(int unsigned idle_cycles = 3000);
    int unsigned idle = 0;
    while (!(u_feed_a.idle() && u_feed_b.idle())) @(posedge clk);
    while (idle < idle_cycles) begin
      @(posedge clk);
      if (ord_valid || !u_session.quiet()) idle = 0;
      else idle++;
    end
  endtask

  // Every counter against the model's, and the monitor's latched cause
  task automatic compare_counters();
    longint unsigned value;
    logic [APB_DW-1:0] data;
    int unsigned unknown = unknown_reads;
    if (!model.mon_trip_expected) begin
      apb_read(REG_MON_CAUSE, data);
      apb_read64(REG_MON_TS_PREV, value);
      apb_read64(REG_MON_TS_EVENT, value);
    end

    // monitor and log settings, at their reset values unless a test set them
    apb_read(REG_MON_CTRL, data);
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      apb_read(REG_MON_MAP + 4 * stage, data);
      apb_read(REG_MON_WIN + 4 * stage, data);
    end
    apb_read(REG_LOG_CTRL, data);
    apb_read(REG_LOG_LEVEL, data);
    for (int n = 0; n < ST_COUNT; n++) apb_read64(REG_STAT_BASE + 8 * n, value);
    apb_read64(REG_LOST, value);
    for (int line = 0; line < NUM_LINES; line++)
      for (int reason = 0; reason < NUM_DROP_REASONS; reason++)
        apb_read64(REG_DROP_BASE + 32'h80 * line + 8 * reason, value);
    if (unknown_reads != unknown)
      fail($sformatf("%0d counter reads at the end of the test had no model value",
                     unknown_reads - unknown));
  endtask

  task automatic compare_positions();
    logic [APB_DW-1:0] data;
    foreach (stim.inst_slot[i]) begin
      pos_view_t want = model.position(stim.inst_slot[i]);
      longint held = u_session.position.exists(stim.inst_id[i]) ?
          u_session.position[stim.inst_id[i]] : 0;
      apb_write(REG_POS_CMD, {22'h0, 10'(stim.inst_slot[i])});
      poll(REG_POS_STATUS, 32'h1, 32'h0, "position read", data);
      apb_read(REG_POS_POSITION, data);
      if (pos_t'(data) != want.position)
        fail($sformatf("slot %0d position %0d, model %0d", stim.inst_slot[i], pos_t'(data),
                       want.position));
      if (longint'(pos_t'(data)) != held)
        fail($sformatf("slot %0d position %0d, session engine holds %0d", stim.inst_slot[i],
                       pos_t'(data), held));
      apb_read(REG_POS_OPEN_BUY, data);
      if (qty_t'(data) != want.open_buy)
        fail($sformatf("slot %0d open buy quantity %0d, model %0d", stim.inst_slot[i], data,
                       want.open_buy));
      apb_read(REG_POS_OPEN_SELL, data);
      if (qty_t'(data) != want.open_sell)
        fail($sformatf("slot %0d open sell quantity %0d, model %0d", stim.inst_slot[i], data,
                       want.open_sell));
    end
  endtask

  // Latency of every group of a good burst whose decisive byte came with a
  // good copy while the port was ready. The first sample of a message is
  // its first group on the port, and a message whose first group misses
  // these conditions gives none, so groups that risk rejected never count.
  // A message counts as behind a long one when the message before it in its
  // packet had groups of more than eight beats in all. The skid mark comes
  // from the log check, so it is set only in tests that read the log.
  function automatic void collect_latency();
    bit seen_msg[logic [SEQ_W+MSG_IDX_W-1:0]];
    int unsigned beats_of[logic [SEQ_W+MSG_IDX_W-1:0]];
    foreach (bursts[b]) begin
      if (bursts[b].flush || bursts[b].abort) continue;
      for (int g = 0; g < bursts[b].groups(); g++) begin
        ord_rec_t rec = bursts[b].leg_rec(g, 0);
        logic [SEQ_W+MSG_IDX_W-1:0] key = msg_key(rec.seq, rec.msg_idx);
        if (!beats_of.exists(key)) beats_of[key] = 0;
        beats_of[key] += bursts[b].group_legs[g];
      end
    end
    foreach (bursts[b]) begin
      if (bursts[b].flush || bursts[b].abort) continue;
      for (int g = 0; g < bursts[b].groups(); g++) begin
        tb_beat beat = bursts[b].beat[bursts[b].group_at[g]];
        logic [SEQ_W+MSG_IDX_W-1:0] key = msg_key(beat.rec.seq, beat.rec.msg_idx);
        bit basket = bursts[b].group_legs[g] > 2;
        bit weighted = entry_weighted(beat.rec.epoch, beat.rec.pair);
        cycle_t at;
        bit first = !seen_msg.exists(key);
        seen_msg[key] = 1;
        if (!good_decisive_cycle.exists(key)) continue;
        at = good_decisive_cycle[key];
        if (beat.ready_low_at >= at || beat.cycle <= at) continue;
        if (replayed_copy(key)) begin
          latency_replay.push_back(int'(beat.cycle - at));
          continue;
        end
        if (!first) begin
          latency_extra.push_back(int'(beat.cycle - at));
          latency_extra_basket.push_back(basket);
        end else begin
          logic [SEQ_W+MSG_IDX_W-1:0] previous = key - 1;
          latency_first.push_back(int'(beat.cycle - at));
          latency_first_basket.push_back(basket);
          latency_first_weighted.push_back(weighted);
          latency_first_behind.push_back(beat.rec.msg_idx != 0 && beats_of.exists(previous) &&
                                         beats_of[previous] > 8);
          latency_first_skid.push_back(u_log.field_held.exists(key));
        end
      end
    end
    foreach (latency_first[i])
      $display("LATENCY first %0d %s%s%s%s", latency_first[i], latency_first_basket[i] ? "basket" : "pair",
               latency_first_behind[i] ? " behind_long" : "", latency_first_skid[i] ? " skid" : "",
               latency_first_weighted[i] ? " weighted" : "");
    foreach (latency_extra[i])
      $display("LATENCY extra %0d %s", latency_extra[i], latency_extra_basket[i] ? "basket" : "pair");
    foreach (latency_replay[i]) $display("LATENCY replay %0d", latency_replay[i]);
  endfunction

  task automatic debug_dump();
    foreach (stim.pair[i]) begin
      ut_ref_pkg::ref_est_state_t st = model.est_state(stim.pair[i].pair);
      $display("DEBUG pair %0d state %s seeded %0d valid %0d%0d w %0d mu %0d v %0d", stim.pair[i].pair,
               model.pair_state(stim.pair[i].pair).name(), st.seeded, st.valid_a, st.valid_b, st.w,
               st.mu, st.v);
    end
    for (int n = 0; n < ST_COUNT; n++) begin
      stat_e which = stat_e'(n);
      $display("DEBUG stat %s %0d", which.name(), model.counter(which));
    end
    $display("DEBUG frames %0d decisions %0d", frames_done.size(), u_scoreboard.decisions);
  endtask

  // Every record written is read, and the read ones are the model's in order
  task automatic check_log();
    ut_ref_pkg::ut_ref_decision records[$];
    longint unsigned lost;
    logic [APB_DW-1:0] fill;
    int unsigned idle = 0;
    cycle_t limit = now + 200_000;
    while (idle < 200 && now < limit) begin
      @(posedge clk);
      if (u_log.idle()) idle++;
      else idle = 0;
    end
    if (idle < 200) fail("decision log still sending 200000 cycles after the traffic");
    model.take_log(records);
    lost = u_log.compare(records, 0, commits.size() > 0 ? commits.size() - 1 : 0, reset_epoch,
                         reset_end_cycle + 1);
    if (lost != log_loss_expected)
      fail($sformatf("decision log: %0d records lost, %0d expected", lost, log_loss_expected));
    model.set_counter(ST_LOG_OVERFLOW, log_loss_expected);
    cover_hit("log_records_read", u_log.records_total != 0);

    // a drained ring holds nothing
    apb_read(REG_LOG_FILL, fill);
    if (fill != 0) fail($sformatf("LOG_FILL reads %0d with the log drained", fill));
  endtask

  task automatic finish_case(bit counters = 1, bit positions = 1);
    wait_quiet();
    u_scoreboard.final_check();
    if (log_checked) check_log();
    if (counters) compare_counters();
    if (positions) compare_positions();
    collect_latency();
    if ($test$plusargs("DEBUG")) debug_dump();
    $display("SUMMARY bursts %0d aborted %0d groups %0d matched %0d reports %0d",
             u_session.bursts_seen, u_session.aborted_bursts, u_invariants.checked_groups,
             u_scoreboard.matched, u_session.reports_done);
  endtask

  function automatic void expect_cover(string name, int unsigned at_least = 1);
    int unsigned hits = cover_hits.exists(name) ? cover_hits[name] : 0;
    $display("COVER %s %0d", name, hits);
    if (hits < at_least)
      fail($sformatf("cover point %s hit %0d times, needs %0d", name, hits, at_least));
  endfunction

  // A group whose entry is a basket in the group's epoch
  function automatic bit basket_group(tb_burst burst, int unsigned group);
    ord_rec_t rec = burst.leg_rec(group, 0);
    return basket_of.exists(rec.epoch) && basket_of[rec.epoch].exists(rec.pair) &&
        basket_of[rec.epoch][rec.pair];
  endfunction

  // Cover points from the bursts seen
  function automatic void cover_bursts();
    foreach (bursts[b]) begin
      tb_burst burst = bursts[b];
      bit kill_cut = burst.abort && burst.beat[burst.beat.size()-1].data == '0;
      int unsigned last_legs = burst.groups() != 0 ? burst.group_legs[burst.groups()-1] : 0;
      if (burst.flush) continue;
      cover_hit("burst_aborted", burst.abort);
      cover_hit("burst_good", !burst.abort);
      cover_hit("burst_multi_group", burst.groups() >= 2);
      cover_hit("burst_kill_abort", kill_cut);
      cover_hit("kill_inside_group", kill_cut && (last_legs == 1 || (last_legs == 2 && basket_group(burst, burst.groups() - 1))));
      for (int g = 0; g < burst.groups(); g++) begin
        if (burst.group_legs[g] < 2) continue;
        cover_hit($sformatf("action_%0d", burst.leg_rec(g, 0).action), !burst.abort);
        if (g >= 1 && burst.leg_rec(g, 0).msg_idx == burst.leg_rec(g - 1, 0).msg_idx)
          cover_hit("message_several_groups");
      end
    end
  endfunction

  // Cover points of basket groups, from the groups the session model split
  function automatic void cover_baskets();
    foreach (bursts[b]) begin
      tb_burst burst = bursts[b];
      int unsigned baskets = 0;
      if (burst.flush) continue;
      for (int g = 0; g < burst.groups(); g++) begin
        ord_rec_t rec = burst.leg_rec(g, 0);
        if (burst.group_legs[g] != NUM_LEGS) continue;
        baskets++;
        cover_hit("basket_group_aborted", burst.abort);
        if (burst.abort) continue;
        cover_hit("basket_group");
        cover_hit($sformatf("basket_action_%0d", rec.action));
      end
      if (burst.abort) continue;
      cover_hit("burst_of_two_baskets", baskets >= 2);
      cover_hit("burst_of_pairs_and_baskets", baskets != 0 && baskets < burst.groups());
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Mids of the pair stream from the book to the estimator
  // ---------------------------------------------------------------------------
  typedef struct {
    price_t bid;
    price_t ask;
    bbo_qty_t bid_qty;
    bbo_qty_t ask_qty;
  } tb_book_t;

  // Every copy of each BBO sent, by message
  tb_book_t books_of[logic [SEQ_W+MSG_IDX_W-1:0]][$];
  int wmid_file = 0;
  int unsigned weighted_updates = 0;
  int unsigned plain_updates = 0;

  function automatic void note_books();
    books_of.delete();
    if (!stim.weighted_listed) return;
    foreach (stim.frame[line, f]) begin
      tb_frame frame = stim.frame[line][f];
      foreach (frame.mark_idx[m]) begin
        int unsigned start = frame.mark_offset[m] - ASK_PX_LAST;
        tb_book_t book;
        book.bid_qty = frame.le32_at(start + 8);
        book.ask_qty = frame.le32_at(start + 12);
        book.bid = price_t'(frame.le32_at(start + 16));
        book.ask = price_t'(frame.le32_at(start + 20));
        books_of[msg_key(frame.seq, frame.mark_idx[m])].push_back(book);
      end
    end
  endfunction

  // Only captures that list WEIGHTED have weighted entries. Reset clears
  // every WEIGHTED bit, so epoch 0 is plain.
  function automatic bit entry_weighted(epoch_t epoch, int unsigned pair);
    if (stim == null || !stim.weighted_listed || epoch == 0) return 0;
    if (!weighted_of.exists(epoch)) begin
      fail($sformatf("entry %0d under epoch %0d, which no commit of the test made", pair, epoch));
      return 0;
    end
    return weighted_of[epoch].exists(pair) && weighted_of[epoch][pair];
  endfunction

  // A weighted update's mid must be the model's for the quantities of its
  // own BBO, and a plain update's vectors the bid and ask themselves.
  // Weighted updates go to the run's file for the bound check of NumPy.
  function automatic void check_pupd(pupd_t upd);
    wmid_t mid = upd.mid_vec[0] + upd.mid_vec[1];
    logic [SEQ_W+MSG_IDX_W-1:0] key = msg_key(upd.trace.seq, upd.trace.msg_idx);
    longint want;
    int found = -1;
    if (upd.kind != PK_UPD) begin
      if (upd.mid_vec != '0)
        fail($sformatf("pair stream: %s record of entry %0d carries mid vectors %0d and %0d", upd.kind.name(),
                       upd.pair, upd.mid_vec[0], upd.mid_vec[1]));
      return;
    end
    if (!entry_weighted(upd.epoch, upd.pair)) begin
      plain_updates++;
      if (upd.mid_vec[0] != wmid_t'(longint'(upd.quote.bid) <<< MID_FRAC) ||
          upd.mid_vec[1] != wmid_t'(longint'(upd.quote.ask) <<< MID_FRAC))
        fail($sformatf("pair stream: plain entry %0d, bid %0d ask %0d, mid vectors %0d and %0d", upd.pair,
                       upd.quote.bid, upd.quote.ask, upd.mid_vec[0], upd.mid_vec[1]));
      return;
    end
    weighted_updates++;
    if (books_of.exists(key))
      foreach (books_of[key][i])
        if (found < 0 && books_of[key][i].bid == upd.quote.bid && books_of[key][i].ask == upd.quote.ask) found = i;
    if (found < 0) begin
      fail($sformatf("pair stream: entry %0d update of packet %0d message %0d, bid %0d ask %0d, matches no BBO sent",
                     upd.pair, upd.trace.seq, upd.trace.msg_idx, upd.quote.bid, upd.quote.ask));
      return;
    end
    begin
      tb_book_t book = books_of[key][found];
      want = ut_ref_pkg::ref_wmid(book.bid, book.ask, book.bid_qty, book.ask_qty);
      if (longint'(mid) != want)
        fail($sformatf("pair stream: weighted entry %0d, bid %0d ask %0d quantities %0d and %0d, mid %0d, specified %0d",
                       upd.pair, book.bid, book.ask, book.bid_qty, book.ask_qty, mid, want));
      if (wmid_file != 0)
        $fdisplay(wmid_file, "%0d %0d %0d %0d %0d", book.bid, book.ask, book.bid_qty, book.ask_qty, mid);
    end
  endfunction

  function automatic void close_wmid();
    bit any_weighted = 0;
    foreach (weighted_of[epoch, pair]) if (weighted_of[epoch][pair]) any_weighted = 1;
    $display("WMID pair stream: %0d weighted updates, %0d plain updates checked", weighted_updates, plain_updates);
    if (any_weighted && weighted_updates == 0) fail("the test has weighted entries and the pair stream carried no weighted update");
    if (wmid_file != 0) $fclose(wmid_file);
    wmid_file = 0;
  endfunction

  function automatic void report_and_finish();
    close_wmid();
    cover_bursts();
    cover_baskets();
    if (errors == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED with %0d errors", test_name, errors);
    $finish;
  endfunction

  `include "ut_tb_tests.svh"

  initial begin
    rst_n = 1'b0;
    now = 0;
    errors = 0;
    reset_epoch = 0;
    model = new();
    log_checked = 1;
    log_loss_expected = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "main_path";
    if (!$value$plusargs("CASES=%s", case_dir)) case_dir = "cases";
    repeat (4) @(posedge clk);
    run_test(test_name);
    report_and_finish();
  end

  // Declared after the test's own process, so that the random stream of
  // the tests stays what it was before this check. A synthesized netlist
  // keeps no pair-update net, so its runs check the ports alone.
`ifndef UT_GATE_LEVEL
  always @(posedge clk) if (rst_n && u_dut.pupd_valid) check_pupd(u_dut.pupd);
`endif

  // File of the weighted mids
  initial begin
    string path;
    if ($value$plusargs("WMID_FILE=%s", path)) begin
      wmid_file = $fopen(path, "w");
      if (wmid_file == 0) fail($sformatf("weighted mid file %s cannot be written", path));
      else $fdisplay(wmid_file, "bid ask bq aq m_w");
    end
  end

endmodule
