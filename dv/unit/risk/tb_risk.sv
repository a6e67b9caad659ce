// Risk unit test: checks and their order on pairs and baskets, reservations,
// buckets, queue, kill, and the take-back of a bad frame's reservations
module tb_risk;
  import ut_pkg::*;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  logic dec_valid;
  dec_t dec;
  risk_global_cfg_t gcfg;
  logic risk_commit;
  logic out_valid;
  dec_t out_dec;
  logic rej_valid;
  risk_rej_t rej;
  logic pos_valid;
  logic pos_ready;
  pos_upd_t pos;
  logic kill_set;
  logic kill_clr;
  logic kill_req;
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
  logic init_done;
  stage_ev_t ev_risk;

  ut_risk u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_dec_valid   (dec_valid),
      .i_dec         (dec),
      .o_risk_commit (risk_commit),
      .o_dec_valid   (out_valid),
      .o_dec         (out_dec),
      .o_rej_valid   (rej_valid),
      .o_rej         (rej),
      .i_pos_valid   (pos_valid),
      .o_pos_ready   (pos_ready),
      .i_pos         (pos),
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
      .o_init_done   (init_done),
      .o_ev_risk     (ev_risk)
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
  // Configuration. The limit and bucket tables have two banks, and each
  // decision carries the entries of the bank in force where it stands in the
  // stream, with the global values in force (gcfg). A DK_COMMIT sent flips
  // the bank and brings gcfg_shadow in force for the decisions behind it.
  // ---------------------------------------------------------------------------
  inst_limit_t limit_bank[2][NUM_INSTRUMENTS];
  bucket_cfg_t bucket_bank[2][NUM_PAIRS];
  int bank = 0;
  risk_global_cfg_t gcfg_shadow;
  int commit_pulses = 0;

  always @(posedge clk) begin
    if (rst_n && risk_commit) commit_pulses++;
  end

  function automatic int legs_of(dec_t d);
    return d.basket ? 3 : 2;
  endfunction

  function automatic dec_t stamp(dec_t d);
    dec_t s;
    s = d;
    if (d.kind == DK_DEC) begin
      for (int l = 0; l < legs_of(d); l++) s.rcfg.limit[l] = limit_bank[bank][d.leg[l].slot];
      s.rcfg.bucket = bucket_bank[bank][d.pair];
      s.rcfg.global_cfg = gcfg;
    end else if (d.kind == DK_COMMIT) begin
      bank = 1 - bank;
      gcfg = gcfg_shadow;
    end
    return s;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model, from the risk rules
  // ---------------------------------------------------------------------------
  longint m_pos[NUM_INSTRUMENTS];
  longint m_open_buy[NUM_INSTRUMENTS];
  longint m_open_sell[NUM_INSTRUMENTS];
  longint m_tat_global;
  longint m_tat_pair[NUM_PAIRS];
  bit m_kill = 1;

  function automatic longint gross_sum();
    longint g;
    g = 0;
    foreach (m_pos[i]) g += (m_pos[i] < 0) ? -m_pos[i] : m_pos[i];
    return g;
  endfunction

  function automatic longint open_sum();
    longint o;
    o = 0;
    foreach (m_pos[i]) o += m_open_buy[i] + m_open_sell[i];
    return o;
  endfunction

  function automatic bit has_token(longint tat, longint t, bucket_cfg_t b);
    if (b.rate == 0) return 1;
    if (b.burst == 0) return 0;
    return tat - t <= (longint'(b.burst) - 1) * longint'(b.rate);
  endfunction

  function automatic longint take_token(longint tat, longint t, bucket_cfg_t b);
    if (b.rate == 0) return tat;
    return ((tat > t) ? tat : t) + longint'(b.rate);
  endfunction

  // Ends of a signed 32-bit position, which also caps a position limit
  localparam longint POS_HIGH = 64'sd2147483647;
  localparam longint POS_LOW = -64'sd2147483648;

  // Largest open quantity of one side of a slot
  localparam longint OPEN_HIGH = 64'sd16777215;

  // The quantity that a decision adds to the gross check: every leg of an
  // entry, and the legs of an exit that do not close. A sell closes when
  // position - open_sell - qty - other >= 0, a buy when position + open_buy
  // + qty + other <= 0, with other the decision's other legs on the slot and
  // side.
  function automatic longint gross_need(dec_t d);
    bit entry;
    longint need;
    entry = d.action == ACT_ENTER_LONG || d.action == ACT_ENTER_SHORT;
    need = 0;
    for (int l = 0; l < legs_of(d); l++) begin
      slot_t  s;
      longint extra;
      bit     closes;
      s = d.leg[l].slot;
      extra = 0;
      for (int o = 0; o < legs_of(d); o++) begin
        if (o != l && d.leg[o].slot == s && d.leg[o].side == d.leg[l].side) extra += d.leg[o].qty;
      end
      if (d.leg[l].side == SIDE_BUY) begin
        closes = m_pos[s] + m_open_buy[s] + longint'(d.leg[l].qty) + extra <= 0;
      end else begin
        closes = m_pos[s] - m_open_sell[s] - longint'(d.leg[l].qty) - extra >= 0;
      end
      if (entry || !closes) need += d.leg[l].qty;
    end
    return need;
  endfunction

  function automatic reject_e model_check(dec_t d, longint t);
    bit entry;
    longint lim;
    longint exposure;
    longint need;
    bucket_cfg_t pb;
    risk_global_cfg_t g;
    entry = d.action == ACT_ENTER_LONG || d.action == ACT_ENTER_SHORT;
    pb = d.rcfg.bucket;
    g = d.rcfg.global_cfg;
    if (m_kill) return REJ_KILL;
    for (int l = 0; l < legs_of(d); l++) begin
      if (d.leg[l].qty > g.max_qty || (entry && d.leg[l].qty == 0)) return REJ_SIZE;
    end
    for (int l = 0; l < legs_of(d); l++) begin
      longint diff;
      diff = 2 * longint'(d.leg[l].price) - longint'(d.leg[l].mid);
      if (diff < 0) diff = -diff;
      if (diff > 2 * longint'(g.band)) return REJ_BAND;
    end
    // Every leg counts the other legs on its slot and side, exits as entries
    for (int l = 0; l < legs_of(d); l++) begin
      slot_t  s;
      longint extra;
      s = d.leg[l].slot;
      lim = d.rcfg.limit[l];
      if (lim > POS_HIGH) lim = POS_HIGH;
      extra = 0;
      for (int o = 0; o < legs_of(d); o++) begin
        if (o != l && d.leg[o].slot == s && d.leg[o].side == d.leg[l].side) extra += d.leg[o].qty;
      end
      if (d.leg[l].side == SIDE_BUY) begin
        exposure = m_pos[s] + m_open_buy[s] + d.leg[l].qty + extra;
        if (exposure > lim) return REJ_POSITION;
        if (m_open_buy[s] + d.leg[l].qty + extra > OPEN_HIGH) return REJ_POSITION;
      end else begin
        exposure = m_pos[s] - m_open_sell[s] - d.leg[l].qty - extra;
        if (exposure < -lim) return REJ_POSITION;
        if (m_open_sell[s] + d.leg[l].qty + extra > OPEN_HIGH) return REJ_POSITION;
      end
    end
    // An exit that counts no quantity passes the gross check, whatever the
    // gross position
    need = gross_need(d);
    if ((entry || need > 0) && gross_sum() + open_sum() + need > longint'(g.gross_limit)) begin
      return REJ_GROSS;
    end
    if (!entry) return REJ_NONE;
    if (!has_token(m_tat_global, t, g.bucket)) return REJ_RATE_GLOBAL;
    if (!has_token(m_tat_pair[d.pair], t, pb)) return REJ_RATE_PAIR;
    return REJ_NONE;
  endfunction

  // Decisions passed since the last frame end, taken back if the frame ends bad
  dec_t m_frame[$];
  int bad_ends = 0;
  int last_bad_size = 0;

  function automatic void model_frame_end(bit good);
    if (!good) begin
      foreach (m_frame[i]) begin
        for (int l = 0; l < legs_of(m_frame[i]); l++) begin
          if (m_frame[i].leg[l].side == SIDE_BUY) m_open_buy[m_frame[i].leg[l].slot] -= m_frame[i].leg[l].qty;
          else m_open_sell[m_frame[i].leg[l].slot] -= m_frame[i].leg[l].qty;
        end
      end
      bad_ends++;
      last_bad_size = m_frame.size();
    end
    m_frame.delete();
  endfunction

  // A passed decision writes each of its slots once
  longint m_resv_writes = 0;

  function automatic int distinct_slots(dec_t d);
    int n;
    n = 0;
    for (int l = 0; l < legs_of(d); l++) begin
      bit seen;
      seen = 0;
      for (int o = 0; o < l; o++) seen |= d.leg[o].slot == d.leg[l].slot;
      if (!seen) n++;
    end
    return n;
  endfunction

  function automatic void model_pass(dec_t d, longint t);
    bit entry;
    m_frame.push_back(d);
    entry = d.action == ACT_ENTER_LONG || d.action == ACT_ENTER_SHORT;
    m_resv_writes += distinct_slots(d);
    for (int l = 0; l < legs_of(d); l++) begin
      if (d.leg[l].side == SIDE_BUY) m_open_buy[d.leg[l].slot] += d.leg[l].qty;
      else m_open_sell[d.leg[l].slot] += d.leg[l].qty;
    end
    if (entry) begin
      m_tat_global = take_token(m_tat_global, t, d.rcfg.global_cfg.bucket);
      m_tat_pair[d.pair] = take_token(m_tat_pair[d.pair], t, d.rcfg.bucket);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Input queue model: starts, queue rejects and result timing
  // ---------------------------------------------------------------------------
  dec_t q_model[$];
  bit commit_prev = 0;
  int arrival_of[order_id_t];
  bit idle_arrival[order_id_t];
  int lat_hist[int];
  int idle_results = 0;
  int latency_of[order_id_t];
  reject_e outcome_of[order_id_t];
  bit idle_seen[order_id_t];
  int frame_groups[3] = '{1, 8, 2 * NUM_PAIRS};
  dec_t expect_result[$];
  int expect_result_cycle[$];
  order_id_t expect_queue_rej[$];
  dec_t expect_queue_dec[$];
  bit ev_due = 0;
  stage_ev_t ev_expect;
  int risk_events = 0;

  function automatic dec_info_t info_of(dec_t d);
    return '{trace: d.trace, epoch: d.epoch, action: d.action, basket: d.basket};
  endfunction
  int reason_count[16] = '{default: 0};
  int n_pass = 0;
  int acct_kill_from = -1;
  int gross_before;

  function automatic bit is_dec(dec_t d);
    return d.kind == DK_DEC;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      model_cycle_fixed(dec_valid, dec);
      model_engine_cycle();

      // Results in order
      if (out_valid) begin
        check(expect_result.size() > 0, "result expected");
        if (expect_result.size() > 0) begin
          dec_t e;
          e = expect_result.pop_front();
          check(cycle == expect_result_cycle.pop_front(), "result two cycles after start");
          if (is_dec(e)) result_latency(e.order_id);
          check(out_dec == e, "decision passes unchanged and in order");
          if (is_dec(e)) begin
            reject_e r;
            r = model_check(e, cycle);
            check(r == REJ_NONE, $sformatf(
                  "model passes order %h (model says %s)", e.order_id, r.name()));
            if (r == REJ_NONE) model_pass(e, cycle);
            outcome_of[e.order_id] = REJ_NONE;
            n_pass++;
          end else if (e.kind == DK_FRAME_END) begin
            model_frame_end(e.fend.good);
          end
        end
      end
      if (rej_valid && rej.reason != REJ_RISK_QUEUE) begin
        check(expect_result.size() > 0 && is_dec(expect_result[0]), "reject expected");
        if (expect_result.size() > 0) begin
          dec_t e;
          reject_e r;
          e = expect_result.pop_front();
          check(cycle == expect_result_cycle.pop_front(), "reject two cycles after start");
          result_latency(e.order_id);
          check(rej.order_id == e.order_id && rej.pair == e.pair, "reject names its decision");
          check(rej.info == info_of(e), "reject carries its decision's info");
          r = model_check(e, cycle);
          check(rej.reason == r, $sformatf(
                "reject reason %s, model %s for %h", rej.reason.name(), r.name(), e.order_id));
          if (r == REJ_NONE) model_pass(e, cycle);
          outcome_of[e.order_id] = rej.reason;
          reason_count[rej.reason]++;
        end
      end
      if (rej_valid && rej.reason == REJ_RISK_QUEUE) begin
        check(expect_queue_rej.size() > 0 && expect_queue_rej[0] == rej.order_id,
              "queue reject in order");
        if (expect_queue_rej.size() > 0) void'(expect_queue_rej.pop_front());
        if (expect_queue_dec.size() > 0) begin
          check(rej.info == info_of(expect_queue_dec.pop_front()),
                "queue reject carries its decision's info");
        end
        reason_count[REJ_RISK_QUEUE]++;
        outcome_of[rej.order_id] = REJ_RISK_QUEUE;
      end

      // RISK a cycle after every pass or reject, last on a reject
      check(ev_risk.valid == ev_due, "RISK event a cycle after every result");
      if (ev_due && ev_risk.valid) begin
        risk_events++;
        check(ev_risk.tag == ev_expect.tag && ev_risk.lane == ev_expect.lane &&
                  ev_risk.last == ev_expect.last, "RISK event names its decision");
      end
      ev_due = 0;
      if (out_valid && is_dec(out_dec)) begin
        ev_due = 1;
        ev_expect = '{valid: 1, tag: out_dec.trace.tag, lane: out_dec.trace.lane, last: 0};
      end
      if (rej_valid) begin
        check(!ev_due, "one result a cycle");
        ev_due = 1;
        ev_expect = '{valid: 1, tag: rej.info.trace.tag, lane: rej.info.trace.lane, last: 1};
      end
      if (kill_set || kill_req || cycle + 1 == acct_kill_from) m_kill <= 1;
      else if (kill_clr) m_kill <= 0;
      check(kill == m_kill, "kill switch state");
    end
  end

  // Cycles from a decision's arrival to its pass or checked reject. One that
  // arrives at an idle unit, with its queue empty and no start due to hold
  // it, is answered RESULT_LATENCY cycles later.
  localparam int RESULT_LATENCY = 2;

  task automatic result_latency(order_id_t id);
    int lat;
    if (!arrival_of.exists(id)) return;
    lat = cycle - arrival_of[id];
    lat_hist[lat]++;
    latency_of[id] = lat;
    idle_seen[id] = idle_arrival[id];
    if (idle_arrival[id]) begin
      idle_results++;
      check(lat == RESULT_LATENCY, $sformatf(
            "decision %h at an idle unit answered after %0d cycles", id, lat));
    end
    arrival_of.delete(id);
    idle_arrival.delete(id);
  endtask

  // Queue model: a decision is refused when the queue is not empty and six or
  // more entries, tokens included, stay in it past the arrival cycle. A head
  // that starts in the arrival cycle does not count, nor does one whose early
  // start stands in this cycle. A passed pair holds risk for two cycles and a
  // passed basket for three. Behind a decision that stands in S1 the head
  // starts early, whatever the engine does, and the start stands if the one
  // ahead is rejected. A token waits only while a basket stands in S1.
  bit   m_s1_dec = 0;
  bit   m_s1_early = 0;
  dec_t m_s1;
  dec_t m_ahead;
  bit   m_ahead_valid = 0;
  int   early_starts = 0;
  int   early_drops = 0;
  int   rule_early_made = 0;
  int   rule_early_dropped = 0;

  // What the engine rule sees of this cycle's starts
  bit   m_now_normal;
  bit   m_now_early;
  bit   m_now_basket;
  bit   m_now_stands;
  int   m_resv_cycles[$];

  task automatic model_cycle_fixed(bit valid, dec_t d);
    bit   bypass;
    bit   stands;
    bit   held_basket;
    bit   early;
    bit   normal;
    bit   start;
    dec_t head;
    bit   qrej;

    bit   ahead_pass;

    // The decision whose result is out in this cycle decides an early start,
    // and a pass writes its slots from this cycle on, one a cycle
    stands = m_s1_dec;
    ahead_pass = m_ahead_valid && model_check(m_ahead, cycle) == REJ_NONE;
    held_basket = ahead_pass && m_ahead.basket;
    if (ahead_pass) begin
      for (int i = 0; i < distinct_slots(m_ahead); i++) m_resv_cycles.push_back(cycle + i);
    end
    if (m_s1_dec && m_s1_early) begin
      if (ahead_pass) begin
        stands = 0;
        early_drops++;
        q_model.push_front(m_s1);
      end else begin
        expect_result.push_back(m_s1);
        expect_result_cycle.push_back(cycle + 1);
      end
    end

    bypass = q_model.size() == 0;
    head = bypass ? d : q_model[0];
    normal = !stands && !held_basket;
    if (bypass && !valid) start = 0;
    else if (is_dec(head)) start = normal || stands;
    else start = !(stands && m_s1.basket);
    early = start && is_dec(head) && stands;
    m_now_normal = start && is_dec(head) && !early;
    m_now_early = early;
    m_now_basket = head.basket;
    m_now_stands = stands;
    qrej = valid && is_dec(d) && !bypass && q_model.size() - int'(start && !early) >= 6;
    if (valid && is_dec(d)) begin
      arrival_of[d.order_id] = cycle;
      idle_arrival[d.order_id] = bypass && normal;
    end
    if (start) begin
      if (!bypass) void'(q_model.pop_front());
      if (!early) begin
        expect_result.push_back(head);
        expect_result_cycle.push_back(cycle + 2);
      end else begin
        early_starts++;
      end
    end
    check(risk_commit == commit_prev, "commit pulse in the cycle after the token starts");
    if (valid && !(bypass && start)) begin
      if (qrej) begin
        expect_queue_rej.push_back(d.order_id);
        expect_queue_dec.push_back(d);
      end
      else q_model.push_back(d);
    end
    m_ahead_valid = stands;
    if (stands) m_ahead = m_s1;
    m_s1_dec = start && is_dec(head);
    m_s1_early = early;
    if (start) m_s1 = head;
    else m_s1.basket = 0;
    commit_prev = start && head.kind == DK_COMMIT;
  endtask

  // ---------------------------------------------------------------------------
  // Update engine model, from the rule of Kill switch
  // ---------------------------------------------------------------------------
  // One operation at a time, software reloads and reads ahead of position
  // updates, which start in order from the cycle after they are taken. The
  // engine starts in a cycle in which it holds no operation and sees no
  // normal decision start and no basket's early start. A read completes in
  // the cycle after its start. An update or reload is written in the first
  // cycle after its start with no reservation write, and not in the S1 of an
  // early start beside it that stands. The model without early starts gives
  // way to normal starts only and is never held. It is compared only where
  // every pair passes, whose normal starts are the same with early starts or
  // without.
  typedef enum int {
    ENG_UPDATE,
    ENG_READ,
    ENG_RELOAD
  } eng_op_e;

  localparam int POS_QUEUE = 4;

  class engine_rule;
    bit early_aware;
    int queue[$];
    bit busy;
    eng_op_e op;
    int started;
    bit beside;
    bit read_taken;
    bit reload_taken;
    bit start_now;
    eng_op_e start_op;
    bit write_now;
    bit read_now;
    bit reload_now;

    function new(bit aware);
      early_aware = aware;
      clear();
    endfunction

    function void clear();
      queue.delete();
      busy = 0;
      beside = 0;
      read_taken = 0;
      reload_taken = 0;
      start_now = 0;
      write_now = 0;
      read_now = 0;
      reload_now = 0;
    endfunction

    function bit ready();
      return queue.size() < POS_QUEUE;
    endfunction

    function void step(int c, bit walk_done, bit normal, bit early, bit basket, bit stands,
                       bit resv, bit read_req, bit reload_req, bit taken);
      bit give_way;
      start_now = 0;
      write_now = 0;
      read_now = 0;
      reload_now = 0;
      if (busy) begin
        if (op == ENG_READ) begin
          read_now = 1;
          busy = 0;
        end else if (!resv && !(early_aware && beside && c == started + 1 && stands)) begin
          write_now = 1;
          reload_now = op == ENG_RELOAD;
          busy = 0;
        end
      end else begin
        give_way = normal || (early_aware && early && basket);
        if (walk_done && !give_way) begin
          start_now = 1;
          if (reload_req && !reload_taken) begin
            start_op = ENG_RELOAD;
            reload_taken = 1;
          end else if (read_req && !read_taken) begin
            start_op = ENG_READ;
            read_taken = 1;
          end else if (queue.size() > 0) begin
            start_op = ENG_UPDATE;
            void'(queue.pop_front());
          end else begin
            start_now = 0;
          end
        end
        if (start_now) begin
          busy = 1;
          op = start_op;
          started = c;
          beside = early_aware && early;
        end
      end
      if (!read_req) read_taken = 0;
      if (!reload_req) reload_taken = 0;
      if (taken) queue.push_back(c);
    endfunction
  endclass

  engine_rule eng_rule = new(1);
  engine_rule eng_plain = new(0);
  bit plain_compare = 0;
  int plain_writes = 0;
  int plain_reads = 0;
  int m_walk = 0;
  bit m_read_due = 0;
  bit m_reload_due = 0;
  bit m_plain_read_due = 0;
  int m_engine_write = -1;
  int m_engine_start = -1;
  int beside_starts = 0;
  int basket_waits = 0;

  // The engine's writes and the software answers by the rule, every cycle.
  // The walk of 1,024 cycles holds the engine off.
  task automatic model_engine_cycle();
    bit walk_done;
    bit resv;
    bit taken;
    walk_done = m_walk >= 1024;
    if (m_walk == 1023 || m_walk == 1024) check(init_done == walk_done, "walk of 1,024 cycles");
    m_walk++;
    while (m_resv_cycles.size() > 0 && m_resv_cycles[0] < cycle) void'(m_resv_cycles.pop_front());
    resv = m_resv_cycles.size() > 0 && m_resv_cycles[0] == cycle;
    if (resv || (walk_done && u_dut.wr_resv)) begin
      check(resv == u_dut.wr_resv, "reservation write in its rule cycle");
    end
    if (pos_valid || pos_ready != eng_rule.ready()) begin
      check(pos_ready == eng_rule.ready(), "position update taken while the queue has room");
    end
    taken = pos_valid && eng_rule.ready();
    if (!eng_rule.busy && eng_rule.queue.size() > 0 && m_now_early && m_now_basket) basket_waits++;
    if (pos_rd_done || m_read_due) check(pos_rd_done == m_read_due, "read answered by the rule");
    if (pos_wr_done || m_reload_due) check(pos_wr_done == m_reload_due, "reload answered by the rule");
    eng_rule.step(cycle, walk_done, m_now_normal, m_now_early, m_now_basket, m_now_stands, resv,
                  pos_rd_valid, pos_wr_valid, taken);
    eng_plain.step(cycle, walk_done, m_now_normal, m_now_early, m_now_basket, m_now_stands, resv,
                   pos_rd_valid, pos_wr_valid, taken);
    if (eng_rule.write_now || u_dut.eng_write) begin
      check(eng_rule.write_now == u_dut.eng_write, $sformatf(
            "engine write %s in cycle %0d against the rule", u_dut.eng_write ? "seen" : "missing",
            cycle));
    end
    if (plain_compare && (eng_plain.write_now || u_dut.eng_write)) begin
      check(eng_plain.write_now == u_dut.eng_write, $sformatf(
            "engine write %s in cycle %0d against the rule without early starts",
            u_dut.eng_write ? "seen" : "missing", cycle));
      plain_writes++;
    end
    if (plain_compare && (m_plain_read_due || pos_rd_done)) begin
      check(m_plain_read_due == pos_rd_done, $sformatf(
            "read answer %s in cycle %0d against the rule without early starts",
            pos_rd_done ? "seen" : "missing", cycle));
      plain_reads++;
    end
    m_plain_read_due = eng_plain.read_now;
    if (eng_rule.write_now) m_engine_write = cycle;
    if (eng_rule.start_now) m_engine_start = cycle;
    if (eng_rule.start_now && m_now_early) beside_starts++;
    m_read_due = eng_rule.read_now;
    m_reload_due = eng_rule.reload_now;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  int serial = 0;

  function automatic dec_t make_dec(int pair, action_e act, int slot_a, side_e side_a, int qty_a,
                                    int slot_b, side_e side_b, int qty_b);
    dec_t d;
    d = '0;
    d.kind = DK_DEC;
    d.order_id = {8'(pair), 24'(serial)};
    serial++;
    d.pair = pair;
    d.action = act;
    d.leg[0].slot = slot_a;
    d.leg[0].side = side_a;
    d.leg[0].qty = qty_a;
    d.leg[1].slot = slot_b;
    d.leg[1].side = side_b;
    d.leg[1].qty = qty_b;
    for (int l = 0; l < 2; l++) begin
      d.leg[l].inst_id = 1000 + d.leg[l].slot;
      d.leg[l].mid = 2000;
      d.leg[l].price = (d.leg[l].side == SIDE_BUY) ? 1001 : 999;
    end
    d.trace.frame_id = 5;
    d.trace.tag = d.order_id[MSG_TAG_W-1:0];
    d.trace.lane = d.order_id[MSG_TAG_W+:LANE_W];
    d.epoch = d.order_id[15:0] ^ 16'h5a5a;
    return d;
  endfunction

  function automatic dec_t good_end();
    dec_t d;
    d = '0;
    d.kind = DK_FRAME_END;
    d.fend.good = 1;
    d.fend.verdict = VRD_GOOD;
    return d;
  endfunction

  task automatic send(dec_t d);
    @(negedge clk);
    dec_valid = 1;
    dec = stamp(d);
    @(negedge clk);
    dec_valid = 0;
  endtask

  task automatic send_stream(dec_t ds[$]);
    foreach (ds[i]) begin
      @(negedge clk);
      dec_valid = 1;
      dec = stamp(ds[i]);
    end
    @(negedge clk);
    dec_valid = 0;
  endtask

  // Decision k arrives offset[k] cycles after the first cycle of the stream,
  // or in the next free cycle when offsets do not rise
  task automatic send_at(dec_t ds[$], int offset[$]);
    int k = 0;
    for (int c = 0; k < ds.size(); c++) begin
      @(negedge clk);
      dec_valid = offset[k] <= c;
      if (dec_valid) begin
        dec = stamp(ds[k]);
        k++;
      end
    end
    @(negedge clk);
    dec_valid = 0;
  endtask

  // Queue rejects of a stream of decisions by the documented rule, from the
  // arrival cycles alone. A decision starts span cycles after the one ahead at
  // the earliest, and one that cannot start on arrival is refused when six
  // taken decisions are still waiting once its arrival cycle ends. Edges
  // counts the decisions taken while the head started in their arrival cycle
  // with six waiting before it.
  function automatic void rule_rejects(int offset[$], int span, output bit refused[$],
                                       output int edges);
    int start[$];
    int last;
    last = -span;
    edges = 0;
    foreach (offset[k]) begin
      int first;
      int waiting;
      bit head_starts;
      first = offset[k] > last + span ? offset[k] : last + span;
      waiting = 0;
      head_starts = 0;
      foreach (start[j]) begin
        if (start[j] > offset[k]) waiting++;
        if (start[j] == offset[k]) head_starts = 1;
      end
      if (waiting >= 6 && first > offset[k]) begin
        refused.push_back(1);
      end else begin
        refused.push_back(0);
        start.push_back(first);
        last = first;
        if (waiting == 5 && head_starts && first > offset[k]) edges++;
      end
    end
  endfunction

  // Result cycles by the start rule, from the arrival cycles and the outcome
  // of each decision alone, whatever the engine does. A decision starts when no
  // decision stands in S1 and no passed basket presents its result, and
  // starts early behind one that stands in S1. The early start stands if the
  // one ahead is rejected, and the decision is back at the head otherwise.
  function automatic void rule_timing(int offset[$], bit pass[$], bit basket[$],
                                      output int result[$], output bit refused[$],
                                      output int early_made, output int early_dropped);
    int waiting[$];
    int s1;
    bit s1_early;
    int ahead;
    int k;
    early_made = 0;
    early_dropped = 0;
    result.delete();
    refused.delete();
    foreach (offset[i]) begin
      result.push_back(-1);
      refused.push_back(0);
    end
    s1 = -1;
    s1_early = 0;
    ahead = -1;
    k = 0;
    for (int c = 0; c <= offset[offset.size()-1] + 4 * offset.size() + 8; c++) begin
      bit stands;
      bit held;
      bit arriving;
      bit bypass;
      bit start;
      bit early;
      int head;

      stands = s1 >= 0;
      held = ahead >= 0 && basket[ahead] && pass[ahead];
      if (s1 >= 0 && s1_early) begin
        if (ahead >= 0 && pass[ahead]) begin
          stands = 0;
          early_dropped++;
          waiting.push_front(s1);
        end else begin
          result[s1] = c + 1;
        end
      end

      arriving = k < offset.size() && offset[k] == c;
      bypass = waiting.size() == 0;
      head = bypass ? (arriving ? k : -1) : waiting[0];
      start = head >= 0 && (stands || !held);
      early = start && stands;
      if (arriving && !bypass && waiting.size() - int'(start && !early) >= 6) refused[k] = 1;
      if (start) begin
        if (!bypass) void'(waiting.pop_front());
        if (early) early_made++;
        else result[head] = c + 2;
      end
      if (arriving && !(bypass && start) && !refused[k]) waiting.push_back(k);
      if (arriving) k++;

      ahead = stands ? s1 : -1;
      s1 = start ? head : -1;
      s1_early = early;
    end
  endfunction

  // Every decision of a stream answered in its rule cycle, and the refused
  // ones refused
  task automatic check_rule_timing(dec_t ds[$], int offset[$], bit pass[$], string what);
    int result[$];
    bit refused[$];
    bit basket[$];
    int made;
    int dropped;
    foreach (ds[i]) basket.push_back(ds[i].basket);
    rule_timing(offset, pass, basket, result, refused, made, dropped);
    foreach (ds[i]) begin
      order_id_t id;
      id = ds[i].order_id;
      if (refused[i]) begin
        check(outcome_of.exists(id) && outcome_of[id] == REJ_RISK_QUEUE, $sformatf(
              "%s: decision %0d refused by the queue", what, i));
      end else begin
        check(outcome_of.exists(id) && (outcome_of[id] == REJ_NONE) == pass[i], $sformatf(
              "%s: decision %0d %s", what, i, pass[i] ? "passes" : "is rejected"));
        check(latency_of.exists(id) && latency_of[id] == result[i] - offset[i], $sformatf(
              "%s: decision %0d answered %0d cycles after arrival, rule %0d", what, i,
              latency_of.exists(id) ? latency_of[id] : -1, result[i] - offset[i]));
      end
    end
    rule_early_made += made;
    rule_early_dropped += dropped;
  endtask

  task automatic quiet(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic pulse_kill_clr();
    @(negedge clk);
    kill_clr = 1;
    @(negedge clk);
    kill_clr = 0;
  endtask

  task automatic update(int slot, side_e side, int fill, int release_qty);
    @(negedge clk);
    pos_valid = 1;
    pos.slot = slot;
    pos.side = side;
    pos.fill_qty = fill;
    pos.release_qty = release_qty;
    while (!pos_ready) @(negedge clk);
    @(negedge clk);
    pos_valid = 0;
    if (side == SIDE_BUY) begin
      m_pos[slot] += fill;
      m_open_buy[slot] -= fill + release_qty;
      if (m_open_buy[slot] < 0) m_open_buy[slot] = 0;
    end else begin
      m_pos[slot] -= fill;
      m_open_sell[slot] -= fill + release_qty;
      if (m_open_sell[slot] < 0) m_open_sell[slot] = 0;
    end
    // The record stops at the ends of its range
    if (m_pos[slot] > POS_HIGH) m_pos[slot] = POS_HIGH;
    if (m_pos[slot] < POS_LOW) m_pos[slot] = POS_LOW;
  endtask

  // Software handshakes: a done pulse answers a pending request once, also
  // in the first cycles after a reset
  bit rd_answered;
  bit wr_answered;
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_answered <= 0;
      wr_answered <= 0;
    end else begin
      if (pos_rd_done) check(pos_rd_valid && !rd_answered, "read done answers a pending read");
      if (pos_wr_done) check(pos_wr_valid && !wr_answered, "write done answers a pending write");
      rd_answered <= pos_rd_valid && (rd_answered || pos_rd_done);
      wr_answered <= pos_wr_valid && (wr_answered || pos_wr_done);
    end
  end

  task automatic sw_read(int slot, output pos_view_t v);
    @(negedge clk);
    pos_rd_valid = 1;
    pos_rd_slot  = slot;
    @(posedge clk);
    while (!pos_rd_done) @(posedge clk);
    v = pos_rd_data;
    @(negedge clk);
    pos_rd_valid = 0;
  endtask

  task automatic sw_write(int slot, int value);
    @(negedge clk);
    pos_wr_valid = 1;
    pos_wr_slot  = slot;
    pos_wr_data  = value;
    @(posedge clk);
    while (!pos_wr_done) @(posedge clk);
    @(negedge clk);
    pos_wr_valid = 0;
    m_pos[slot]  = value;
  endtask

  task automatic check_slot(int slot, string what);
    pos_view_t v;
    sw_read(slot, v);
    check(
        v.position == m_pos[slot] && v.open_buy == m_open_buy[slot] &&
              v.open_sell == m_open_sell[slot],
        $sformatf(
        "%s: slot %0d holds %0d/%0d/%0d, model %0d/%0d/%0d",
        what,
        slot,
        v.position,
        v.open_buy,
        v.open_sell,
        m_pos[slot],
        m_open_buy[slot],
        m_open_sell[slot]
        ));
  endtask

  // GROSS reads the gross position up to 2^32 - 1
  task automatic check_gross(string what);
    longint ceiling;
    quiet(4);
    ceiling = (gross_sum() > 64'hffff_ffff) ? 64'hffff_ffff : gross_sum();
    check(longint'(gross) == ceiling, $sformatf(
          "%s: gross %0d, model %0d", what, gross, gross_sum()));
  endtask

  function automatic void reset_model();
    foreach (m_pos[i]) begin
      m_pos[i] = 0;
      m_open_buy[i] = 0;
      m_open_sell[i] = 0;
    end
    foreach (m_tat_pair[i]) m_tat_pair[i] = 0;
    m_tat_global = 0;
    m_kill = 1;
    q_model.delete();
    m_frame.delete();
    m_resv_writes = 0;
    expect_result.delete();
    expect_result_cycle.delete();
    expect_queue_rej.delete();
    expect_queue_dec.delete();
    arrival_of.delete();
    idle_arrival.delete();
    ev_due = 0;
    m_s1_dec = 0;
    m_s1_early = 0;
    m_ahead_valid = 0;
    commit_prev = 0;
    m_resv_cycles.delete();
    eng_rule.clear();
    eng_plain.clear();
    m_walk = 0;
    m_read_due = 0;
    m_reload_due = 0;
    m_plain_read_due = 0;
  endfunction

  task automatic do_reset();
    @(negedge clk);
    rst_n = 0;
    dec_valid = 0;
    repeat (3) @(negedge clk);
    reset_model();
    rst_n  = 1;
    @(posedge clk);
    while (!init_done) @(posedge clk);
    quiet(2);
  endtask

  // ---------------------------------------------------------------------------
  // Basket helpers
  // ---------------------------------------------------------------------------
  function automatic dec_t make_basket(int pair, action_e act, int slot_a, side_e side_a,
                                       int qty_a, int slot_b, side_e side_b, int qty_b,
                                       int slot_c, side_e side_c, int qty_c);
    dec_t d;
    d = make_dec(pair, act, slot_a, side_a, qty_a, slot_b, side_b, qty_b);
    d.basket = 1;
    d.leg[2].slot = slot_c;
    d.leg[2].side = side_c;
    d.leg[2].qty = qty_c;
    d.leg[2].inst_id = 1000 + d.leg[2].slot;
    d.leg[2].mid = 2000;
    d.leg[2].price = (side_c == SIDE_BUY) ? 1001 : 999;
    return d;
  endfunction

  function automatic dec_t bad_end();
    dec_t d;
    d = good_end();
    d.fend.good = 0;
    d.fend.verdict = VRD_FCS;
    return d;
  endfunction

  // Slots handed out one by one, each with a generous limit in both banks.
  // When they run out, the unit is reset and they start again.
  int next_slot = 0;

  task automatic fresh(output int slot);
    if (next_slot >= NUM_INSTRUMENTS) begin
      quiet(20);
      do_reset();
      pulse_kill_clr();
      next_slot = 0;
    end
    slot = next_slot;
    next_slot++;
    for (int b = 0; b < 2; b++) limit_bank[b][slot] = 1000000;
  endtask

  function automatic void set_limit(int slot, int limit);
    for (int b = 0; b < 2; b++) limit_bank[b][slot] = limit;
  endfunction

  // The second decision arrives gap cycles after the first
  task automatic send_pair_of(dec_t first, dec_t second, int gap);
    @(negedge clk);
    dec_valid = 1;
    dec = stamp(first);
    for (int i = 1; i < gap; i++) begin
      @(negedge clk);
      dec_valid = 0;
    end
    @(negedge clk);
    dec_valid = 1;
    dec = stamp(second);
    @(negedge clk);
    dec_valid = 0;
  endtask

  // Reservation writes of the position store, against one per slot of every
  // passed decision in the model
  longint dut_resv_writes = 0;

  always @(posedge clk) begin
    if (!rst_n) dut_resv_writes <= 0;
    else if (u_dut.init_done && u_dut.wr_resv) dut_resv_writes <= dut_resv_writes + 1;
  end

  task automatic check_writes(string what);
    quiet(6);
    check(dut_resv_writes == m_resv_writes, $sformatf(
          "%s: %0d reservation writes, model %0d", what, dut_resv_writes, m_resv_writes));
  endtask

  // The three copies of the position store hold the same records
  task automatic check_copies(string what);
    int differ;
    quiet(6);
    differ = 0;
    for (int i = 0; i < NUM_INSTRUMENTS; i++) begin
      if (u_dut.u_pos_ram0.g_array.mem_r[i] != u_dut.u_pos_ram1.g_array.mem_r[i] ||
          u_dut.u_pos_ram0.g_array.mem_r[i] != u_dut.u_pos_ram2.g_array.mem_r[i]) begin
        differ++;
      end
    end
    check(differ == 0, $sformatf("%s: %0d slots differ between the copies", what, differ));
  endtask

  // Cycle of every pass and token on o_dec, by order id for decisions
  int out_cycle_of[order_id_t];
  int last_token_cycle;

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (out_dec.kind == DK_DEC) out_cycle_of[out_dec.order_id] = cycle;
      else last_token_cycle = cycle;
    end
  end

  // Cycle of the engine's latest write
  int engine_write_cycle = -1;

  always @(posedge clk) begin
    if (rst_n && u_dut.eng_write) engine_write_cycle <= cycle;
  end

  // A decision or a release driven a number of cycles after the next cycle.
  // The releases here find no open quantity once the model has settled, so
  // they leave the model's records as they are.
  task automatic drive_dec(int delay, dec_t d);
    repeat (delay + 1) @(negedge clk);
    dec_valid = 1;
    dec = stamp(d);
    @(negedge clk);
    dec_valid = 0;
  endtask

  task automatic drive_release(int delay, int slot, side_e side, int release_qty);
    repeat (delay + 1) @(negedge clk);
    check(pos_ready, "position update taken in its cycle");
    pos_valid = 1;
    pos.slot = slot;
    pos.side = side;
    pos.fill_qty = 0;
    pos.release_qty = release_qty;
    @(negedge clk);
    pos_valid = 0;
  endtask

  // A software read raised a number of cycles after the next cycle, with
  // the cycle of its done pulse
  task automatic read_at(int delay, int slot, output pos_view_t v, output int done_cycle);
    repeat (delay + 1) @(negedge clk);
    pos_rd_valid = 1;
    pos_rd_slot  = slot;
    @(posedge clk);
    while (!pos_rd_done) @(posedge clk);
    done_cycle = cycle;
    v = pos_rd_data;
    @(negedge clk);
    pos_rd_valid = 0;
  endtask

  // Four entries on x arriving one a cycle, the first three sized 30 and
  // the last 10, each with legs of its own besides x
  function automatic void reject_chain(bit basket, int x, int own[4][2], ref dec_t ds[$],
                                       ref int offset[$], ref bit pass[$]);
    for (int k = 0; k < 4; k++) begin
      int qty;
      qty = (k < 3) ? 30 : 10;
      if (basket) begin
        ds.push_back(make_basket(40 + k, ACT_ENTER_LONG, x, SIDE_BUY, qty, own[k][0], SIDE_SELL, 10,
                                 own[k][1], SIDE_BUY, 10));
      end else begin
        ds.push_back(make_dec(40 + k, ACT_ENTER_LONG, x, SIDE_BUY, qty, own[k][0], SIDE_SELL, 10));
      end
      offset.push_back(k);
      pass.push_back(k == 3);
    end
  endfunction

  // Three size rejects and a pass, each answered two cycles after arrival
  task automatic check_chain_answered(dec_t ds[$], string what);
    for (int k = 0; k < 4; k++) begin
      check(outcome_of.exists(ds[k].order_id) &&
                outcome_of[ds[k].order_id] == (k < 3 ? REJ_SIZE : REJ_NONE) &&
                latency_of.exists(ds[k].order_id) && latency_of[ds[k].order_id] == RESULT_LATENCY,
            $sformatf("%s: decision %0d answered two cycles after arrival", what, k));
    end
  endtask

  // The engine's write of an update taken in u, by the rule and in the
  // design, and the kill switch that its shortfall sets
  task automatic check_engine_write(int taken, int write_delay, string what);
    check(m_engine_write == taken + write_delay, $sformatf(
          "%s: the engine rule writes in %0d, expected %0d", what, m_engine_write,
          taken + write_delay));
    check(engine_write_cycle == taken + write_delay, $sformatf(
          "%s: update taken in %0d written in %0d, expected %0d", what, taken,
          engine_write_cycle, taken + write_delay));
    check(kill, $sformatf("%s: shortfall sets the kill switch", what));
    pulse_kill_clr();
  endtask

  // An update taken in cycle u that finds no open quantity, with a decision
  // arriving dec_delay cycles after u (none when negative); the engine must
  // write it in u + write_delay and the kill switch must follow two cycles later
  task automatic engine_write_at(int slot, int dec_delay, dec_t d, int write_delay, string what);
    int taken;
    quiet(8);
    taken = cycle + 1;
    acct_kill_from = taken + write_delay + 2;
    fork
      drive_release(0, slot, SIDE_SELL, 5);
      if (dec_delay >= 0) drive_dec(dec_delay, d);
    join
    quiet(8);
    check_engine_write(taken, write_delay, what);
  endtask

  // The same with two decisions, arriving in u + 1 and u + 2, and the cycle
  // in which the engine must start
  task automatic engine_write_beside(int slot, dec_t first, dec_t second, int start_delay,
                                     int write_delay, string what);
    int taken;
    quiet(8);
    taken = cycle + 1;
    acct_kill_from = taken + write_delay + 2;
    fork
      drive_release(0, slot, SIDE_SELL, 5);
      drive_dec(1, first);
      drive_dec(2, second);
    join
    quiet(10);
    check(m_engine_start == taken + start_delay, $sformatf(
          "%s: the engine rule starts in %0d, expected %0d", what, m_engine_start,
          taken + start_delay));
    check(latency_of.exists(first.order_id) && latency_of[first.order_id] == RESULT_LATENCY &&
              latency_of.exists(second.order_id) && latency_of[second.order_id] == RESULT_LATENCY,
          $sformatf("%s: both decisions answered two cycles after arrival", what));
    check_engine_write(taken, write_delay, what);
  endtask

  // Fills of one lot each, taken in consecutive cycles from a number of
  // cycles after the next cycle, against open quantity that the model holds
  task automatic drive_fills(int delay, int count, int slot, side_e side);
    repeat (delay + 1) @(negedge clk);
    for (int i = 0; i < count; i++) begin
      check(pos_ready, "fill taken in its cycle");
      pos_valid = 1;
      pos.slot = slot;
      pos.side = side;
      pos.fill_qty = 1;
      pos.release_qty = 0;
      if (side == SIDE_BUY) begin
        m_pos[slot] += 1;
        m_open_buy[slot] -= 1;
      end else begin
        m_pos[slot] -= 1;
        m_open_sell[slot] -= 1;
      end
      @(negedge clk);
    end
    pos_valid = 0;
  endtask

  // A software reload raised a number of cycles after the next cycle, with
  // the cycle of its done pulse
  task automatic reload_at(int delay, int slot, int value, output int done_cycle);
    repeat (delay + 1) @(negedge clk);
    pos_wr_valid = 1;
    pos_wr_slot  = slot;
    pos_wr_data  = value;
    @(posedge clk);
    while (!pos_wr_done) @(posedge clk);
    done_cycle = cycle;
    @(negedge clk);
    pos_wr_valid = 0;
    m_pos[slot]  = value;
  endtask

  // Every leg of a decision that passed, filled in full as the session
  // engine fills it once its frame has ended good
  task automatic fill_legs(dec_t d);
    send(good_end());
    quiet(4);
    if (!outcome_of.exists(d.order_id) || outcome_of[d.order_id] != REJ_NONE) return;
    for (int l = 0; l < legs_of(d); l++) begin
      if (d.leg[l].qty > 0) update(d.leg[l].slot, d.leg[l].side, d.leg[l].qty, 0);
    end
    quiet(6);
  endtask

  task automatic pulse_kill_set();
    @(negedge clk);
    kill_set = 1;
    @(negedge clk);
    kill_set = 0;
  endtask

  // A decision sent alone, whose outcome must be the model's, and the
  // model's outcome must be the one that the rules give by hand
  task automatic send_judged(dec_t d, reject_e by_hand, string what);
    reject_e want;
    want = model_check(stamp(d), cycle);
    check(want == by_hand, $sformatf("%s: model gives %s, by hand %s", what, want.name(),
                                     by_hand.name()));
    send(d);
    quiet(6);
    check(outcome_of.exists(d.order_id) && outcome_of[d.order_id] == want, $sformatf(
          "%s: want %s", what, want.name()));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  initial begin
    dec_t ds[$];
    pos_view_t v;
    void'($urandom(11));
    rst_n = 0;
    dec_valid = 0;
    dec = '0;
    pos_valid = 0;
    pos = '0;
    kill_set = 0;
    kill_clr = 0;
    kill_req = 0;
    pos_rd_valid = 0;
    pos_rd_slot = 0;
    pos_wr_valid = 0;
    pos_wr_slot = 0;
    pos_wr_data = 0;
    for (int b = 0; b < 2; b++) begin
      foreach (limit_bank[b][i]) limit_bank[b][i] = 1000000;
      foreach (bucket_bank[b][i]) bucket_bank[b][i] = '0;
    end
    gcfg = '0;
    gcfg.band = 100;
    gcfg.max_qty = 5000;
    gcfg.gross_limit = 32'hffff_ffff;
    repeat (3) @(negedge clk);
    reset_model();
    rst_n = 1;

    // Walk, then the kill switch set by reset rejects everything
    @(posedge clk);
    check(!init_done, "walk running after reset");
    while (!init_done) @(posedge clk);
    check(kill, "kill set after reset");
    send(make_dec(1, ACT_ENTER_LONG, 10, SIDE_BUY, 100, 11, SIDE_SELL, 100));
    quiet(4);
    check(reason_count[REJ_KILL] == 1, "decision under kill is rejected");
    pulse_kill_clr();
    quiet(2);

    // Four pairs of one instrument against a limit that admits two
    limit_bank[0][20] = 200;
    limit_bank[1][20] = 200;
    for (int p = 0; p < 4; p++) begin
      ds.push_back(make_dec(p, ACT_ENTER_LONG, 20, SIDE_BUY, 100, 30 + p, SIDE_SELL, 100));
    end
    send_stream(ds);
    ds.delete();
    quiet(12);
    check(reason_count[REJ_POSITION] == 2, "two of four crossing pairs refused on position");
    check_slot(20, "shared instrument reserved twice");

    // The same with the shared instrument on leg b, so that each decision
    // must see the previous one's leg b reservation written in its check cycle
    limit_bank[0][21] = 200;
    limit_bank[1][21] = 200;
    for (int p = 8; p < 12; p++) begin
      ds.push_back(make_dec(p, ACT_ENTER_LONG, 60 + p, SIDE_BUY, 100, 21, SIDE_SELL, 100));
    end
    send_stream(ds);
    ds.delete();
    quiet(12);
    check(reason_count[REJ_POSITION] == 4, "two of four refused on the leg b instrument");
    check_slot(21, "leg b instrument reserved twice");

    // Both legs on one instrument and side count together: each leg alone
    // fits the limit, both do not, and on opposite sides they pass
    limit_bank[0][25] = 150;
    limit_bank[1][25] = 150;
    send(make_dec(12, ACT_ENTER_LONG, 25, SIDE_BUY, 100, 25, SIDE_BUY, 100));
    quiet(6);
    check(reason_count[REJ_POSITION] == 5, "both legs on one instrument and side refused");
    send(make_dec(13, ACT_ENTER_LONG, 25, SIDE_BUY, 100, 25, SIDE_SELL, 100));
    quiet(6);
    check(reason_count[REJ_POSITION] == 5, "both legs on one instrument, opposite sides, pass");
    check_slot(25, "one instrument reserved on both sides");

    // Fills and releases move open quantity into position
    update(20, SIDE_BUY, 60, 0);
    update(20, SIDE_BUY, 40, 0);
    update(30, SIDE_SELL, 100, 0);
    update(31, SIDE_SELL, 30, 70);
    quiet(10);
    check_slot(20, "after fills");
    check_slot(31, "after fill and release");
    check_gross("gross after fills");

    // The same pairs crossing on the sell side
    for (int p = 4; p < 8; p++) begin
      ds.push_back(make_dec(p, ACT_ENTER_SHORT, 20, SIDE_SELL, 150, 40 + p, SIDE_BUY, 10));
    end
    send_stream(ds);
    ds.delete();
    quiet(12);

    // Gross limit with open orders: ten pairs on twenty instruments
    do_reset();
    pulse_kill_clr();
    gcfg.gross_limit = 1000;
    n_pass = 0;
    for (int p = 0; p < 10; p++) begin
      ds.push_back(make_dec(
                   p, ACT_ENTER_LONG, 100 + 2 * p, SIDE_BUY, 100, 101 + 2 * p, SIDE_SELL, 100));
    end
    send_stream(ds);
    ds.delete();
    quiet(30);
    check(n_pass == 5, $sformatf("five of ten entries pass the gross limit (%0d)", n_pass));
    check(reason_count[REJ_GROSS] == 5, "five refused on gross");
    // Fill some, release others, and try again
    update(100, SIDE_BUY, 100, 0);
    update(101, SIDE_SELL, 50, 50);
    update(102, SIDE_BUY, 0, 100);
    update(103, SIDE_SELL, 0, 100);
    quiet(10);
    check_gross("gross after fills");
    for (int p = 10; p < 14; p++) begin
      ds.push_back(make_dec(
                   p, ACT_ENTER_SHORT, 200 + 2 * p, SIDE_SELL, 100, 201 + 2 * p, SIDE_BUY, 100));
    end
    send_stream(ds);
    ds.delete();
    quiet(30);
    // An exit is not held to the gross or position limits
    send(make_dec(0, ACT_EXIT, 100, SIDE_SELL, 100, 101, SIDE_BUY, 50));
    quiet(10);

    // The same with open quantities past sixteen bits
    do_reset();
    pulse_kill_clr();
    gcfg.max_qty = 200000;
    gcfg.gross_limit = 400000;
    gross_before = reason_count[REJ_GROSS];
    for (int p = 0; p < 4; p++) begin
      ds.push_back(make_dec(
                   p, ACT_ENTER_LONG, 400 + 2 * p, SIDE_BUY, 100000, 401 + 2 * p, SIDE_SELL, 100000
                   ));
    end
    send_stream(ds);
    ds.delete();
    quiet(20);
    check(reason_count[REJ_GROSS] == gross_before + 2, "large entries refused on gross after two");
    gcfg.max_qty = 5000;
    gcfg.gross_limit = 32'hffff_ffff;

    // Token buckets
    do_reset();
    pulse_kill_clr();
    gcfg.bucket.rate = 40;
    gcfg.bucket.burst = 3;
    bucket_bank[bank][7].rate = 100;
    bucket_bank[bank][7].burst = 2;
    bucket_bank[bank][8].rate = 5;
    bucket_bank[bank][8].burst = 0;
    for (int i = 0; i < 60; i++) begin
      int p;
      p = ($urandom_range(0, 2) == 0) ? 7 + $urandom_range(0, 1) : $urandom_range(0, 20);
      send(make_dec(
           p,
           ($urandom_range(
               0, 3
           ) == 0) ? ACT_EXIT : ACT_ENTER_LONG,
           $urandom_range(
               0, 1023
           ),
           SIDE_BUY,
           1,
           $urandom_range(
               0, 1023
           ),
           SIDE_SELL,
           1
           ));
      quiet($urandom_range(0, 12));
    end
    quiet(20);
    check(reason_count[REJ_RATE_GLOBAL] > 0 && reason_count[REJ_RATE_PAIR] > 0,
          "both buckets refused something");

    // One pair's entries back to back: each start reads the pair's time in
    // the cycle that the entry ahead of it writes it
    begin
      int pair_rejects;
      gcfg.bucket = '0;
      bucket_bank[bank][9].rate = 1000;
      bucket_bank[bank][9].burst = 2;
      pair_rejects = reason_count[REJ_RATE_PAIR];
      for (int i = 0; i < 4; i++) begin
        ds.push_back(make_dec(9, ACT_ENTER_LONG, 10 + i, SIDE_BUY, 1, 20 + i, SIDE_SELL, 1));
      end
      send_stream(ds);
      ds.delete();
      quiet(12);
      check(reason_count[REJ_RATE_PAIR] == pair_rejects + 2,
            "two of four back-to-back entries of one pair refused on its bucket");
      bucket_bank[bank][9] = '0;
    end

    // Rates past eight bits, so that both halves of each depth count
    begin
      int global_rejects;
      int pair_rejects;
      global_rejects = reason_count[REJ_RATE_GLOBAL];
      pair_rejects = reason_count[REJ_RATE_PAIR];
      gcfg.bucket.rate = 16'h0301;
      gcfg.bucket.burst = 40;
      bucket_bank[bank][7].rate = 16'h0a40;
      bucket_bank[bank][7].burst = 2;
      bucket_bank[bank][8].rate = 16'h0000;
      for (int i = 0; i < 80; i++) begin
        send(make_dec(($urandom_range(0, 1) == 0) ? 7 : $urandom_range(9, 20), ACT_ENTER_LONG,
                      $urandom_range(0, 1023), SIDE_BUY, 1, $urandom_range(0, 1023), SIDE_SELL, 1));
        quiet($urandom_range(0, 120));
      end
      quiet(20);
      check(reason_count[REJ_RATE_GLOBAL] > global_rejects &&
                reason_count[REJ_RATE_PAIR] > pair_rejects,
            $sformatf("both buckets with wide rates refused something (%0d global, %0d pair)",
                      reason_count[REJ_RATE_GLOBAL] - global_rejects,
                      reason_count[REJ_RATE_PAIR] - pair_rejects));
    end
    gcfg.bucket = '0;
    bucket_bank[0][7] = '0;
    bucket_bank[1][7] = '0;
    bucket_bank[0][8] = '0;
    bucket_bank[1][8] = '0;

    // Commit between decisions. Each decision carries the limits and global
    // values of its own bank, so the decision right behind the token is
    // checked against the new ones from its arrival cycle, while the one
    // ahead of it still sees the old ones.
    begin
      dec_t c;
      dec_t behind;
      risk_global_cfg_t old_gcfg;
      int size_rejects;
      int position_rejects;
      int pulses;
      old_gcfg = gcfg;
      size_rejects = reason_count[REJ_SIZE];
      position_rejects = reason_count[REJ_POSITION];
      pulses = commit_pulses;
      limit_bank[1-bank][300] = 50;
      limit_bank[bank][300] = 1000;
      gcfg_shadow = gcfg;
      gcfg_shadow.max_qty = 20;
      c = '0;
      c.kind = DK_COMMIT;
      c.epoch = 3;
      ds.push_back(make_dec(50, ACT_ENTER_LONG, 300, SIDE_BUY, 100, 301, SIDE_SELL, 1));
      ds.push_back(c);
      behind = make_dec(51, ACT_ENTER_LONG, 300, SIDE_BUY, 100, 302, SIDE_SELL, 1);
      ds.push_back(behind);
      ds.push_back(make_dec(52, ACT_ENTER_LONG, 300, SIDE_BUY, 15, 303, SIDE_SELL, 1));
      send_stream(ds);
      ds.delete();
      quiet(10);
      check(reason_count[REJ_SIZE] == size_rejects + 1,
            "the decision behind the commit is refused on the new size limit");
      check(latency_of.exists(behind.order_id) && latency_of[behind.order_id] == RESULT_LATENCY,
            "the decision behind the commit starts in its arrival cycle");
      check(reason_count[REJ_POSITION] == position_rejects + 1,
            "the next one is refused on its new position limit");
      gcfg_shadow = old_gcfg;
      c.epoch = 4;
      send(c);
      quiet(6);
      check(commit_pulses == pulses + 2 && gcfg == old_gcfg, "one commit pulse a commit token");
    end

    // A frame that ends bad: risk takes its reservations back before it
    // checks the next decision, so a replayed copy at a position or gross
    // limit passes as the first good copy would have. A good frame end keeps
    // them.
    for (int b = 0; b < 2; b++) begin
      for (int i = 700; i < 708; i++) limit_bank[b][i] = 10;
    end
    if (m_kill) pulse_kill_clr();
    send(good_end());
    for (int round = 0; round < 3; round++) begin
      dec_t fe;
      int position_rejects;
      int gross_rejects;
      int passes;
      int base;
      // Position limits bind in the first two rounds, the gross limit in the
      // third
      base = (round == 2) ? 710 : 700;
      position_rejects = reason_count[REJ_POSITION];
      gross_rejects = reason_count[REJ_GROSS];
      passes = n_pass;
      fe = '0;
      fe.kind = DK_FRAME_END;
      fe.fend.good = 0;
      fe.fend.verdict = VRD_FCS;
      gcfg.gross_limit = (round == 2) ? gross_sum() + open_sum() + 40 : 32'hffff_ffff;
      // First copy, right at the limits, then its bad end and the replay
      for (int copy = 0; copy < 2; copy++) begin
        ds.push_back(make_dec(60, ACT_ENTER_LONG, base, SIDE_BUY, 10, base + 1, SIDE_SELL, 10));
        if (round > 0) begin
          ds.push_back(make_dec(61, ACT_ENTER_SHORT, base + 2, SIDE_SELL, 10, base + 3, SIDE_BUY,
                                10));
        end
        if (copy == 0) ds.push_back(fe);
      end
      fe.fend.good = 1;
      fe.fend.verdict = VRD_GOOD;
      ds.push_back(fe);
      // The replay's reservations stand, so a third copy is refused
      ds.push_back(make_dec(62, ACT_ENTER_LONG, base, SIDE_BUY, 10, base + 4, SIDE_SELL, 1));
      send_stream(ds);
      ds.delete();
      quiet(40);
      check(reason_count[REJ_POSITION] == position_rejects + ((round < 2) ? 1 : 0) &&
                reason_count[REJ_GROSS] == gross_rejects + ((round == 2) ? 1 : 0),
            $sformatf("only the third copy refused, round %0d", round));
      check(n_pass == passes + ((round == 0) ? 2 : 4), "both copies passed");
      for (int i = base; i < base + 5; i++) check_slot(i, "after a bad frame end and its replay");
      for (int l = 0; l < 4; l++) begin
        if (l < 2 || round > 0) begin
          update(base + l, (l == 0 || l == 3) ? SIDE_BUY : SIDE_SELL, 0, 10);
        end
      end
      quiet(10);
      for (int i = base; i < base + 5; i++) check_slot(i, "released");
    end
    gcfg.gross_limit = 32'hffff_ffff;
    check(bad_ends >= 3, $sformatf("%0d bad frame ends taken back", bad_ends));

    // A bad frame end after n passed groups: one, eight, and the most that one
    // frame can pass, two groups of every pair. The frame's decisions arrive
    // at risk's own rate, the frame end right behind the last one and the
    // replayed decision in the cycle after the frame end. The replay buys up
    // to its limit again on the slot of the frame's first group, so it passes
    // only if the frame's reservations are gone, and it must start in its
    // arrival cycle. Decisions at risk's full rate follow for 64 more cycles
    // with none refused for the queue. Every slot is then read back.
    if (m_kill) pulse_kill_clr();
    gcfg.gross_limit = 32'hffff_ffff;
    foreach (frame_groups[k]) begin
      int n;
      int replay_slot;
      dec_t fe;
      dec_t replay;
      int passes;
      int queue_rejects;
      int position_rejects;
      n = frame_groups[k];
      replay_slot = 120 + k;
      send(good_end());
      quiet(4);
      // The replay slot admits exactly ten more lots bought
      for (int b = 0; b < 2; b++) begin
        limit_bank[b][replay_slot] = m_pos[replay_slot] + m_open_buy[replay_slot] + 10;
      end
      passes = n_pass;
      queue_rejects = reason_count[REJ_RISK_QUEUE];
      position_rejects = reason_count[REJ_POSITION];
      for (int i = 0; i < n; i++) begin
        dec_t d;
        int slot_a;
        int slot_b;
        slot_a = 256 + (i * 7) % 256;
        slot_b = 256 + (i * 13 + 5) % 256;
        case (i % 8)
          // Both legs on one slot, on one side and on opposite sides
          3: d = make_dec(i % NUM_PAIRS, ACT_ENTER_LONG, slot_a, SIDE_BUY, 1 + i % 5, slot_a,
                          SIDE_BUY, 2);
          5: d = make_dec(i % NUM_PAIRS, ACT_ENTER_SHORT, slot_a, SIDE_SELL, 4, slot_a, SIDE_BUY,
                          1 + i % 3);
          // Exits with a leg of zero
          6: d = make_dec(i % NUM_PAIRS, ACT_EXIT, slot_a, SIDE_SELL, (i % 3) ? 3 : 0, slot_b,
                          SIDE_BUY, (i % 3) ? 0 : 4);
          default:
          d = make_dec(i % NUM_PAIRS, ACT_ENTER_LONG, slot_a, SIDE_BUY, 1 + i % 9, slot_b,
                       SIDE_SELL, 1 + i % 4);
        endcase
        if (i == 0) begin
          d = make_dec(0, ACT_ENTER_LONG, replay_slot, SIDE_BUY, 10, 300 + k, SIDE_SELL, 10);
        end
        @(negedge clk);
        dec_valid = 1;
        dec = stamp(d);
        if (i < n - 1) begin
          @(negedge clk);
          dec_valid = 0;
        end
      end
      fe = '0;
      fe.kind = DK_FRAME_END;
      fe.fend.good = 0;
      fe.fend.verdict = VRD_FCS;
      replay = make_dec(0, ACT_ENTER_LONG, replay_slot, SIDE_BUY, 10, 300 + k, SIDE_SELL, 10);
      @(negedge clk);
      dec_valid = 1;
      dec = stamp(fe);
      @(negedge clk);
      dec = stamp(replay);
      @(negedge clk);
      dec_valid = 0;
      for (int i = 0; i < 32; i++) begin
        send(make_dec(200 + i % 50, (i % 2) ? ACT_EXIT : ACT_ENTER_SHORT, 520 + i % 16, SIDE_SELL,
                      1, 536 + i % 16, SIDE_BUY, 1));
      end
      quiet(20);
      check(latency_of.exists(replay.order_id) && latency_of[replay.order_id] == RESULT_LATENCY &&
                idle_seen[replay.order_id], $sformatf(
            "replay behind a bad end after %0d groups starts on arrival", n));
      check(n_pass == passes + n + 1 + 32, $sformatf(
            "bad frame of %0d groups: %0d of %0d passed", n, n_pass - passes, n + 33));
      check(reason_count[REJ_POSITION] == position_rejects &&
                reason_count[REJ_RISK_QUEUE] == queue_rejects,
            $sformatf("nothing refused behind a bad end after %0d groups", n));
      check(last_bad_size == n, $sformatf("the model took back %0d groups", last_bad_size));
      $display("risk: bad frame end after %0d groups: replay answered %0d cycles after arrival",
               n, latency_of[replay.order_id]);
      check_slot(replay_slot, "replay slot after the take-back");
      for (int i = 256; i < 512; i++) check_slot(i, $sformatf("after a bad end of %0d groups", n));
      check_gross("gross after a bad frame end");
      // The replay's own group is released, as the FSM would after its frame
      update(replay_slot, SIDE_BUY, 0, 10);
      update(300 + k, SIDE_SELL, 0, 10);
      send(good_end());
      quiet(10);
      check_slot(replay_slot, "replay released");
    end

    // Position updates among the decisions of a frame that ends bad. A good
    // frame first leaves 100 lots open on each slot, and the updates then
    // fill and release only those, while exits of the open frame reserve on
    // the same slots. The bad end must take back exactly the frame's part.
    begin
      int budget[16];
      for (int i = 0; i < 8; i++) begin
        ds.push_back(make_dec(i, ACT_EXIT, 560 + i, SIDE_BUY, 100, 568 + i, SIDE_SELL, 100));
      end
      ds.push_back(good_end());
      send_stream(ds);
      ds.delete();
      quiet(20);
      foreach (budget[i]) budget[i] = 100;
      fork
        begin
          dec_t fe;
          for (int i = 0; i < 60; i++) begin
            int k;
            k = $urandom_range(0, 7);
            send(make_dec(k, ACT_EXIT, 560 + k, SIDE_BUY, $urandom_range(0, 9), 568 + k, SIDE_SELL,
                          $urandom_range(1, 9)));
            quiet($urandom_range(0, 2));
          end
          fe = '0;
          fe.kind = DK_FRAME_END;
          fe.fend.good = 0;
          fe.fend.verdict = VRD_FCS;
          send(fe);
        end
        begin
          for (int i = 0; i < 50; i++) begin
            int k;
            int f;
            int r;
            k = $urandom_range(0, 15);
            f = $urandom_range(0, budget[k] / 4);
            r = $urandom_range(0, (budget[k] - f) / 4);
            budget[k] -= f + r;
            update(560 + k, (k < 8) ? SIDE_BUY : SIDE_SELL, f, r);
          end
        end
      join
      quiet(20);
      for (int i = 560; i < 576; i++) check_slot(i, "updates among a bad frame's decisions");
      check_gross("gross after updates among a bad frame's decisions");
      // A release on a slot whose frame was voided folds the frame out first
      update(560, SIDE_BUY, 0, budget[0]);
      update(568, SIDE_SELL, budget[8] / 2, budget[8] - budget[8] / 2);
      quiet(10);
      check_slot(560, "voided slot released");
      check_slot(568, "voided slot filled and released");

      // The same slots voided again, then updates and decisions on them
      // together, so that engine writes that fold a voided frame out land in
      // the checks' cycles
      for (int i = 0; i < 16; i++) begin
        ds.push_back(make_dec(i, ACT_EXIT, 560 + i % 8, SIDE_BUY, 20, 568 + i % 8, SIDE_SELL, 20));
      end
      ds.push_back(good_end());
      for (int i = 0; i < 8; i++) begin
        ds.push_back(make_dec(i, ACT_EXIT, 560 + i, SIDE_BUY, 7, 568 + i, SIDE_SELL, 5));
      end
      begin
        dec_t fe;
        fe = '0;
        fe.kind = DK_FRAME_END;
        fe.fend.good = 0;
        fe.fend.verdict = VRD_FCS;
        ds.push_back(fe);
      end
      foreach (ds[i]) send(ds[i]);
      ds.delete();
      quiet(10);
      for (int i = 0; i < 16; i++) budget[i] = 40;
      fork
        begin
          for (int i = 0; i < 40; i++) begin
            int k;
            k = $urandom_range(0, 7);
            send(make_dec(k, ACT_EXIT, 560 + k, SIDE_BUY, $urandom_range(1, 9), 568 + k, SIDE_SELL,
                          $urandom_range(1, 9)));
            quiet($urandom_range(0, 2));
          end
          send(good_end());
        end
        begin
          for (int i = 0; i < 40; i++) begin
            int k;
            int r;
            k = $urandom_range(0, 15);
            r = $urandom_range(0, budget[k] / 3);
            budget[k] -= r;
            update(560 + k, (k < 8) ? SIDE_BUY : SIDE_SELL, 0, r);
          end
        end
      join
      quiet(20);
      for (int i = 560; i < 576; i++) check_slot(i, "updates on voided slots among decisions");
    end

    // A good end, a decision in the cycle behind it on a slot the ended
    // frame reserved, then a bad end: only that decision's part goes back
    begin
      dec_t fe;
      fe = good_end();
      ds.push_back(make_dec(30, ACT_ENTER_LONG, 580, SIDE_BUY, 6, 581, SIDE_SELL, 6));
      ds.push_back(fe);
      ds.push_back(make_dec(31, ACT_ENTER_LONG, 580, SIDE_BUY, 4, 581, SIDE_SELL, 3));
      fe.fend.good = 0;
      fe.fend.verdict = VRD_FCS;
      ds.push_back(fe);
      send_stream(ds);
      ds.delete();
      quiet(10);
      check_slot(580, "good end, then a bad one right behind a decision");
      check_slot(581, "good end, then a bad one right behind a decision");
    end

    // Random checks against the model, each round one frame that ends good or
    // bad, with position updates in the quiet gaps after it
    for (int round = 0; round < 30; round++) begin
      int n;
      dec_t fe;
      n = $urandom_range(1, 12);
      gcfg.band = $urandom_range(0, 3) == 0 ? 0 : 50;
      gcfg.max_qty = $urandom_range(50, 400);
      gcfg.gross_limit = $urandom_range(500, 20000);
      for (int i = 0; i < 16; i++) begin
        limit_bank[bank][500+i] = $urandom_range(100, 800);
      end
      for (int i = 0; i < n; i++) begin
        dec_t d;
        d = make_dec(
            $urandom_range(
                0, 255
            ),
            action_e'($urandom_range(
                0, 3
            )),
            500 + $urandom_range(
                0, 15
            ),
            side_e'($urandom_range(
                0, 1
            )),
            $urandom_range(
                0, 300
            ),
            500 + $urandom_range(
                0, 15
            ),
            side_e'($urandom_range(
                0, 1
            )),
            $urandom_range(
                0, 300)
        );
        if ($urandom_range(0, 3) == 0) d.leg[$urandom_range(0, 1)].price += 30;
        ds.push_back(d);
      end
      fe = good_end();
      if ($urandom_range(0, 2) == 0) begin
        fe.fend.good = 0;
        fe.fend.verdict = VRD_FCS;
      end
      ds.push_back(fe);
      if ($urandom_range(0, 1) == 0) begin
        send_stream(ds);
      end else begin
        foreach (ds[i]) begin
          send(ds[i]);
          quiet($urandom_range(0, 3));
        end
      end
      ds.delete();
      quiet(20);
      for (int i = 0; i < 4; i++) begin
        int s;
        side_e sd;
        longint open;
        int f;
        s = 500 + $urandom_range(0, 15);
        sd = side_e'($urandom_range(0, 1));
        open = (sd == SIDE_BUY) ? m_open_buy[s] : m_open_sell[s];
        if (open > 0) begin
          f = $urandom_range(0, int'(open));
          update(s, sd, f, $urandom_range(0, int'(open) - f));
        end
      end
      quiet(10);
      if (round % 5 == 0) check_gross("random round gross");
    end
    for (int i = 0; i < 16; i++) check_slot(500 + i, "random rounds");

    // Position updates in the same cycles as decisions: the exits stay far
    // inside the position and gross limits, so the end state is known
    // whatever the interleaving
    gcfg.band = 100;
    gcfg.max_qty = 5000;
    gcfg.gross_limit = 32'hffff_ffff;
    for (int i = 0; i < 8; i++) begin
      ds.push_back(make_dec(i, ACT_EXIT, 640 + i, SIDE_BUY, 1000, 648 + i, SIDE_SELL, 1000));
    end
    send_stream(ds);
    ds.delete();
    quiet(20);
    fork
      begin
        for (int i = 0; i < 60; i++) begin
          int k;
          k = $urandom_range(0, 7);
          send(make_dec(
               k,
               ACT_EXIT,
               640 + k,
               SIDE_BUY,
               $urandom_range(
                   1, 9
               ),
               648 + k,
               SIDE_SELL,
               $urandom_range(
                   1, 9)
               ));
          quiet($urandom_range(0, 2));
        end
      end
      begin
        for (int i = 0; i < 60; i++) begin
          int k;
          k = $urandom_range(0, 7);
          update(640 + k, SIDE_BUY, $urandom_range(0, 7), $urandom_range(0, 7));
          update(648 + k, SIDE_SELL, $urandom_range(0, 7), $urandom_range(0, 7));
        end
      end
    join
    quiet(20);
    for (int i = 0; i < 16; i++) check_slot(640 + i, "updates among decisions");
    check_gross("gross after updates among decisions");

    // A position update that the engine holds while a passed decision writes
    // its two reservations, on a slot of that decision, and a second decision
    // on the same slot two, three or four cycles behind the first. Its check
    // takes the slot from leg b's reservation, from the engine's write in the
    // same cycle, or from the write port a cycle earlier, and with three
    // cycles the engine's record has taken a reservation while it waited.
    if (m_kill) pulse_kill_clr();
    for (int i = 0; i < 12; i++) begin
      ds.push_back(make_dec(i, ACT_EXIT, 720 + 2 * i, SIDE_BUY, 100, 721 + 2 * i, SIDE_SELL, 100));
    end
    ds.push_back(good_end());
    send_stream(ds);
    ds.delete();
    quiet(20);
    for (int gap = 2; gap <= 4; gap++) begin
      for (int engine_leg = 0; engine_leg < 2; engine_leg++) begin
        for (int check_leg = 0; check_leg < 2; check_leg++) begin
          int index;
          int slot_a;
          int engine_slot;
          side_e engine_side;
          dec_t first;
          dec_t second;
          index = 4 * (gap - 2) + 2 * engine_leg + check_leg;
          slot_a = 720 + 2 * index;
          engine_slot = slot_a + engine_leg;
          engine_side = engine_leg ? SIDE_SELL : SIDE_BUY;
          first = make_dec(40 + index, ACT_EXIT, slot_a, SIDE_BUY, 5, slot_a + 1, SIDE_SELL, 6);
          if (check_leg == 0) begin
            second = make_dec(40 + index, ACT_EXIT, engine_slot, engine_side, 2, 760 + index,
                              SIDE_SELL, 3);
          end else begin
            second = make_dec(40 + index, ACT_EXIT, 760 + index, SIDE_BUY, 3, engine_slot,
                              engine_side, 2);
          end
          fork
            begin
              send(first);
              quiet(gap - 2);
              send(second);
            end
            update(engine_slot, engine_side, 1, 3);
          join
          quiet(10);
          check_slot(slot_a, $sformatf("engine held behind reservations, gap %0d, leg a", gap));
          check_slot(slot_a + 1, $sformatf("engine held behind reservations, gap %0d, leg b", gap));
          check_slot(760 + index, $sformatf("engine held behind reservations, gap %0d", gap));
        end
      end
    end
    check_gross("gross after updates held behind reservations");

    // Band edges: |2 * price - mid| against 2 * band, odd and even mids
    gcfg.band = 10;
    begin
      int prices[4] = '{1010, 1011, 991, 990};
      for (int m = 2000; m <= 2003; m++) begin
        foreach (prices[i]) begin
          dec_t d;
          d = make_dec(90 + i, ACT_EXIT, 660 + i, SIDE_BUY, 1, 670 + i, SIDE_SELL, 1);
          // The last two rounds move the whole quote near a billion ticks
          d.leg[i%2].price = prices[i] + ((m >= 2002) ? 1_000_000_000 : 0);
          d.leg[i%2].mid = m - ((m >= 2002) ? 2 : 0) + ((m >= 2002) ? 2_000_000_000 : 0);
          d.leg[1-i%2].price = 1000;
          d.leg[1-i%2].mid = 2000;
          send(d);
        end
      end
    end
    // A price half a billion ticks off its mid
    begin
      dec_t d;
      d = make_dec(95, ACT_EXIT, 665, SIDE_BUY, 1, 675, SIDE_SELL, 1);
      d.leg[0].price = 1000 + (1 << 28);
      d.leg[0].mid = 2000;
      send(d);
    end
    quiet(10);
    gcfg.band = 100;

    // A commit token and a decision in the cycle behind it, where the two
    // banks give the decision opposite outcomes on one global value: max_qty,
    // band, gross_limit or the global rate. Either the new bank refuses it
    // and the old one would pass it, or the reverse, and the new bank's
    // max_qty, band and gross_limit sit one unit from the edge. This runs at
    // an idle unit, queued behind a probe decision of the old bank and three
    // exits, and right behind a bad frame end, both queued and at an idle
    // unit. The bad frame holds only exits, so its take-back must land first
    // for a decision at the gross edge to pass.
    if (m_kill) pulse_kill_clr();
    for (int setting = 0; setting < 4; setting++) begin
      for (int field = 0; field < 4; field++) begin
        for (int strict_new = 0; strict_new < 2; strict_new++) begin
          risk_global_cfg_t base_cfg;
          risk_global_cfg_t old_cfg;
          risk_global_cfg_t new_cfg;
          reject_e field_reason;
          dec_t c;
          dec_t fe;
          dec_t probe;
          dec_t test_dec;
          dec_t exits[$];
          longint held;
          int pulses;
          base_cfg = '0;
          base_cfg.band = 100;
          base_cfg.max_qty = 5000;
          base_cfg.gross_limit = 32'hffff_ffff;
          test_dec = make_dec(100 + field, ACT_ENTER_LONG, 960 + 4 * field, SIDE_BUY, 50,
                              961 + 4 * field, SIDE_SELL, 50);
          probe = make_dec(110 + field, ACT_ENTER_LONG, 962 + 4 * field, SIDE_BUY, 50,
                           963 + 4 * field, SIDE_SELL, 50);
          exits.delete();
          for (int i = 0; i < 3; i++) begin
            dec_t x;
            x = make_dec(120 + i, ACT_EXIT, 990 + i, SIDE_BUY, 10, 995 + i, SIDE_SELL, 10);
            x.leg[0].price = 1000;
            x.leg[1].price = 1000;
            exits.push_back(x);
          end
          send(good_end());
          quiet(10);

          // Open quantity and gross position the decision is checked with:
          // the probe's 100 lots if the old bank passes it, and the exits'
          // 60 lots where their frame does not end bad
          held = gross_sum() + open_sum();
          if (setting == 1) held += 60 + (strict_new ? 100 : 0);

          // The old bank is far off the edge, the new one at it
          old_cfg = base_cfg;
          new_cfg = base_cfg;
          case (field)
            0: begin
              field_reason = REJ_SIZE;
              old_cfg.max_qty = strict_new ? 5000 : 40;
              new_cfg.max_qty = strict_new ? 49 : 50;
            end
            1: begin
              field_reason = REJ_BAND;
              old_cfg.band = strict_new ? 100 : 0;
              new_cfg.band = strict_new ? 0 : 1;
            end
            2: begin
              field_reason = REJ_GROSS;
              old_cfg.gross_limit = strict_new ? 32'hffff_ffff : 1;
              new_cfg.gross_limit = POS_W'(held + (strict_new ? 99 : 100));
            end
            default: begin
              field_reason = REJ_RATE_GLOBAL;
              old_cfg.bucket.rate = strict_new ? 0 : 5;
              new_cfg.bucket.rate = strict_new ? 5 : 1;
              new_cfg.bucket.burst = strict_new ? 0 : 16'hffff;
            end
          endcase
          gcfg = old_cfg;
          gcfg_shadow = new_cfg;
          c = '0;
          c.kind = DK_COMMIT;
          c.epoch = 16'(8 + field);
          fe = '0;
          fe.kind = DK_FRAME_END;
          fe.fend.good = 0;
          fe.fend.verdict = VRD_FCS;
          pulses = commit_pulses;

          if (setting == 1) begin
            ds.push_back(probe);
            foreach (exits[i]) ds.push_back(exits[i]);
          end else if (setting == 2) begin
            foreach (exits[i]) ds.push_back(exits[i]);
            ds.push_back(fe);
          end else if (setting == 3) begin
            send_stream(exits);
            quiet(10);
            ds.push_back(fe);
          end
          ds.push_back(c);
          ds.push_back(test_dec);
          send_stream(ds);
          ds.delete();
          quiet(20);

          check(outcome_of.exists(test_dec.order_id) &&
                    outcome_of[test_dec.order_id] == (strict_new ? field_reason : REJ_NONE),
                $sformatf("setting %0d: decision behind a commit, %s, new bank %s", setting,
                          field_reason.name(), strict_new ? "refuses" : "passes"));
          if (setting == 1) begin
            check(outcome_of.exists(probe.order_id) &&
                      outcome_of[probe.order_id] == (strict_new ? REJ_NONE : field_reason),
                  $sformatf("probe ahead of the commit, %s, old bank", field_reason.name()));
          end
          if (setting == 0 || setting == 3) begin
            check(latency_of.exists(test_dec.order_id) &&
                      latency_of[test_dec.order_id] == RESULT_LATENCY,
                  $sformatf("setting %0d: decision behind a commit answered on time", setting));
          end
          check(commit_pulses == pulses + 1, "one commit pulse for the token");
          gcfg = base_cfg;
          gcfg_shadow = base_cfg;
        end
      end
    end
    for (int i = 960; i < 1000; i++) check_slot(i, "after the commits in front of decisions");
    check_gross("gross after the commits in front of decisions");

    // Software reload and read, and the accounting check
    pulse_kill_clr();
    sw_write(600, -1234);
    check_slot(600, "reloaded position");
    check_gross("gross after reload");
    // Taken in the cycle after the negedge that drives it, by an idle engine
    // with no decision starting, so written two cycles after the take
    acct_kill_from = cycle + 1 + 2 + 2;
    update(600, SIDE_SELL, 0, 5);
    quiet(6);
    check(kill, "release beyond open quantity sets the kill switch");
    pulse_kill_clr();
    @(negedge clk);
    kill_set = 1;
    kill_clr = 1;
    @(negedge clk);
    kill_set = 0;
    kill_clr = 0;
    quiet(2);
    check(kill, "set wins over clear");
    pulse_kill_clr();
    @(negedge clk);
    kill_req = 1;
    @(negedge clk);
    kill_req = 0;
    quiet(2);
    check(kill, "FSM request sets the kill switch");
    pulse_kill_clr();

    // Fills of 2^23 lots and more. An exit reserves 2^23 + 3 on a buy of X
    // and on a sell of Y. X is filled by exactly its open quantity, which is
    // no shortfall, and Y by one lot more, which sets the kill switch. The
    // accounting sum needs all 24 bits of the fill for both.
    begin
      int x;
      int y;
      int big;
      dec_t d;
      risk_global_cfg_t old_gcfg;
      big = (1 << 23) + 3;
      fresh(x);
      fresh(y);
      set_limit(x, 32'h7fff_ffff);
      set_limit(y, 32'h7fff_ffff);
      old_gcfg = gcfg;
      gcfg.max_qty = '1;
      gcfg.gross_limit = 32'hffff_ffff;
      d = make_dec(40, ACT_EXIT, x, SIDE_BUY, big, y, SIDE_SELL, big);
      send_judged(d, REJ_NONE, "an exit of 2^23 + 3 lots a leg");
      send(good_end());
      quiet(6);
      check_slot(x, "2^23 + 3 open on X");
      check_slot(y, "2^23 + 3 open on Y");

      update(x, SIDE_BUY, big, 0);
      quiet(6);
      check(!kill, "a fill of 2^23 + 3 against as much open leaves the kill switch clear");
      check_slot(x, "X after a fill of its whole open quantity");

      quiet(4);
      acct_kill_from = cycle + 1 + 2 + 2;
      update(y, SIDE_SELL, big + 1, 0);
      quiet(6);
      check(kill, "a fill of 2^23 + 4 against 2^23 + 3 open sets the kill switch");
      pulse_kill_clr();
      check_slot(y, "Y after a fill one past its open quantity");
      check_gross("gross after the fills of 2^23 lots and more");
      gcfg = old_gcfg;
    end

    // Input queue: one decision a cycle overflows the queue
    for (int i = 0; i < 24; i++) begin
      ds.push_back(make_dec(i, ACT_EXIT, 700 + i, SIDE_BUY, 1, 800 + i, SIDE_SELL, 1));
    end
    send_stream(ds);
    ds.delete();
    quiet(60);
    check(reason_count[REJ_RISK_QUEUE] > 0, "queue rejects under a burst of decisions");
    check(expect_result.size() == 0 && expect_queue_rej.size() == 0, "every decision answered");

    // -------------------------------------------------------------------------
    // Baskets
    // -------------------------------------------------------------------------
    check_writes("pairs before the basket tests");
    do_reset();
    next_slot = 0;
    gcfg = '0;
    gcfg.band = 100;
    gcfg.max_qty = 5000;
    gcfg.gross_limit = 32'hffff_ffff;
    gcfg_shadow = gcfg;

    // Under the kill switch a basket is refused for KILL, even with a leg
    // that fails a later check
    begin
      dec_t d;
      d = make_basket(140, ACT_ENTER_LONG, 1, SIDE_BUY, 10, 2, SIDE_SELL, 10, 3, SIDE_BUY, 9000);
      send(d);
      quiet(6);
      check(outcome_of.exists(d.order_id) && outcome_of[d.order_id] == REJ_KILL,
            "basket under kill refused for KILL");
    end
    pulse_kill_clr();

    // A basket that passes, then each check failing on each leg alone: size
    // too large, size zero on an entry, band, and the position limit
    for (int leg = 0; leg < 3; leg++) begin
      for (int kind = 0; kind < 5; kind++) begin
        int slot[3];
        dec_t d;
        reject_e want;
        for (int l = 0; l < 3; l++) fresh(slot[l]);
        d = make_basket(141, ACT_ENTER_LONG, slot[0], SIDE_BUY, 100, slot[1], SIDE_SELL, 80,
                        slot[2], (leg == 1) ? SIDE_SELL : SIDE_BUY, 60);
        case (kind)
          0: begin
            d.leg[leg].qty = gcfg.max_qty + 1;
            want = REJ_SIZE;
          end
          1: begin
            d.leg[leg].qty = 0;
            want = REJ_SIZE;
          end
          2: begin
            d.leg[leg].price = d.leg[leg].price + ((leg == 2) ? -150 : 150);
            want = REJ_BAND;
          end
          3: begin
            set_limit(slot[leg], d.leg[leg].qty - 1);
            want = REJ_POSITION;
          end
          default: begin
            set_limit(slot[leg], d.leg[leg].qty);
            want = REJ_NONE;
          end
        endcase
        send(d);
        quiet(6);
        check(outcome_of.exists(d.order_id) && outcome_of[d.order_id] == want, $sformatf(
              "basket with leg %0d failing check %0d: want %s", leg, kind, want.name()));
        for (int l = 0; l < 3; l++) check_slot(slot[l], "basket legs after one check");
      end
    end

    // Exits are held to the position limit and to size on leg c too
    begin
      int slot[3];
      dec_t d;
      for (int l = 0; l < 3; l++) fresh(slot[l]);
      set_limit(slot[2], 1);
      d = make_basket(142, ACT_EXIT, slot[0], SIDE_SELL, 5, slot[1], SIDE_BUY, 0, slot[2],
                      SIDE_BUY, 50);
      send(d);
      quiet(6);
      check(outcome_of[d.order_id] == REJ_POSITION, "basket exit refused over leg c's limit");
      d.order_id++;
      d.leg[2].qty = gcfg.max_qty + 1;
      send(d);
      quiet(6);
      check(outcome_of[d.order_id] == REJ_SIZE, "basket exit refused on leg c's size");
      check_slot(slot[2], "leg c of an exit");
    end

    // Leg c ranks like the other legs: the first check that fails on any leg
    // gives the reason
    begin
      int slot[3];
      dec_t d;
      reject_e want[4] = '{REJ_SIZE, REJ_SIZE, REJ_BAND, REJ_POSITION};
      for (int n = 0; n < 4; n++) begin
        for (int l = 0; l < 3; l++) fresh(slot[l]);
        d = make_basket(143, ACT_ENTER_SHORT, slot[0], SIDE_SELL, 40, slot[1], SIDE_BUY, 40,
                        slot[2], SIDE_SELL, 40);
        case (n)
          0: begin
            d.leg[2].qty = 0;
            d.leg[0].price = 1500;
          end
          1: begin
            d.leg[0].qty = gcfg.max_qty + 1;
            d.leg[2].price = 1500;
          end
          2: begin
            d.leg[2].price = 1500;
            set_limit(slot[0], 10);
          end
          default: begin
            set_limit(slot[2], 10);
            gcfg.gross_limit = 100;
          end
        endcase
        send(d);
        quiet(6);
        check(outcome_of[d.order_id] == want[n], $sformatf(
              "reason order across legs, case %0d: want %s", n, want[n].name()));
        gcfg.gross_limit = 32'hffff_ffff;
      end
    end

    // Gross over all three legs: a limit one lot short of the three legs
    // refuses the basket, the exact sum passes it
    for (int exact = 0; exact < 2; exact++) begin
      int slot[3];
      dec_t d;
      for (int l = 0; l < 3; l++) fresh(slot[l]);
      d = make_basket(144, ACT_ENTER_LONG, slot[0], SIDE_BUY, 30, slot[1], SIDE_SELL, 20, slot[2],
                      SIDE_BUY, 10);
      gcfg.gross_limit = POS_W'(gross_sum() + open_sum() + 60 - (exact ? 0 : 1));
      send(d);
      quiet(6);
      check(outcome_of[d.order_id] == (exact ? REJ_NONE : REJ_GROSS), $sformatf(
            "gross over three legs, limit %0d", gcfg.gross_limit));
      gcfg.gross_limit = 32'hffff_ffff;
    end

    // Two legs on one slot, for every two of the three legs, and all three:
    // legs on one side count together, legs on opposite sides do not, and
    // the slot is written once
    for (int shape = 0; shape < 4; shape++) begin
      for (int sides = 0; sides < 2; sides++) begin
        for (int tight = 0; tight < 2; tight++) begin
          int slot[3];
          int shared;
          dec_t d;
          reject_e want;
          for (int l = 0; l < 3; l++) fresh(slot[l]);
          shared = slot[0];
          case (shape)
            0: slot[1] = shared;
            1: slot[2] = shared;
            2: begin
              shared  = slot[1];
              slot[2] = shared;
            end
            default: begin
              slot[1] = shared;
              slot[2] = shared;
            end
          endcase
          d = make_basket(145, ACT_ENTER_LONG, slot[0], SIDE_BUY, 100, slot[1], SIDE_BUY, 100,
                          slot[2], SIDE_BUY, 100);
          // With opposite sides the last leg on the slot sells
          if (sides == 1) d.leg[(shape == 0) ? 1 : 2].side = SIDE_SELL;
          // Buys on the slot: two legs, or three in the last shape on one side
          if (shape == 3 && sides == 0) set_limit(shared, tight ? 299 : 300);
          else if (sides == 0 || shape == 3) set_limit(shared, tight ? 199 : 200);
          else set_limit(shared, tight ? 99 : 100);
          want = tight ? REJ_POSITION : REJ_NONE;
          send(d);
          quiet(6);
          check(outcome_of[d.order_id] == want, $sformatf(
                "legs on one slot, shape %0d, sides %0d, tight %0d: want %s", shape, sides,
                tight, want.name()));
          check_slot(shared, "legs on one slot");
          check_writes("legs on one slot");
        end
      end
    end

    // One slot shared by two decisions in a row, on every leg of each, with
    // the second arriving one to four cycles behind the first. The slot admits
    // one of the two buys, so the second is refused for POSITION if it sees
    // the first's reservation and passes where it sells.
    for (int kind = 0; kind < 3; kind++) begin
      for (int first_leg = 0; first_leg < 3; first_leg++) begin
        for (int second_leg = 0; second_leg < 3; second_leg++) begin
          for (int gap = 1; gap <= 4; gap++) begin
            for (int sell = 0; sell < 2; sell++) begin
              int shared;
              int slot[4];
              dec_t first;
              dec_t second;
              if (kind == 1 && second_leg == 2) continue;
              if (kind == 2 && first_leg == 2) continue;
              fresh(shared);
              for (int l = 0; l < 4; l++) fresh(slot[l]);
              set_limit(shared, 150);
              first = make_basket(146, ACT_ENTER_LONG, slot[0], SIDE_SELL, 7, slot[1], SIDE_SELL,
                                  8, slot[2], SIDE_SELL, 9);
              if (kind == 2) first.basket = 0;
              if (kind == 2) first.leg[2] = '0;
              first.leg[first_leg].slot = shared;
              first.leg[first_leg].side = SIDE_BUY;
              first.leg[first_leg].qty = 100;
              first.leg[first_leg].price = 1001;
              second = make_basket(147, ACT_ENTER_LONG, slot[3], SIDE_SELL, 5, slot[3], SIDE_SELL,
                                   6, slot[3], SIDE_SELL, 4);
              if (kind == 1) second.basket = 0;
              if (kind == 1) second.leg[2] = '0;
              second.leg[second_leg].slot = shared;
              second.leg[second_leg].side = sell ? SIDE_SELL : SIDE_BUY;
              second.leg[second_leg].qty = 100;
              second.leg[second_leg].price = sell ? 999 : 1001;
              send_pair_of(first, second, gap);
              quiet(8);
              check(outcome_of[first.order_id] == REJ_NONE &&
                        outcome_of[second.order_id] == (sell ? REJ_NONE : REJ_POSITION),
                    $sformatf(
                    "slot shared in a row, kind %0d, legs %0d then %0d, gap %0d, sell %0d",
                    kind,
                    first_leg,
                    second_leg,
                    gap,
                    sell
                    ));
              check_slot(shared, "slot shared by two decisions in a row");
            end
          end
        end
      end
    end
    check_writes("slots shared by decisions in a row");

    // Occupancy: behind a basket the next decision starts in the basket's
    // fourth cycle, behind a pair in its third, and a token behind a basket
    // starts in its third
    for (int first_basket = 0; first_basket < 2; first_basket++) begin
      for (int gap = 1; gap <= 3; gap++) begin
        for (int token = 0; token < 2; token++) begin
          int slot[6];
          dec_t first;
          dec_t second;
          int wait_cycles;
          for (int l = 0; l < 6; l++) fresh(slot[l]);
          first = make_basket(148, ACT_ENTER_LONG, slot[0], SIDE_BUY, 3, slot[1], SIDE_SELL, 3,
                              slot[2], SIDE_BUY, 3);
          if (!first_basket) first.basket = 0;
          if (!first_basket) first.leg[2] = '0;
          if (token) begin
            second = good_end();
          end else begin
            second = make_basket(149, ACT_ENTER_LONG, slot[3], SIDE_BUY, 3, slot[4], SIDE_SELL, 3,
                                 slot[5], SIDE_BUY, 3);
          end
          send_pair_of(first, second, gap);
          quiet(8);
          if (token) wait_cycles = (first_basket && gap == 1) ? 1 : 0;
          else wait_cycles = ((first_basket ? 3 : 2) > gap) ? (first_basket ? 3 : 2) - gap : 0;
          check(out_cycle_of.exists(first.order_id), "first decision of the occupancy test passed");
          if (token) begin
            check(last_token_cycle - out_cycle_of[first.order_id] == gap + wait_cycles, $sformatf(
                  "token %0d cycles behind a %s waits %0d cycles", gap,
                  first_basket ? "basket" : "pair", wait_cycles));
          end else begin
            check(latency_of.exists(second.order_id) &&
                      latency_of[second.order_id] == RESULT_LATENCY + wait_cycles, $sformatf(
                  "decision %0d cycles behind a %s waits %0d cycles", gap,
                  first_basket ? "basket" : "pair", wait_cycles));
          end
        end
      end
    end

    // Baskets back to back through the queue: one start every three cycles
    begin
      int slot;
      int first_out;
      dec_t last;
      for (int i = 0; i < 5; i++) begin
        dec_t d;
        fresh(slot);
        d = make_basket(150 + i, ACT_EXIT, slot, SIDE_BUY, 1, slot, SIDE_SELL, 2, slot, SIDE_BUY,
                        3);
        ds.push_back(d);
      end
      last = ds[4];
      send_stream(ds);
      first_out = cycle + 0;
      quiet(20);
      check(out_cycle_of[last.order_id] - out_cycle_of[ds[0].order_id] == 12,
            "five baskets back to back pass one every three cycles");
      ds.delete();
      check_writes("baskets back to back");
    end

    // A bad frame of baskets: the end right behind the last basket waits for
    // its third cycle and takes all its legs back, so a replay right behind the
    // end passes at limits that the first copy used up. A good end keeps the
    // replay's reservations, so a third copy is refused.
    for (int binding = 0; binding < 4; binding++) begin
      int slot[3];
      dec_t first;
      dec_t third;
      int position_rejects;
      for (int l = 0; l < 3; l++) fresh(slot[l]);
      // The last shape puts legs a and c on one slot
      if (binding == 3) slot[2] = slot[0];
      first = make_basket(160, ACT_ENTER_LONG, slot[0], SIDE_BUY, 10, slot[1], SIDE_SELL, 10,
                          slot[2], SIDE_BUY, 10);
      // Only the binding leg's slot is at its limit; the shared slot holds 20
      if (binding < 3) set_limit(slot[binding], 10);
      else set_limit(slot[0], 20);
      position_rejects = reason_count[REJ_POSITION];
      ds.push_back(first);
      ds.push_back(bad_end());
      ds.push_back(first);
      ds[2].order_id = ds[2].order_id + 1;
      ds.push_back(good_end());
      third = first;
      third.order_id = third.order_id + 2;
      ds.push_back(third);
      send_stream(ds);
      ds.delete();
      quiet(20);
      check(outcome_of[first.order_id] == REJ_NONE &&
                outcome_of[first.order_id+1] == REJ_NONE &&
                outcome_of[third.order_id] == REJ_POSITION, $sformatf(
            "bad frame of a basket binding on leg %0d: replay passes, third copy refused",
            binding));
      for (int l = 0; l < 3; l++) check_slot(slot[l], "after a basket's bad frame");
      check_gross("gross after a basket's bad frame");
    end

    // Random baskets and pairs against the model, on sixteen slots so that
    // legs often share a slot within and across decisions, each round one
    // frame that ends good or bad, with fills and releases after it
    do_reset();
    pulse_kill_clr();
    next_slot = 0;
    for (int round = 0; round < 40; round++) begin
      int n;
      dec_t fe;
      n = $urandom_range(1, 12);
      gcfg.band = $urandom_range(0, 3) == 0 ? 0 : 50;
      gcfg.max_qty = $urandom_range(50, 400);
      gcfg.gross_limit = $urandom_range(500, 20000);
      for (int i = 0; i < 16; i++) limit_bank[bank][500+i] = $urandom_range(100, 800);
      for (int i = 0; i < n; i++) begin
        dec_t d;
        d = make_basket($urandom_range(0, 255), action_e'($urandom_range(0, 3)),
                        500 + $urandom_range(0, 15), side_e'($urandom_range(0, 1)),
                        $urandom_range(0, 300), 500 + $urandom_range(0, 15),
                        side_e'($urandom_range(0, 1)), $urandom_range(0, 300),
                        500 + $urandom_range(0, 15), side_e'($urandom_range(0, 1)),
                        $urandom_range(0, 300));
        // Repeated slots, and pairs among the baskets
        if ($urandom_range(0, 3) == 0) d.leg[$urandom_range(1, 2)].slot = d.leg[0].slot;
        if ($urandom_range(0, 3) == 0) d.leg[2].slot = d.leg[1].slot;
        if ($urandom_range(0, 2) == 0) begin
          d.basket = 0;
          d.leg[2] = '0;
        end
        if ($urandom_range(0, 3) == 0) d.leg[$urandom_range(0, 2)].price += 30;
        ds.push_back(d);
      end
      fe = ($urandom_range(0, 2) == 0) ? bad_end() : good_end();
      ds.push_back(fe);
      if ($urandom_range(0, 1) == 0) begin
        send_stream(ds);
      end else begin
        foreach (ds[i]) begin
          send(ds[i]);
          quiet($urandom_range(0, 3));
        end
      end
      ds.delete();
      quiet(20);
      for (int i = 0; i < 4; i++) begin
        int s;
        side_e sd;
        longint open;
        int f;
        s = 500 + $urandom_range(0, 15);
        sd = side_e'($urandom_range(0, 1));
        open = (sd == SIDE_BUY) ? m_open_buy[s] : m_open_sell[s];
        if (open > 0) begin
          f = $urandom_range(0, int'(open));
          update(s, sd, f, $urandom_range(0, int'(open) - f));
        end
      end
      quiet(10);
      if (round % 5 == 0) check_gross("random baskets gross");
    end
    for (int i = 0; i < 16; i++) check_slot(500 + i, "random baskets");
    check_writes("random baskets");
    check_copies("random baskets");

    // Fills and releases among basket exits with legs on shared slots, and
    // bad frame ends among them. The engine takes the write cycles that the
    // baskets leave free, so its writes land between the reservations. The
    // limits are wide, so that every exit passes whatever the interleaving.
    gcfg.band = 100;
    gcfg.max_qty = 5000;
    gcfg.gross_limit = 32'hffff_ffff;
    for (int i = 600; i < 624; i++) set_limit(i, 1000000);
    for (int i = 0; i < 8; i++) begin
      ds.push_back(make_basket(i, ACT_EXIT, 600 + i, SIDE_BUY, 2000, 608 + i, SIDE_SELL, 2000,
                               616 + i, SIDE_BUY, 2000));
    end
    ds.push_back(good_end());
    send_stream(ds);
    ds.delete();
    quiet(30);
    fork
      begin
        for (int i = 0; i < 500; i++) begin
          dec_t d;
          int k;
          k = $urandom_range(0, 7);
          d = make_basket(k, ACT_EXIT, 600 + k, SIDE_BUY, $urandom_range(1, 9),
                          608 + $urandom_range(0, 7), SIDE_SELL, $urandom_range(1, 9),
                          616 + $urandom_range(0, 7), SIDE_BUY, $urandom_range(1, 9));
          case ($urandom_range(0, 4))
            0: d.leg[1].slot = d.leg[0].slot;
            1: d.leg[2].slot = d.leg[0].slot;
            2: d.leg[2].slot = d.leg[1].slot;
            3: begin
              d.basket = 0;
              d.leg[2] = '0;
            end
            default: ;
          endcase
          if ($urandom_range(0, 19) == 0) send(($urandom_range(0, 1) == 0) ? bad_end() : good_end());
          send(d);
          quiet($urandom_range(0, 2));
        end
        send(good_end());
      end
      begin
        for (int i = 0; i < 300; i++) begin
          int k;
          k = $urandom_range(0, 23);
          update(600 + k, (k < 8 || k >= 16) ? SIDE_BUY : SIDE_SELL, $urandom_range(0, 5),
                 $urandom_range(0, 5));
        end
      end
    join
    quiet(20);
    for (int i = 600; i < 624; i++) check_slot(i, "updates among basket exits");
    check_gross("gross after updates among basket exits");
    check_writes("basket exits among updates");
    check_copies("basket exits among updates");

    // A burst of baskets overflows the input queue; the queue rejects carry
    // the basket flag
    begin
      int queue_rejects;
      queue_rejects = reason_count[REJ_RISK_QUEUE];
      for (int i = 0; i < 24; i++) begin
        ds.push_back(make_basket(i, ACT_EXIT, 700 + i, SIDE_BUY, 1, 750 + i, SIDE_SELL, 1,
                                 800 + i, SIDE_BUY, 1));
      end
      send_stream(ds);
      ds.delete();
      quiet(80);
      check(reason_count[REJ_RISK_QUEUE] > queue_rejects,
            "queue rejects under a burst of baskets");
      check(expect_result.size() == 0 && expect_queue_rej.size() == 0,
            "every basket of the burst answered");
    end

    // Basket backlogs at an idle unit: one basket a cycle, and four back to
    // back every eight cycles. A basket that arrives in the cycle the head
    // starts takes the head's entry, so it is refused only when six others
    // stay. Every outcome is compared with the rule worked from arrival
    // cycles alone.
    for (int pattern = 0; pattern < 2; pattern++) begin
      int offset[$];
      bit refused[$];
      int edges;
      int count;
      count = pattern == 0 ? 16 : 32;
      offset.delete();
      for (int k = 0; k < count; k++) begin
        offset.push_back(pattern == 0 ? k : 8 * (k / 4) + k % 4);
        ds.push_back(make_basket(k, ACT_EXIT, 700 + k, SIDE_BUY, 1, 750 + k, SIDE_SELL, 1,
                                 800 + k, SIDE_BUY, 1));
      end
      rule_rejects(offset, 3, refused, edges);
      check(edges > 0, "backlog reaches an arrival in the head's start cycle with six waiting");
      send_at(ds, offset);
      quiet(120);
      foreach (ds[k]) begin
        check(outcome_of.exists(ds[k].order_id) &&
                  outcome_of[ds[k].order_id] == (refused[k] ? REJ_RISK_QUEUE : REJ_NONE),
              $sformatf("backlog pattern %0d basket %0d %s", pattern, k,
                        refused[k] ? "refused for the queue" : "taken"));
      end
      check(expect_result.size() == 0 && expect_queue_rej.size() == 0,
            "every basket of the backlog answered");
      ds.delete();
    end

    // Queue boundary with tokens in the queue. From an idle unit, one item a
    // cycle: baskets in cycles 0 to 4 (starting in 0, 3, 6, 9 and 12), two
    // commits and two good frame ends in 5 to 8, then pairs in 9 and 10, a
    // frame end in 11 and pairs in 12 to 15. The pair of cycle 9 finds six
    // entries, but the basket of cycle 3 starts, so five stay and it is
    // taken. The pair of cycle 10 finds six staying, four of them tokens, and
    // is refused. The frame end of cycle 11 makes seven, so the pairs of
    // cycles 12 and 13 find six staying and are refused. The first token
    // starts in 14, so the pairs of 14 and 15 find five staying and are taken.
    begin
      int offset[$];
      bit refused[$];
      dec_t c;
      int rejects_before;
      gcfg_shadow = gcfg;
      c = '0;
      c.kind = DK_COMMIT;
      for (int k = 0; k < 16; k++) begin
        offset.push_back(k);
        if (k < 5) begin
          ds.push_back(make_basket(20 + k, ACT_EXIT, 700 + k, SIDE_BUY, 1, 750 + k, SIDE_SELL, 1,
                                   800 + k, SIDE_BUY, 1));
        end else if (k == 5 || k == 6) begin
          ds.push_back(c);
        end else if (k == 7 || k == 8 || k == 11) begin
          ds.push_back(good_end());
        end else begin
          ds.push_back(make_dec(20 + k, ACT_EXIT, 700 + k, SIDE_BUY, 1, 750 + k, SIDE_SELL, 1));
        end
        refused.push_back(k == 10 || k == 12 || k == 13);
      end
      rejects_before = reason_count[REJ_RISK_QUEUE];
      send_at(ds, offset);
      quiet(80);
      foreach (ds[k]) begin
        if (ds[k].kind == DK_DEC) begin
          check(outcome_of.exists(ds[k].order_id) &&
                    outcome_of[ds[k].order_id] == (refused[k] ? REJ_RISK_QUEUE : REJ_NONE),
                $sformatf("queue boundary with tokens: item %0d %s", k,
                          refused[k] ? "refused for the queue" : "taken"));
        end
      end
      check(reason_count[REJ_RISK_QUEUE] == rejects_before + 3,
            "queue boundary with tokens: three refusals");
      check(expect_result.size() == 0 && expect_queue_rej.size() == 0,
            "every item of the queue boundary answered");
      ds.delete();
    end

    // Engine write cycles and the take-back's cycle, each expected from the
    // rules of Kill switch and Frames that end bad
    do_reset();
    pulse_kill_clr();
    next_slot = 0;
    gcfg = '0;
    gcfg.band = 100;
    gcfg.max_qty = 5000;
    gcfg.gross_limit = 32'hffff_ffff;
    for (int b = 0; b < 2; b++) foreach (bucket_bank[b][i]) bucket_bank[b][i] = '0;
    begin
      int empty_slot;
      int slot[20];
      dec_t d;
      dec_t first;
      fresh(empty_slot);
      foreach (slot[i]) fresh(slot[i]);

      // Idle engine: read in u + 1, written in u + 2
      engine_write_at(empty_slot, -1, d, 2, "idle engine");

      // A pair starting in u + 1 holds the read to u + 2, and its
      // reservations hold the write past u + 3 and u + 4
      d = make_dec(10, ACT_ENTER_LONG, slot[0], SIDE_BUY, 1, slot[1], SIDE_SELL, 1);
      engine_write_at(empty_slot, 1, d, 5, "pair passing from u + 1");

      // A pair starting in u leaves the read in u + 1, then writes in u + 2
      // and u + 3
      d = make_dec(11, ACT_ENTER_LONG, slot[2], SIDE_BUY, 1, slot[3], SIDE_SELL, 1);
      engine_write_at(empty_slot, 0, d, 4, "pair passing from u");

      // Both legs on one slot write once, in u + 3
      d = make_dec(12, ACT_ENTER_LONG, slot[4], SIDE_BUY, 1, slot[4], SIDE_SELL, 1);
      engine_write_at(empty_slot, 1, d, 4, "pair on one slot passing from u + 1");

      // A rejected decision writes nothing
      d = make_dec(13, ACT_ENTER_LONG, slot[5], SIDE_BUY, gcfg.max_qty + 1, slot[6], SIDE_SELL, 1);
      engine_write_at(empty_slot, 1, d, 3, "rejected pair from u + 1");
      check(outcome_of[d.order_id] == REJ_SIZE, "oversized pair rejected");

      // A rejected pair in u + 1 and a second decision in u + 2, which starts
      // early. Beside a pair the engine starts in u + 2, and as the pair stands
      // in S1 in u + 3 the write goes to u + 4, or past the pair's
      // reservations to u + 6. A basket keeps the engine's start to u + 3, and
      // its reservations hold the write to u + 7.
      for (int second = 0; second < 4; second++) begin
        int qty_a;
        int start_delay;
        int write_delay;
        string what;
        qty_a = (second % 2 == 0) ? gcfg.max_qty + 1 : 1;
        first = make_dec(14, ACT_ENTER_LONG, slot[7], SIDE_BUY, gcfg.max_qty + 1, slot[8],
                         SIDE_SELL, 1);
        if (second < 2) begin
          d = make_dec(15, ACT_ENTER_LONG, slot[9 + second], SIDE_BUY, qty_a, slot[11],
                       SIDE_SELL, 1);
        end else begin
          d = make_basket(15, ACT_ENTER_LONG, slot[12 + second], SIDE_BUY, qty_a, slot[16],
                          SIDE_SELL, 1, slot[17], SIDE_BUY, 1);
        end
        start_delay = (second < 2) ? 2 : 3;
        write_delay = (second == 0 || second == 2) ? 4 : (second == 1) ? 6 : 7;
        what = $sformatf("%s %s behind a rejected pair", (second % 2 == 0) ? "rejected" : "passing",
                         (second < 2) ? "pair" : "basket");
        engine_write_beside(empty_slot, first, d, start_delay, write_delay, what);
        check(outcome_of[first.order_id] == REJ_SIZE && outcome_of.exists(d.order_id) &&
                  outcome_of[d.order_id] == ((second % 2 == 0) ? REJ_SIZE : REJ_NONE), $sformatf(
              "%s: outcomes", what));
      end
    end

    // Bad frame end on o_dec in e: a replay whose S1 is in e is checked
    // without the frame's reservations, on the gross total and on position
    for (int binding = 0; binding < 2; binding++) begin
      int slot[2];
      int arrival;
      dec_t first;
      dec_t replay;
      for (int l = 0; l < 2; l++) fresh(slot[l]);
      if (binding == 0) gcfg.gross_limit = 32'(open_sum() + 20);
      else set_limit(slot[0], 10);
      first = make_dec(20 + binding, ACT_ENTER_LONG, slot[0], SIDE_BUY, 10, slot[1], SIDE_SELL, 10);
      replay = first;
      replay.order_id = first.order_id + 1;
      send(first);
      quiet(6);
      ds.push_back(bad_end());
      ds.push_back(replay);
      arrival = cycle + 1;
      send_stream(ds);
      ds.delete();
      quiet(8);
      check(last_token_cycle == arrival + 2, "bad frame end on o_dec two cycles after its start");
      check(outcome_of.exists(replay.order_id) && outcome_of[replay.order_id] == REJ_NONE &&
                out_cycle_of[replay.order_id] == arrival + 3, $sformatf(
            "replay with S1 in the end's cycle passes on %s", binding == 0 ? "gross" : "position"));
      send(good_end());
      gcfg.gross_limit = 32'hffff_ffff;
      quiet(4);
    end

    // The engine sees the voided flags from e + 1: an update written in e + 1
    // finds the frame's reservation gone and sets the kill switch in e + 3
    begin
      int slot[2];
      int arrival;
      dec_t first;
      for (int l = 0; l < 2; l++) fresh(slot[l]);
      first = make_dec(30, ACT_ENTER_LONG, slot[0], SIDE_BUY, 10, slot[1], SIDE_SELL, 10);
      send(first);
      quiet(6);
      arrival = cycle + 1;
      acct_kill_from = arrival + 2 + 1 + 2;
      fork
        drive_dec(0, bad_end());
        drive_release(1, slot[0], SIDE_BUY, 10);
      join
      quiet(8);
      check(engine_write_cycle == arrival + 3, "release written in the cycle after the bad end");
      check(kill, "release after the take-back sets the kill switch");
      pulse_kill_clr();
      check_slot(slot[0], "slot after a release beyond the take-back");
    end

    // A software read answered in e + 1 still shows the frame's
    // reservation, one answered in e + 2 no longer does
    for (int late = 0; late < 2; late++) begin
      int slot[2];
      int arrival;
      int done_cycle;
      dec_t first;
      for (int l = 0; l < 2; l++) fresh(slot[l]);
      first = make_dec(32 + late, ACT_ENTER_LONG, slot[0], SIDE_BUY, 10, slot[1], SIDE_SELL, 10);
      send(first);
      quiet(6);
      arrival = cycle + 1;
      fork
        drive_dec(0, bad_end());
        read_at(1 + late, slot[0], v, done_cycle);
      join
      check(done_cycle == arrival + 3 + late, $sformatf(
            "read answered in %0d, expected %0d", done_cycle, arrival + 3 + late));
      check(v.open_buy == (late ? 0 : 10), $sformatf(
            "read answered in e + %0d shows open %0d", 1 + late, v.open_buy));
      quiet(4);
    end

    // An update written in e itself is judged with the frame's reservation
    // still open, so the same release passes the check. The FSM never sends
    // such a release, and the record is left short of the frame's quantity,
    // so the unit is reset after it.
    begin
      int slot[2];
      int arrival;
      dec_t first;
      for (int l = 0; l < 2; l++) fresh(slot[l]);
      first = make_dec(31, ACT_ENTER_LONG, slot[0], SIDE_BUY, 10, slot[1], SIDE_SELL, 10);
      send(first);
      quiet(6);
      arrival = cycle + 1;
      fork
        drive_dec(0, bad_end());
        drive_release(0, slot[0], SIDE_BUY, 10);
      join
      quiet(8);
      check(engine_write_cycle == arrival + 2, "release written in the bad end's cycle");
      check(!kill, "release written with the bad end is judged before the take-back");
      quiet(4);
      do_reset();
      pulse_kill_clr();
      next_slot = 0;
    end

    // Rejects ahead of a pass: four decisions a cycle apart, leg a of each on
    // one instrument, the first three rejected for size, for the pair
    // bucket, then for position, as pairs and as baskets. The pass is
    // answered two cycles after its arrival, as at an idle unit.
    begin
      risk_global_cfg_t saved;
      saved = gcfg;
      gcfg = '0;
      gcfg.band = 100;
      gcfg.max_qty = 5000;
      gcfg.gross_limit = 32'hffff_ffff;
      gcfg_shadow = gcfg;
      for (int shape = 0; shape < 2; shape++) begin
        for (int cause = 0; cause < 3; cause++) begin
          int x;
          int own[4][2];
          dec_t ds[$];
          int offset[$];
          bit pass[$];
          reject_e want;
          string what;
          ds.delete();
          offset.delete();
          pass.delete();
          for (int k = 0; k < 4; k++) for (int l = 0; l < 2; l++) fresh(own[k][l]);
          fresh(x);
          gcfg.max_qty = (cause == 0) ? 20 : 5000;
          if (cause == 2) set_limit(x, 20);
          for (int k = 0; k < 4; k++) begin
            for (int b = 0; b < 2; b++) begin
              bucket_bank[b][40+k] = '0;
              if (cause == 1 && k < 3) bucket_bank[b][40+k] = '{rate: 1, burst: 0};
            end
          end
          reject_chain(shape, x, own, ds, offset, pass);
          want = (cause == 0) ? REJ_SIZE : (cause == 1) ? REJ_RATE_PAIR : REJ_POSITION;
          what = $sformatf("%s behind three %s rejects", shape ? "basket" : "pair", want.name());
          send_at(ds, offset);
          quiet(12);
          for (int k = 0; k < 3; k++) begin
            check(outcome_of.exists(ds[k].order_id) && outcome_of[ds[k].order_id] == want,
                  $sformatf("%s: decision %0d rejected for %s", what, k, want.name()));
          end
          check(latency_of.exists(ds[3].order_id) &&
                    latency_of[ds[3].order_id] == RESULT_LATENCY, $sformatf(
                "%s: the pass answered as at an idle unit", what));
          check_rule_timing(ds, offset, pass, what);
          for (int k = 0; k < 4; k++) for (int b = 0; b < 2; b++) bucket_bank[b][40+k] = '0;
          quiet(4);
        end
      end
      gcfg = saved;
      gcfg_shadow = gcfg;
    end

    // Rejects ahead of a pass with the engine busy. Four decisions on one
    // instrument arrive a cycle apart at an idle unit, the first three
    // rejected for size, while fills of one lot wait for the engine. A single
    // fill, taken with the first, second or third decision, starts the engine
    // in that reject's S1, and a fill every cycle from the cycle before the
    // first keeps it busy throughout. The fills go to a slot of their own or
    // to the shared instrument. Pairs and baskets alike are answered two
    // cycles after their arrival.
    begin
      risk_global_cfg_t saved;
      int beside_before;
      int waits_before;
      saved = gcfg;
      gcfg = '0;
      gcfg.band = 100;
      gcfg.max_qty = 20;
      gcfg.gross_limit = 32'hffff_ffff;
      gcfg_shadow = gcfg;
      for (int b = 0; b < 2; b++) for (int k = 0; k < 5; k++) bucket_bank[b][40+k] = '0;
      beside_before = beside_starts;
      waits_before = basket_waits;
      for (int shape = 0; shape < 2; shape++) begin
        for (int feed = 0; feed < 4; feed++) begin
          for (int shared = 0; shared < 2; shared++) begin
            int x;
            int own[4][2];
            int filled;
            int other;
            dec_t ds[$];
            int offset[$];
            bit pass[$];
            string what;
            ds.delete();
            offset.delete();
            pass.delete();
            for (int k = 0; k < 4; k++) for (int l = 0; l < 2; l++) fresh(own[k][l]);
            fresh(x);
            fresh(filled);
            fresh(other);
            if (shared) filled = x;
            send(make_dec(44, ACT_ENTER_LONG, filled, SIDE_BUY, 20, other, SIDE_SELL, 1));
            quiet(6);
            reject_chain(shape, x, own, ds, offset, pass);
            what = $sformatf("%s behind three rejects, fills %s%s", shape ? "basket" : "pair",
                             (feed < 3) ? $sformatf("from decision %0d", feed) : "every cycle",
                             shared ? " on the shared instrument" : "");
            fork
              begin
                quiet(1);
                send_at(ds, offset);
              end
              if (feed < 3) drive_fills(1 + feed, 1, filled, SIDE_BUY);
              else drive_fills(0, shape ? 4 : 5, filled, SIDE_BUY);
            join
            quiet(16);
            check_chain_answered(ds, what);
            check_rule_timing(ds, offset, pass, what);
            check_slot(filled, what);
            check_slot(x, what);
          end
        end
      end
      check(beside_starts >= beside_before + 8, $sformatf(
            "the engine started beside %0d early starts of pairs", beside_starts - beside_before));
      check(basket_waits >= waits_before + 8, $sformatf(
            "the engine gave way to %0d early starts of baskets", basket_waits - waits_before));
      check_copies("rejects ahead of a pass with the engine busy");

      // Software reads and reloads among the same rejects. A read raised with
      // the second decision starts beside its early start, completes in the
      // second's S1 and is answered a cycle later. A reload raised with the third
      // waits for the read and starts beside the fourth, whose reservations
      // hold its write. Behind baskets the read waits for the last early
      // start, and the reload is raised once the read has started.
      for (int shape = 0; shape < 2; shape++) begin
        int x;
        int own[4][2];
        int read_slot;
        int reload_slot;
        int other;
        int arrival;
        int read_done;
        int reload_done;
        pos_view_t v;
        dec_t ds[$];
        int offset[$];
        bit pass[$];
        string what;
        ds.delete();
        offset.delete();
        pass.delete();
        for (int k = 0; k < 4; k++) for (int l = 0; l < 2; l++) fresh(own[k][l]);
        fresh(x);
        fresh(read_slot);
        fresh(reload_slot);
        fresh(other);
        sw_write(read_slot, -37);
        send(make_dec(45, ACT_ENTER_LONG, read_slot, SIDE_SELL, 12, other, SIDE_BUY, 3));
        quiet(6);
        reject_chain(shape, x, own, ds, offset, pass);
        what = $sformatf("software access among %s rejects", shape ? "basket" : "pair");
        arrival = cycle + 1;
        fork
          send_at(ds, offset);
          read_at(1, read_slot, v, read_done);
          reload_at(shape ? 5 : 2, reload_slot, 23, reload_done);
        join
        quiet(12);
        check_chain_answered(ds, what);
        check_rule_timing(ds, offset, pass, what);
        check(read_done == arrival + (shape ? 6 : 3), $sformatf(
              "%s: read answered in %0d, expected %0d", what, read_done,
              arrival + (shape ? 6 : 3)));
        check(reload_done == arrival + (shape ? 9 : 8), $sformatf(
              "%s: reload answered in %0d, expected %0d", what, reload_done,
              arrival + (shape ? 9 : 8)));
        check(v.position == m_pos[read_slot] && v.open_buy == m_open_buy[read_slot] &&
                  v.open_sell == m_open_sell[read_slot], $sformatf(
              "%s: read shows %0d/%0d/%0d, model %0d/%0d/%0d", what, v.position, v.open_buy,
              v.open_sell, m_pos[read_slot], m_open_buy[read_slot], m_open_sell[read_slot]));
        check_slot(reload_slot, what);
        check_slot(x, what);
      end
      gcfg = saved;
      gcfg_shadow = gcfg;
    end

    // Pairs that all pass with fills waiting and a software read among them.
    // Every early start is dropped, and the engine, which starts beside
    // them, writes and answers exactly where the rule without early starts
    // has it. A pair with both legs on one slot leaves a write cycle free
    // in the S1 of the pair behind it.
    begin
      int beside_before;
      beside_before = beside_starts;
      plain_writes = 0;
      plain_reads = 0;
      for (int round = 0; round < 12; round++) begin
        int filled;
        int other;
        int done_cycle;
        pos_view_t v;
        dec_t ds[$];
        int offset[$];
        bit pass[$];
        int at;
        ds.delete();
        offset.delete();
        pass.delete();
        fresh(filled);
        fresh(other);
        send(make_dec(46, ACT_ENTER_LONG, filled, SIDE_BUY, 40, other, SIDE_SELL, 1));
        quiet(8);
        check(!eng_rule.busy && eng_rule.queue.size() == 0, "engine idle before the run");
        eng_plain.clear();
        plain_compare = 1;
        at = 0;
        for (int k = 0; k < 10; k++) begin
          int slot[2];
          for (int l = 0; l < 2; l++) fresh(slot[l]);
          if ($urandom_range(0, 2) == 0) slot[1] = slot[0];
          ds.push_back(make_dec(47 + k, ACT_ENTER_LONG, slot[0], SIDE_BUY, 1, slot[1], SIDE_SELL,
                                1));
          offset.push_back(at);
          pass.push_back(1);
          at += ($urandom_range(0, 2) == 0) ? $urandom_range(2, 3) : 1;
        end
        fork
          send_at(ds, offset);
          for (int i = 0; i < 8; i++) begin
            quiet($urandom_range(0, 2));
            update(filled, SIDE_BUY, 1, 0);
          end
          read_at($urandom_range(0, 12), other, v, done_cycle);
        join
        quiet(20);
        plain_compare = 0;
        check_rule_timing(ds, offset, pass, $sformatf("all-pass round %0d", round));
        check(v.position == m_pos[other] && v.open_buy == m_open_buy[other] &&
                  v.open_sell == m_open_sell[other], $sformatf(
              "all-pass round %0d: read shows the model's record", round));
        check_slot(filled, $sformatf("all-pass round %0d", round));
      end
      check(plain_writes >= 12 * 8 && plain_reads == 12, $sformatf(
            "all-pass rounds: %0d engine writes and %0d reads against the rule without early starts",
            plain_writes, plain_reads));
      check(beside_starts > beside_before, $sformatf(
            "all-pass rounds: the engine started beside %0d dropped early starts",
            beside_starts - beside_before));
    end

    // Passes and rejects mixed, pairs and baskets, one to three cycles apart.
    // Rejects are for size, the pair bucket or position, each decision on its
    // own slots, and every answer is held to its cycle by the start rule.
    begin
      risk_global_cfg_t saved;
      saved = gcfg;
      gcfg = '0;
      gcfg.band = 100;
      gcfg.max_qty = 50;
      gcfg.gross_limit = 32'hffff_ffff;
      gcfg_shadow = gcfg;
      for (int b = 0; b < 2; b++) begin
        bucket_bank[b][60] = '{rate: 1, burst: 0};
        for (int p = 61; p < 80; p++) bucket_bank[b][p] = '0;
      end
      for (int round = 0; round < 24; round++) begin
        dec_t ds[$];
        int offset[$];
        bit pass[$];
        int at;
        ds.delete();
        offset.delete();
        pass.delete();
        at = 0;
        for (int k = 0; k < 12; k++) begin
          int slot[3];
          int cause;
          int pair;
          int qty_a;
          dec_t d;
          for (int l = 0; l < 3; l++) fresh(slot[l]);
          // Rounds of their own for all passes and all rejects, the rest mixed
          if (round == 0) cause = 0;
          else if (round == 1) cause = 1 + k % 3;
          else cause = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 3);
          pair = (cause == 2) ? 60 : 61 + k;
          qty_a = (cause == 1) ? 60 : 5;
          if (cause == 3) set_limit(slot[0], 4);
          if ((round + k) % 3 == 0 || $urandom_range(0, 2) == 0) begin
            d = make_basket(pair, ACT_ENTER_LONG, slot[0], SIDE_BUY, qty_a, slot[1], SIDE_SELL, 5,
                            slot[2], SIDE_BUY, 5);
          end else begin
            d = make_dec(pair, ACT_ENTER_LONG, slot[0], SIDE_BUY, qty_a, slot[1], SIDE_SELL, 5);
          end
          ds.push_back(d);
          offset.push_back(at);
          pass.push_back(cause == 0);
          at += (round < 4) ? 1 : $urandom_range(1, 3);
        end
        send_at(ds, offset);
        quiet(40);
        check_rule_timing(ds, offset, pass, $sformatf("mixed round %0d", round));
      end
      for (int b = 0; b < 2; b++) bucket_bank[b][60] = '0;
      gcfg = saved;
      gcfg_shadow = gcfg;
      $display("risk: early starts by the rule %0d, dropped %0d", rule_early_made,
               rule_early_dropped);
    end

    // Exits against the position limit. Pairs 0 and 1 share slot X, whose
    // limit is 10. Pair 0 sells 10 X and pair 1 buys 20 X, so X holds +10,
    // and pair 0's exit, a buy of 10 X, would take X to 20. Once pair 1's
    // exit has sold X down to -10, pair 0's exit passes.
    begin
      int x;
      int y;
      int z;
      dec_t d;
      do_reset();
      pulse_kill_clr();
      gcfg.band = 100;
      gcfg.max_qty = 5000;
      gcfg.gross_limit = 32'hffff_ffff;
      gcfg.bucket = '0;
      fresh(x);
      fresh(y);
      fresh(z);
      set_limit(x, 10);
      d = make_dec(0, ACT_ENTER_SHORT, x, SIDE_SELL, 10, y, SIDE_BUY, 10);
      send_judged(d, REJ_NONE, "pair 0 sells 10 X");
      fill_legs(d);
      d = make_dec(1, ACT_ENTER_LONG, x, SIDE_BUY, 20, z, SIDE_SELL, 20);
      send_judged(d, REJ_NONE, "pair 1 buys 20 X");
      fill_legs(d);
      d = make_dec(0, ACT_EXIT, x, SIDE_BUY, 10, y, SIDE_SELL, 10);
      send_judged(d, REJ_POSITION, "pair 0's exit buys X past its limit");
      fill_legs(d);
      sw_read(x, v);
      check(v.position <= 10 && v.position >= -10, $sformatf("X holds %0d against a limit of 10",
                                                            v.position));
      d = make_dec(1, ACT_EXIT, x, SIDE_SELL, 20, z, SIDE_BUY, 20);
      send_judged(d, REJ_NONE, "pair 1's exit sells X to -10");
      fill_legs(d);
      d = make_dec(0, ACT_EXIT, x, SIDE_BUY, 10, y, SIDE_SELL, 10);
      send_judged(d, REJ_NONE, "pair 0's exit again, with room");
      fill_legs(d);
      for (int i = 0; i < 3; i++) check_slot(x + i, "after the exits on a shared slot");
      check_gross("gross after the exits on a shared slot");
    end

    // Exits against the gross limit. P holds +15, Q -15, R +5 and Z 0. A leg
    // that closes adds nothing to the check and the others count. Each case
    // goes once with the gross limit one short of what it needs and once
    // right at it, and a bad frame end takes its reservation back.
    begin
      int p;
      int q;
      int r;
      int z;
      int need_by_hand[7] = '{0, 10, 10, 23, 1, 20, 21};
      fresh(p);
      fresh(q);
      fresh(r);
      fresh(z);
      pulse_kill_set();
      sw_write(p, 15);
      sw_write(q, -15);
      sw_write(r, 5);
      pulse_kill_clr();
      foreach (need_by_hand[c]) begin
        for (int short_by = 1; short_by >= 0; short_by--) begin
          dec_t d;
          longint base;
          longint need;
          case (c)
            // Both legs close
            0: d = make_dec(30, ACT_EXIT, p, SIDE_SELL, 10, q, SIDE_BUY, 10);
            // A sell from zero opens
            1: d = make_dec(30, ACT_EXIT, p, SIDE_SELL, 10, z, SIDE_SELL, 10);
            2: d = make_basket(31, ACT_EXIT, p, SIDE_SELL, 10, q, SIDE_BUY, 10, r, SIDE_BUY, 10);
            // Legs a and c sell 20 P together, past zero
            3: d = make_basket(31, ACT_EXIT, p, SIDE_SELL, 10, z, SIDE_BUY, 3, p, SIDE_SELL, 10);
            // R and Q end exactly at zero
            4: d = make_basket(31, ACT_EXIT, r, SIDE_SELL, 5, q, SIDE_BUY, 15, z, SIDE_SELL, 1);
            // An entry counts every leg
            5: d = make_dec(32, ACT_ENTER_SHORT, p, SIDE_SELL, 10, q, SIDE_BUY, 10);
            default: d = make_dec(33, ACT_DRAIN_EXIT, q, SIDE_BUY, 20, z, SIDE_BUY, 1);
          endcase
          base = gross_sum() + open_sum();
          need = gross_need(stamp(d));
          check(need == need_by_hand[c], $sformatf(
                "gross case %0d: model counts %0d, by hand %0d", c, need, need_by_hand[c]));
          if (short_by > 0 && need == 0) continue;
          gcfg.gross_limit = 32'(base + need - short_by);
          send_judged(d, short_by ? REJ_GROSS : REJ_NONE, $sformatf(
                      "gross case %0d, limit %0d short", c, short_by));
          send(bad_end());
          quiet(6);
        end
      end
      for (int i = 0; i < 4; i++) check_slot(p + i, "after the gross cases");
      gcfg.gross_limit = 32'hffff_ffff;
    end

    // Exits above the gross limit. P holds +15, Q -15 and R -5, an entry
    // leaves 20 open on W and U, and the gross limit is then put 5 below
    // gross + open_total, by a commit and by a reload of P. Exits whose legs
    // all close pass, also with a leg of zero quantity on R that does not
    // close, and every decision that counts a lot is refused for GROSS.
    begin
      int p;
      int q;
      int r;
      int z;
      int w;
      int u;
      dec_t c;
      dec_t d;
      risk_global_cfg_t old_gcfg;
      reject_e by_hand[6];
      by_hand = '{REJ_NONE, REJ_NONE, REJ_NONE, REJ_GROSS, REJ_GROSS, REJ_GROSS};
      fresh(p);
      fresh(q);
      fresh(r);
      fresh(z);
      fresh(w);
      fresh(u);
      old_gcfg = gcfg;
      for (int b = 0; b < 2; b++) for (int k = 34; k < 38; k++) bucket_bank[b][k] = '0;
      pulse_kill_set();
      sw_write(p, 15);
      sw_write(q, -15);
      sw_write(r, -5);
      pulse_kill_clr();
      d = make_dec(34, ACT_ENTER_LONG, w, SIDE_BUY, 10, u, SIDE_SELL, 10);
      send_judged(d, REJ_NONE, "an entry left open under the full gross limit");
      send(good_end());
      quiet(4);
      for (int round = 0; round < 2; round++) begin
        if (round == 0) begin
          gcfg_shadow = gcfg;
          gcfg_shadow.gross_limit = 32'(gross_sum() + open_sum() - 5);
          c = '0;
          c.kind = DK_COMMIT;
          c.epoch = 5;
          send(c);
          quiet(4);
        end else begin
          gcfg.gross_limit = 32'(gross_sum() + open_sum());
          pulse_kill_set();
          sw_write(p, 20);
          pulse_kill_clr();
        end
        check(gross_sum() + open_sum() == longint'(gcfg.gross_limit) + 5, $sformatf(
              "round %0d: gross and open total 5 above the gross limit", round));
        foreach (by_hand[k]) begin
          case (k)
            // Both legs close
            0: d = make_dec(35, ACT_EXIT, p, SIDE_SELL, 10, q, SIDE_BUY, 10);
            // R does not close but adds no lot
            1: d = make_dec(35, ACT_EXIT, p, SIDE_SELL, 10, r, SIDE_SELL, 0);
            2: d = make_basket(36, ACT_EXIT, p, SIDE_SELL, 5, q, SIDE_BUY, 5, r, SIDE_BUY, 5);
            // A sell from zero, and a sell that takes R further short
            3: d = make_dec(35, ACT_EXIT, p, SIDE_SELL, 10, z, SIDE_SELL, 1);
            4: d = make_basket(36, ACT_EXIT, p, SIDE_SELL, 5, q, SIDE_BUY, 5, r, SIDE_SELL, 1);
            default: d = make_dec(37, ACT_ENTER_SHORT, p, SIDE_SELL, 10, q, SIDE_BUY, 10);
          endcase
          send_judged(d, by_hand[k], $sformatf("above the gross limit, round %0d, case %0d", round,
                                               k));
          send(bad_end());
          quiet(6);
        end
        if (round == 1) begin
          pulse_kill_set();
          sw_write(p, 15);
          pulse_kill_clr();
        end
      end
      gcfg_shadow = old_gcfg;
      c.epoch = 6;
      send(c);
      quiet(4);
      check(gcfg == old_gcfg, "the full gross limit back in force");
      for (int i = 0; i < 6; i++) check_slot(p + i, "after the exits above the gross limit");
    end

    // Positions at the ends of the signed 32-bit range. A limit above
    // 2^31 - 1 counts as 2^31 - 1, the gross position is exact and GROSS
    // reads it up to 2^32 - 1, and a fill past the range stops at its end.
    begin
      int x;
      int y;
      int z;
      int w;
      int u;
      dec_t d;
      do_reset();
      gcfg.band = 100;
      gcfg.max_qty = 5000;
      gcfg.gross_limit = 32'hffff_ffff;
      gcfg.bucket = '0;
      fresh(x);
      fresh(y);
      fresh(z);
      fresh(w);
      fresh(u);
      set_limit(x, 32'hffff_ffff);
      set_limit(y, 32'hffff_ffff);
      sw_write(x, 32'h7fff_fffa);
      pulse_kill_clr();
      d = make_dec(2, ACT_ENTER_LONG, x, SIDE_BUY, 10, y, SIDE_SELL, 10);
      send_judged(d, REJ_POSITION, "a buy of 10 from 2^31 - 6 under the largest limit");
      fill_legs(d);
      check_slot(x, "X near the top of the range");
      check_gross("gross with X near the top of the range");

      // Right up to the end of the range under a limit of 2^31
      set_limit(x, 32'h8000_0000);
      d = make_dec(2, ACT_ENTER_LONG, x, SIDE_BUY, 6, y, SIDE_SELL, 6);
      send_judged(d, REJ_POSITION, "a buy of 6 from 2^31 - 6");
      d = make_dec(2, ACT_ENTER_LONG, x, SIDE_BUY, 5, y, SIDE_SELL, 5);
      send_judged(d, REJ_NONE, "a buy of 5 from 2^31 - 6");
      fill_legs(d);
      check_slot(x, "X at 2^31 - 1");
      d = make_dec(3, ACT_EXIT, x, SIDE_BUY, 1, z, SIDE_SELL, 1);
      send_judged(d, REJ_POSITION, "an exit that buys X at 2^31 - 1");
      fill_legs(d);
      d = make_dec(3, ACT_EXIT, x, SIDE_SELL, 6, y, SIDE_BUY, 6);
      send_judged(d, REJ_NONE, "an exit that sells X from 2^31 - 1");
      fill_legs(d);

      // The other end, under a limit of 2^31 - 1
      set_limit(y, 32'h7fff_ffff);
      pulse_kill_set();
      sw_write(y, 32'h8000_0005);
      pulse_kill_clr();
      d = make_dec(4, ACT_ENTER_SHORT, y, SIDE_SELL, 10, z, SIDE_BUY, 10);
      send_judged(d, REJ_POSITION, "a sell of 10 from -2^31 + 5");
      d = make_dec(4, ACT_ENTER_SHORT, y, SIDE_SELL, 4, z, SIDE_BUY, 4);
      send_judged(d, REJ_NONE, "a sell of 4 from -2^31 + 5");
      fill_legs(d);
      check_slot(y, "Y at -2^31 + 1");

      // A gross position past 2^32 - 1
      pulse_kill_set();
      sw_write(x, 32'h7fff_ffff);
      sw_write(y, 32'h8000_0000);
      sw_write(z, 32'h7fff_ffff);
      pulse_kill_clr();
      check_gross("gross past 2^32 - 1");
      check(gross == 32'hffff_ffff, "GROSS reads 2^32 - 1 past it");
      d = make_dec(5, ACT_ENTER_LONG, w, SIDE_BUY, 1, u, SIDE_SELL, 1);
      send_judged(d, REJ_GROSS, "an entry with the gross position past the gross limit");

      // Fills past the range after an accounting error, and after a reload
      // over open orders
      pulse_kill_set();
      sw_write(x, 0);
      sw_write(y, 0);
      sw_write(z, 0);
      pulse_kill_clr();
      d = make_dec(6, ACT_ENTER_LONG, u, SIDE_BUY, 10, z, SIDE_SELL, 10);
      send_judged(d, REJ_NONE, "an entry left open");
      send(good_end());
      pulse_kill_set();
      sw_write(w, 32'h7fff_fffb);
      update(w, SIDE_BUY, 10, 0);
      sw_write(x, 32'h8000_0003);
      update(x, SIDE_SELL, 10, 0);
      sw_write(u, 32'h7fff_fffb);
      update(u, SIDE_BUY, 10, 0);
      sw_write(z, 32'h8000_0003);
      update(z, SIDE_SELL, 10, 0);
      quiet(8);
      for (int i = 0; i < 5; i++) check_slot(x + i, "fills past the range");
      check_gross("gross after fills past the range");
      for (int i = 0; i < 5; i++) sw_write(x + i, 0);
      pulse_kill_clr();
    end

    // Open quantities at the end of their 24 bits. Under a limit of 2^31 - 1
    // the exposure leaves room, so passed orders fill a side's open quantity
    // up to 2^24 - 1 and no further: on buys and on sells, one at a time and
    // back to back, with two legs on one slot and side, and with all three
    // legs of a basket on one slot. A bad frame end takes a full side back,
    // so a replay right behind it passes.
    begin
      int slot[10];
      dec_t d;
      dec_t replay;
      dec_t over;
      int rejects;
      gcfg.band = 100;
      gcfg.max_qty = qty_t'(OPEN_HIGH);
      gcfg.gross_limit = 32'hffff_ffff;
      gcfg.bucket = '0;
      for (int b = 0; b < 2; b++) for (int k = 40; k < 46; k++) bucket_bank[b][k] = '0;
      foreach (slot[i]) begin
        fresh(slot[i]);
        set_limit(slot[i], 32'h7fff_ffff);
      end
      send(good_end());
      quiet(4);

      // One at a time: X buys and Y sells
      for (int i = 0; i < 3; i++) begin
        d = make_dec(40, ACT_ENTER_LONG, slot[0], SIDE_BUY, 5000000, slot[1], SIDE_SELL, 5000000);
        send_judged(d, REJ_NONE, $sformatf("order %0d of 5000000 on X and Y", i));
      end
      d = make_dec(40, ACT_ENTER_LONG, slot[0], SIDE_BUY, 5000000, slot[2], SIDE_SELL, 1);
      send_judged(d, REJ_POSITION, "a buy that takes X's open quantity to 20000000");
      d = make_dec(40, ACT_ENTER_LONG, slot[2], SIDE_BUY, 1, slot[1], SIDE_SELL, 5000000);
      send_judged(d, REJ_POSITION, "a sell that takes Y's open quantity to 20000000");
      d = make_dec(40, ACT_ENTER_LONG, slot[0], SIDE_BUY, 1777215, slot[1], SIDE_SELL, 1777215);
      send_judged(d, REJ_NONE, "the rest of X's and Y's 24 bits");
      d = make_dec(40, ACT_ENTER_LONG, slot[0], SIDE_BUY, 1, slot[2], SIDE_SELL, 1);
      send_judged(d, REJ_POSITION, "a buy of 1 on X at 2^24 - 1");
      d = make_dec(40, ACT_ENTER_LONG, slot[2], SIDE_BUY, 1, slot[1], SIDE_SELL, 1);
      send_judged(d, REJ_POSITION, "a sell of 1 on Y at 2^24 - 1");
      check_slot(slot[0], "X's buys at 2^24 - 1");
      check_slot(slot[1], "Y's sells at 2^24 - 1");

      // The largest order, right behind a bad frame end and back to back
      replay = make_dec(41, ACT_ENTER_LONG, slot[0], SIDE_BUY, OPEN_HIGH, slot[1], SIDE_SELL,
                     OPEN_HIGH);
      over = make_dec(41, ACT_ENTER_SHORT, slot[2], SIDE_BUY, 1, slot[1], SIDE_SELL, 1);
      ds.push_back(bad_end());
      ds.push_back(replay);
      ds.push_back(over);
      send_stream(ds);
      ds.delete();
      quiet(8);
      check(outcome_of.exists(replay.order_id) && outcome_of[replay.order_id] == REJ_NONE,
            "an order of 2^24 - 1 on X and Y right behind the bad end");
      check(outcome_of.exists(over.order_id) && outcome_of[over.order_id] == REJ_POSITION,
            "a sell of 1 on Y back to back behind it");
      rejects = reason_count[REJ_POSITION];
      for (int i = 0; i < 4; i++) begin
        ds.push_back(make_dec(42, ACT_ENTER_LONG, slot[3], SIDE_BUY, 5000000, slot[4], SIDE_SELL,
                              5000000));
      end
      send_stream(ds);
      ds.delete();
      quiet(12);
      check(reason_count[REJ_POSITION] == rejects + 1,
            "the fourth of four orders of 5000000 back to back refused");
      check_slot(slot[3], "buys back to back");
      check_slot(slot[4], "sells back to back");

      // Two legs on one slot and side: each leg alone fits, both do not
      d = make_dec(43, ACT_ENTER_LONG, slot[5], SIDE_BUY, 8388608, slot[5], SIDE_BUY, 8388608);
      send_judged(d, REJ_POSITION, "two buys of 2^23 on one slot");
      d = make_dec(43, ACT_ENTER_LONG, slot[5], SIDE_BUY, 8388608, slot[5], SIDE_BUY, 8388607);
      send_judged(d, REJ_NONE, "two buys of 2^24 - 1 together on one slot");
      d = make_dec(43, ACT_ENTER_SHORT, slot[6], SIDE_SELL, 8388608, slot[6], SIDE_SELL, 8388608);
      send_judged(d, REJ_POSITION, "two sells of 2^23 on one slot");
      d = make_dec(43, ACT_ENTER_SHORT, slot[6], SIDE_SELL, 8388607, slot[6], SIDE_SELL, 8388608);
      send_judged(d, REJ_NONE, "two sells of 2^24 - 1 together on one slot");

      // Three legs of a basket on one slot, and legs a and c on one side
      d = make_basket(44, ACT_ENTER_LONG, slot[7], SIDE_BUY, 5592406, slot[7], SIDE_BUY, 5592406,
                      slot[7], SIDE_BUY, 5592406);
      send_judged(d, REJ_POSITION, "three buys of 5592406 on one slot");
      d = make_basket(44, ACT_ENTER_LONG, slot[7], SIDE_BUY, 5592405, slot[7], SIDE_BUY, 5592405,
                      slot[7], SIDE_BUY, 5592405);
      send_judged(d, REJ_NONE, "three buys of 5592405 on one slot");
      d = make_basket(45, ACT_ENTER_SHORT, slot[8], SIDE_SELL, 8388608, slot[8], SIDE_BUY, 1,
                      slot[8], SIDE_SELL, 8388608);
      send_judged(d, REJ_POSITION, "legs a and c sell 2^24 on one slot");
      d = make_basket(45, ACT_ENTER_SHORT, slot[8], SIDE_SELL, 8388608, slot[8], SIDE_BUY, 1,
                      slot[8], SIDE_SELL, 8388607);
      send_judged(d, REJ_NONE, "legs a and c sell 2^24 - 1 on one slot");
      for (int i = 5; i < 9; i++) check_slot(slot[i], "legs on one slot at 2^24 - 1");

      send(bad_end());
      quiet(8);
      foreach (slot[i]) check_slot(slot[i], "open quantities taken back");
      gcfg.max_qty = 5000;
    end

    // Random pairs and baskets, entries and exits, on eight slots reloaded
    // near zero or near the ends of the range, with limits and the gross
    // limit drawn around them. Every leg that passes is filled in part or in
    // full.
    begin
      int base_slot;
      int rejects_before[16];
      int passes_before;
      rejects_before = reason_count;
      passes_before = n_pass;
      fresh(base_slot);
      for (int i = 1; i < 8; i++) begin
        int s;
        fresh(s);
      end
      for (int round = 0; round < 40; round++) begin
        int mode;
        int n;
        longint room;
        // Mode 2 often takes the gross position past the gross limit
        mode = ($urandom_range(0, 4) == 0) ? 2 : $urandom_range(0, 1);
        pulse_kill_set();
        for (int i = 0; i < 8; i++) begin
          int at;
          at = (mode == 0 || (mode == 1 && i > 0)) ? 0 : $urandom_range(0, 2);
          case (at)
            0: sw_write(base_slot + i, $urandom_range(0, 60) - 30);
            1: sw_write(base_slot + i, 32'h7fff_ffff - $urandom_range(0, 40));
            default: sw_write(base_slot + i, 32'h8000_0000 + $urandom_range(0, 40));
          endcase
          case ($urandom_range(0, 3))
            0: set_limit(base_slot + i, 32'hffff_ffff);
            1: set_limit(base_slot + i, 32'h8000_0000);
            2: set_limit(base_slot + i, 32'h7fff_ffff);
            default: set_limit(base_slot + i, $urandom_range(10, 60));
          endcase
        end
        pulse_kill_clr();
        room = gross_sum() + open_sum() + $urandom_range(0, 80) - 20;
        if ($urandom_range(0, 2) == 0 || room > 64'hffff_ffff) gcfg.gross_limit = 32'hffff_ffff;
        else gcfg.gross_limit = (room < 0) ? 0 : 32'(room);
        n = $urandom_range(1, 10);
        for (int i = 0; i < n; i++) begin
          dec_t d;
          d = make_basket($urandom_range(0, 255), action_e'($urandom_range(0, 3)),
                          base_slot + $urandom_range(0, 7), side_e'($urandom_range(0, 1)),
                          $urandom_range(0, 30), base_slot + $urandom_range(0, 7),
                          side_e'($urandom_range(0, 1)), $urandom_range(0, 30),
                          base_slot + $urandom_range(0, 7), side_e'($urandom_range(0, 1)),
                          $urandom_range(0, 30));
          d.basket = $urandom_range(0, 1);
          if (!d.basket) d.leg[2] = '0;
          ds.push_back(d);
        end
        ds.push_back(($urandom_range(0, 3) == 0) ? bad_end() : good_end());
        send_stream(ds);
        ds.delete();
        quiet(20);
        for (int i = 0; i < 8; i++) begin
          for (int side = 0; side < 2; side++) begin
            longint open;
            int fill;
            open = side ? m_open_sell[base_slot+i] : m_open_buy[base_slot+i];
            if (open > 0) begin
              fill = $urandom_range(0, int'(open));
              update(base_slot + i, side_e'(side), fill, $urandom_range(0, int'(open) - fill));
            end
          end
        end
        quiet(10);
        for (int i = 0; i < 8; i++) check_slot(base_slot + i, "random rounds at the ends of the range");
        check_gross("gross of the random rounds at the ends of the range");
      end
      gcfg.gross_limit = 32'hffff_ffff;
      $display("risk: rounds at the ends of the range: %0d passes, %0d position and %0d gross rejects",
               n_pass - passes_before, reason_count[REJ_POSITION] - rejects_before[REJ_POSITION],
               reason_count[REJ_GROSS] - rejects_before[REJ_GROSS]);
      check(n_pass > passes_before && reason_count[REJ_POSITION] > rejects_before[REJ_POSITION] &&
                reason_count[REJ_GROSS] > rejects_before[REJ_GROSS],
            "rounds at the ends of the range pass, and refuse on position and on gross");
    end

    // Reset in mid-traffic, then a decision in the first cycle after it
    fork
      begin
        for (int i = 0; i < 6; i++) begin
          ds.push_back(make_dec(i, ACT_ENTER_LONG, 900 + i, SIDE_BUY, 1, 950, SIDE_SELL, 1));
        end
        send_stream(ds);
        ds.delete();
      end
      begin
        quiet(4);
        @(negedge clk);
        rst_n = 0;
      end
    join
    dec_valid = 0;
    repeat (2) @(negedge clk);
    reset_model();
    rst_n = 1;
    dec_valid = 1;
    dec = make_dec(3, ACT_ENTER_LONG, 5, SIDE_BUY, 1, 6, SIDE_SELL, 1);
    @(negedge clk);
    dec_valid = 0;
    quiet(8);
    check(reason_count[REJ_KILL] >= 2, "decision right after reset rejected on kill");
    while (!init_done) @(posedge clk);
    check_slot(900, "positions zero after reset");

    $display(
        "risk: passes since the gross test %0d, rejects kill %0d size %0d band %0d position %0d gross %0d rate %0d/%0d queue %0d",
        n_pass, reason_count[REJ_KILL], reason_count[REJ_SIZE], reason_count[REJ_BAND],
        reason_count[REJ_POSITION], reason_count[REJ_GROSS], reason_count[REJ_RATE_GLOBAL],
        reason_count[REJ_RATE_PAIR], reason_count[REJ_RISK_QUEUE]);
    $display("risk: RISK events %0d", risk_events);
    foreach (lat_hist[l]) $display("risk: arrival to result %0d cycles: %0d decisions", l, lat_hist[l]);
    $display("risk: %0d decisions arrived at an idle unit, each answered %0d cycles later",
             idle_results, RESULT_LATENCY);
    check(idle_results > 100, "decisions at an idle unit measured");
    check(reason_count[REJ_SIZE] > 0 && reason_count[REJ_BAND] > 0, "size and band exercised");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "risk test failed");
    $finish;
  end

  initial begin
    repeat (100000) @(posedge clk);
    $error("watchdog: test hung");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "risk test hung");
  end

endmodule
