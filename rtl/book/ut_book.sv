// Book: follows the message stream, keeps the quote, stale flag and trading
// status of every slot, and fans each valid BBO out to its entries. At a BBO's
// lookup result we read the slot's fan-out word and then the leg table, one
// valid lane a cycle, so the checked lanes are ready when the ask price
// arrives. A commit acts a cycle after its token, and a frame end or loss
// reaches the flags two cycles after, once the leg checks ahead are done.
// Every output that goes to another unit leaves from a register or the
// fan-out RAM, and the estimator's credits pace the pair stream. The weight
// of a BBO is computed from its quantities in the two cycles up to its ask
// price, and every update carries its mid as two vectors.
module ut_book
  import ut_pkg::*;
  import ut_book_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Message stream and lookup results
    input logic     i_tok_valid,
    input msg_tok_t i_tok,
    input logic     i_lk_valid,
    input lk_res_t  i_lk,

    // Leg table of the configuration unit
    output logic     o_leg_rd_en,
    output pair_t    o_leg_rd_pair,
    input  leg_cfg_t i_leg_rd_data,
    output logic     o_leg_commit,

    // Estimator and comparator tables, read with each pair update
    output logic  o_est_rd_en,
    output pair_t o_est_rd_pair,
    output logic  o_est_commit,
    output logic  o_cmp_rd_en,
    output pair_t o_cmp_rd_pair,
    output logic  o_cmp_commit,

    // Fan-out writes
    input  logic  i_fo_wr_valid,
    input  slot_t i_fo_wr_slot,
    input  lane_t i_fo_wr_lane,
    input  pair_t i_fo_wr_pair,
    input  logic  i_fo_wr_enable,
    output logic  o_fo_wr_done,

    // Software book reads
    input  logic       i_bk_rd_valid,
    input  slot_t      i_bk_rd_slot,
    output logic       o_bk_rd_done,
    output book_view_t o_bk_rd_data,

    // Pair stream
    output logic  o_pupd_valid,
    input  logic  i_pupd_credit,
    output pupd_t o_pupd,

    // Stage events of BBO messages
    output stage_ev_t o_ev_ingress,
    output stage_ev_t o_ev_lookup,
    output stage_ev_t o_ev_field,
    output stage_ev_t o_ev_book,
    output stage_ev_t o_ev_fanout,

    // Tags still held by decisions in the builder and the log
    input msg_tag_vec_t i_tag_held,

    output logic       o_init_done,
    output logic [1:0] o_stat
);

  localparam int unsigned RD_OWN = 0;
  localparam int unsigned RD_SOFT = 1;

  // Initialisation walk
  logic init_done_r;
  slot_t walk_r;

  // Token decode
  logic tok_field;
  logic tok_inst;
  logic tok_end;
  logic tok_commit;
  logic tok_loss;
  logic [31:0] tok_word;

  // Frame and message context
  seq_t frame_seq_r;
  msg_type_e msg_type_r;
  inst_id_t inst_id_r;
  logic bbo_hit_r;
  slot_t bbo_slot_r;
  bbo_qty_t bid_qty_r;
  bbo_qty_t ask_qty_r;
  bbo_qty_t ask_qty_nxt;
  weight_t weight;
  price_t bid_r;
  logic status_slot_valid_r;
  slot_t status_slot_r;
  logic status_state_valid_r;
  trading_state_e status_state_r;

  trading_state_e word_state;

  // BBO at its ask price
  logic decisive;
  logic bbo_good;
  price_t ask;

  // Status message
  logic status_result;
  logic status_word;
  logic status_apply;
  slot_t status_slot;
  trading_state_e status_state;

  // Control tokens, acting one cycle late
  logic ctl_valid_r;
  tok_kind_e ctl_kind_r;
  epoch_t ctl_data_r;
  frame_id_t ctl_frame_id_r;
  logic ctl_end;
  logic ctl_good;
  logic ctl_record;
  ctl_rec_t ctl_rec;
  epoch_t epoch_r;

  // Fetch of fan-out and leg entries
  logic fetch;
  logic fetch_data_r;
  slot_t fetch_slot_r;
  fo_word_t fetch_word;
  fo_word_t lanes_r;
  logic [FANOUT-1:0] to_read_r;
  logic [FANOUT-1:0] to_read;
  logic [LANE_W:0] lanes_total;
  logic leg_pick;
  lane_t leg_lane;
  logic leg_back_r;
  lane_t leg_lane_r;
  pair_t leg_pair_r;
  lane_rec_t rec;

  // Flag reads
  slot_t [1:0] rd_slot;
  logic [1:0] rd_stale;
  trading_state_e [1:0] rd_state;
  slot_t [NUM_LEGS-1:0] usable_slot;
  logic [NUM_LEGS-1:0] usable;

  // Leg check
  logic own_open_r;
  leg_mask_t leg_used;
  leg_mask_t leg_match;
  leg_mask_t leg_ready;

  // Book RAM
  logic ram_en;
  logic ram_we;
  slot_t ram_addr;
  book_word_t ram_wdata;
  book_word_t ram_rdata;
  logic soft_read;
  logic soft_data_r;
  slot_t soft_slot_r;

  issue_ctx_t issue_ctx;
  logic drop;
  logic lk_pending_r;
  logic cfg_rd_en;
  pair_t cfg_rd_pair;
  logic cfg_commit;
  logic [1:0] stat_r;

  // A message cut off by its frame's end
  logic open_r;
  logic truncated_r;
  logic msg_alive;
  logic decided_r;
  logic dead_r;
  logic cancel;

  // Message tags and stage events
  msg_tag_t tag_next;
  msg_tag_t tag_r;
  logic path_live_r;
  logic tok_bbo_hdr;
  logic lk_event;
  logic lk_last;
  logic path_cut;
  logic lane_enter;
  logic issue_pending;
  logic entered_r;
  book_ev_t book_ev_r[1:BOOK_EV_DELAY-1];
  stage_ev_t ev_ingress_r;
  stage_ev_t ev_lookup_r;
  stage_ev_t ev_field_r;
  stage_ev_t ev_book_r;

  // Walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      walk_r <= '0;
    end else if (!init_done_r) begin
      walk_r <= walk_r + 1'b1;
      if (walk_r == slot_t'(NUM_INSTRUMENTS - 1)) begin
        init_done_r <= 1'b1;
      end
    end
  end

  // Token decode
  assign tok_field = i_tok_valid && (i_tok.kind == TOK_FIELD);
  assign tok_inst = tok_field && (i_tok.field == FLD_INST) && (i_tok.mtype != MSG_HEARTBEAT);
  assign tok_end = i_tok_valid && (i_tok.kind == TOK_FRAME_END);
  assign tok_commit = i_tok_valid && (i_tok.kind == TOK_COMMIT);
  assign tok_loss = i_tok_valid && (i_tok.kind == TOK_LOSS);
  assign tok_word = i_tok.data[31:0];

  // The sequence is reset so that records before the first frame carry zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_seq_r <= '0;
    end else if (i_tok_valid && (i_tok.kind == TOK_FRAME_START)) begin
      frame_seq_r <= i_tok.data;
    end
  end

  // Message fields
  always_ff @(posedge i_clk) begin
    if (tok_inst) begin
      msg_type_r <= i_tok.mtype;
      inst_id_r  <= tok_word;
    end
    if (tok_field && (i_tok.mtype == MSG_BBO)) begin
      if (i_tok.field == FLD_BBO_BID_QTY) bid_qty_r <= tok_word;
      if (i_tok.field == FLD_BBO_BID_PX) bid_r <= price_t'(tok_word);
    end
    if (i_lk_valid) begin
      bbo_slot_r <= i_lk.slot;
    end
    if (status_result) begin
      status_slot_r <= i_lk.slot;
    end
    if (status_word) begin
      status_state_r <= word_state;
    end
  end

  // The ask quantity enters the weight in its own cycle, because at line
  // rate the ask price follows it two cycles later
  assign ask_qty_nxt = (tok_field && (i_tok.mtype == MSG_BBO) && (i_tok.field == FLD_BBO_ASK_QTY)) ?
                       tok_word : ask_qty_r;

  always_ff @(posedge i_clk) begin
    ask_qty_r <= ask_qty_nxt;
  end

  ut_book_weight u_weight (
      .i_clk    (i_clk),
      .i_bid_qty(bid_qty_r),
      .i_ask_qty(ask_qty_nxt),
      .o_weight (weight)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lk_pending_r <= 1'b0;
    end else if (tok_inst) begin
      lk_pending_r <= 1'b1;
    end else if (i_lk_valid) begin
      lk_pending_r <= 1'b0;
    end
  end

  // A state byte above the last code reads as halted
  assign word_state = (tok_word[7:0] > 8'(TRD_AUCTION)) ? TRD_HALTED : trading_state_e'(tok_word[1:0]);

  // A truncated message's result can come after its frame's end. It is
  // ignored, and the leg reads of a fetch under way stop after the frame
  // end's cycle, so that no record of it reaches the next message and no leg
  // read crosses a commit. A read in the frame end's own cycle still goes
  // out, because the request must not wait for the token, and its entry is
  // dropped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      truncated_r <= 1'b0;
      decided_r <= 1'b0;
      dead_r <= 1'b0;
    end else begin
      if (tok_inst) begin
        open_r <= 1'b1;
        truncated_r <= 1'b0;
      end else if (tok_field && i_tok.last) begin
        open_r <= 1'b0;
      end else if (tok_end && open_r) begin
        open_r <= 1'b0;
        truncated_r <= 1'b1;
      end
      if (fetch) begin
        decided_r <= 1'b0;
        dead_r <= 1'b0;
      end else begin
        if (decisive) begin
          decided_r <= 1'b1;
        end
        if (cancel) begin
          dead_r <= 1'b1;
        end
      end
    end
  end

  assign msg_alive = !truncated_r && !(tok_end && open_r);
  assign cancel = tok_end && open_r && !decided_r;

  // Lookup results belong to the last ID token; a new ID clears them
  assign status_result = i_lk_valid && i_lk.hit && init_done_r && msg_alive &&
                         (msg_type_r == MSG_STATUS);
  assign status_word = tok_field && (i_tok.mtype == MSG_STATUS) &&
                       (i_tok.field == FLD_STATUS_STATE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bbo_hit_r <= 1'b0;
      status_slot_valid_r <= 1'b0;
      status_state_valid_r <= 1'b0;
    end else if (tok_inst) begin
      bbo_hit_r <= 1'b0;
      status_slot_valid_r <= 1'b0;
      status_state_valid_r <= 1'b0;
    end else begin
      if (i_lk_valid) begin
        bbo_hit_r <= fetch;
      end
      if (status_result) begin
        status_slot_valid_r <= 1'b1;
      end
      if (status_word) begin
        status_state_valid_r <= 1'b1;
      end
    end
  end

  // Status acts once both its slot and its word are known
  assign status_apply = (status_result && (status_state_valid_r || status_word)) ||
                        (status_word && status_slot_valid_r);
  assign status_slot = status_result ? i_lk.slot : status_slot_r;
  assign status_state = status_word ? word_state : status_state_r;

  // BBO at its ask price
  assign ask = price_t'(tok_word);
  assign decisive = tok_field && (i_tok.mtype == MSG_BBO) && (i_tok.field == FLD_BBO_ASK_PX) &&
                    bbo_hit_r;
  assign bbo_good = (bid_qty_r != '0) && (ask_qty_r != '0) && (bid_r < ask);

  // Control tokens
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_valid_r <= 1'b0;
    end else begin
      ctl_valid_r <= tok_end || tok_commit || tok_loss;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tok_end || tok_commit || tok_loss) begin
      ctl_kind_r <= i_tok.kind;
      ctl_data_r <= epoch_t'(i_tok.data);
      ctl_frame_id_r <= i_tok.frame_id;
    end
  end

  assign ctl_end = ctl_valid_r && (ctl_kind_r == TOK_FRAME_END);
  assign ctl_good = (verdict_e'(ctl_data_r[3:0]) == VRD_GOOD);
  assign o_leg_commit = ctl_valid_r && (ctl_kind_r == TOK_COMMIT);
  assign ctl_record = ctl_end || o_leg_commit;

  always_comb begin
    ctl_rec = '0;
    ctl_rec.kind = ctl_end ? PK_FRAME_END : PK_COMMIT;
    ctl_rec.fend = '{good: ctl_good, verdict: verdict_e'(ctl_data_r[3:0])};
    ctl_rec.epoch = o_leg_commit ? ctl_data_r : epoch_r;
    ctl_rec.seq = frame_seq_r;
    ctl_rec.frame_id = ctl_frame_id_r;
    if (!ctl_end) begin
      ctl_rec.fend = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= '0;
    end else if (o_leg_commit) begin
      epoch_r <= ctl_data_r;
    end
  end

  // Fan-out fetch at a BBO's lookup result
  assign fetch = i_lk_valid && i_lk.hit && init_done_r && msg_alive && (msg_type_r == MSG_BBO);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_data_r <= 1'b0;
    end else begin
      fetch_data_r <= fetch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch) begin
      fetch_slot_r <= i_lk.slot;
    end
  end

  ut_book_fanout u_fanout (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_walk      (!init_done_r),
      .i_walk_slot (walk_r),
      .i_fetch     (fetch),
      .i_fetch_slot(i_lk.slot),
      .o_fetch_word(fetch_word),
      .i_wr_valid  (i_fo_wr_valid),
      .i_wr_slot   (i_fo_wr_slot),
      .i_wr_lane   (i_fo_wr_lane),
      .i_wr_pair   (i_fo_wr_pair),
      .i_wr_enable (i_fo_wr_enable),
      .o_wr_done   (o_fo_wr_done)
  );

  // Leg reads, one valid lane a cycle in lane order
  always_comb begin
    lanes_total = '0;
    for (int unsigned l = 0; l < FANOUT; l++) begin
      to_read[l]  = fetch_data_r ? fetch_word[l].valid : to_read_r[l];
      lanes_total = lanes_total + (LANE_W + 1)'(fetch_word[l].valid);
    end
    leg_pick = |to_read;
    leg_lane = '0;
    for (int l = FANOUT - 1; l >= 0; l--) begin
      if (to_read[l]) begin
        leg_lane = lane_t'(l);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      to_read_r  <= '0;
      leg_back_r <= 1'b0;
    end else begin
      to_read_r <= to_read;
      if (leg_pick) begin
        to_read_r[leg_lane] <= 1'b0;
      end
      if (cancel || dead_r) begin
        to_read_r <= '0;
      end
      leg_back_r <= leg_pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_data_r) begin
      lanes_r <= fetch_word;
    end
    if (leg_pick) begin
      leg_lane_r <= leg_lane;
      leg_pair_r <= o_leg_rd_pair;
    end
  end

  assign o_leg_rd_en   = leg_pick;
  assign o_leg_rd_pair = fetch_data_r ? fetch_word[leg_lane].pair : lanes_r[leg_lane].pair;

  // The updated slot's status is read a cycle after the fetch, off the path
  // from the leg entry. No status, verdict or loss can reach that slot's
  // flags between this read and the last leg check of the message.
  always_ff @(posedge i_clk) begin
    own_open_r <= (rd_state[RD_OWN] == TRD_OPEN);
  end

  // Lane check as each leg entry returns. Leg c counts only in a basket.
  assign leg_used = {i_leg_rd_data.basket, 2'b11};
  assign usable_slot[LEG_A] = i_leg_rd_data.slot_a;
  assign usable_slot[LEG_B] = i_leg_rd_data.slot_b;
  assign usable_slot[LEG_C] = i_leg_rd_data.slot_c;

  // The leg entry arrives late in the cycle, so every leg's usable bit is
  // read straight from it while the compares run beside the reads. A leg on
  // the updated slot needs only its status, as the message has just made
  // the slot fresh and its stale flag follows a cycle later.
  always_comb begin
    for (int unsigned x = 0; x < NUM_LEGS; x++) begin
      leg_match[x] = leg_used[x] && (usable_slot[x] == fetch_slot_r);
      leg_ready[x] = !leg_used[x] || leg_match[x] || usable[x];
    end
  end

  always_comb begin
    rec.ok = i_leg_rd_data.enable && (leg_match != '0);
    rec.pair = leg_pair_r;
    rec.lane = leg_lane_r;
    rec.leg_mask = leg_match;
    rec.slot = usable_slot;
    rec.tradable = own_open_r && (leg_ready == '1);
    rec.weighted = i_leg_rd_data.weighted;

    // A pair on one slot updates leg a alone, as it always has
    if (!i_leg_rd_data.basket) begin
      rec.leg_mask[LEG_B] = leg_match[LEG_B] && !leg_match[LEG_A];
      rec.slot[LEG_C] = '0;
    end
  end

  // Flags
  assign rd_slot[RD_OWN]  = fetch_slot_r;
  assign rd_slot[RD_SOFT] = soft_slot_r;

  ut_book_state u_state (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_bbo_valid   (decisive),
      .i_bbo_slot    (bbo_slot_r),
      .i_bbo_good    (bbo_good),
      .i_status_valid(status_apply),
      .i_status_slot (status_slot),
      .i_status_state(status_state),
      .i_end_valid   (ctl_end),
      .i_end_good    (ctl_good),
      .i_loss        (ctl_valid_r && (ctl_kind_r == TOK_LOSS)),
      .i_rd_slot     (rd_slot),
      .o_rd_stale    (rd_stale),
      .o_rd_state    (rd_state),
      .i_usable_slot (usable_slot),
      .o_usable      (usable)
  );

  // Book RAM: walk, then the BBO write, then software reads
  assign soft_read = i_bk_rd_valid && init_done_r && !decisive && !soft_data_r && !o_bk_rd_done;

  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = i_bk_rd_slot;
    ram_wdata = '{
        inst_id: inst_id_r,
        bid: bid_r,
        ask: ask,
        bid_qty: bid_qty_r,
        ask_qty: ask_qty_r,
        seq: frame_seq_r
    };
    if (!init_done_r) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = walk_r;
      ram_wdata = '0;
    end else if (decisive) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = bbo_slot_r;
    end else if (soft_read) begin
      ram_en = 1'b1;
    end
  end

  ut_ram_1p #(
      .DEPTH(NUM_INSTRUMENTS),
      .WIDTH(BOOK_WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      soft_data_r <= 1'b0;
    end else begin
      soft_data_r <= soft_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (soft_read) begin
      soft_slot_r <= i_bk_rd_slot;
    end
  end

  assign o_bk_rd_done = soft_data_r;
  assign o_bk_rd_data = '{
          inst_id: ram_rdata.inst_id,
          bid: ram_rdata.bid,
          ask: ram_rdata.ask,
          bid_qty: ram_rdata.bid_qty,
          ask_qty: ram_rdata.ask_qty,
          state: rd_state[RD_SOFT],
          stale: rd_stale[RD_SOFT],
          seq: ram_rdata.seq
      };

  // Issue
  assign issue_ctx = '{
          quote: '{slot: bbo_slot_r, inst_id: inst_id_r, bid: bid_r, ask: ask},
          weight: weight,
          epoch: epoch_r,
          seq: frame_seq_r,
          msg_idx: i_tok.msg_idx,
          frame_id: i_tok.frame_id,
          tag: tag_r
      };

  ut_book_issue u_issue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_fetch      (fetch),
      .i_lanes_set  (fetch_data_r),
      .i_lanes_total(lanes_total),
      .i_rec_valid  (leg_back_r && !dead_r),
      .i_rec        (rec),
      .i_start      (decisive && bbo_good),
      .i_ctx        (issue_ctx),
      .i_ctl_valid  (ctl_record),
      .i_ctl        (ctl_rec),
      .o_pupd_valid (o_pupd_valid),
      .i_pupd_credit(i_pupd_credit),
      .o_pupd       (o_pupd),
      .o_cfg_rd_en  (cfg_rd_en),
      .o_cfg_rd_pair(cfg_rd_pair),
      .o_cfg_commit (cfg_commit),
      .o_lane_enter (lane_enter),
      .o_pending    (issue_pending),
      .o_ev_fanout  (o_ev_fanout),
      .o_drop       (drop)
  );

  // Message tags. A BBO's header takes the next free tag, and its
  // message-level path stays live until a miss, its book write or the cut of
  // its frame.
  assign tok_bbo_hdr = tok_field && (i_tok.field == FLD_HDR) && (i_tok.mtype == MSG_BBO);
  assign lk_event = i_lk_valid && path_live_r && msg_alive;
  assign lk_last = !(i_lk.hit && init_done_r);
  assign path_cut = tok_end && path_live_r;

  ut_book_tags u_tags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_held (i_tag_held),
      .i_take (tok_bbo_hdr),
      .o_next (tag_next)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r       <= '0;
      path_live_r <= 1'b0;
    end else begin
      if (tok_bbo_hdr) begin
        tag_r       <= tag_next;
        path_live_r <= 1'b1;
      end else if ((lk_event && lk_last) || decisive || path_cut) begin
        path_live_r <= 1'b0;
      end
    end
  end

  // Message-level events one cycle after their token or result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_ingress_r <= '0;
      ev_lookup_r  <= '0;
      ev_field_r   <= '0;
    end else begin
      ev_ingress_r <= '{valid: tok_bbo_hdr, tag: tag_next, lane: '0, last: 1'b0};
      ev_lookup_r  <= '{valid: lk_event, tag: tag_r, lane: '0, last: lk_last};
      ev_field_r   <= '{valid: decisive, tag: tag_r, lane: '0, last: 1'b0};
    end
  end

  // BOOK waits until every lane of the message has resolved, so that it
  // can say whether any lane entered the pair stream. A cut ends the path
  // through the same delay.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entered_r <= 1'b0;
      for (int unsigned d = 1; d < BOOK_EV_DELAY; d++) begin
        book_ev_r[d] <= '0;
      end
      ev_book_r <= '0;
    end else begin
      if (decisive) begin
        entered_r <= lane_enter;
      end else if (lane_enter) begin
        entered_r <= 1'b1;
      end
      book_ev_r[1] <= '{valid: decisive || path_cut, tag: tag_r, cut: path_cut};
      for (int unsigned d = 2; d < BOOK_EV_DELAY; d++) begin
        book_ev_r[d] <= book_ev_r[d-1];
      end
      ev_book_r <= '{
          valid: book_ev_r[BOOK_EV_DELAY-1].valid,
          tag: book_ev_r[BOOK_EV_DELAY-1].tag,
          lane: '0,
          last: book_ev_r[BOOK_EV_DELAY-1].cut || !(entered_r || lane_enter)
      };
    end
  end

  assign o_ev_ingress = ev_ingress_r;
  assign o_ev_lookup  = ev_lookup_r;
  assign o_ev_field   = ev_field_r;
  assign o_ev_book    = ev_book_r;

  // Both tables take the same pair and flip with the same commit
  assign o_est_rd_en   = cfg_rd_en;
  assign o_est_rd_pair = cfg_rd_pair;
  assign o_est_commit  = cfg_commit;
  assign o_cmp_rd_en   = cfg_rd_en;
  assign o_cmp_rd_pair = cfg_rd_pair;
  assign o_cmp_commit  = cfg_commit;

  // Counter pulses a cycle late, from a register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_r <= '0;
    end else begin
      stat_r[0] <= decisive && !bbo_good;
      stat_r[1] <= drop;
    end
  end

  assign o_init_done = init_done_r;
  assign o_stat = stat_r;

`ifndef SYNTHESIS
  // Weight of the quantities in the registers, by the steps of the
  // estimator specification, to check that the pipeline's weight belongs to
  // the message at its ask price
  function automatic weight_t weight_of(bbo_qty_t bid_qty, bbo_qty_t ask_qty);
    longint sum;
    longint diff;
    longint norm_sum;
    longint norm_diff;
    longint rounded;
    int position;
    position = 0;
    for (int b = 0; b < BBO_QTY_W; b++) begin
      if (bid_qty[b] || ask_qty[b]) position = b;
    end
    sum  = longint'(bid_qty) + longint'(ask_qty);
    diff = longint'(bid_qty) - longint'(ask_qty);
    if (position >= 12) begin
      norm_sum  = sum >> (position - 12);
      norm_diff = diff >>> (position - 12);
    end else begin
      norm_sum  = sum << (12 - position);
      norm_diff = diff << (12 - position);
    end
    rounded = (norm_diff * longint'(ut_book_recip_pkg::recip(11'(norm_sum >> 3))) + 8192) >>> 14;
    if (rounded > 4096) rounded = 4096;
    if (rounded < -4096) rounded = -4096;
    return weight_t'(rounded);
  endfunction

  a_weight_of_message :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (decisive && bbo_good) |-> (weight == weight_of(
      bid_qty_r, ask_qty_r
  )))
  else $error("ut_book: weight at the ask price is not that of the message's quantities");

  a_fetch_slot_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decisive |-> (bbo_slot_r == fetch_slot_r))
  else $error("ut_book: ask price of another slot than the fetched one");

  a_result_before_ask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tok_field && (i_tok.mtype == MSG_BBO) && (i_tok.field == FLD_BBO_ASK_PX)) |-> !lk_pending_r)
  else $error("ut_book: ask price before the lookup result");

  a_leg_reads_done_before_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_leg_commit |-> !leg_pick)
  else $error("ut_book: leg read in the commit cycle");

  a_leg_read_after_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cancel |=> !leg_pick)
  else $error("ut_book: leg read after the frame end that cut its message");

  // The flags take a frame end or loss at the end of the cycle after
  // ctl_valid_r, so a leg read in that cycle would be checked against them
  a_leg_checks_before_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ctl_valid_r && (ctl_kind_r inside {TOK_FRAME_END, TOK_LOSS})) |=> !leg_pick)
  else $error("ut_book: leg check after a frame end or loss reached the flags");

  a_flags_before_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch |-> !(tok_end || tok_loss || (ctl_valid_r && (ctl_kind_r inside {TOK_FRAME_END, TOK_LOSS}))))
  else $error("ut_book: fetch before a frame end or loss reached the flags");

  a_own_status_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      leg_back_r |-> (own_open_r == (rd_state[RD_OWN] == TRD_OPEN)))
  else $error("ut_book: status of the updated slot changed during its leg checks");

  a_soft_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) soft_data_r |-> i_bk_rd_valid)
  else $error("ut_book: book read request dropped before done");

  a_path_ended_before_next_bbo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tok_bbo_hdr |-> !path_live_r)
  else $error("ut_book: BBO header while the previous BBO's path is live");

  a_lanes_resolved_at_book_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ev_book.valid |-> !issue_pending)
  else $error("ut_book: BOOK event before every lane resolved");

  a_status_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      status_apply |-> !(status_slot_valid_r && status_state_valid_r))
  else $error("ut_book: status applied twice");
`endif

endmodule
