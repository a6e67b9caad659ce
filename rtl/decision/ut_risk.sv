// Pre-trade risk and the kill switch. A decision starts at most every second
// cycle, reads both legs' positions from two RAM copies and the limits one
// leg a cycle, and leaves two cycles later as a pass on o_dec or a reject on
// o_rej. Every position-store write goes through one write port that all
// readers watch, so a passed decision's reservations, fills, releases and
// software reloads never overwrite one another. The token buckets are in
// ut_risk_buckets and the running totals in ut_risk_totals.
module ut_risk
  import ut_pkg::*;
  import ut_decision_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 8,
    parameter int unsigned QUEUE_RESERVE = 2,
    parameter int unsigned POS_DEPTH = 4,
    parameter int unsigned REJ_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Decisions from the FSM
    input logic i_dec_valid,
    input dec_t i_dec,

    // Configuration
    output logic             o_lim_rd_en,
    output slot_t            o_lim_rd_slot,
    input  inst_limit_t      i_lim_rd_data,
    output logic             o_bkt_rd_en,
    output pair_t            o_bkt_rd_pair,
    input  bucket_cfg_t      i_bkt_rd_data,
    input  risk_global_cfg_t i_gcfg,
    output logic             o_risk_commit,

    // Passed decisions and tokens to the builder
    output logic o_dec_valid,
    output dec_t o_dec,

    // Rejects to the FSM
    output logic      o_rej_valid,
    output risk_rej_t o_rej,

    // Position updates from the FSM
    input  logic     i_pos_valid,
    output logic     o_pos_ready,
    input  pos_upd_t i_pos,

    // Kill switch
    input  logic i_kill_set,
    input  logic i_kill_clr,
    input  logic i_kill_req,
    output logic o_kill,

    // Software access
    input  logic                  i_pos_rd_valid,
    input  slot_t                 i_pos_rd_slot,
    output logic                  o_pos_rd_done,
    output pos_view_t             o_pos_rd_data,
    input  logic                  i_pos_wr_valid,
    input  slot_t                 i_pos_wr_slot,
    input  pos_t                  i_pos_wr_data,
    output logic                  o_pos_wr_done,
    output logic      [POS_W-1:0] o_gross,
    output logic                  o_init_done,

    // Stage event
    output stage_ev_t o_ev_risk
);

  localparam int unsigned QCOUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned CHK_W = POS_W + 4;
  localparam int unsigned GROSS_W = POS_W + SLOT_W;
  localparam int unsigned OPEN_W = QTY_W + SLOT_W + 2;
  localparam int unsigned BAND_W = PRICE_W + 3;

  function automatic logic is_entry(action_e act);
    return act == ACT_ENTER_LONG || act == ACT_ENTER_SHORT;
  endfunction

  // Leg exposure against its limit: buys count up, sells count down
  function automatic logic signed [CHK_W-1:0] exposure(pos_view_t rec, side_e side,
                                                       logic [QTY_W:0] need);
    if (side == SIDE_BUY) begin
      return CHK_W'(rec.position) + CHK_W'(rec.open_buy) + CHK_W'(need);
    end
    return CHK_W'(rec.position) - CHK_W'(rec.open_sell) - CHK_W'(need);
  endfunction

  function automatic logic over_limit(logic signed [CHK_W-1:0] sum, side_e side,
                                      inst_limit_t limit);
    logic signed [CHK_W-1:0] lim;
    lim = CHK_W'(limit);
    return (side == SIDE_BUY) ? (sum > lim) : (sum < -lim);
  endfunction

  function automatic logic out_of_band(price_t price, mid_t mid, logic [PRICE_W-1:0] band);
    logic signed [BAND_W-1:0] diff;
    logic signed [BAND_W-1:0] limit;
    diff  = (BAND_W'(price) <<< 1) - BAND_W'(mid);
    limit = BAND_W'({1'b0, band, 1'b0});
    return (diff > limit) || (diff < -limit);
  endfunction

  function automatic pos_view_t reserve(pos_view_t rec, side_e side, qty_t qty);
    pos_view_t next;
    next = rec;
    if (side == SIDE_BUY) next.open_buy = rec.open_buy + qty;
    else next.open_sell = rec.open_sell + qty;
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // Initialisation walk, time and kill switch
  // ---------------------------------------------------------------------------
  logic [SLOT_W:0] walk_r;
  logic init_done;
  logic [TIME_W-1:0] now_r;
  logic kill_r;
  logic acct_err_r;

  assign init_done = walk_r[SLOT_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r <= '0;
      now_r  <= '0;
      kill_r <= 1'b1;
    end else begin
      if (!init_done) walk_r <= walk_r + 1'b1;
      now_r <= now_r + 1'b1;
      if (i_kill_set || i_kill_req || acct_err_r) kill_r <= 1'b1;
      else if (i_kill_clr) kill_r <= 1'b0;
    end
  end

  assign o_kill = kill_r;
  assign o_init_done = init_done;

  // ---------------------------------------------------------------------------
  // Input queue and start
  // ---------------------------------------------------------------------------
  logic q_full;
  logic q_empty;
  logic q_push;
  logic q_pop;
  dec_t q_head;
  logic [QCOUNT_W-1:0] q_count;
  dec_t head;
  logic head_valid;
  logic start_dec;
  logic start_tok;
  logic queue_rej;
  logic s1_dec_r;
  logic undo_block;

  assign head_valid = !q_empty || i_dec_valid;
  assign head = q_empty ? i_dec : q_head;
  assign start_dec = head_valid && head.kind == DK_DEC && !s1_dec_r && !undo_block;
  assign start_tok = head_valid && head.kind != DK_DEC && !undo_block;
  assign q_pop = !q_empty && (start_dec || start_tok);
  assign queue_rej = i_dec_valid && i_dec.kind == DK_DEC && !q_empty &&
                     q_count >= QCOUNT_W'(QUEUE_DEPTH - QUEUE_RESERVE);
  assign q_push = i_dec_valid && !(q_empty && (start_dec || start_tok)) && !queue_rej;

  ut_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(dec_t))
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (q_push),
      .i_wdata(i_dec),
      .o_full (q_full),
      .i_pop  (q_pop),
      .o_rdata(q_head),
      .o_empty(q_empty),
      .o_count(q_count)
  );

  assign o_risk_commit = start_tok && head.kind == DK_COMMIT;

  // ---------------------------------------------------------------------------
  // Position store: two RAM copies and one write port
  // ---------------------------------------------------------------------------
  logic wr_en;
  slot_t wr_slot;
  pos_view_t wr_data;
  logic mem0_ren;
  slot_t mem0_raddr;
  pos_view_t mem0_rdata;
  pos_view_t mem1_rdata;

  ut_ram_1r1w #(
      .DEPTH(NUM_INSTRUMENTS),
      .WIDTH($bits(pos_view_t))
  ) u_pos_ram0 (
      .i_clk  (i_clk),
      .i_wen  (wr_en && i_rst_n),
      .i_waddr(wr_slot),
      .i_wdata(wr_data),
      .i_ren  (mem0_ren && i_rst_n),
      .i_raddr(mem0_raddr),
      .o_rdata(mem0_rdata)
  );

  ut_ram_1r1w #(
      .DEPTH(NUM_INSTRUMENTS),
      .WIDTH($bits(pos_view_t))
  ) u_pos_ram1 (
      .i_clk  (i_clk),
      .i_wen  (wr_en && i_rst_n),
      .i_waddr(wr_slot),
      .i_wdata(wr_data),
      .i_ren  (start_dec && i_rst_n),
      .i_raddr(head.leg[1].slot),
      .o_rdata(mem1_rdata)
  );

  // ---------------------------------------------------------------------------
  // S1: leg exposures, size, band and gross
  // ---------------------------------------------------------------------------
  logic s1_valid_r;
  dec_t s1_r;
  logic s1_snoop_a_r;
  logic s1_snoop_b_r;
  pos_view_t s1_snoop_data_a_r;
  pos_view_t s1_snoop_data_b_r;
  logic [GROSS_W-1:0] gross_r;
  logic [OPEN_W-1:0] open_total_r;
  logic s3_resv_r;
  logic [OPEN_W-1:0] s3_qty_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_dec_r   <= 1'b0;
    end else begin
      s1_valid_r <= start_dec || start_tok;
      s1_dec_r   <= start_dec;
    end
  end

  // The quantities each check adds are summed in the start cycle, so that
  // S1 adds only the position and open quantity read from the store
  logic [QTY_W:0] s1_need_b_r;
  logic [OPEN_W-1:0] s1_qty_sum_r;

  always_ff @(posedge i_clk) begin
    s1_r <= head;
    s1_need_b_r <= (QTY_W + 1)'(head.leg[1].qty) +
        ((head.leg[0].slot == head.leg[1].slot && head.leg[0].side == head.leg[1].side) ?
         (QTY_W + 1)'(head.leg[0].qty) : '0);
    s1_qty_sum_r <= OPEN_W'(head.leg[0].qty) + OPEN_W'(head.leg[1].qty);
    s1_snoop_a_r <= wr_en && wr_slot == head.leg[0].slot;
    s1_snoop_b_r <= wr_en && wr_slot == head.leg[1].slot;
    s1_snoop_data_a_r <= wr_data;
    s1_snoop_data_b_r <= wr_data;
  end

  assign o_lim_rd_en   = start_dec || s1_dec_r;
  assign o_lim_rd_slot = s1_dec_r ? s1_r.leg[1].slot : head.leg[0].slot;
  assign o_bkt_rd_en   = start_dec;
  assign o_bkt_rd_pair = head.pair;

  pos_view_t rec_a1;
  pos_view_t rec_b1;
  logic s1_wr_en;
  slot_t s1_wr_slot;
  pos_view_t s1_wr_data;
  logic entry1;
  logic fail_kill1;
  logic fail_size1;
  logic fail_band1;
  logic signed [CHK_W-1:0] exposure_a1;
  logic fail_gross1;
  logic signed [CHK_W-1:0] exposure_b1;
  logic [GROSS_W+2:0] gross_sum1;

  always_comb begin
    rec_a1 = s1_snoop_a_r ? s1_snoop_data_a_r : mem0_rdata;
    rec_b1 = s1_snoop_b_r ? s1_snoop_data_b_r : mem1_rdata;
    if (s1_wr_en && s1_wr_slot == s1_r.leg[0].slot) rec_a1 = s1_wr_data;
    if (s1_wr_en && s1_wr_slot == s1_r.leg[1].slot) rec_b1 = s1_wr_data;

    entry1 = is_entry(s1_r.action);
    fail_kill1 = kill_r || !init_done;
    fail_size1 = s1_r.leg[0].qty > i_gcfg.max_qty || s1_r.leg[1].qty > i_gcfg.max_qty ||
                 (entry1 && (s1_r.leg[0].qty == '0 || s1_r.leg[1].qty == '0));
    fail_band1 = out_of_band(s1_r.leg[0].price, s1_r.leg[0].mid, i_gcfg.band) ||
        out_of_band(s1_r.leg[1].price, s1_r.leg[1].mid, i_gcfg.band);
    exposure_a1 = exposure(rec_a1, s1_r.leg[0].side, (QTY_W + 1)'(s1_r.leg[0].qty));
    exposure_b1 = exposure(rec_b1, s1_r.leg[1].side, s1_need_b_r);
    gross_sum1 = (GROSS_W + 3)'(gross_r) + (GROSS_W + 3)'(open_total_r) +
                 (GROSS_W + 3)'(s3_resv_r ? s3_qty_sum_r : '0) + (GROSS_W + 3)'(s1_qty_sum_r);
    fail_gross1 = entry1 && gross_sum1 > (GROSS_W + 3)'(i_gcfg.gross_limit);
  end

  // ---------------------------------------------------------------------------
  // S2: position limits, buckets, result
  // ---------------------------------------------------------------------------
  logic s2_valid_r;
  logic s2_dec_r;
  dec_t s2_r;
  logic s2_entry_r;
  logic s2_fail_kill_r;
  logic s2_fail_size_r;
  logic s2_fail_band_r;
  logic signed [CHK_W-1:0] s2_exposure_a_r;
  inst_limit_t s2_limit_a_r;
  logic [OPEN_W-1:0] s2_qty_sum_r;
  logic s2_fail_gross_r;
  logic signed [CHK_W-1:0] s2_exposure_b_r;
  pos_view_t s2_rec_a_r;
  pos_view_t s2_rec_b_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_dec_r   <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_dec_r   <= s1_dec_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_r <= s1_r;
    s2_entry_r <= entry1;
    s2_fail_kill_r <= fail_kill1;
    s2_fail_size_r <= fail_size1;
    s2_fail_band_r <= fail_band1;
    s2_exposure_a_r <= exposure_a1;
    s2_limit_a_r <= i_lim_rd_data;
    s2_qty_sum_r <= s1_qty_sum_r;
    s2_fail_gross_r <= fail_gross1;
    s2_exposure_b_r <= exposure_b1;
    s2_rec_a_r <= rec_a1;
    s2_rec_b_r <= rec_b1;
  end

  // Token buckets, compared in S2
  logic bucket_fail_global;
  logic bucket_fail_pair;

  logic fail_pos_a2;
  logic fail_pos_b2;
  logic fail_rate_global2;
  logic fail_rate_pair2;
  reject_e reason2;
  logic pass2;
  logic reject2;

  always_comb begin
    fail_pos_a2 = s2_entry_r && over_limit(s2_exposure_a_r, s2_r.leg[0].side, s2_limit_a_r);
    fail_pos_b2 = s2_entry_r && over_limit(s2_exposure_b_r, s2_r.leg[1].side, i_lim_rd_data);
    fail_rate_global2 = s2_entry_r && bucket_fail_global;
    fail_rate_pair2 = s2_entry_r && bucket_fail_pair;
    if (s2_fail_kill_r) reason2 = REJ_KILL;
    else if (s2_fail_size_r) reason2 = REJ_SIZE;
    else if (s2_fail_band_r) reason2 = REJ_BAND;
    else if (fail_pos_a2 || fail_pos_b2) reason2 = REJ_POSITION;
    else if (s2_fail_gross_r) reason2 = REJ_GROSS;
    else if (fail_rate_global2) reason2 = REJ_RATE_GLOBAL;
    else if (fail_rate_pair2) reason2 = REJ_RATE_PAIR;
    else reason2 = REJ_NONE;
    pass2   = s2_dec_r && reason2 == REJ_NONE;
    reject2 = s2_dec_r && reason2 != REJ_NONE;
  end

  ut_risk_buckets u_buckets (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init_done  (init_done),
      .i_walk       (walk_r[PAIR_W:0]),
      .i_now        (now_r),
      .i_start      (start_dec),
      .i_start_pair (head.pair),
      .i_global     (i_gcfg.bucket),
      .i_pair       (i_bkt_rd_data),
      .i_take       (pass2 && s2_entry_r),
      .i_take_pair  (s2_r.pair),
      .o_fail_global(bucket_fail_global),
      .o_fail_pair  (bucket_fail_pair)
  );

  assign o_dec_valid = s2_valid_r && (!s2_dec_r || pass2);
  assign o_dec = s2_r;

  // Rejects, queue rejects waiting while a checked decision is rejected
  logic rq_empty;
  logic rq_full;
  risk_rej_t rq_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(REJ_DEPTH+1)-1:0] rq_count;
  logic [$clog2(POS_DEPTH+1)-1:0] pq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  risk_rej_t queue_rej_rec;
  logic rq_pop;

  assign queue_rej_rec = '{
          order_id: i_dec.order_id,
          pair: i_dec.pair,
          reason: REJ_RISK_QUEUE,
          info: '{trace: i_dec.trace, epoch: i_dec.epoch, action: i_dec.action}
      };

  ut_fifo #(
      .DEPTH(REJ_DEPTH),
      .WIDTH($bits(risk_rej_t))
  ) u_rej_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (queue_rej),
      .i_wdata(queue_rej_rec),
      .o_full (rq_full),
      .i_pop  (rq_pop),
      .o_rdata(rq_head),
      .o_empty(rq_empty),
      .o_count(rq_count)
  );

  // Queue rejects leave in cycles with no checked result, so that risk
  // raises at most one event a cycle
  assign rq_pop = !s2_dec_r && !rq_empty;
  assign o_rej_valid = reject2 || rq_pop;
  assign o_rej = reject2 ?
      '{
          order_id: s2_r.order_id,
          pair: s2_r.pair,
          reason: reason2,
          info: '{trace: s2_r.trace, epoch: s2_r.epoch, action: s2_r.action}
      }
      : rq_head;

  // Every result raises RISK a cycle later; a reject ends the trigger's path
  stage_ev_t ev_risk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_risk_r <= '0;
    end else begin
      ev_risk_r <= '{
          valid: s2_dec_r || rq_pop,
          tag: s2_dec_r ? s2_r.trace.tag : rq_head.info.trace.tag,
          lane: s2_dec_r ? s2_r.trace.lane : rq_head.info.trace.lane,
          last: !pass2
      };
    end
  end

  assign o_ev_risk = ev_risk_r;

  // Leg b reservation in the cycle after the result
  slot_t s3_slot_r;
  side_e s3_side_r;
  qty_t s3_qty_r;
  pos_view_t s3_rec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_resv_r <= 1'b0;
    end else begin
      s3_resv_r <= pass2;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_slot_r <= s2_r.leg[1].slot;
    s3_side_r <= s2_r.leg[1].side;
    s3_qty_r <= s2_r.leg[1].qty;
    s3_rec_r <= (wr_en && wr_slot == s2_r.leg[1].slot) ? wr_data : s2_rec_b_r;
    s3_qty_sum_r <= s2_qty_sum_r;
  end

  // ---------------------------------------------------------------------------
  // Update engine: position updates, software reads and reloads
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    OP_UPDATE = 2'd0,
    OP_READ   = 2'd1,
    OP_WRITE  = 2'd2
  } op_e;

  logic pq_empty;
  logic pq_full;
  logic pq_pop;
  pos_upd_t pq_head;
  logic undo_go;
  logic undo_walk;
  pos_upd_t undo_upd;

  ut_fifo #(
      .DEPTH(POS_DEPTH),
      .WIDTH($bits(pos_upd_t))
  ) u_pos_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_pos_valid && o_pos_ready),
      .i_wdata(i_pos),
      .o_full (pq_full),
      .i_pop  (pq_pop),
      .o_rdata(pq_head),
      .o_empty(pq_empty),
      .o_count(pq_count)
  );

  assign o_pos_ready = !pq_full;

  logic e1_valid_r;
  op_e e1_op_r;
  slot_t e1_slot_r;
  // The slot travels in e1_slot_r
  /* verilator lint_off UNUSEDSIGNAL */
  pos_upd_t e1_upd_r;
  /* verilator lint_on UNUSEDSIGNAL */
  pos_t e1_value_r;
  logic e1_have_r;
  pos_view_t e1_rec_r;
  logic rd_busy_r;
  logic wr_busy_r;
  logic eng_start;
  op_e eng_op;
  slot_t eng_slot;

  // While a bad frame's reservations are taken back the pipe is empty and
  // the write port free, so the engine starts a release in every cycle
  always_comb begin
    eng_start = init_done && !start_dec && (undo_go ? (!e1_valid_r || undo_walk) :
        (!e1_valid_r && !undo_block &&
         ((i_pos_wr_valid && !wr_busy_r) || (i_pos_rd_valid && !rd_busy_r) || !pq_empty)));
    if (undo_go) begin
      eng_op   = OP_UPDATE;
      eng_slot = undo_upd.slot;
    end else if (i_pos_wr_valid && !wr_busy_r) begin
      eng_op   = OP_WRITE;
      eng_slot = i_pos_wr_slot;
    end else if (i_pos_rd_valid && !rd_busy_r) begin
      eng_op   = OP_READ;
      eng_slot = i_pos_rd_slot;
    end else begin
      eng_op   = OP_UPDATE;
      eng_slot = pq_head.slot;
    end
  end

  assign pq_pop = eng_start && eng_op == OP_UPDATE && !undo_go;
  assign mem0_ren = start_dec || eng_start;
  assign mem0_raddr = start_dec ? head.leg[0].slot : eng_slot;

  // The engine writes only in cycles that no reservation needs. It also
  // skips the result cycle of a rejected decision, because testing for a pass
  // there would put the limit compare in front of the write port.
  pos_view_t e1_rec;
  pos_view_t e1_next;
  logic e1_port_free;
  logic e1_write;
  logic e1_done;
  qty_t e1_amount;
  qty_t e1_open;
  logic e1_short;

  always_comb begin
    e1_rec = e1_have_r ? e1_rec_r : mem0_rdata;
    e1_port_free = !s3_resv_r && !s2_dec_r;
    e1_next = e1_rec;
    e1_amount = e1_upd_r.fill_qty + e1_upd_r.release_qty;
    e1_open = (e1_upd_r.side == SIDE_BUY) ? e1_rec.open_buy : e1_rec.open_sell;
    e1_short = e1_op_r == OP_UPDATE && e1_amount > e1_open;
    if (e1_op_r == OP_WRITE) begin
      e1_next.position = e1_value_r;
    end else if (e1_upd_r.side == SIDE_BUY) begin
      e1_next.position = e1_rec.position + POS_W'(e1_upd_r.fill_qty);
      e1_next.open_buy = e1_short ? '0 : e1_rec.open_buy - e1_amount;
    end else begin
      e1_next.position  = e1_rec.position - POS_W'(e1_upd_r.fill_qty);
      e1_next.open_sell = e1_short ? '0 : e1_rec.open_sell - e1_amount;
    end
    e1_write = e1_valid_r && e1_op_r != OP_READ && e1_port_free;
    e1_done  = e1_valid_r && (e1_op_r == OP_READ || e1_port_free);
  end

  // Write port
  always_comb begin
    wr_en   = 1'b0;
    wr_slot = '0;
    wr_data = '0;
    if (!init_done) begin
      wr_en   = 1'b1;
      wr_slot = walk_r[SLOT_W-1:0];
    end else if (s3_resv_r) begin
      wr_en   = 1'b1;
      wr_slot = s3_slot_r;
      wr_data = reserve(s3_rec_r, s3_side_r, s3_qty_r);
    end else if (pass2) begin
      wr_en   = 1'b1;
      wr_slot = s2_r.leg[0].slot;
      wr_data = reserve(s2_rec_a_r, s2_r.leg[0].side, s2_r.leg[0].qty);
    end else if (e1_write) begin
      wr_en   = 1'b1;
      wr_slot = e1_slot_r;
      wr_data = e1_next;
    end
  end

  // While a decision is in S1 no decision is in S2, so the write port can
  // only carry a leg b reservation or an engine write. Snooping this narrower
  // view keeps the leg b limit compare out of the S1 paths.
  always_comb begin
    s1_wr_en   = !init_done || s3_resv_r || (e1_valid_r && e1_op_r != OP_READ);
    s1_wr_slot = s3_resv_r ? s3_slot_r : e1_slot_r;
    s1_wr_data = s3_resv_r ? reserve(s3_rec_r, s3_side_r, s3_qty_r) : e1_next;
    if (!init_done) begin
      s1_wr_slot = walk_r[SLOT_W-1:0];
      s1_wr_data = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e1_valid_r <= 1'b0;
    end else if (eng_start) begin
      e1_valid_r <= 1'b1;
    end else if (e1_done) begin
      e1_valid_r <= 1'b0;
    end
  end

  // The record read for the engine is replaced by every later write to its slot
  always_ff @(posedge i_clk) begin
    if (eng_start) begin
      e1_op_r   <= eng_op;
      e1_slot_r <= eng_slot;
      if (undo_go) e1_upd_r <= undo_upd;
      else e1_upd_r <= (eng_op == OP_UPDATE) ? pq_head : '0;
      e1_value_r <= i_pos_wr_data;
      e1_have_r  <= wr_en && wr_slot == eng_slot;
      e1_rec_r   <= wr_data;
    end else if (e1_valid_r) begin
      e1_have_r <= 1'b1;
      e1_rec_r  <= (wr_en && !e1_write && wr_slot == e1_slot_r) ? wr_data : e1_rec;
    end
  end

  // Software handshakes
  logic rd_done_r;
  logic wr_done_r;
  pos_view_t rd_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r <= 1'b0;
      wr_busy_r <= 1'b0;
      rd_done_r <= 1'b0;
      wr_done_r <= 1'b0;
    end else begin
      rd_done_r <= e1_done && e1_op_r == OP_READ;
      wr_done_r <= e1_done && e1_op_r == OP_WRITE;
      if (eng_start && eng_op == OP_READ) rd_busy_r <= 1'b1;
      else if (rd_done_r) rd_busy_r <= 1'b0;
      if (eng_start && eng_op == OP_WRITE) wr_busy_r <= 1'b1;
      else if (wr_done_r) wr_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (e1_done && e1_op_r == OP_READ) begin
      rd_data_r <= (wr_en && wr_slot == e1_slot_r) ? wr_data : e1_rec;
    end
  end

  assign o_pos_rd_done = rd_done_r;
  assign o_pos_rd_data = rd_data_r;
  assign o_pos_wr_done = wr_done_r;

  // ---------------------------------------------------------------------------
  // Reservations of a frame that ends bad
  // ---------------------------------------------------------------------------
  logic  good_end2;
  logic  bad_start;
  resv_t pass_resv;

  always_comb begin
    pass_resv.a.slot = s2_r.leg[0].slot;
    pass_resv.a.side = s2_r.leg[0].side;
    pass_resv.a.qty  = s2_r.leg[0].qty;
    pass_resv.b.slot = s2_r.leg[1].slot;
    pass_resv.b.side = s2_r.leg[1].side;
    pass_resv.b.qty  = s2_r.leg[1].qty;
  end

  assign good_end2 = s2_valid_r && !s2_dec_r && s2_r.kind == DK_FRAME_END && s2_r.fend.good;
  assign bad_start = start_tok && head.kind == DK_FRAME_END && !head.fend.good;

  ut_risk_undo u_undo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_pass(pass2),
      .i_pass_resv   (pass_resv),
      .i_good_end(good_end2),
      .i_bad_start(bad_start),
      .i_dec_busy(s1_dec_r || s2_dec_r),
      .i_pipe_busy(s1_valid_r || s2_valid_r || s3_resv_r),
      .i_engine_idle(!e1_valid_r),
      .i_engine_wrote(e1_write),
      .o_go(undo_go),
      .o_upd(undo_upd),
      .i_take(eng_start && undo_go),
      .o_block(undo_block),
      .o_walk(undo_walk)
  );

  // ---------------------------------------------------------------------------
  // Gross position and total open quantity
  // ---------------------------------------------------------------------------
  ut_risk_totals #(
      .GROSS_W(GROSS_W),
      .OPEN_W (OPEN_W)
  ) u_totals (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_init_done (init_done),
      .i_write     (e1_write),
      .i_update    (e1_op_r == OP_UPDATE),
      .i_short     (e1_short),
      .i_old_pos   (e1_rec.position),
      .i_new_pos   (e1_next.position),
      .i_amount    (e1_amount),
      .i_open      (e1_open),
      .i_resv      (s3_resv_r),
      .i_resv_qty  (s3_qty_sum_r),
      .o_gross     (gross_r),
      .o_open_total(open_total_r),
      .o_acct_err  (acct_err_r)
  );

  assign o_gross = (gross_r > GROSS_W'({POS_W{1'b1}})) ? '1 : gross_r[POS_W-1:0];

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q_push |-> !q_full || q_pop)
  else $error("ut_risk: input queue overflow");

  a_rej_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_rej |-> !rq_full)
  else $error("ut_risk: reject queue overflow");

  a_start_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_dec |=> !start_dec)
  else $error("ut_risk: decisions started in consecutive cycles");

  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s3_resv_r && pass2))
  else $error("ut_risk: two reservations in one cycle");

  a_s1_snoop_view :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s1_dec_r |-> !pass2 && s1_wr_en == wr_en &&
                   (!wr_en || (s1_wr_slot == wr_slot && s1_wr_data == wr_data)))
  else $error("ut_risk: S1 write view differs from the write port");

  a_engine_back_to_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eng_start && e1_valid_r |-> e1_done && undo_go)
  else $error("ut_risk: engine restarted before its write");

  a_pass_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass2 |-> init_done)
  else $error("ut_risk: decision passed during the walk");

  a_no_open_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pass2 |-> 32'(s2_rec_a_r.open_buy) + 32'(s2_r.leg[0].qty) < (32'd1 << QTY_W) &&
                   32'(s2_rec_a_r.open_sell) + 32'(s2_r.leg[0].qty) < (32'd1 << QTY_W))
  else $error("ut_risk: open quantity overflow");

  a_pos_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rd_busy_r && !rd_done_r |-> i_pos_rd_valid)
  else $error("ut_risk: software read dropped before done");
`endif

endmodule
