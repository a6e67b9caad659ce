// Pre-trade risk and the kill switch. A decision starts at most every second
// cycle and reads both legs' positions from two RAM copies. S1 runs every
// check against the limits, bucket values and global values that came with
// the decision, and the pass or reject leaves from registers in the next
// cycle. Every position-store write goes through one write port that all
// readers watch, so reservations, fills, releases and software reloads never
// overwrite one another. Position updates and software access go through
// ut_risk_engine, and a bad frame's reservations are taken back in one cycle
// by ut_risk_undo. The token buckets are in ut_risk_buckets and the running
// totals in ut_risk_totals.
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

    // Commit in force
    output logic o_risk_commit,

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
  localparam int unsigned DEC_W = $bits(dec_t);
  localparam int unsigned DEC_LO_W = DEC_W / 2;
  localparam int unsigned CHK_W = POS_W + 4;
  localparam int unsigned GROSS_W = POS_W + SLOT_W;
  localparam int unsigned OPEN_W = QTY_W + SLOT_W + 2;
  localparam int unsigned BAND_W = PRICE_W + 3;

  function automatic logic is_entry(action_e act);
    return act == ACT_ENTER_LONG || act == ACT_ENTER_SHORT;
  endfunction

  // Leg exposure against its limit: buys count up, sells count down. The
  // open quantity of a voided frame is no longer exposure. Leg b's check also
  // counts leg a's quantity when both legs name one slot and side.
  function automatic logic over_limit(pos_rec_t rec, logic voided, side_e side, qty_t need,
                                      qty_t other, inst_limit_t limit);
    logic signed [CHK_W-1:0] sum;
    logic signed [CHK_W-1:0] lim;
    lim = CHK_W'(limit);
    if (side == SIDE_BUY) begin
      sum = CHK_W'(rec.view.position) + CHK_W'(rec.view.open_buy) -
          (voided ? CHK_W'(rec.frame_buy) : '0) + CHK_W'(need) + CHK_W'(other);
      return sum > lim;
    end
    sum = CHK_W'(rec.view.position) - CHK_W'(rec.view.open_sell) +
        (voided ? CHK_W'(rec.frame_sell) : '0) - CHK_W'(need) - CHK_W'(other);
    return sum < -lim;
  endfunction

  function automatic logic out_of_band(price_t price, mid_t mid, logic [PRICE_W-1:0] band);
    logic signed [BAND_W-1:0] diff;
    logic signed [BAND_W-1:0] limit;
    diff  = (BAND_W'(price) <<< 1) - BAND_W'(mid);
    limit = BAND_W'({1'b0, band, 1'b0});
    return (diff > limit) || (diff < -limit);
  endfunction

  // A record with reservations added, on the open quantities and on the open
  // frame's own
  function automatic pos_rec_t reserve(pos_rec_t rec, logic voided, logic in_frame, qty_t add_buy,
                                       qty_t add_sell);
    pos_rec_t next;
    next = settled(rec, voided);
    next.view.open_buy = next.view.open_buy + add_buy;
    next.view.open_sell = next.view.open_sell + add_sell;
    next.frame_buy = (in_frame ? rec.frame_buy : '0) + add_buy;
    next.frame_sell = (in_frame ? rec.frame_sell : '0) + add_sell;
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
  logic q_full_hi;
  logic q_empty;
  logic q_empty_hi;
  logic q_push;
  logic q_pop;
  logic [DEC_W-1:0] q_head_bits;
  logic [QCOUNT_W-1:0] q_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QCOUNT_W-1:0] q_count_hi;
  /* verilator lint_on UNUSEDSIGNAL */
  dec_t q_head;
  dec_t head;
  logic head_valid;
  logic start_dec;
  logic start_tok;
  logic queue_rej;
  logic s1_dec_r;
  logic s1_commit_r;

  assign head_valid = !q_empty || i_dec_valid;
  assign head = q_empty ? i_dec : q_head;
  assign start_dec = head_valid && head.kind == DK_DEC && !s1_dec_r;
  assign start_tok = head_valid && head.kind != DK_DEC;
  assign q_pop = !q_empty && (start_dec || start_tok);
  assign queue_rej = i_dec_valid && i_dec.kind == DK_DEC && !q_empty &&
                     q_count >= QCOUNT_W'(QUEUE_DEPTH - QUEUE_RESERVE);
  assign q_push = i_dec_valid && !(q_empty && (start_dec || start_tok)) && !queue_rej;
  assign q_head = dec_t'(q_head_bits);

  // The queue is kept in two halves, each under the size that synthesis
  // still builds from flops
  ut_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(DEC_LO_W)
  ) u_queue_lo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (q_push),
      .i_wdata(i_dec[DEC_LO_W-1:0]),
      .o_full (q_full),
      .i_pop  (q_pop),
      .o_rdata(q_head_bits[DEC_LO_W-1:0]),
      .o_empty(q_empty),
      .o_count(q_count)
  );

  ut_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(DEC_W - DEC_LO_W)
  ) u_queue_hi (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (q_push),
      .i_wdata(i_dec[DEC_W-1:DEC_LO_W]),
      .o_full (q_full_hi),
      .i_pop  (q_pop),
      .o_rdata(q_head_bits[DEC_W-1:DEC_LO_W]),
      .o_empty(q_empty_hi),
      .o_count(q_count_hi)
  );

  // ---------------------------------------------------------------------------
  // Position store: two RAM copies and one write port
  // ---------------------------------------------------------------------------
  logic wr_en;
  logic wr_resv;
  slot_t wr_slot;
  pos_rec_t wr_data;
  logic mem0_ren;
  slot_t mem0_raddr;
  pos_rec_t mem0_rdata;
  pos_rec_t mem1_rdata;

  ut_ram_1r1w #(
      .DEPTH(NUM_INSTRUMENTS),
      .WIDTH($bits(pos_rec_t))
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
      .WIDTH($bits(pos_rec_t))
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
  // S1: every check, and both legs' records as a pass would write them
  // ---------------------------------------------------------------------------
  logic s1_valid_r;
  dec_t s1_r;
  logic s1_same_slot_r;
  logic s1_same_side_r;
  logic s1_snoop_a_r;
  logic s1_snoop_b_r;
  pos_rec_t s1_snoop_data_a_r;
  pos_rec_t s1_snoop_data_b_r;
  logic [1:0] s1_hit_resv_r;
  logic [1:0] s1_hit_eng_r;
  slot_t eng_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r  <= 1'b0;
      s1_dec_r    <= 1'b0;
      s1_commit_r <= 1'b0;
    end else begin
      s1_valid_r  <= start_dec || start_tok;
      s1_dec_r    <= start_dec;
      s1_commit_r <= start_tok && head.kind == DK_COMMIT;
    end
  end

  assign o_risk_commit = s1_commit_r;

  always_ff @(posedge i_clk) begin
    s1_r <= head;
    s1_same_slot_r <= head.leg[0].slot == head.leg[1].slot;
    s1_same_side_r <= head.leg[0].side == head.leg[1].side;
    s1_snoop_a_r <= wr_en && wr_slot == head.leg[0].slot;
    s1_snoop_b_r <= wr_en && wr_slot == head.leg[1].slot;
    s1_snoop_data_a_r <= wr_data;
    s1_snoop_data_b_r <= wr_data;
  end

  logic s2_valid_r;
  logic s2_dec_r;
  logic s2_pass_r;
  logic s2_entry_r;
  dec_t s2_r;
  pos_rec_t s2_new_a_r;
  pos_rec_t s2_new_b_r;
  logic [OPEN_W-1:0] s2_qty_sum_r;
  logic dec_valid_r;
  logic rej_valid_r;
  risk_rej_t rej_r;

  // Write-port hits of both legs in S1, compared in the start cycle so that
  // S1 only picks one. Both writers that S1 can see hold their slot a cycle
  // ahead: the passed decision's leg b, whose reservation follows its result,
  // and the engine, which never starts in a decision's start cycle.
  always_ff @(posedge i_clk) begin
    for (int leg = 0; leg < 2; leg++) begin
      s1_hit_resv_r[leg] <= s2_r.leg[1].slot == head.leg[leg].slot;
      s1_hit_eng_r[leg]  <= eng_slot == head.leg[leg].slot;
    end
  end

  logic [1:0] s1_wr_hit;
  pos_rec_t s1_wr_data;
  logic [1:0] view_in_frame;
  logic [1:0] view_voided;
  logic signed [OPEN_W:0] check_adjust;
  logic [GROSS_W-1:0] gross_r;
  logic [OPEN_W-1:0] open_total_r;
  logic bucket_fail_global;
  logic bucket_fail_pair;

  // The global values came with the decision, in the bank of its epoch
  risk_global_cfg_t global_cfg1;

  assign global_cfg1 = s1_r.rcfg.global_cfg;

  pos_rec_t rec_a1;
  pos_rec_t rec_b1;
  logic entry1;
  qty_t other_b1;
  logic [OPEN_W-1:0] qty_sum1;
  logic [GROSS_W+2:0] gross_sum1;
  logic fail_kill1;
  logic fail_size1;
  logic fail_band1;
  logic fail_pos1;
  logic fail_gross1;
  logic fail_rate_global1;
  logic fail_rate_pair1;
  reject_e reason1;
  logic pass1;
  qty_t add_b_buy1;
  qty_t add_b_sell1;
  pos_rec_t new_a1;
  pos_rec_t new_b1;

  always_comb begin
    rec_a1 = s1_snoop_a_r ? s1_snoop_data_a_r : mem0_rdata;
    rec_b1 = s1_snoop_b_r ? s1_snoop_data_b_r : mem1_rdata;
    if (s1_wr_hit[0]) rec_a1 = s1_wr_data;
    if (s1_wr_hit[1]) rec_b1 = s1_wr_data;

    entry1 = is_entry(s1_r.action);
    other_b1 = (s1_same_slot_r && s1_same_side_r) ? s1_r.leg[0].qty : '0;
    qty_sum1 = OPEN_W'(s1_r.leg[0].qty) + OPEN_W'(s1_r.leg[1].qty);

    fail_kill1 = kill_r || !init_done;
    fail_size1 = s1_r.leg[0].qty > global_cfg1.max_qty ||
                 s1_r.leg[1].qty > global_cfg1.max_qty ||
                 (entry1 && (s1_r.leg[0].qty == '0 || s1_r.leg[1].qty == '0));
    fail_band1 = out_of_band(s1_r.leg[0].price, s1_r.leg[0].mid, global_cfg1.band) ||
        out_of_band(s1_r.leg[1].price, s1_r.leg[1].mid, global_cfg1.band);
    fail_pos1 = entry1 &&
        (over_limit(rec_a1, view_voided[0], s1_r.leg[0].side, s1_r.leg[0].qty, '0,
                    s1_r.rcfg.limit[0]) || over_limit(
         rec_b1, view_voided[1], s1_r.leg[1].side, s1_r.leg[1].qty, other_b1, s1_r.rcfg.limit[1]));
    gross_sum1 = (GROSS_W + 3)'(gross_r) + (GROSS_W + 3)'(open_total_r) +
        (GROSS_W + 3)'(check_adjust) + (GROSS_W + 3)'(qty_sum1);
    fail_gross1 = entry1 && gross_sum1 > (GROSS_W + 3)'(global_cfg1.gross_limit);
    fail_rate_global1 = entry1 && bucket_fail_global;
    fail_rate_pair1 = entry1 && bucket_fail_pair;

    if (fail_kill1) reason1 = REJ_KILL;
    else if (fail_size1) reason1 = REJ_SIZE;
    else if (fail_band1) reason1 = REJ_BAND;
    else if (fail_pos1) reason1 = REJ_POSITION;
    else if (fail_gross1) reason1 = REJ_GROSS;
    else if (fail_rate_global1) reason1 = REJ_RATE_GLOBAL;
    else if (fail_rate_pair1) reason1 = REJ_RATE_PAIR;
    else reason1 = REJ_NONE;
    pass1 = s1_dec_r && reason1 == REJ_NONE;

    // Leg b's record also carries leg a's reservation when both legs name the
    // slot, since both read the same record
    add_b_buy1 = (s1_r.leg[1].side == SIDE_BUY) ? s1_r.leg[1].qty : '0;
    add_b_sell1 = (s1_r.leg[1].side == SIDE_SELL) ? s1_r.leg[1].qty : '0;
    if (s1_same_slot_r) begin
      add_b_buy1  = add_b_buy1 + ((s1_r.leg[0].side == SIDE_BUY) ? s1_r.leg[0].qty : '0);
      add_b_sell1 = add_b_sell1 + ((s1_r.leg[0].side == SIDE_SELL) ? s1_r.leg[0].qty : '0);
    end
    new_a1 = reserve(
      rec_a1,
      view_voided[0],
      view_in_frame[0],
      (s1_r.leg[0].side == SIDE_BUY) ? s1_r.leg[0].qty : '0,
      (s1_r.leg[0].side == SIDE_SELL) ? s1_r.leg[0].qty : '0
    );
    new_b1 = reserve(rec_b1, view_voided[1], view_in_frame[1], add_b_buy1, add_b_sell1);
  end

  // Token buckets, decided in S1
  ut_risk_buckets u_buckets (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init_done  (init_done),
      .i_walk       (walk_r[PAIR_W:0]),
      .i_now        (now_r),
      .i_start      (start_dec),
      .i_start_pair (head.pair),
      .i_global     (global_cfg1.bucket),
      .i_pair       (s1_r.rcfg.bucket),
      .o_fail_global(bucket_fail_global),
      .o_fail_pair  (bucket_fail_pair),
      .i_take       (s2_pass_r && s2_entry_r),
      .i_take_pair  (s2_r.pair)
  );

  // ---------------------------------------------------------------------------
  // Results, from registers
  // ---------------------------------------------------------------------------
  // Queue rejects wait in their own queue while a checked result is due, so
  // that risk answers at most one decision a cycle
  logic rq_empty;
  logic rq_full;
  risk_rej_t rq_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(REJ_DEPTH+1)-1:0] rq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  risk_rej_t queue_rej_rec;
  logic rq_pop;
  logic rq_bypass;
  logic rq_push;

  assign queue_rej_rec = '{
          order_id: i_dec.order_id,
          pair: i_dec.pair,
          reason: REJ_RISK_QUEUE,
          info: '{
              trace: i_dec.trace,
              epoch: i_dec.epoch,
              action: i_dec.action,
              basket: i_dec.basket
          }
      };

  assign rq_pop = !s1_dec_r && !rq_empty;
  assign rq_bypass = !s1_dec_r && rq_empty && queue_rej;
  assign rq_push = queue_rej && !rq_bypass;

  ut_fifo #(
      .DEPTH(REJ_DEPTH),
      .WIDTH($bits(risk_rej_t))
  ) u_rej_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rq_push),
      .i_wdata(queue_rej_rec),
      .o_full (rq_full),
      .i_pop  (rq_pop),
      .o_rdata(rq_head),
      .o_empty(rq_empty),
      .o_count(rq_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r  <= 1'b0;
      s2_dec_r    <= 1'b0;
      s2_pass_r   <= 1'b0;
      dec_valid_r <= 1'b0;
      rej_valid_r <= 1'b0;
    end else begin
      s2_valid_r  <= s1_valid_r;
      s2_dec_r    <= s1_dec_r;
      s2_pass_r   <= pass1;
      dec_valid_r <= s1_valid_r && (!s1_dec_r || pass1);
      rej_valid_r <= (s1_dec_r && !pass1) || rq_pop || rq_bypass;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_r <= s1_r;
    s2_entry_r <= entry1;
    s2_new_a_r <= new_a1;
    s2_new_b_r <= new_b1;
    s2_qty_sum_r <= qty_sum1;
    if (s1_dec_r) begin
      rej_r <= '{
          order_id: s1_r.order_id,
          pair: s1_r.pair,
          reason: reason1,
          info: '{
              trace: s1_r.trace,
              epoch: s1_r.epoch,
              action: s1_r.action,
              basket: s1_r.basket
          }
      };
    end else begin
      rej_r <= rq_empty ? queue_rej_rec : rq_head;
    end
  end

  assign o_dec_valid = dec_valid_r;
  assign o_dec = s2_r;
  assign o_rej_valid = rej_valid_r;
  assign o_rej = rej_r;

  // Every result raises RISK a cycle later; a reject ends the trigger's path
  stage_ev_t ev_risk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_risk_r <= '0;
    end else begin
      ev_risk_r <= '{
          valid: s2_dec_r || rej_valid_r,
          tag: s2_dec_r ? s2_r.trace.tag : rej_r.info.trace.tag,
          lane: s2_dec_r ? s2_r.trace.lane : rej_r.info.trace.lane,
          last: !s2_pass_r
      };
    end
  end

  assign o_ev_risk = ev_risk_r;

  // Leg b reservation in the cycle after the result
  logic s3_resv_r;
  slot_t s3_slot_r;
  pos_rec_t s3_rec_r;
  logic [OPEN_W-1:0] s3_qty_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_resv_r <= 1'b0;
    end else begin
      s3_resv_r <= s2_pass_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_slot_r <= s2_r.leg[1].slot;
    s3_rec_r <= s2_new_b_r;
    s3_qty_sum_r <= s2_qty_sum_r;
  end

  // ---------------------------------------------------------------------------
  // Update engine: position updates, software reads and reloads
  // ---------------------------------------------------------------------------
  logic eng_read;
  slot_t eng_read_slot;
  logic eng_write;
  pos_rec_t eng_data;
  logic eng_pending;
  pos_rec_t eng_data_held;
  logic engine_voided;
  logic engine_voided_next;
  pos_rec_t resv_data;
  logic eng_update;
  logic eng_short;
  pos_t eng_old_pos;
  pos_t eng_new_pos;
  qty_t eng_amount;
  qty_t eng_open;

  ut_risk_engine #(
      .POS_DEPTH(POS_DEPTH)
  ) u_engine (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_init_done   (init_done),
      .i_pos_valid   (i_pos_valid),
      .o_pos_ready   (o_pos_ready),
      .i_pos         (i_pos),
      .i_pos_rd_valid(i_pos_rd_valid),
      .i_pos_rd_slot (i_pos_rd_slot),
      .o_pos_rd_done (o_pos_rd_done),
      .o_pos_rd_data (o_pos_rd_data),
      .i_pos_wr_valid(i_pos_wr_valid),
      .i_pos_wr_slot (i_pos_wr_slot),
      .i_pos_wr_data (i_pos_wr_data),
      .o_pos_wr_done (o_pos_wr_done),
      .i_start_dec   (start_dec),
      .o_read        (eng_read),
      .o_read_slot   (eng_read_slot),
      .i_rdata       (mem0_rdata),
      .i_port_free   (!s3_resv_r && !s2_pass_r),
      .i_wr_en       (wr_en),
      .i_wr_slot     (wr_slot),
      .i_wr_data     (wr_data),
      .o_write       (eng_write),
      .o_slot        (eng_slot),
      .o_data        (eng_data),
      .i_resv        (wr_resv),
      .i_resv_data   (resv_data),
      .i_voided      (engine_voided),
      .i_voided_next (engine_voided_next),
      .i_check       (s1_dec_r),
      .o_pending     (eng_pending),
      .o_data_held   (eng_data_held),
      .o_update      (eng_update),
      .o_short       (eng_short),
      .o_old_pos     (eng_old_pos),
      .o_new_pos     (eng_new_pos),
      .o_amount      (eng_amount),
      .o_open        (eng_open)
  );

  assign mem0_ren   = start_dec || eng_read;
  assign mem0_raddr = start_dec ? head.leg[0].slot : eng_read_slot;

  // Write port
  assign resv_data  = s3_resv_r ? s3_rec_r : s2_new_a_r;

  always_comb begin
    wr_en   = 1'b0;
    wr_resv = 1'b0;
    wr_slot = '0;
    wr_data = '0;
    if (!init_done) begin
      wr_en   = 1'b1;
      wr_slot = walk_r[SLOT_W-1:0];
    end else if (s3_resv_r || s2_pass_r) begin
      wr_en   = 1'b1;
      wr_resv = 1'b1;
      wr_slot = s3_resv_r ? s3_slot_r : s2_r.leg[0].slot;
      wr_data = resv_data;
    end else if (eng_write) begin
      wr_en   = 1'b1;
      wr_slot = eng_slot;
      wr_data = eng_data;
    end
  end

  // While a decision is in S1 no result is out, so the write port can only
  // carry the walk, a leg b reservation or an engine write. The walk's writes
  // are left out, because a decision checked during the walk is rejected for
  // KILL whatever it reads.
  always_comb begin
    for (int leg = 0; leg < 2; leg++) begin
      s1_wr_hit[leg] = s3_resv_r ? s1_hit_resv_r[leg] : eng_pending && s1_hit_eng_r[leg];
    end
    s1_wr_data = s3_resv_r ? s3_rec_r : eng_data_held;
  end

  // ---------------------------------------------------------------------------
  // Reservations of a frame that ends bad
  // ---------------------------------------------------------------------------
  // A frame end settles the open frame as it leaves risk. Every decision of
  // the frame has written both legs by then, and the first decision behind it
  // is in S1, which reads the flags as they stand after this cycle.
  logic frame_end2;

  assign frame_end2 = s2_valid_r && !s2_dec_r && s2_r.kind == DK_FRAME_END;

  ut_risk_undo u_undo (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_write             (wr_en && init_done),
      .i_resv              (wr_resv),
      .i_slot              (wr_slot),
      .i_end               (frame_end2),
      .i_end_good          (s2_r.fend.good),
      .i_start_slot        ({head.leg[1].slot, head.leg[0].slot}),
      .i_view_write        (s1_wr_hit),
      .o_view_in_frame     (view_in_frame),
      .o_view_voided       (view_voided),
      .i_engine_slot       (eng_slot),
      .o_engine_voided     (engine_voided),
      .o_engine_voided_next(engine_voided_next)
  );

  // ---------------------------------------------------------------------------
  // Gross position and total open quantity
  // ---------------------------------------------------------------------------
  ut_risk_totals #(
      .GROSS_W(GROSS_W),
      .OPEN_W (OPEN_W)
  ) u_totals (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_init_done   (init_done),
      .i_write       (eng_write),
      .i_update      (eng_update),
      .i_short       (eng_short),
      .i_old_pos     (eng_old_pos),
      .i_new_pos     (eng_new_pos),
      .i_amount      (eng_amount),
      .i_open        (eng_open),
      .i_resv        (s3_resv_r),
      .i_resv_qty    (s3_qty_sum_r),
      .i_end         (frame_end2),
      .i_end_good    (s2_r.fend.good),
      .o_gross       (gross_r),
      .o_open_total  (open_total_r),
      .o_check_adjust(check_adjust),
      .o_acct_err    (acct_err_r)
  );

  assign o_gross = (gross_r > GROSS_W'({POS_W{1'b1}})) ? '1 : gross_r[POS_W-1:0];

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q_push |-> !q_full || q_pop)
  else $error("ut_risk: input queue overflow");

  a_queue_halves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   q_full_hi == q_full && q_empty_hi == q_empty)
  else $error("ut_risk: input queue halves out of step");

  a_rej_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rq_push |-> !rq_full)
  else $error("ut_risk: reject queue overflow");

  a_start_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_dec |=> !start_dec)
  else $error("ut_risk: decisions started in consecutive cycles");

  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s3_resv_r && s2_pass_r))
  else $error("ut_risk: two reservations in one cycle");

  a_s1_snoop_view :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s1_dec_r && init_done |-> !s2_pass_r &&
                   s1_wr_hit[0] == (wr_en && wr_slot == s1_r.leg[0].slot) &&
                   s1_wr_hit[1] == (wr_en && wr_slot == s1_r.leg[1].slot) &&
                   (s1_wr_hit == '0 || s1_wr_data == wr_data))
  else $error("ut_risk: S1 write view differs from the write port");

  a_pass_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass1 |-> init_done)
  else $error("ut_risk: decision passed during the walk");

  a_no_open_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pass1 |-> 32'(rec_a1.view.open_buy) + 32'(s1_r.leg[0].qty) < (32'd1 << QTY_W) &&
                   32'(rec_a1.view.open_sell) + 32'(s1_r.leg[0].qty) < (32'd1 << QTY_W))
  else $error("ut_risk: open quantity overflow");

  a_frame_within_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s1_dec_r && view_voided[0] |->
                   rec_a1.frame_buy <= rec_a1.view.open_buy &&
                   rec_a1.frame_sell <= rec_a1.view.open_sell)
  else $error("ut_risk: a voided frame reserved more than the slot holds open");
`endif

endmodule
