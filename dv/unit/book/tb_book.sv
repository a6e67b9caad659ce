// Book unit testbench
`timescale 1ns / 1ps

module tb_book;
  import ut_pkg::*;
  import wmid_ref_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned NUM_INST_USED = 48;
  localparam int unsigned ID_BASE = 32'h0100_0000;

  typedef struct {
    pupd_t rec;
    longint unsigned ask_cycle;
    int order;
    bit basket;
    bit leg_c_stale;
    bit leg_c_closed;
    // A weighted update is held to the sum of its vectors, not the vectors
    bit weighted;
    wmid_t wmid;
    bit clamped;
    bit both_kinds;
    logic [31:0] bid_qty;
    logic [31:0] ask_qty;
  } expect_t;

  // An expected stage event and the cycle it must show in
  typedef struct {
    longint unsigned cycle;
    msg_tag_t tag;
    lane_t lane;
    bit last;
    int lanes;
  } ev_expect_t;

  localparam int unsigned NUM_BOOK_STAGES = 4;
  localparam int unsigned TAP_MSG = 1;
  localparam int unsigned TAP_BOOK = 4;
  localparam int unsigned TAP_FANOUT = 1;

  typedef struct {
    inst_id_t inst_id;
    price_t bid;
    price_t ask;
    logic [31:0] bid_qty;
    logic [31:0] ask_qty;
    seq_t seq;
  } quote_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic tok_valid;
  msg_tok_t tok;
  logic lk_valid;
  lk_res_t lk;
  logic leg_rd_en;
  pair_t leg_rd_pair;
  leg_cfg_t leg_rd_data;
  logic leg_commit;
  logic est_rd_en;
  pair_t est_rd_pair;
  logic est_commit;
  logic cmp_rd_en;
  pair_t cmp_rd_pair;
  logic cmp_commit;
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
  logic init_done;
  logic [1:0] stat;
  stage_ev_t ev_ingress;
  stage_ev_t ev_lookup;
  stage_ev_t ev_field;
  stage_ev_t ev_book;
  stage_ev_t ev_fanout;
  msg_tag_vec_t tag_held;

  ut_book dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_tok_valid   (tok_valid),
      .i_tok         (tok),
      .i_lk_valid    (lk_valid),
      .i_lk          (lk),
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
      .o_ev_ingress  (ev_ingress),
      .o_ev_lookup   (ev_lookup),
      .o_ev_field    (ev_field),
      .o_ev_book     (ev_book),
      .o_ev_fanout   (ev_fanout),
      .i_tag_held    (tag_held),
      .o_init_done   (init_done),
      .o_stat        (stat)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  longint unsigned cycle;
  int passed;
  int failed;
  int known_issues;
  int invalid_count;
  int drop_count;
  int skipped;
  longint unsigned last_put_cycle;
  int updates_seen;
  int lat_max;
  int lat_hist[16];
  int budget_misses;

  // Updates checked by entry kind and leg mask, and basket updates whose
  // leg c alone decides tradable
  int mask_seen[2][1<<NUM_LEGS];
  int leg_c_stale_seen;
  int leg_c_closed_seen;
  int basket_tradable_seen;

  // Updates checked by kind of mid
  int plain_seen;
  int weighted_seen;
  int both_kinds_seen;
  int clamped_seen;
  int wmid_fd;
  bit check_latency;
  bit allow_drops;
  int issue_percent;
  bit stall_pattern;

  // Estimator model: its skid buffer and the book's credits as counted here
  int skid_count;
  int credits_m;
  int credits_max_out;
  int strobes_checked;
  int strobe_updates;
  int strobe_commits;

  // Pair records and credit pulses by cycle, kept while a test asks for them
  typedef struct {
    longint unsigned cycle;
    pupd_t rec;
  } stream_item_t;

  bit log_stream;
  stream_item_t stream_log[$];
  longint unsigned credit_log[$];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s (cycle %0d)", what, cycle);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model, written from the book's specification
  // ---------------------------------------------------------------------------
  slot_t id_slot[inst_id_t];
  logic [PAIR_W:0] fo_model[NUM_INSTRUMENTS][FANOUT];  // {valid, pair}
  leg_cfg_t legs_active[NUM_PAIRS];
  leg_cfg_t legs_shadow[NUM_PAIRS];
  leg_cfg_t legs_port[NUM_PAIRS];
  quote_t book_q[NUM_INSTRUMENTS];
  bit stale_m[NUM_INSTRUMENTS];
  trading_state_e status_m[NUM_INSTRUMENTS];
  trading_state_e status_spec[slot_t];
  bit touched_m[slot_t];
  epoch_t epoch_m;
  seq_t frame_seq_m;
  expect_t expect_q[$];

  // Stage events: expected message-level events per stage (index stage_e),
  // and FANOUT events seen and expected in stream order
  ev_expect_t ev_q[NUM_BOOK_STAGES][$];
  ev_expect_t fanout_seen_q[$];
  ev_expect_t fanout_want_q[$];
  longint unsigned drop_cycles[$];
  int events_checked;

  // Message path of the model. A header takes the first tag after the
  // previous one that was not held TAG_HELD_LAG cycles before it.
  localparam int unsigned TAG_HELD_LAG = 3;
  msg_tag_t tag_last_m;
  msg_tag_t tag_m;
  int tag_skips;
  msg_tag_vec_t held_log[longint unsigned];
  bit path_live_m;
  bit path_inst_m;
  bit path_hit_m;
  inst_id_t path_key_m;
  longint unsigned path_result_m;
  logic [31:0] msg_bid_qty_m;
  logic [31:0] msg_ask_qty_m;
  price_t msg_bid_m;

  function automatic trading_state_e status_now(slot_t s);
    return status_spec.exists(s) ? status_spec[s] : status_m[s];
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < NUM_INSTRUMENTS; s++) begin
      book_q[s]   = '{default: '0};
      stale_m[s]  = 1'b1;
      status_m[s] = TRD_HALTED;
      for (int l = 0; l < FANOUT; l++) fo_model[s][l] = '0;
    end
    status_spec.delete();
    touched_m.delete();
    epoch_m = '0;
    frame_seq_m = '0;
    expect_q.delete();
    for (int st = 0; st < NUM_BOOK_STAGES; st++) ev_q[st].delete();
    fanout_seen_q.delete();
    fanout_want_q.delete();
    drop_cycles.delete();
    tag_last_m = '1;
    tag_m = '0;
    held_log.delete();
    path_live_m = 1'b0;
    path_inst_m = 1'b0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      legs_active[p] = '0;
      legs_shadow[p] = '0;
      legs_port[p]   = '0;
    end
  endfunction

  // Legs of an entry on slot s. Leg c is a leg only in a basket.
  function automatic leg_mask_t model_match(leg_cfg_t leg, slot_t s);
    leg_mask_t match;
    match[0] = (leg.slot_a == s);
    match[1] = (leg.slot_b == s);
    match[2] = leg.basket && (leg.slot_c == s);
    return match;
  endfunction

  function automatic slot_t model_leg_slot(leg_cfg_t leg, int x);
    case (x)
      0: return leg.slot_a;
      1: return leg.slot_b;
      default: return leg.slot_c;
    endcase
  endfunction

  // A leg is ready when it is the updated slot and that slot is open, or
  // when its own slot is fresh and open
  function automatic bit model_leg_ready(slot_t leg_slot, slot_t s);
    if (leg_slot == s) return status_now(s) == TRD_OPEN;
    return !stale_m[leg_slot] && (status_now(leg_slot) == TRD_OPEN);
  endfunction

  // The updates a valid BBO on slot s must produce
  function automatic void model_fanout(slot_t s, msg_idx_t msg_idx, frame_id_t frame_id,
                                       longint unsigned ask_cycle);
    int order = 0;
    int first = expect_q.size();
    bit any_plain = 1'b0;
    bit any_weighted = 1'b0;
    for (int l = 0; l < FANOUT; l++) begin
      if (fo_model[s][l][PAIR_W]) begin
        pair_t p = fo_model[s][l][PAIR_W-1:0];
        leg_cfg_t leg = legs_active[p];
        leg_mask_t match = model_match(leg, s);
        if (leg.enable && match != '0) begin
          expect_t e;
          int legs = leg.basket ? 3 : 2;
          bit ab_ready;
          e.rec = '0;
          e.rec.kind = PK_UPD;
          e.rec.pair = p;
          e.rec.leg_mask = match;
          // A pair on one slot updates leg a alone
          if (!leg.basket && match[0]) e.rec.leg_mask[1] = 1'b0;
          e.rec.slot[0] = leg.slot_a;
          e.rec.slot[1] = leg.slot_b;
          e.rec.slot[2] = leg.basket ? leg.slot_c : '0;
          e.rec.quote = '{
              slot: s,
              inst_id: book_q[s].inst_id,
              bid: book_q[s].bid,
              ask: book_q[s].ask
          };
          e.weighted = leg.weighted;
          e.bid_qty = book_q[s].bid_qty;
          e.ask_qty = book_q[s].ask_qty;
          e.clamped = 1'b0;
          e.both_kinds = 1'b0;
          if (leg.weighted) begin
            longint raw = weight_raw(book_q[s].bid_qty, book_q[s].ask_qty);
            e.wmid = wmid_t'(wmid(book_q[s].bid, book_q[s].ask,
                                  weight(book_q[s].bid_qty, book_q[s].ask_qty)));
            e.clamped = (raw > 4096) || (raw < -4096);
            any_weighted = 1'b1;
          end else begin
            e.wmid = '0;
            e.rec.mid_vec[0] = wmid_t'(book_q[s].bid) <<< MID_FRAC;
            e.rec.mid_vec[1] = wmid_t'(book_q[s].ask) <<< MID_FRAC;
            any_plain = 1'b1;
          end
          e.rec.tradable = 1'b1;
          for (int x = 0; x < legs; x++) begin
            if (!model_leg_ready(model_leg_slot(leg, x), s)) e.rec.tradable = 1'b0;
          end
          e.basket = leg.basket;
          ab_ready = model_leg_ready(leg.slot_a, s) && model_leg_ready(leg.slot_b, s);
          e.leg_c_stale = leg.basket && ab_ready && (leg.slot_c != s) && stale_m[leg.slot_c];
          e.leg_c_closed = leg.basket && ab_ready && (status_now(leg.slot_c) != TRD_OPEN);
          e.rec.epoch = epoch_m;
          e.rec.trace = '{
              seq: frame_seq_m,
              msg_idx: msg_idx,
              frame_id: frame_id,
              tag: tag_m,
              lane: lane_t'(l)
          };
          e.ask_cycle = ask_cycle;
          e.order = order++;
          expect_q.push_back(e);
        end
      end
    end
    if (any_plain && any_weighted) begin
      for (int i = first; i < expect_q.size(); i++) expect_q[i].both_kinds = 1'b1;
    end
  endfunction

  // A record against its expectation: exactly, but for a weighted update's
  // vectors, of which only the sum modulo 2^WMID_W is fixed
  function automatic bit rec_match(pupd_t got, expect_t want);
    pupd_t got_rest = got;
    if (!want.weighted) return got == want.rec;
    got_rest.mid_vec = '0;
    return (got_rest == want.rec) && (vec_sum(got.mid_vec) == want.wmid);
  endfunction

  // Lanes of a valid BBO on slot s that pass the leg check
  function automatic int model_lanes(slot_t s);
    int lanes = 0;
    for (int l = 0; l < FANOUT; l++) begin
      if (fo_model[s][l][PAIR_W]) begin
        leg_cfg_t leg = legs_active[fo_model[s][l][PAIR_W-1:0]];
        if (leg.enable && model_match(leg, s) != '0) lanes++;
      end
    end
    return lanes;
  endfunction

  function automatic msg_tag_t model_next_tag(longint unsigned now);
    msg_tag_vec_t held = '0;
    if (held_log.exists(now - TAG_HELD_LAG)) held = held_log[now-TAG_HELD_LAG];
    for (int i = 1; i < NUM_MSG_TAGS; i++) begin
      msg_tag_t t = tag_last_m + msg_tag_t'(i);
      if (!held[t]) return t;
    end
    return tag_last_m + 1'b1;
  endfunction

  function automatic void expect_event(stage_e stage, longint unsigned at, bit last, int lanes);
    ev_expect_t e;
    e.cycle = at;
    e.tag = tag_m;
    e.lane = '0;
    e.last = last;
    e.lanes = lanes;
    ev_q[stage].push_back(e);
  endfunction

  // Message-level events of one token in cycle now, from the rules of the
  // book's stage events
  function automatic void model_events(msg_tok_t t, longint unsigned now, bit hit);
    if (t.kind == TOK_FIELD && t.mtype == MSG_BBO) begin
      case (t.field)
        FLD_HDR: begin
          tag_m = model_next_tag(now);
          if (tag_m != tag_last_m + 1'b1) tag_skips++;
          tag_last_m = tag_m;
          path_live_m = 1'b1;
          path_inst_m = 1'b0;
          expect_event(STG_INGRESS, now + TAP_MSG, 1'b0, 0);
        end
        FLD_INST: begin
          path_inst_m = 1'b1;
          path_hit_m = hit;
          path_result_m = now + LOOKUP_LAT;
          expect_event(STG_LOOKUP, path_result_m + TAP_MSG, !hit, 0);
        end
        FLD_BBO_BID_QTY: msg_bid_qty_m = t.data[31:0];
        FLD_BBO_ASK_QTY: msg_ask_qty_m = t.data[31:0];
        FLD_BBO_BID_PX: msg_bid_m = price_t'(t.data[31:0]);
        FLD_BBO_ASK_PX: begin
          if (path_live_m && path_hit_m) begin
            bit good = (msg_bid_qty_m != 0) && (msg_ask_qty_m != 0) &&
                (msg_bid_m < price_t'(t.data[31:0]));
            int lanes = good ? model_lanes(id_slot[inst_id_t'(path_key_m)]) : 0;
            expect_event(STG_FIELD, now + TAP_MSG, 1'b0, 0);
            expect_event(STG_BOOK, now + TAP_BOOK, lanes == 0, lanes);
            path_live_m = 1'b0;
          end
        end
        default: ;
      endcase
    end
    if (t.kind == TOK_FRAME_END && path_live_m) begin
      // A result due in or after the frame-end cycle is ignored
      if (path_inst_m && path_result_m >= now) begin
        void'(ev_q[STG_LOOKUP].pop_back());
        expect_event(STG_BOOK, now + TAP_BOOK, 1'b1, 0);
      end else if (!path_inst_m || path_hit_m) begin
        expect_event(STG_BOOK, now + TAP_BOOK, 1'b1, 0);
      end
      path_live_m = 1'b0;
    end
  endfunction

  function automatic void model_control(pk_kind_e kind, frame_end_t fend, frame_id_t frame_id);
    expect_t e;
    e.rec = '0;
    e.rec.kind = kind;
    e.rec.epoch = epoch_m;
    e.rec.trace.seq = frame_seq_m;
    e.rec.trace.frame_id = frame_id;
    e.rec.fend = fend;
    e.ask_cycle = 0;
    e.order = -1;
    e.basket = 1'b0;
    e.leg_c_stale = 1'b0;
    e.leg_c_closed = 1'b0;
    e.weighted = 1'b0;
    e.wmid = '0;
    e.clamped = 1'b0;
    e.both_kinds = 1'b0;
    e.bid_qty = '0;
    e.ask_qty = '0;
    expect_q.push_back(e);
  endfunction

  // ---------------------------------------------------------------------------
  // Lookup and leg-table models on the DUT's ports
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned due;
    lk_res_t res;
  } lk_item_t;

  lk_item_t lk_q[$];
  logic leg_pending;
  leg_cfg_t leg_next;

  // Tags held as the builder and the log would hold them: a hold starts
  // some cycles after a header and lasts up to a few thousand cycles
  typedef struct {
    msg_tag_t tag;
    longint unsigned first;
    longint unsigned last;
  } hold_t;

  hold_t holds[$];
  bit hold_traffic;
  int holds_started;
  int holds_wrapped;

  always @(negedge clk) begin : hold_driver
    msg_tag_vec_t held;
    held = '0;
    if (ev_ingress.valid) begin
      // The header was in the cycle before, and its holds are judged
      // TAG_HELD_LAG cycles before that
      foreach (holds[i]) begin
        if (holds[i].tag == ev_ingress.tag && holds[i].first + TAG_HELD_LAG <= cycle &&
            holds[i].last + TAG_HELD_LAG >= cycle) begin
          check(1'b0, $sformatf("tag %0d handed out while held since cycle %0d", ev_ingress.tag,
                                holds[i].first));
        end
      end
    end
    if (hold_traffic && ev_ingress.valid && $urandom_range(0, 4) == 0 && holds.size() < 40) begin
      hold_t h;
      h.tag = ev_ingress.tag;
      h.first = cycle + 1 + $urandom_range(15, 40);
      h.last = h.first + $urandom_range(200, 3000);
      holds.push_back(h);
      holds_started++;
      if (h.last > h.first + 1100) holds_wrapped++;
    end
    for (int i = holds.size() - 1; i >= 0; i--) begin
      if (holds[i].last < cycle + 1) holds.delete(i);
    end
    foreach (holds[i]) begin
      if (holds[i].first <= cycle + 1) held[holds[i].tag] = 1'b1;
    end
    tag_held = held;
    if (held != '0) held_log[cycle+1] = held;
  end

  always @(negedge clk) begin : port_models
    lk_item_t item;
    lk_valid = 1'b0;
    lk = '0;
    if (lk_q.size() > 0 && lk_q[0].due == cycle + 1) begin
      item = lk_q.pop_front();
      lk_valid = 1'b1;
      lk = item.res;
    end
    leg_rd_data = leg_pending ? leg_next : leg_cfg_t'($urandom());

    // The estimator issues its skid buffer's head in the cycle that just
    // ended unless it held it, and returns the credit from a register
    pupd_credit = 1'b0;
    if (rst_n && skid_count > 0 && !estimator_holds(cycle)) begin
      skid_count--;
      pupd_credit = 1'b1;
    end
  end

  function automatic bit estimator_holds(longint unsigned at);
    // Holds of one or two cycles at most, as the estimator's scoreboard makes
    if (stall_pattern) return (at % 16) inside {3, 4, 11};
    return $urandom_range(0, 99) >= issue_percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Output monitor
  // ---------------------------------------------------------------------------
  function automatic string stage_name(int stage);
    stage_e st = stage_e'(stage);
    return st.name();
  endfunction

  function automatic stage_ev_t message_event(int stage);
    case (stage)
      STG_INGRESS: return ev_ingress;
      STG_LOOKUP: return ev_lookup;
      STG_FIELD: return ev_field;
      default: return ev_book;
    endcase
  endfunction

  // Message-level events against the model, in the cycle they are due
  task automatic check_message_events();
    for (int st = 0; st < NUM_BOOK_STAGES; st++) begin
      stage_ev_t ev = message_event(st);
      if (ev.valid) begin
        if (ev_q[st].size() == 0) begin
          check(1'b0, $sformatf("unexpected %s event tag %0d", stage_name(st), ev.tag));
        end else begin
          ev_expect_t e = ev_q[st].pop_front();
          bit want_last = e.last;
          // Under heavy backpressure the lanes dropped at the queue count as
          // lanes that did not enter
          if (st == STG_BOOK && allow_drops && e.lanes > 0) begin
            int drops = 0;
            foreach (drop_cycles[i]) begin
              if (drop_cycles[i] + TAP_BOOK >= e.cycle && drop_cycles[i] < e.cycle) drops++;
            end
            want_last = (drops >= e.lanes);
          end
          events_checked++;
          check(e.cycle == cycle && ev.tag == e.tag && ev.lane == '0 && ev.last == want_last,
                $sformatf("%s event\n  got  cycle %0d %p\n  want cycle %0d tag %0d last %0d",
                          stage_name(st), cycle, ev, e.cycle, e.tag, want_last));
        end
      end
      while (ev_q[st].size() > 0 && ev_q[st][0].cycle < cycle) begin
        ev_expect_t e = ev_q[st].pop_front();
        check(1'b0, $sformatf("missing %s event, tag %0d due in cycle %0d", stage_name(st), e.tag,
                              e.cycle));
      end
    end
    if (ev_fanout.valid) begin
      ev_expect_t e;
      e.cycle = cycle;
      e.tag = ev_fanout.tag;
      e.lane = ev_fanout.lane;
      e.last = ev_fanout.last;
      fanout_seen_q.push_back(e);
    end
    while (fanout_seen_q.size() > 0 && fanout_want_q.size() > 0) begin
      ev_expect_t got = fanout_seen_q.pop_front();
      ev_expect_t want = fanout_want_q.pop_front();
      events_checked++;
      check(got == want, $sformatf("FANOUT event\n  got  %p\n  want %p", got, want));
    end
  endtask

  // Every record spends a credit, which must be there, and goes into the
  // estimator's skid buffer. Table reads and commit strobes must come with
  // their record and only with it.
  task automatic check_credits_and_strobes();
    bit update = pupd_valid && (pupd.kind == PK_UPD);
    bit commit_rec = pupd_valid && (pupd.kind == PK_COMMIT);
    if (pupd_valid) begin
      check(credits_m > 0, "pair record sent without a credit");
      credits_m--;
      skid_count++;
      check(skid_count <= PUPD_CREDITS, $sformatf(
            "estimator skid buffer overflow, %0d records in %0d entries", skid_count,
            PUPD_CREDITS));
      if (PUPD_CREDITS - credits_m > credits_max_out) credits_max_out = PUPD_CREDITS - credits_m;
    end
    if (pupd_credit) credits_m++;
    check(credits_m >= 0 && credits_m <= PUPD_CREDITS, $sformatf(
          "book credit count %0d outside 0 to %0d", credits_m, PUPD_CREDITS));
    if (log_stream && pupd_valid) stream_log.push_back('{cycle: cycle, rec: pupd});
    if (log_stream && pupd_credit) credit_log.push_back(cycle);
    if (pupd_valid || est_rd_en || cmp_rd_en || est_commit || cmp_commit) begin
      strobes_checked++;
      if (update) strobe_updates++;
      if (commit_rec) strobe_commits++;
      check(est_rd_en == update && cmp_rd_en == update,
            $sformatf("table reads %b %b with record valid %b kind %s", est_rd_en, cmp_rd_en,
                      pupd_valid, pupd.kind.name()));
      check(!update || (est_rd_pair == pupd.pair && cmp_rd_pair == pupd.pair), $sformatf(
            "table reads of pairs %0d %0d for an update of pair %0d", est_rd_pair, cmp_rd_pair,
            pupd.pair));
      check(est_commit == commit_rec && cmp_commit == commit_rec, $sformatf(
            "commit strobes %b %b with record valid %b kind %s", est_commit, cmp_commit,
            pupd_valid, pupd.kind.name()));
    end
  endtask

  always @(posedge clk) begin : monitor
    expect_t e;
    int latency;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end

    // Leg port: reads in the commit cycle still see the old bank
    leg_pending = rst_n && leg_rd_en;
    leg_next = legs_port[leg_rd_pair];
    if (rst_n && leg_commit) begin
      for (int p = 0; p < NUM_PAIRS; p++) legs_port[p] = legs_shadow[p];
    end

    if (rst_n) begin
      // Counter pulses come a cycle after their event
      if (stat[0]) invalid_count++;
      if (stat[1]) begin
        drop_cycles.push_back(cycle - 1);
        if (drop_cycles.size() > 16) void'(drop_cycles.pop_front());
        drop_count++;
        check(allow_drops, "pair update dropped");
      end
      check_credits_and_strobes();
      if (pupd_valid) begin
        // Dropped updates are skipped; records are never skipped
        while (allow_drops && expect_q.size() > 0 && expect_q[0].rec.kind == PK_UPD &&
               !rec_match(pupd, expect_q[0])) begin
          void'(expect_q.pop_front());
          skipped++;
        end
        if (expect_q.size() == 0) begin
          check(1'b0, $sformatf("unexpected pair record %p", pupd));
        end else begin
          e = expect_q.pop_front();
          check(rec_match(pupd, e), $sformatf(
                "pair record (%s mid)\n  got  %p\n  want %p\n  mid got %0d want %0d", e.weighted ?
                "weighted" : "plain", pupd, e.rec, vec_sum(pupd.mid_vec), e.weighted ? e.wmid :
                vec_sum(e.rec.mid_vec)));
          if (e.rec.kind == PK_UPD) begin
            ev_expect_t want;
            want.cycle = cycle + TAP_FANOUT;
            want.tag = e.rec.trace.tag;
            want.lane = e.rec.trace.lane;
            want.last = 1'b0;
            want.lanes = 0;
            fanout_want_q.push_back(want);
            latency = int'(cycle - e.ask_cycle);
            updates_seen++;
            // Weighted mids as sent, for the float64 check after the run
            if (e.weighted) begin
              $fdisplay(wmid_fd, "%0d %0d %0d %0d %0d", e.rec.quote.bid, e.rec.quote.ask,
                        e.bid_qty, e.ask_qty, vec_sum(pupd.mid_vec));
            end
            if (rec_match(pupd, e)) begin
              mask_seen[e.basket][pupd.leg_mask]++;
              if (e.weighted) weighted_seen++;
              else plain_seen++;
              if (e.both_kinds) both_kinds_seen++;
              if (e.clamped) clamped_seen++;
              if (e.leg_c_stale) leg_c_stale_seen++;
              if (e.leg_c_closed) leg_c_closed_seen++;
              if (e.basket && pupd.tradable) basket_tradable_seen++;
            end
            if (check_latency) begin
              if (latency > lat_max) lat_max = latency;
              lat_hist[latency<15?latency : 15]++;
              // Documented figure for this LOOKUP_LAT
              check(latency == LOOKUP_LAT - 1 + e.order, $sformatf(
                    "update latency %0d for order %0d", latency, e.order));
              if (latency > 1 + e.order) budget_misses++;
            end
          end
        end
      end
      check_message_events();
    end
  end

  // ---------------------------------------------------------------------------
  // Stream driver
  // ---------------------------------------------------------------------------
  int field_gap;

  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic put(msg_tok_t t);
    @(negedge clk);
    tok_valid = 1'b1;
    tok = t;
    last_put_cycle = cycle + 1;
    if (t.kind == TOK_FIELD && t.field == FLD_INST && t.mtype != MSG_HEARTBEAT) begin
      lk_item_t item;
      inst_id_t key = t.data[31:0];
      item.due = cycle + 1 + LOOKUP_LAT;
      item.res.hit = id_slot.exists(key);
      item.res.slot = item.res.hit ? id_slot[key] : slot_t'($urandom());
      lk_q.push_back(item);
      if (t.mtype == MSG_BBO) path_key_m = key;
    end
    model_events(t, cycle + 1, id_slot.exists(t.data[31:0]) && init_done);
    @(posedge clk);
    #0.1;
    tok_valid = 1'b0;
    tok = '0;
  endtask

  // Idle cycles inside and between messages now and then
  task automatic gap();
    if (field_gap > 0 && $urandom_range(0, 3) == 0) begin
      idle($urandom_range(1, field_gap));
    end
  endtask

  task automatic put_gap(msg_tok_t t);
    put(t);
    gap();
  endtask

  function automatic msg_tok_t field_tok(frame_id_t frame_id, msg_idx_t msg_idx, msg_type_e mtype,
                                         int field, bit last, logic [31:0] word);
    msg_tok_t t = '0;
    t.kind = TOK_FIELD;
    t.frame_id = frame_id;
    t.msg_idx = msg_idx;
    t.mtype = mtype;
    t.field = field_t'(field);
    t.last = last;
    t.data = {32'h0, word};
    return t;
  endfunction

  task automatic frame_start(seq_t seq, frame_id_t frame_id);
    msg_tok_t t = '0;
    t.kind = TOK_FRAME_START;
    t.frame_id = frame_id;
    t.data = seq;
    put_gap(t);
    frame_seq_m = seq;
  endtask

  task automatic frame_end(frame_id_t frame_id, verdict_e verdict);
    msg_tok_t t = '0;
    t.kind = TOK_FRAME_END;
    t.frame_id = frame_id;
    t.data = {60'h0, verdict};
    put(t);
    model_control(PK_FRAME_END, '{good: verdict == VRD_GOOD, verdict: verdict}, frame_id);
    if (verdict == VRD_GOOD) begin
      foreach (status_spec[s]) status_m[s] = status_spec[s];
    end else begin
      foreach (touched_m[s]) stale_m[s] = 1'b1;
    end
    status_spec.delete();
    touched_m.delete();
    gap();
  endtask

  task automatic commit(frame_id_t frame_id, epoch_t epoch);
    msg_tok_t t = '0;
    t.kind = TOK_COMMIT;
    t.frame_id = frame_id;
    t.data = 64'(epoch);
    put(t);
    epoch_m = epoch;
    for (int p = 0; p < NUM_PAIRS; p++) legs_active[p] = legs_shadow[p];
    model_control(PK_COMMIT, '0, frame_id);
    gap();
  endtask

  task automatic loss();
    msg_tok_t t = '0;
    t.kind = TOK_LOSS;
    t.data = 64'd3;
    put(t);
    for (int s = 0; s < NUM_INSTRUMENTS; s++) stale_m[s] = 1'b1;
    gap();
  endtask

  // With cut set the message stops at its ask price, and the caller's frame
  // end follows in the next cycle
  task automatic bbo(frame_id_t frame_id, msg_idx_t msg_idx, inst_id_t id, logic [31:0] bid_qty,
                     logic [31:0] ask_qty, price_t bid, price_t ask, bit cut = 1'b0);
    put_gap(field_tok(frame_id, msg_idx, MSG_BBO, 0, 0, 32'h0020_0101));
    put_gap(field_tok(frame_id, msg_idx, MSG_BBO, 1, 0, id));
    put_gap(field_tok(frame_id, msg_idx, MSG_BBO, 2, 0, bid_qty));
    put_gap(field_tok(frame_id, msg_idx, MSG_BBO, 3, 0, ask_qty));
    put_gap(field_tok(frame_id, msg_idx, MSG_BBO, 4, 0, bid));
    put(field_tok(frame_id, msg_idx, MSG_BBO, 5, 0, ask));
    // Model: the ask price is the decisive field
    if (id_slot.exists(id)) begin
      slot_t s = id_slot[id];
      bit good = (bid_qty != 0) && (ask_qty != 0) && (bid < ask);
      book_q[s] = '{
          inst_id: id,
          bid: bid,
          ask: ask,
          bid_qty: bid_qty,
          ask_qty: ask_qty,
          seq: frame_seq_m
      };
      stale_m[s] = !good;
      touched_m[s] = 1'b1;
      if (good) model_fanout(s, msg_idx, frame_id, last_put_cycle);
    end
    if (cut) return;
    gap();
    put_gap(field_tok(frame_id, msg_idx, MSG_BBO, 6, 0, $urandom()));
    put_gap(field_tok(frame_id, msg_idx, MSG_BBO, 7, 1, $urandom()));
  endtask

  // Codes above 3 are states the feed does not define
  // A BBO cut off after its first words by the end of its frame
  task automatic bbo_cut(frame_id_t frame_id, msg_idx_t msg_idx, inst_id_t id, int words);
    for (int f = 0; f < words; f++) begin
      put(field_tok(frame_id, msg_idx, MSG_BBO, f, 0, (f == 1) ? id : 32'd5));
    end
  endtask

  task automatic status(frame_id_t frame_id, msg_idx_t msg_idx, inst_id_t id, int code);
    trading_state_e state = (code > 3) ? TRD_HALTED : trading_state_e'(code[1:0]);
    logic [23:0] reserved = 24'($urandom());
    put_gap(field_tok(frame_id, msg_idx, MSG_STATUS, 0, 0, 32'h0010_0103));
    put_gap(field_tok(frame_id, msg_idx, MSG_STATUS, 1, 0, id));
    put_gap(field_tok(frame_id, msg_idx, MSG_STATUS, 2, 0, {reserved, 8'(code)}));
    if (id_slot.exists(id)) begin
      status_spec[id_slot[id]] = state;
      touched_m[id_slot[id]]   = 1'b1;
    end
    put_gap(field_tok(frame_id, msg_idx, MSG_STATUS, 3, 1, 32'h0));
  endtask

  task automatic trade(frame_id_t frame_id, msg_idx_t msg_idx, inst_id_t id);
    for (int f = 0; f < 6; f++) begin
      put_gap(field_tok(frame_id, msg_idx, MSG_TRADE, f, f == 5, (f == 1) ? id : $urandom()));
    end
  endtask

  task automatic heartbeat(frame_id_t frame_id, msg_idx_t msg_idx);
    put_gap(field_tok(frame_id, msg_idx, MSG_HEARTBEAT, 0, 0, 32'h0008_0104));
    // Word 1 of a heartbeat shares FLD_INST's number and must not look anything up
    put_gap(field_tok(frame_id, msg_idx, MSG_HEARTBEAT, 1, 1, 32'h0100_0001));
  endtask

  // ---------------------------------------------------------------------------
  // Software ports
  // ---------------------------------------------------------------------------
  task automatic fo_write(slot_t s, lane_t l, pair_t p, bit enable);
    @(negedge clk);
    fo_wr_valid  = 1'b1;
    fo_wr_slot   = s;
    fo_wr_lane   = l;
    fo_wr_pair   = p;
    fo_wr_enable = enable;
    @(posedge clk);
    while (!fo_wr_done) @(posedge clk);
    @(negedge clk);
    fo_wr_valid = 1'b0;
    fo_model[s][l] = {enable, p};
  endtask

  function automatic book_view_t model_view(slot_t s);
    return '{
        inst_id: book_q[s].inst_id,
        bid: book_q[s].bid,
        ask: book_q[s].ask,
        bid_qty: book_q[s].bid_qty,
        ask_qty: book_q[s].ask_qty,
        state: status_now(s),
        stale: stale_m[s],
        seq: book_q[s].seq
    };
  endfunction

  // A read against a given view, returning the cycle of its done pulse. The
  // cycle is counted from the request, as the monitor's count may or may not
  // have moved at the clock edge.
  task automatic book_read(slot_t s, book_view_t want, string what, output longint unsigned done);
    @(negedge clk);
    bk_rd_valid = 1'b1;
    bk_rd_slot  = s;
    done = cycle + 1;
    @(posedge clk);
    while (!bk_rd_done) begin
      @(posedge clk);
      done++;
    end
    check(bk_rd_data == want, $sformatf(
          "%s: book slot %0d\n  got  %p\n  want %p", what, s, bk_rd_data, want));
    @(negedge clk);
    bk_rd_valid = 1'b0;
  endtask

  task automatic book_check(slot_t s, string what);
    longint unsigned done;
    book_read(s, model_view(s), what, done);
  endtask

  // Legs: write the shadow, then commit between frames
  // A pair's leg c slot is left random, as nothing may read it
  task automatic set_pair(pair_t p, bit enable, slot_t a, slot_t b, bit weighted = 1'b0);
    legs_shadow[p] = '{
        enable: enable,
        weighted: weighted,
        basket: 1'b0,
        slot_a: a,
        slot_b: b,
        slot_c: slot_t'($urandom())
    };
  endtask

  task automatic set_basket(pair_t p, bit enable, slot_t a, slot_t b, slot_t c,
                            bit weighted = 1'b0);
    legs_shadow[p] = '{
        enable: enable,
        weighted: weighted,
        basket: 1'b1,
        slot_a: a,
        slot_b: b,
        slot_c: c
    };
  endtask

  task automatic drain();
    idle(40);
    while (pupd_valid) idle(1);
    check(expect_q.size() == 0, $sformatf("%0d pair records missing", expect_q.size()));
    expect_q.delete();
    for (int st = 0; st < NUM_BOOK_STAGES; st++) begin
      check(ev_q[st].size() == 0, $sformatf("%0d %s events missing", ev_q[st].size(), stage_name(st)));
      ev_q[st].delete();
    end
    check(fanout_seen_q.size() == 0 && fanout_want_q.size() == 0, $sformatf(
          "FANOUT events: %0d unmatched seen, %0d unmatched expected", fanout_seen_q.size(),
          fanout_want_q.size()));
    fanout_seen_q.delete();
    fanout_want_q.delete();
  endtask

  function automatic inst_id_t inst(int i);
    return ID_BASE + i * 7;
  endfunction

  // The walks' result is only visible as RAM contents: every word zero
  task automatic wait_init();
    int dirty_words;
    while (!init_done) @(negedge clk);
    dirty_words = 0;
    for (int s = 0; s < NUM_INSTRUMENTS; s++) begin
      if (dut.u_ram.g_array.mem_r[s] != '0) dirty_words++;
      if (dut.u_fanout.u_ram.g_array.mem_r[s] != '0) dirty_words++;
    end
    check(dirty_words == 0, $sformatf("%0d RAM words not cleared by the walk", dirty_words));
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    tok_valid = 1'b0;
    tok = '0;
    fo_wr_valid = 1'b0;
    bk_rd_valid = 1'b0;
    lk_q.delete();
    repeat (3) @(negedge clk);
    model_reset();
    skid_count = 0;
    credits_m = PUPD_CREDITS;
    rst_n = 1'b1;
  endtask

  function automatic slot_t slot_of(int i);
    return id_slot[inst(i)];
  endfunction

  task automatic map_instruments();
    id_slot.delete();
    for (int i = 0; i < NUM_INST_USED; i++) id_slot[inst(i)] = slot_t'(3 * i + 1);
  endtask

  // An entry on slot s in the first free lane of its fan-out word
  task automatic fo_add(slot_t s, pair_t p);
    for (int l = 0; l < FANOUT; l++) begin
      if (!fo_model[s][l][PAIR_W]) begin
        fo_write(s, lane_t'(l), p, 1'b1);
        return;
      end
    end
    check(1'b0, $sformatf("no free fan-out lane on slot %0d for entry %0d", s, p));
  endtask

  // Fan-out lists every enabled entry once on each slot it has a leg on,
  // written while the entries are disabled
  task automatic write_fanout();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (legs_shadow[p].enable) begin
        for (int x = 0; x < (legs_shadow[p].basket ? 3 : 2); x++) begin
          slot_t s = model_leg_slot(legs_shadow[p], x);
          bit listed = 1'b0;
          for (int y = 0; y < x; y++) begin
            if (model_leg_slot(legs_shadow[p], y) == s) listed = 1'b1;
          end
          if (!listed) fo_add(s, pair_t'(p));
        end
      end
    end
  endtask

  // Every used instrument sits in four pairs: pair 2i+j joins i and i+j+1
  task automatic standard_setup(epoch_t epoch);
    map_instruments();
    for (int i = 0; i < NUM_INST_USED; i++) begin
      for (int j = 0; j < 2; j++) begin
        int partner = (i + j + 1) % NUM_INST_USED;
        set_pair(pair_t'(2 * i + j), 1'b1, slot_of(i), slot_of(partner), $urandom_range(0, 1));
      end
    end
    write_fanout();
    commit(16'h0, epoch);
    idle(4);
    drain();
  endtask

  // Pairs and baskets, every used instrument in four entries. Pair i joins
  // i and i+1, basket 48+i/2 joins i, i+1 and i+2 for an even i, and basket
  // 72+(i-1)/4 has legs a and c on i and leg b on i+2 for i one above a
  // multiple of four.
  localparam int unsigned MIXED_BASKETS = NUM_INST_USED;
  localparam int unsigned MIXED_ENTRIES = NUM_INST_USED + NUM_INST_USED / 2 + NUM_INST_USED / 4;

  task automatic mixed_setup(epoch_t epoch);
    map_instruments();
    for (int i = 0; i < NUM_INST_USED; i++) begin
      set_pair(pair_t'(i), 1'b1, slot_of(i), slot_of((i + 1) % NUM_INST_USED),
               $urandom_range(0, 1));
      if (i % 2 == 0) begin
        set_basket(pair_t'(MIXED_BASKETS + i / 2), 1'b1, slot_of(i), slot_of(i + 1),
                   slot_of((i + 2) % NUM_INST_USED), $urandom_range(0, 1));
      end
      if (i % 4 == 1) begin
        set_basket(pair_t'(MIXED_BASKETS + NUM_INST_USED / 2 + i / 4), 1'b1, slot_of(i),
                   slot_of((i + 2) % NUM_INST_USED), slot_of(i), $urandom_range(0, 1));
      end
    end
    write_fanout();
    commit(16'h0, epoch);
    idle(4);
    drain();
  endtask

  task automatic open_all(seq_t seq);
    frame_start(seq, 16'h100);
    for (int i = 0; i < NUM_INST_USED; i++) status(16'h100, msg_idx_t'(i), inst(i), TRD_OPEN);
    frame_end(16'h100, VRD_GOOD);
    idle(4);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_reset_access();
    reset_all();
    // Both ports used in the first cycle after reset; they wait for the walk
    fork
      fo_write(10'd4, 2'd1, 8'd9, 1'b1);
      begin
        @(negedge clk);
        check(!init_done, "walk running after reset");
        wait_init();
      end
    join
    check(init_done, "fan-out write finished after the walk");
    book_check(10'd4, "first book read");
    book_check(10'd1023, "last slot after the walk");
  endtask

  task automatic test_line_rate(bit mixed);
    seq_t seq = 64'd1000;
    reset_all();
    wait_init();
    if (mixed) mixed_setup(16'd1);
    else standard_setup(16'd1);
    open_all(seq++);
    // Prime every instrument, then full frames of back-to-back BBOs
    field_gap = 0;
    check_latency = 1'b1;
    for (int f = 0; f < 12; f++) begin
      frame_id_t fid = frame_id_t'(f + 1);
      frame_start(seq++, fid);
      for (int m = 0; m < 45; m++) begin
        int i = (f * 45 + m) % NUM_INST_USED;
        bbo(fid, msg_idx_t'(m), inst(i), 32'd100 + m, 32'd200, price_t'(1000 + m),
            price_t'(1002 + m));
      end
      frame_end(fid, VRD_GOOD);
      if (f == 5) begin
        // Estimator stalls of a cycle or two from here on
        stall_pattern = 1'b1;
        check_latency = 1'b0;
      end
    end
    drain();
    stall_pattern = 1'b0;
    check_latency = 1'b0;
    check(drop_count == 0, "no drop at line rate");

    // An estimator far below line rate: updates drop and are counted, and
    // frame-end and commit records still arrive in order
    allow_drops   = 1'b1;
    issue_percent = 15;
    for (int f = 0; f < 4; f++) begin
      frame_id_t fid = frame_id_t'(f + 40);
      frame_start(seq++, fid);
      for (int m = 0; m < 45; m++) begin
        bbo(fid, msg_idx_t'(m), inst(m % NUM_INST_USED), 32'd9, 32'd9, price_t'(m),
            price_t'(m + 1));
        if (m % 15 == 14) commit(fid, epoch_t'(f * 4 + m));
      end
      frame_end(fid, (f == 2) ? VRD_RUNT : VRD_GOOD);
    end
    issue_percent = 100;
    idle(400);
    drain();
    check(drop_count > 0, "updates dropped under heavy backpressure");
    $display("heavy backpressure: %0d updates dropped and counted", drop_count);
    check(skipped == drop_count, $sformatf(
          "%0d updates missing, %0d drops counted", skipped, drop_count));
    allow_drops = 1'b0;
    drop_count = 0;
    skipped = 0;
    book_check(id_slot[inst(5)], "quote after line rate");
  endtask

  // A corrupted status in a bad frame must not outlive the frame
  task automatic test_status_speculation();
    slot_t x;
    slot_t z;
    reset_all();
    wait_init();
    standard_setup(16'd2);
    open_all(64'd50);
    x = id_slot[inst(3)];
    z = id_slot[inst(9)];
    field_gap = 0;

    // X halted and fresh, Z halted
    frame_start(64'd51, 16'd1);
    status(16'd1, 0, inst(3), TRD_HALTED);
    status(16'd1, 1, inst(9), TRD_HALTED);
    for (int i = 0; i < NUM_INST_USED; i++) bbo(16'd1, msg_idx_t'(2 + i), inst(i), 5, 5, 10, 12);
    frame_end(16'd1, VRD_GOOD);
    book_check(x, "X halted");

    // Line A: the status that opens Z carries X's ID after a bit error
    frame_start(64'd52, 16'd2);
    status(16'd2, 0, inst(3), TRD_OPEN);
    bbo(16'd2, 1, inst(4), 5, 5, 10, 12);
    idle(8);
    book_check(x, "X open inside the bad frame");
    frame_end(16'd2, VRD_FCS);
    idle(4);
    book_check(x, "X stale and halted after the bad frame");

    // Line B's good copy opens Z
    frame_start(64'd52, 16'd3);
    status(16'd3, 0, inst(9), TRD_OPEN);
    bbo(16'd3, 1, inst(4), 5, 5, 10, 12);
    frame_end(16'd3, VRD_GOOD);

    // The next valid BBO for X clears stale, and X's pairs stay untradable
    frame_start(64'd53, 16'd4);
    bbo(16'd4, 0, inst(3), 5, 5, 10, 12);
    bbo(16'd4, 1, inst(2), 5, 5, 10, 12);
    frame_end(16'd4, VRD_GOOD);
    idle(4);
    book_check(x, "X fresh and still halted");
    book_check(z, "Z open");

    // The opposite error: a bad frame halts open Z, and Z is open again after it
    frame_start(64'd54, 16'd5);
    status(16'd5, 0, inst(9), TRD_HALTED);
    bbo(16'd5, 1, inst(8), 5, 5, 10, 12);
    frame_end(16'd5, VRD_MSG_COUNT);
    frame_start(64'd54, 16'd6);
    bbo(16'd6, 0, inst(9), 5, 5, 10, 12);
    bbo(16'd6, 1, inst(8), 5, 5, 10, 12);
    frame_end(16'd6, VRD_GOOD);
    idle(4);
    book_check(z, "Z open after the bad halt");
    drain();
  endtask

  task automatic test_stale_rules();
    slot_t s;
    int invalid_before;
    reset_all();
    wait_init();
    standard_setup(16'd3);
    open_all(64'd80);
    s = id_slot[inst(12)];
    field_gap = 0;

    // Stale from reset until a valid BBO in a good frame
    book_check(s, "stale after reset");
    frame_start(64'd81, 16'd1);
    bbo(16'd1, 0, inst(12), 7, 8, -5, 3);
    frame_end(16'd1, VRD_TRUNC);
    idle(4);
    book_check(s, "valid BBO in a bad frame leaves stale");
    frame_start(64'd81, 16'd2);
    bbo(16'd2, 0, inst(12), 7, 8, -5, 3);
    frame_end(16'd2, VRD_GOOD);
    idle(4);
    book_check(s, "valid BBO clears stale");

    // Empty sides and a crossed book: stale, counted, no update
    invalid_before = invalid_count;
    frame_start(64'd82, 16'd3);
    bbo(16'd3, 0, inst(12), 0, 8, 1, 3);
    bbo(16'd3, 1, inst(13), 7, 0, 1, 3);
    bbo(16'd3, 2, inst(14), 7, 8, 3, 3);
    bbo(16'd3, 3, inst(15), 7, 8, 4, -3);
    bbo(16'd3, 4, inst(16), 7, 8, 2, 3);
    bbo(16'd3, 5, 32'hFFFF_0000, 7, 8, 2, 3);
    trade(16'd3, 6, inst(16));
    heartbeat(16'd3, 7);
    frame_end(16'd3, VRD_GOOD);
    idle(4);
    check(invalid_count - invalid_before == 4, "four invalid BBOs counted");
    book_check(s, "empty bid stale");
    book_check(id_slot[inst(14)], "crossed stale");
    book_check(id_slot[inst(16)], "valid fresh");

    // Loss marks everything stale
    loss();
    idle(4);
    book_check(id_slot[inst(16)], "stale after loss");
    drain();
  endtask

  task automatic test_fanout_check();
    slot_t s;
    reset_all();
    wait_init();
    standard_setup(16'd4);
    open_all(64'd90);
    s = id_slot[inst(20)];
    field_gap = 0;

    // Lane 0 to a disabled pair, lane 1 to a pair without the slot, lane 2
    // invalid, lane 3 the slot as leg b; the other leg of lane 3 stays stale
    fo_write(s, 2'd0, 8'd200, 1'b1);
    fo_write(s, 2'd1, 8'd201, 1'b1);
    fo_write(s, 2'd2, 8'd203, 1'b0);
    fo_write(s, 2'd3, 8'd202, 1'b1);
    set_pair(8'd200, 1'b0, s, id_slot[inst(21)]);
    set_pair(8'd201, 1'b1, id_slot[inst(22)], id_slot[inst(23)]);
    set_pair(8'd202, 1'b1, id_slot[inst(30)], s);
    set_pair(8'd203, 1'b0, s, s);
    commit(16'd0, 16'd5);
    idle(4);
    frame_start(64'd91, 16'd1);
    bbo(16'd1, 0, inst(20), 5, 5, 10, 12);
    frame_end(16'd1, VRD_GOOD);
    // The other leg fresh and then not open
    frame_start(64'd92, 16'd2);
    bbo(16'd2, 0, inst(30), 5, 5, 10, 12);
    bbo(16'd2, 1, inst(20), 5, 5, 10, 12);
    status(16'd2, 2, inst(30), TRD_AUCTION);
    bbo(16'd2, 3, inst(20), 5, 5, 10, 12);
    frame_end(16'd2, VRD_GOOD);
    // A pair on one slot, written while disabled and enabled by a commit
    // between two messages of a frame
    fo_write(s, 2'd2, 8'd203, 1'b1);
    frame_start(64'd93, 16'd3);
    bbo(16'd3, 0, inst(20), 5, 5, 10, 12);
    set_pair(8'd203, 1'b1, s, s);
    commit(16'd3, 16'd6);
    bbo(16'd3, 1, inst(20), 5, 5, 11, 13);
    frame_end(16'd3, VRD_GOOD);
    drain();
  endtask

  // Frames cut inside a BBO, then a commit and the next frame at once
  task automatic test_truncated();
    seq_t seq = 64'd700;
    reset_all();
    wait_init();
    standard_setup(16'd10);
    open_all(seq++);
    field_gap = 0;
    for (int words = 1; words <= 5; words++) begin
      for (int tail = 0; tail < 3; tail++) begin
        frame_id_t fid = frame_id_t'(words * 4 + tail);
        frame_start(seq, fid);
        bbo(fid, 0, inst(words), 5, 5, 10, 12);
        bbo_cut(fid, 1, inst(words + 10), words);
        frame_end(fid, VRD_TRUNC);
        if (tail == 1) commit(fid, epoch_t'(words * 4 + tail));
        if (tail == 2) loss();
        frame_start(seq++, fid + 1);
        bbo(fid + 1, 0, inst(words + 20), 5, 5, 10, 12);
        bbo(fid + 1, 1, inst(words + 10), 5, 5, 10, 12);
        frame_end(fid + 1, VRD_GOOD);
      end
    end
    // A BBO that misses and is then cut ends at its LOOKUP event only
    for (int words = 2; words <= 5; words++) begin
      frame_start(seq, 16'd90);
      bbo_cut(16'd90, 0, 32'hFFFF_0000 + words, words);
      frame_end(16'd90, VRD_TRUNC);
    end
    drain();
  endtask

  // Book reads and fan-out writes on quiet slots while other slots trade
  task automatic test_ports_under_traffic();
    seq_t seq = 64'd900;
    localparam int unsigned QUIET = 40;
    reset_all();
    wait_init();
    standard_setup(16'd11);
    open_all(seq++);
    field_gap = 0;
    frame_start(seq++, 16'd1);
    for (int i = QUIET; i < NUM_INST_USED; i++) begin
      bbo(16'd1, msg_idx_t'(i), inst(i), 3, 4, price_t'(i), price_t'(i + 2));
    end
    frame_end(16'd1, VRD_GOOD);
    drain();
    fork
      begin
        for (int f = 0; f < 6; f++) begin
          frame_id_t fid = frame_id_t'(f + 2);
          frame_start(seq++, fid);
          for (int m = 0; m < 45; m++) begin
            bbo(fid, msg_idx_t'(m), inst((f * 45 + m) % QUIET), 5, 5, price_t'(m), price_t'(m + 3));
          end
          frame_end(fid, VRD_GOOD);
        end
      end
      begin
        for (int k = 0; k < 60; k++) begin
          int i = QUIET + (k % (NUM_INST_USED - QUIET));
          if (k % 2 == 0) begin
            book_check(id_slot[inst(i)], "book read under traffic");
          end else begin
            // New lanes go to pairs that stay disabled until the commit below
            fo_write(id_slot[inst(i)], lane_t'(k % FANOUT), pair_t'(128 + k), 1'b1);
            set_pair(pair_t'(128 + k), 1'b1, id_slot[inst(i)], id_slot[inst(0)]);
          end
          idle($urandom_range(0, 5));
        end
      end
    join
    drain();
    commit(16'd0, 16'd12);
    frame_start(seq++, 16'd9);
    for (int i = QUIET; i < NUM_INST_USED; i++) begin
      bbo(16'd9, msg_idx_t'(i), inst(i), 3, 4, price_t'(i), price_t'(i + 2));
    end
    frame_end(16'd9, VRD_GOOD);
    drain();
  endtask

  // Random entries change between pair and basket at some commits
  task automatic flip_entries();
    for (int k = 0; k < 3; k++) begin
      pair_t p = pair_t'($urandom_range(0, MIXED_ENTRIES - 1));
      if (!legs_shadow[p].basket && p < MIXED_BASKETS) begin
        legs_shadow[p].slot_c = slot_of($urandom_range(0, NUM_INST_USED - 1));
      end
      legs_shadow[p].basket = !legs_shadow[p].basket;
    end
    for (int k = 0; k < 3; k++) begin
      pair_t p = pair_t'($urandom_range(0, MIXED_ENTRIES - 1));
      legs_shadow[p].weighted = !legs_shadow[p].weighted;
    end
  endtask

  // Quantities and quotes of the weighted tests, the extremes among them
  function automatic logic [31:0] qty_draw();
    randcase
      6: return $urandom_range(0, 20);
      1: return 32'd1;
      1: return 32'hFFFF_FFFF;
      1: return 32'd1_048_574;
      1: return $urandom();
      1: return 32'(64'd1 << $urandom_range(0, 31)) | ($urandom() >> $urandom_range(1, 31));
    endcase
    return 32'd1;
  endfunction

  function automatic void quote_draw(output price_t bid, output price_t ask);
    randcase
      6: begin
        bid = price_t'($urandom_range(0, 40)) - 20;
        ask = price_t'($urandom_range(0, 40)) - 20;
      end
      1: begin
        bid = price_t'(32'h8000_0000 + $urandom_range(0, 3));
        ask = price_t'(32'h7FFF_FFFF - $urandom_range(0, 3));
      end
      1: begin
        bid = price_t'(32'h7FFF_FFFF - $urandom_range(1, 5));
        ask = bid + price_t'($urandom_range(1, 4));
      end
      1: begin
        bid = price_t'(32'h8000_0000 + $urandom_range(0, 5));
        ask = bid + price_t'($urandom_range(1, 4));
      end
    endcase
  endfunction

  task automatic test_random(bit mixed);
    seq_t seq = 64'd5000;
    reset_all();
    wait_init();
    if (mixed) mixed_setup(16'd7);
    else standard_setup(16'd7);
    open_all(seq++);
    for (int f = 0; f < 150; f++) begin
      frame_id_t fid = frame_id_t'(f + 10);
      int messages = $urandom_range(1, 12);
      verdict_e verdict = ($urandom_range(0, 4) == 0) ? VRD_FCS : VRD_GOOD;
      field_gap = (f % 3 == 0) ? 3 : 0;
      issue_percent = (f % 2 == 0) ? 100 : 60;
      allow_drops = (issue_percent < 100);
      frame_start(seq++, fid);
      for (int m = 0; m < messages; m++) begin
        int i = $urandom_range(0, NUM_INST_USED);
        randcase
          6: begin
            price_t bid;
            price_t ask;
            quote_draw(bid, ask);
            bbo(fid, msg_idx_t'(m), inst(i), qty_draw(), qty_draw(), bid, ask);
          end
          2:
          status(fid, msg_idx_t'(m), inst(i), ($urandom_range(0, 3) == 0) ? $urandom_range(4, 255
                 ) : $urandom_range(0, 3));
          1: trade(fid, msg_idx_t'(m), inst(i));
          1: heartbeat(fid, msg_idx_t'(m));
          1:
          if (m > 0) begin
            if (mixed && $urandom_range(0, 1) == 0) flip_entries();
            commit(fid, epoch_t'(f));
          end
        endcase
      end
      frame_end(fid, verdict);
      if ($urandom_range(0, 19) == 0) loss();
      if (f % 25 == 24) begin
        idle(30);
        for (int k = 0; k < 4; k++)
        book_check(id_slot[inst($urandom_range(0, NUM_INST_USED-1))], "random traffic");
      end
    end
    issue_percent = 100;
    drain();
    check(skipped == drop_count, $sformatf(
          "%0d updates missing, %0d drops counted", skipped, drop_count));
    allow_drops = 1'b0;
  endtask

  task automatic test_reset_in_traffic();
    reset_all();
    wait_init();
    standard_setup(16'd8);
    open_all(64'd300);
    field_gap = 0;
    issue_percent = 50;
    allow_drops = 1'b1;
    frame_start(64'd301, 16'd1);
    for (int m = 0; m < 6; m++) bbo(16'd1, msg_idx_t'(m), inst(m), 5, 5, 10, 12);
    // Reset in the middle of the frame, then ports in the first cycle after it
    reset_all();
    issue_percent = 100;
    allow_drops   = 1'b0;
    fork
      book_check(id_slot[inst(2)], "book read right after reset");
      fo_write(id_slot[inst(2)], 2'd0, 8'd17, 1'b0);
    join
    idle(4);
    check(!pupd_valid, "nothing on the pair stream after reset");
    standard_setup(16'd9);
    open_all(64'd400);
    frame_start(64'd401, 16'd2);
    for (int m = 0; m < 6; m++) bbo(16'd2, msg_idx_t'(m), inst(m), 5, 5, 10, 12);
    frame_end(16'd2, VRD_GOOD);
    drain();
  endtask

  // A commit waits in the hold queue behind a full queue, and the first
  // credit comes back in the cycle the next BBO's ask price arrives. The commit
  // leaves in that cycle while lane 0 fails its check, so lane 3 of the same
  // BBO has nothing older waiting and must not be dropped.
  task automatic test_hold_release();
    seq_t seq = 64'd1200;
    int drops_before = drop_count;
    slot_t s;
    reset_all();
    wait_init();
    standard_setup(16'd13);
    open_all(seq++);
    field_gap = 0;
    s = id_slot[inst(30)];

    // Eleven records: three spend the credits and eight fill the queue
    issue_percent = 0;
    frame_start(seq++, 16'd1);
    bbo(16'd1, 0, inst(5), 5, 5, 10, 12);
    bbo(16'd1, 1, inst(10), 5, 5, 10, 12);
    frame_end(16'd1, VRD_GOOD);
    frame_start(seq++, 16'd3);
    frame_end(16'd3, VRD_GOOD);
    frame_start(seq++, 16'd4);
    frame_end(16'd4, VRD_GOOD);

    // The commit disables the pairs of lanes 0 to 2 and goes to the hold queue
    for (int l = 0; l < FANOUT - 1; l++) begin
      pair_t p = fo_model[s][l][PAIR_W-1:0];
      set_pair(p, 1'b0, legs_shadow[p].slot_a, legs_shadow[p].slot_b);
    end
    commit(16'd4, 16'd14);
    check(expect_q.size() == ut_book_pkg::PUPD_QUEUE_DEPTH + 1, $sformatf(
          "%0d records waiting before the release, the commit not in the hold queue",
          expect_q.size()));
    check(credits_m == 0 && skid_count == PUPD_CREDITS, "every credit spent before the release");

    // The estimator issues again from the cycle before the ask price
    frame_start(seq++, 16'd2);
    put(field_tok(16'd2, 0, MSG_BBO, 0, 0, 32'h0020_0101));
    put(field_tok(16'd2, 0, MSG_BBO, 1, 0, inst(30)));
    put(field_tok(16'd2, 0, MSG_BBO, 2, 0, 32'd6));
    put(field_tok(16'd2, 0, MSG_BBO, 3, 0, 32'd7));
    put(field_tok(16'd2, 0, MSG_BBO, 4, 0, 32'd20));
    issue_percent = 100;
    put(field_tok(16'd2, 0, MSG_BBO, 5, 0, 32'd22));
    book_q[s] = '{inst_id: inst(30), bid: 20, ask: 22, bid_qty: 6, ask_qty: 7, seq: frame_seq_m};
    stale_m[s] = 1'b0;
    touched_m[s] = 1'b1;
    model_fanout(s, 0, 16'd2, last_put_cycle);
    check(expect_q[$].rec.trace.lane == 2'd3, "only lane 3 of the released BBO passes");
    put(field_tok(16'd2, 0, MSG_BBO, 6, 0, $urandom()));
    put(field_tok(16'd2, 0, MSG_BBO, 7, 1, $urandom()));
    frame_end(16'd2, VRD_GOOD);
    drain();
    check(drop_count == drops_before, "no drop after the held commit left");
  endtask

  // Cycles of the logged records of one message, in stream order
  function automatic void message_cycles(frame_id_t frame_id, msg_idx_t msg_idx,
                                         ref longint unsigned cycles[$]);
    cycles.delete();
    foreach (stream_log[i]) begin
      if (stream_log[i].rec.kind == PK_UPD && stream_log[i].rec.trace.frame_id == frame_id &&
          stream_log[i].rec.trace.msg_idx == msg_idx) begin
        cycles.push_back(stream_log[i].cycle);
      end
    end
  endfunction

  function automatic int commit_index(epoch_t epoch);
    foreach (stream_log[i]) begin
      if (stream_log[i].rec.kind == PK_COMMIT && stream_log[i].rec.epoch == epoch) return i;
    end
    return -1;
  endfunction

  // Four lanes on consecutive cycles right behind a commit token, first with
  // the estimator issuing every record as it arrives, then with the commit
  // and the lanes waiting in the queue until the estimator resumes. The
  // second half needs every returned credit spent in the cycle it arrives.
  task automatic test_commit_then_lanes();
    seq_t seq = 64'd1600;
    longint unsigned lanes[$];
    longint unsigned release_cycle;
    longint unsigned first_credit;
    int at;
    int gaps;
    reset_all();
    wait_init();
    standard_setup(16'd30);
    open_all(seq++);
    field_gap = 0;
    check_latency = 1'b1;
    log_stream = 1'b1;
    stream_log.delete();
    credit_log.delete();

    // Straight through: the commit token right after a BBO, the next BBO
    // right after the commit
    frame_start(seq++, 16'd1);
    bbo(16'd1, 0, inst(7), 5, 5, 10, 12);
    commit(16'd1, 16'd31);
    bbo(16'd1, 1, inst(17), 5, 5, 10, 12);
    frame_end(16'd1, VRD_GOOD);
    drain();
    check_latency = 1'b0;
    message_cycles(16'd1, 1, lanes);
    at = commit_index(16'd31);
    check(lanes.size() == FANOUT, $sformatf("%0d lanes after the commit", lanes.size()));
    check(at >= 0 && stream_log[at].cycle < lanes[0], "commit record ahead of the lanes");
    for (int l = 1; l < lanes.size(); l++) begin
      check(lanes[l] == lanes[l-1] + 1, $sformatf(
            "lane %0d after the commit at cycle %0d, the lane before at %0d", l, lanes[l],
            lanes[l-1]));
    end

    // Held: the estimator takes three records and issues none, so the commit
    // and the next BBO's lanes wait in the queue
    stream_log.delete();
    credit_log.delete();
    issue_percent = 0;
    frame_start(seq++, 16'd2);
    bbo(16'd2, 0, inst(7), 6, 6, 11, 13);
    commit(16'd2, 16'd32);
    bbo(16'd2, 1, inst(17), 6, 6, 11, 13);
    frame_end(16'd2, VRD_GOOD);
    idle(6);
    check(credits_m == 0 && skid_count == PUPD_CREDITS, "every credit spent while held");
    check(expect_q.size() == 2 * FANOUT + 2 - PUPD_CREDITS, $sformatf(
          "%0d records waiting in the book", expect_q.size()));
    release_cycle = cycle;
    issue_percent = 100;
    drain();

    // The first credit back is spent at once, and from then on the records
    // leave one a cycle until the queue is empty
    first_credit = '1;
    foreach (credit_log[i]) begin
      if (credit_log[i] > release_cycle) begin
        first_credit = credit_log[i];
        break;
      end
    end
    at = 0;
    while (at < stream_log.size() && stream_log[at].cycle <= first_credit) at++;
    check(at < stream_log.size() && stream_log[at].cycle == first_credit + 1, $sformatf(
          "first record after the release at cycle %0d, first credit back at %0d",
          (at < stream_log.size()) ? stream_log[at].cycle : 0, first_credit));
    gaps = 0;
    for (int i = at + 1; i < stream_log.size(); i++) begin
      if (stream_log[i].cycle != stream_log[i-1].cycle + 1) gaps++;
    end
    check(gaps == 0, $sformatf("%0d gaps in the stream after the release", gaps));
    message_cycles(16'd2, 1, lanes);
    at = commit_index(16'd32);
    check(lanes.size() == FANOUT && at >= 0, "commit and four lanes after the release");
    if (lanes.size() == FANOUT && at >= 0) begin
      check(stream_log[at].cycle > first_credit && lanes[0] == stream_log[at].cycle + 1 &&
            lanes[FANOUT-1] == stream_log[at].cycle + FANOUT, $sformatf(
            "commit at cycle %0d and lanes at %0d to %0d, not five cycles in a row",
            stream_log[at].cycle, lanes[0], lanes[FANOUT-1]));
    end
    log_stream = 1'b0;
  endtask

  // Groups held at the order port for longer than a round of tags: their
  // tags must be skipped, never handed to a later message
  task automatic test_tag_hold();
    seq_t seq = 64'd1400;
    reset_all();
    wait_init();
    standard_setup(16'd21);
    open_all(seq++);
    field_gap = 0;
    tag_skips = 0;
    holds_started = 0;
    holds_wrapped = 0;
    hold_traffic = 1'b1;
    for (int f = 0; f < 16; f++) begin
      frame_id_t fid = frame_id_t'(f + 1);
      frame_start(seq++, fid);
      for (int m = 0; m < 45; m++) begin
        int i = (f * 45 + m) % NUM_INST_USED;
        bbo(fid, msg_idx_t'(m), inst(i), 32'd10 + m, 32'd20, price_t'(500 + m),
            price_t'(503 + m));
      end
      frame_end(fid, VRD_GOOD);
    end
    hold_traffic = 1'b0;
    drain();
    holds.delete();
    $display("tag holds: %0d started, %0d past a round of tags, %0d tags skipped", holds_started,
             holds_wrapped, tag_skips);
    check(holds_wrapped > 0 && tag_skips > 0, "held tags came round and were skipped");
  endtask

  // ---------------------------------------------------------------------------
  // Baskets
  // ---------------------------------------------------------------------------

  // Updates on each leg of a basket, a pair whose unused leg c names a
  // traded slot, and commits that turn a basket into a pair and back
  task automatic test_basket_legs();
    seq_t seq = 64'd2000;
    slot_t x;
    slot_t y;
    slot_t z;
    reset_all();
    wait_init();
    map_instruments();
    x = slot_of(0);
    y = slot_of(1);
    z = slot_of(2);
    field_gap = 0;
    set_basket(8'd10, 1'b1, x, y, z);
    set_pair(8'd11, 1'b1, slot_of(3), slot_of(4));
    set_pair(8'd12, 1'b1, z, slot_of(5));
    write_fanout();
    legs_shadow[11].slot_c = z;
    fo_add(z, 8'd11);
    commit(16'h0, 16'd40);
    open_all(seq++);

    // Y and Z stale at first, then every leg fresh
    frame_start(seq++, 16'd1);
    bbo(16'd1, 0, inst(0), 5, 5, 10, 12);
    bbo(16'd1, 1, inst(1), 5, 5, 20, 22);
    bbo(16'd1, 2, inst(2), 5, 5, 30, 32);
    bbo(16'd1, 3, inst(0), 5, 5, 11, 13);
    bbo(16'd1, 4, inst(1), 5, 5, 21, 23);
    bbo(16'd1, 5, inst(4), 5, 5, 40, 42);
    bbo(16'd1, 6, inst(3), 5, 5, 50, 52);
    frame_end(16'd1, VRD_GOOD);

    // Z stale again: the basket stops, pair 11 ignores its leg c
    frame_start(seq++, 16'd2);
    bbo(16'd2, 0, inst(2), 5, 5, 30, 30);
    bbo(16'd2, 1, inst(0), 5, 5, 12, 14);
    bbo(16'd2, 2, inst(3), 5, 5, 51, 53);
    bbo(16'd2, 3, inst(2), 5, 5, 31, 33);
    frame_end(16'd2, VRD_GOOD);

    // Between two messages of a frame, 10 becomes a pair and 11 a basket on Z
    set_pair(8'd10, 1'b1, x, y);
    legs_shadow[10].slot_c = z;
    legs_shadow[11].basket = 1'b1;
    frame_start(seq++, 16'd3);
    bbo(16'd3, 0, inst(2), 5, 5, 32, 34);
    commit(16'd3, 16'd41);
    bbo(16'd3, 1, inst(2), 5, 5, 33, 35);
    bbo(16'd3, 2, inst(2), 5, 5, 34, 34);
    bbo(16'd3, 3, inst(0), 5, 5, 13, 15);
    bbo(16'd3, 4, inst(3), 5, 5, 52, 54);
    frame_end(16'd3, VRD_GOOD);

    // And back, with a commit right behind the frame end
    legs_shadow[10].basket = 1'b1;
    legs_shadow[11].basket = 1'b0;
    commit(16'd3, 16'd42);
    frame_start(seq++, 16'd4);
    bbo(16'd4, 0, inst(2), 5, 5, 35, 37);
    bbo(16'd4, 1, inst(0), 5, 5, 14, 16);
    bbo(16'd4, 2, inst(1), 5, 5, 24, 26);
    frame_end(16'd4, VRD_GOOD);
    drain();
  endtask

  // Legs that share an instrument: one update per entry with every such
  // leg in its mask, and a pair on one slot as before
  task automatic test_basket_same_inst();
    seq_t seq = 64'd2100;
    reset_all();
    wait_init();
    map_instruments();
    field_gap = 0;
    set_basket(8'd20, 1'b1, slot_of(0), slot_of(1), slot_of(0));
    set_basket(8'd21, 1'b1, slot_of(2), slot_of(2), slot_of(2));
    set_basket(8'd22, 1'b1, slot_of(3), slot_of(4), slot_of(4));
    set_pair(8'd23, 1'b1, slot_of(3), slot_of(3));
    set_basket(8'd24, 1'b1, slot_of(0), slot_of(0), slot_of(1));
    set_basket(8'd25, 1'b1, slot_of(5), slot_of(1), slot_of(1));
    write_fanout();
    commit(16'h0, 16'd50);
    open_all(seq++);

    for (int f = 0; f < 3; f++) begin
      frame_id_t fid = frame_id_t'(f + 1);
      frame_start(seq++, fid);
      for (int i = 0; i < 6; i++) begin
        bbo(fid, msg_idx_t'(2 * i), inst(i), 5, 5, price_t'(10 * i + f), price_t'(10 * i + f + 3));
        bbo(fid, msg_idx_t'(2 * i + 1), inst(5 - i), 5, 5, price_t'(7 * i), price_t'(7 * i + 1));
      end
      // The shared instrument turns stale, then halted
      if (f == 0) bbo(fid, 12, inst(1), 5, 5, 9, 9);
      if (f == 1) status(fid, 12, inst(4), TRD_HALTED);
      bbo(fid, 13, inst(0), 5, 5, 1, 2);
      bbo(fid, 14, inst(3), 5, 5, 1, 2);
      frame_end(fid, VRD_GOOD);
    end
    drain();
  endtask

  // Leg c's flags follow the rules of the other legs: stale after reset, a
  // gap loss, an invalid BBO and a bad frame, and its trading status with
  // the speculative copy inside a frame
  task automatic test_basket_leg_c_flags();
    seq_t seq = 64'd2200;
    reset_all();
    wait_init();
    map_instruments();
    field_gap = 0;
    set_basket(8'd30, 1'b1, slot_of(10), slot_of(11), slot_of(12));
    set_pair(8'd31, 1'b1, slot_of(10), slot_of(11));
    legs_shadow[31].slot_c = slot_of(12);
    set_basket(8'd32, 1'b1, slot_of(12), slot_of(11), slot_of(10));
    write_fanout();
    commit(16'h0, 16'd60);
    open_all(seq++);

    // Stale from reset
    frame_start(seq++, 16'd1);
    bbo(16'd1, 0, inst(10), 5, 5, 10, 12);
    bbo(16'd1, 1, inst(11), 5, 5, 20, 22);
    bbo(16'd1, 2, inst(10), 5, 5, 11, 13);
    frame_end(16'd1, VRD_GOOD);

    // Fresh, then an invalid BBO
    frame_start(seq++, 16'd2);
    bbo(16'd2, 0, inst(12), 5, 5, 30, 32);
    bbo(16'd2, 1, inst(10), 5, 5, 12, 14);
    bbo(16'd2, 2, inst(12), 0, 5, 30, 32);
    bbo(16'd2, 3, inst(10), 5, 5, 13, 15);
    bbo(16'd2, 4, inst(11), 5, 5, 21, 23);
    frame_end(16'd2, VRD_GOOD);

    // Fresh, then a gap loss
    frame_start(seq++, 16'd3);
    bbo(16'd3, 0, inst(12), 5, 5, 31, 33);
    bbo(16'd3, 1, inst(11), 5, 5, 22, 24);
    frame_end(16'd3, VRD_GOOD);
    loss();
    frame_start(seq++, 16'd4);
    bbo(16'd4, 0, inst(10), 5, 5, 14, 16);
    bbo(16'd4, 1, inst(11), 5, 5, 23, 25);
    bbo(16'd4, 2, inst(10), 5, 5, 15, 17);
    frame_end(16'd4, VRD_GOOD);

    // Fresh inside a bad frame, stale after it
    frame_start(seq++, 16'd5);
    bbo(16'd5, 0, inst(12), 5, 5, 32, 34);
    bbo(16'd5, 1, inst(10), 5, 5, 16, 18);
    frame_end(16'd5, VRD_FCS);
    frame_start(seq++, 16'd6);
    bbo(16'd6, 0, inst(10), 5, 5, 17, 19);
    bbo(16'd6, 1, inst(11), 5, 5, 24, 26);
    bbo(16'd6, 2, inst(12), 5, 5, 33, 35);
    bbo(16'd6, 3, inst(10), 5, 5, 18, 20);
    frame_end(16'd6, VRD_GOOD);

    // Halted, in auction, an undefined code, then open again
    for (int k = 0; k < 4; k++) begin
      frame_id_t fid = frame_id_t'(7 + k);
      int code = (k == 0) ? TRD_HALTED : (k == 1) ? TRD_AUCTION : (k == 2) ? 9 : TRD_OPEN;
      frame_start(seq++, fid);
      status(fid, 0, inst(12), code);
      bbo(fid, 1, inst(12), 5, 5, price_t'(40 + k), price_t'(42 + k));
      bbo(fid, 2, inst(10), 5, 5, price_t'(20 + k), price_t'(22 + k));
      bbo(fid, 3, inst(11), 5, 5, price_t'(30 + k), price_t'(32 + k));
      frame_end(fid, VRD_GOOD);
      frame_start(seq++, fid + 10);
      bbo(fid + 10, 0, inst(10), 5, 5, price_t'(24 + k), price_t'(26 + k));
      frame_end(fid + 10, VRD_GOOD);
    end

    // Halted inside a bad frame, open again after it
    frame_start(seq++, 16'd20);
    status(16'd20, 0, inst(12), TRD_HALTED);
    bbo(16'd20, 1, inst(10), 5, 5, 50, 52);
    frame_end(16'd20, VRD_RUNT);
    frame_start(seq++, 16'd21);
    bbo(16'd21, 0, inst(12), 5, 5, 60, 62);
    bbo(16'd21, 1, inst(10), 5, 5, 51, 53);
    frame_end(16'd21, VRD_GOOD);
    drain();
  endtask

  // Four frames of 45 messages at line rate on instruments 0 to 3, every
  // third on instrument 0, with the latency of every update checked. n
  // counts the weighted books.
  task automatic shared_lane_frames(inout seq_t seq, input bit weighted, inout int n);
    field_gap = 0;
    check_latency = 1'b1;
    for (int f = 0; f < 4; f++) begin
      frame_id_t fid = frame_id_t'(f + 1);
      frame_start(seq++, fid);
      for (int m = 0; m < 45; m++) begin
        int i = (m % 3 == 0) ? 0 : (m % 4);
        if (weighted) weighted_bbo(fid, msg_idx_t'(m), i, n++);
        else bbo(fid, msg_idx_t'(m), inst(i), 32'd10, 32'd20, price_t'(100 + m), price_t'(102 + m));
      end
      frame_end(fid, VRD_GOOD);
    end
    drain();
    check_latency = 1'b0;
  endtask

  // One instrument in two pairs and two baskets, as leg a, b, b and c, at
  // line rate with the latency of every update checked
  task automatic test_basket_shared_lanes();
    seq_t seq = 64'd2300;
    slot_t x;
    int n = 0;
    reset_all();
    wait_init();
    map_instruments();
    x = slot_of(0);
    set_pair(8'd40, 1'b1, x, slot_of(1));
    set_basket(8'd41, 1'b1, slot_of(1), x, slot_of(2));
    set_pair(8'd42, 1'b1, slot_of(3), x);
    set_basket(8'd43, 1'b1, slot_of(2), slot_of(3), x);
    write_fanout();
    commit(16'h0, 16'd70);
    open_all(seq++);
    shared_lane_frames(seq, 1'b0, n);
    check(drop_count == 0, "no drop with baskets and pairs sharing lanes");
  endtask

  // A book for the weighted lanes, cycling through the extremes
  task automatic weighted_bbo(frame_id_t fid, msg_idx_t m, int i, int n);
    logic [31:0] bid_qty;
    logic [31:0] ask_qty;
    price_t bid;
    price_t ask;
    case (n % 8)
      0: {bid_qty, ask_qty} = {32'd1_048_574, 32'd1};
      1: {bid_qty, ask_qty} = {32'd1, 32'd1_048_574};
      2: {bid_qty, ask_qty} = {32'd1, 32'hFFFF_FFFF};
      3: {bid_qty, ask_qty} = {32'hFFFF_FFFF, 32'd1};
      4: {bid_qty, ask_qty} = {32'hFFFF_FFFF, 32'hFFFF_FFFF};
      5: {bid_qty, ask_qty} = {32'd255, 32'd1};
      default: {bid_qty, ask_qty} = {qty_draw() | 32'd1, qty_draw() | 32'd1};
    endcase
    case (n % 5)
      0: {bid, ask} = {32'sd100, 32'sd108};
      1: {bid, ask} = {32'h8000_0000, 32'h7FFF_FFFF};
      2: {bid, ask} = {32'h8000_0000, 32'h8000_0001};
      3: {bid, ask} = {32'h7FFF_FFFE, 32'h7FFF_FFFF};
      default: begin
        quote_draw(bid, ask);
        if (bid >= ask) {bid, ask} = {price_t'(-3), price_t'(1)};
      end
    endcase
    bbo(fid, m, inst(i), bid_qty, ask_qty, bid, ask);
  endtask

  // One instrument in plain and weighted entries, pairs and baskets, so that
  // one BBO gives both kinds of mid, at line rate and with gaps, and a commit
  // between two messages of a frame that swaps the kinds
  task automatic test_weighted_lanes();
    seq_t seq = 64'd2600;
    slot_t x;
    int n = 0;
    reset_all();
    wait_init();
    map_instruments();
    x = slot_of(0);
    set_pair(8'd60, 1'b1, x, slot_of(1));
    set_pair(8'd61, 1'b1, slot_of(2), x, 1'b1);
    set_basket(8'd62, 1'b1, x, slot_of(1), slot_of(2), 1'b1);
    set_basket(8'd63, 1'b1, slot_of(3), x, x);
    set_pair(8'd64, 1'b1, slot_of(1), slot_of(3), 1'b1);
    write_fanout();
    commit(16'h0, 16'd80);
    open_all(seq++);
    shared_lane_frames(seq, 1'b1, n);
    check(drop_count == 0, "no drop with plain and weighted lanes at line rate");

    // Fields with gaps
    field_gap = 3;
    for (int f = 0; f < 4; f++) begin
      frame_id_t fid = frame_id_t'(f + 10);
      frame_start(seq++, fid);
      for (int m = 0; m < 20; m++) weighted_bbo(fid, msg_idx_t'(m), $urandom_range(0, 3), n++);
      frame_end(fid, VRD_GOOD);
    end
    drain();

    // The kinds swap at a commit inside a frame
    field_gap = 0;
    frame_start(seq++, 16'd20);
    weighted_bbo(16'd20, 0, 0, 0);
    set_pair(8'd60, 1'b1, x, slot_of(1), 1'b1);
    set_pair(8'd61, 1'b1, slot_of(2), x);
    legs_shadow[62].weighted = 1'b0;
    legs_shadow[63].weighted = 1'b1;
    commit(16'd20, 16'd81);
    weighted_bbo(16'd20, 1, 0, 3);
    weighted_bbo(16'd20, 2, 0, 1);
    frame_end(16'd20, VRD_GOOD);
    drain();
    field_gap = 0;
  endtask

  // A bad frame end one cycle behind the ask price of a BBO on X, which four
  // entries have as a leg. Message 0 of the frame touches a leg of lane 3:
  // a valid BBO on Y3 (kind 0), a status that opens a halted Y3 (kind 1),
  // a BBO on Y3 with lane 3 a basket quoted on its leg c (kind 2), or a
  // status that opens a halted X (kind 3). Every lane must be judged on the
  // book before the end. A replay that also stops right after the ask and
  // then a good copy follow. The frame end reaches the flags two cycles
  // after its token, which two book reads pin down.
  task automatic test_end_after_ask(int kind);
    seq_t seq = 64'd2400 + 64'(kind) * 64'd16;
    slot_t x;
    slot_t y3;
    slot_t touched;
    book_view_t view_before;
    longint unsigned done;
    longint unsigned end_cycle;
    longint unsigned ask_cycle;
    reset_all();
    wait_init();
    map_instruments();
    x  = slot_of(0);
    y3 = slot_of(4);
    touched = (kind == 3) ? x : y3;
    field_gap = 0;
    for (int k = 0; k < FANOUT; k++) begin
      set_pair(pair_t'(k), 1'b1, x, slot_of(1 + k), k[0]);
    end
    if (kind == 2) set_basket(8'd3, 1'b1, slot_of(5), y3, x, 1'b1);
    write_fanout();
    for (int k = 0; k < FANOUT; k++) begin
      check(fo_model[x][k] == {1'b1, pair_t'(k)}, $sformatf("entry %0d in lane %0d of X", k, k));
    end
    commit(16'h0, 16'd70);
    open_all(seq++);

    // Every leg fresh, then Y3 or X halted in the status cases
    frame_start(seq++, 16'd1);
    for (int i = 0; i <= 5; i++) begin
      bbo(16'd1, msg_idx_t'(i), inst(i), 5, 5, price_t'(10 * i), price_t'(10 * i + 2));
    end
    if (kind == 1) status(16'd1, 6, inst(4), TRD_HALTED);
    if (kind == 3) status(16'd1, 6, inst(0), TRD_HALTED);
    frame_end(16'd1, VRD_GOOD);
    idle(4);

    check_latency = 1'b1;
    for (int copy = 0; copy < 3; copy++) begin
      frame_id_t fid = frame_id_t'(2 + copy);
      bit cut = (copy < 2);
      int first;
      frame_start(seq, fid);
      if (kind == 1) status(fid, 0, inst(4), TRD_OPEN);
      else if (kind == 3) status(fid, 0, inst(0), TRD_OPEN);
      else bbo(fid, 0, inst(4), 7, 9, price_t'(40 + copy), price_t'(43 + copy));
      first = expect_q.size();
      bbo(fid, 1, inst(0), 6, 8, price_t'(20 + copy), price_t'(23 + copy), cut);
      ask_cycle = last_put_cycle;
      // Line A's copy: the model must see four tradable lanes, or the case
      // would prove nothing
      if (copy == 0) begin
        check(expect_q.size() == first + FANOUT, "four lanes expected from the cut BBO");
        for (int i = first; i < expect_q.size(); i++) begin
          check(expect_q[i].rec.tradable && expect_q[i].rec.trace.lane == lane_t'(i - first),
                $sformatf("lane %0d of the cut BBO expected tradable", i - first));
        end
      end
      view_before = model_view(touched);
      frame_end(fid, cut ? VRD_FCS : VRD_GOOD);
      end_cycle = last_put_cycle;
      if (cut) check(end_cycle == ask_cycle + 1, "frame end one cycle after the ask price");
      if (copy == 0) begin
        // Two cycles after the end the flags are still those from before it,
        // with a commit right behind the end
        fork
          book_read(touched, view_before, "read two cycles after the frame end", done);
          if (kind != 1) commit(fid, 16'd71);
        join
        check(done == end_cycle + 2, $sformatf("read done %0d cycles after the frame end",
                                               done - end_cycle));
      end else if (copy == 1) begin
        idle(1);
        book_read(touched, model_view(touched), "read three cycles after the frame end", done);
        check(done == end_cycle + 3, $sformatf("read done %0d cycles after the frame end",
                                               done - end_cycle));
      end else if (kind == 1) begin
        loss();
      end
      idle(4);
    end
    check_latency = 1'b0;
    seq++;

    // Afterwards X and every Y quoted again
    frame_start(seq++, 16'd8);
    for (int i = 0; i <= 5; i++) begin
      bbo(16'd8, msg_idx_t'(i), inst(5 - i), 5, 5, price_t'(60 + i), price_t'(62 + i));
    end
    frame_end(16'd8, VRD_GOOD);
    idle(4);
    book_check(x, "X after the copies");
    book_check(y3, "Y3 after the copies");
    drain();
  endtask

  initial begin
    cycle = 0;
    tag_held = '0;
    hold_traffic = 1'b0;
    passed = 0;
    failed = 0;
    known_issues = 0;
    invalid_count = 0;
    drop_count = 0;
    skipped = 0;
    updates_seen = 0;
    plain_seen = 0;
    weighted_seen = 0;
    both_kinds_seen = 0;
    clamped_seen = 0;
    events_checked = 0;
    lat_max = 0;
    budget_misses = 0;
    check_latency = 1'b0;
    allow_drops = 1'b0;
    issue_percent = 100;
    stall_pattern = 1'b0;
    field_gap = 0;
    skid_count = 0;
    credits_m = PUPD_CREDITS;
    credits_max_out = 0;
    strobes_checked = 0;
    strobe_updates = 0;
    strobe_commits = 0;
    log_stream = 1'b0;
    pupd_credit = 1'b0;
    leg_pending = 1'b0;
    foreach (lat_hist[i]) lat_hist[i] = 0;
    rst_n = 1'b0;
    tok_valid = 1'b0;
    tok = '0;
    fo_wr_valid = 1'b0;
    fo_wr_slot = '0;
    fo_wr_lane = '0;
    fo_wr_pair = '0;
    fo_wr_enable = 1'b0;
    bk_rd_valid = 1'b0;
    bk_rd_slot = '0;
    wmid_fd = $fopen("wmid_rows.txt", "w");
    if (wmid_fd == 0) $fatal(1, "cannot open wmid_rows.txt");
    repeat (4) @(negedge clk);

    test_reset_access();
    test_status_speculation();
    test_stale_rules();
    test_fanout_check();
    test_truncated();
    test_ports_under_traffic();
    test_line_rate(1'b0);
    test_random(1'b0);
    test_reset_in_traffic();
    test_hold_release();
    test_commit_then_lanes();
    test_tag_hold();
    test_basket_legs();
    test_basket_same_inst();
    test_basket_leg_c_flags();
    test_basket_shared_lanes();
    test_weighted_lanes();
    for (int kind = 0; kind < 4; kind++) test_end_after_ask(kind);
    test_line_rate(1'b1);
    test_random(1'b1);

    $display("updates checked %0d, invalid BBOs %0d, drops %0d, latency max %0d", updates_seen,
             invalid_count, drop_count, lat_max);
    $display("stage events checked %0d", events_checked);
    $display("records with strobes checked %0d (%0d updates, %0d commits), most credits out %0d",
             strobes_checked, strobe_updates, strobe_commits, credits_max_out);
    check(credits_max_out == PUPD_CREDITS, "every credit was in use at some point");
    $display("pair updates by leg mask: a %0d, b %0d", mask_seen[0][3'b001], mask_seen[0][3'b010]);
    $display("basket updates by leg mask: a %0d, b %0d, c %0d, ab %0d, ac %0d, bc %0d, abc %0d",
             mask_seen[1][3'b001], mask_seen[1][3'b010], mask_seen[1][3'b100],
             mask_seen[1][3'b011], mask_seen[1][3'b101], mask_seen[1][3'b110],
             mask_seen[1][3'b111]);
    $display("basket updates tradable %0d, held back by leg c alone: stale %0d, not open %0d",
             basket_tradable_seen, leg_c_stale_seen, leg_c_closed_seen);
    for (int m = 1; m < (1 << NUM_LEGS); m++) begin
      check(mask_seen[1][m] > 0, $sformatf("basket update with leg mask %03b seen", m));
    end
    check(mask_seen[0][3'b001] > 0 && mask_seen[0][3'b010] > 0, "pair updates on both legs");
    check(mask_seen[0][3'b011] == 0 && mask_seen[0][3'b100] == 0 && mask_seen[0][3'b000] == 0,
          "pair updates only on leg a or leg b");
    check(basket_tradable_seen > 0 && leg_c_stale_seen > 0 && leg_c_closed_seen > 0,
          "baskets tradable and held back by a stale and by a non-open leg c");
    $display("updates by mid: plain %0d, weighted %0d, from a BBO giving both %0d, clamped u %0d",
             plain_seen, weighted_seen, both_kinds_seen, clamped_seen);
    check(plain_seen > 0 && weighted_seen > 0 && both_kinds_seen > 0 && clamped_seen > 0,
          "plain and weighted updates, both from one BBO, and a clamped weight");
    for (int i = 0; i < 8; i++) begin
      if (lat_hist[i] > 0) $display("  latency %0d: %0d updates", i, lat_hist[i]);
    end
    if (budget_misses > 0) begin
      known_issues++;
      $display("KNOWN ISSUE: %0d updates later than the latency budget (first at ask + 1)",
               budget_misses);
    end
    $fclose(wmid_fd);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "book test failed");
    $finish;
  end

endmodule
