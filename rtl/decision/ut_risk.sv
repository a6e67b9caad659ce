// Pre-trade risk and the kill switch. A passed pair's decision occupies risk
// for two cycles and a passed basket's for three, and every leg's position is
// read from its own RAM copy in the start cycle. The next decision starts
// early in the S1 cycle and is dropped if the one ahead passes. S1 runs every check on every leg against
// the limits, bucket values and global values that came with the decision,
// and the pass or reject leaves from registers in the next cycle. Every
// position-store write goes through one write port that all readers watch, so
// reservations, fills, releases and software reloads never overwrite one
// another.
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

  localparam int unsigned CHK_W = POS_W + 4;
  localparam int unsigned GROSS_W = POS_W + SLOT_W;
  localparam int unsigned OPEN_W = QTY_W + SLOT_W + 2;
  localparam int unsigned BAND_W = PRICE_W + 3;
  localparam int unsigned ROOM_W = GROSS_W + 3;
  localparam logic [POS_W-1:0] POS_MAX = {1'b0, {(POS_W - 1) {1'b1}}};

  function automatic logic is_entry(action_e act);
    return act == ACT_ENTER_LONG || act == ACT_ENTER_SHORT;
  endfunction

  // Leg exposure: buys count up, sells count down. The open quantity of a
  // voided frame is no longer exposure. The other two quantities are those of
  // the decision's other legs on the same slot and side, zero where a leg
  // names another slot or side.
  function automatic logic signed [CHK_W-1:0] exposure(pos_rec_t rec, logic voided, side_e side,
                                                       qty_t need, qty_t other_1, qty_t other_2);
    logic signed [CHK_W-1:0] sum;
    if (side == SIDE_BUY) begin
      sum = CHK_W'(rec.view.position) + CHK_W'(rec.view.open_buy) -
          (voided ? CHK_W'(rec.frame_buy) : '0) + CHK_W'(need) + CHK_W'(other_1) +
          CHK_W'(other_2);
      return sum;
    end
    sum = CHK_W'(rec.view.position) - CHK_W'(rec.view.open_sell) +
        (voided ? CHK_W'(rec.frame_sell) : '0) - CHK_W'(need) - CHK_W'(other_1) -
        CHK_W'(other_2);
    return sum;
  endfunction

  // Open quantity of a leg's side once the leg and the other legs on its slot
  // and side are added, two bits wider than the record's field
  function automatic logic [QTY_W+1:0] side_open(pos_rec_t rec, logic voided, side_e side,
                                                 qty_t need, qty_t other_1, qty_t other_2);
    qty_t open;
    qty_t frame;
    open  = (side == SIDE_BUY) ? rec.view.open_buy : rec.view.open_sell;
    frame = (side == SIDE_BUY) ? rec.frame_buy : rec.frame_sell;
    return (QTY_W + 2)'(open) - (voided ? (QTY_W + 2)'(frame) : '0) + (QTY_W + 2)'(need) +
        (QTY_W + 2)'(other_1) + (QTY_W + 2)'(other_2);
  endfunction

  // A limit past the largest position that the record holds is taken as that
  // position, so that no fill within the limit can wrap it
  function automatic logic signed [CHK_W-1:0] held_limit(inst_limit_t limit);
    return limit[POS_W-1] ? CHK_W'(POS_MAX) : CHK_W'(limit);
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
  logic head_valid;
  dec_t head;
  slot_t [NUM_LEGS-1:0] head_slot;
  logic start_dec;
  logic start_early;
  logic start_check;
  logic start_tok;
  logic dec_busy;
  logic tok_busy;
  logic s1_dec_r;
  logic s1_early_r;
  logic s1_dec;
  logic s1_drop;
  logic eng_read;
  logic eng_give_way;
  logic s1_commit_r;
  logic s2_dec_r;
  logic s2_pass_r;
  dec_t s1_r;
  dec_t s2_r;
  logic qrej_valid;
  risk_rej_t qrej;

  ut_risk_queue #(
      .QUEUE_DEPTH  (QUEUE_DEPTH),
      .QUEUE_RESERVE(QUEUE_RESERVE),
      .REJ_DEPTH    (REJ_DEPTH)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dec_valid (i_dec_valid),
      .i_dec       (i_dec),
      .o_head_valid(head_valid),
      .o_head      (head),
      .i_start     (start_check || start_tok),
      .i_early     (start_early),
      .i_drop      (s1_drop),
      .i_result_due(s1_dec),
      .o_rej_valid (qrej_valid),
      .o_rej       (qrej)
  );

  // A passed pair holds the next decision off for one cycle and a passed
  // basket for two, so that the last reservation write of a decision falls in
  // the next one's S1 at the latest. Tokens wait a cycle behind a basket, so
  // that a frame end leaves risk no earlier than the basket's last write.
  assign dec_busy = s1_dec || (s2_pass_r && s2_r.basket);
  assign tok_busy = s1_dec && s1_r.basket;
  assign start_dec = head_valid && head.kind == DK_DEC && !dec_busy;
  assign start_tok = head_valid && head.kind != DK_DEC && !tok_busy;

  // Early start in the S1 cycle of the decision ahead. It stands if that one
  // is rejected, and is dropped in its own S1 if it passes.
  assign start_early = head_valid && head.kind == DK_DEC && s1_dec;
  assign start_check = start_dec || start_early;
  assign s1_drop = s1_early_r && s2_pass_r;
  assign s1_dec = s1_dec_r && !s1_drop;

  always_comb begin
    for (int leg = 0; leg < NUM_LEGS; leg++) head_slot[leg] = head.leg[leg].slot;
  end

  // ---------------------------------------------------------------------------
  // Position store: three RAM copies and one write port
  // ---------------------------------------------------------------------------
  logic wr_en;
  logic wr_resv;
  slot_t wr_slot;
  pos_rec_t wr_data;
  logic start_basket;
  logic mem2_ren;
  slot_t mem2_raddr;
  pos_rec_t [NUM_LEGS-1:0] mem_rdata;

  ut_ram_1r1w #(
      .DEPTH(NUM_INSTRUMENTS),
      .WIDTH($bits(pos_rec_t))
  ) u_pos_ram0 (
      .i_clk  (i_clk),
      .i_wen  (wr_en && i_rst_n),
      .i_waddr(wr_slot),
      .i_wdata(wr_data),
      .i_ren  (start_check && i_rst_n),
      .i_raddr(head_slot[0]),
      .o_rdata(mem_rdata[0])
  );

  ut_ram_1r1w #(
      .DEPTH(NUM_INSTRUMENTS),
      .WIDTH($bits(pos_rec_t))
  ) u_pos_ram1 (
      .i_clk  (i_clk),
      .i_wen  (wr_en && i_rst_n),
      .i_waddr(wr_slot),
      .i_wdata(wr_data),
      .i_ren  (start_check && i_rst_n),
      .i_raddr(head_slot[1]),
      .o_rdata(mem_rdata[1])
  );

  ut_ram_1r1w #(
      .DEPTH(NUM_INSTRUMENTS),
      .WIDTH($bits(pos_rec_t))
  ) u_pos_ram2 (
      .i_clk  (i_clk),
      .i_wen  (wr_en && i_rst_n),
      .i_waddr(wr_slot),
      .i_wdata(wr_data),
      .i_ren  (mem2_ren && i_rst_n),
      .i_raddr(mem2_raddr),
      .o_rdata(mem_rdata[2])
  );

  // ---------------------------------------------------------------------------
  // S1: every check, and the records as a pass would write them
  // ---------------------------------------------------------------------------
  logic s1_valid_r;
  leg_mask_t s1_snoop_r;
  pos_rec_t [NUM_LEGS-1:0] s1_snoop_data_r;
  logic s1_share_ab_r;
  logic s1_share_ac_r;
  logic s1_share_bc_r;
  logic s1_count_ab_r;
  logic s1_count_ac_r;
  logic s1_count_bc_r;
  leg_mask_t s1_hit_resv_r;
  leg_mask_t s1_hit_eng_r;
  slot_t eng_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r  <= 1'b0;
      s1_dec_r    <= 1'b0;
      s1_early_r  <= 1'b0;
      s1_commit_r <= 1'b0;
    end else begin
      s1_valid_r  <= start_check || start_tok;
      s1_dec_r    <= start_check;
      s1_early_r  <= start_early;
      s1_commit_r <= start_tok && head.kind == DK_COMMIT;
    end
  end

  assign o_risk_commit = s1_commit_r;

  // Legs that name one slot, and those that also take one side. Leg c is
  // compared only in a basket, because a pair's leg c is zero.
  always_ff @(posedge i_clk) begin
    s1_r <= head;
    s1_share_ab_r <= head_slot[0] == head_slot[1];
    s1_share_ac_r <= head.basket && head_slot[0] == head_slot[2];
    s1_share_bc_r <= head.basket && head_slot[1] == head_slot[2];
    s1_count_ab_r <= head_slot[0] == head_slot[1] && head.leg[0].side == head.leg[1].side;
    s1_count_ac_r <= head.basket && head_slot[0] == head_slot[2] &&
        head.leg[0].side == head.leg[2].side;
    s1_count_bc_r <= head.basket && head_slot[1] == head_slot[2] &&
        head.leg[1].side == head.leg[2].side;
    for (int leg = 0; leg < NUM_LEGS; leg++) begin
      s1_snoop_r[leg] <= wr_en && wr_slot == head_slot[leg];
      s1_snoop_data_r[leg] <= wr_data;
    end
  end

  logic s2_valid_r;
  logic dec_valid_r;
  logic rej_valid_r;
  risk_rej_t rej_r;

  // Reservations of the latest decision checked, held from its result cycle
  // to the end of the next decision's S1, which is past its last write
  logic resv_entry_r;
  slot_t [NUM_LEGS-1:0] resv_slot_r;
  pos_rec_t [NUM_LEGS-1:0] resv_rec_r;
  slot_t resv_last_slot_r;
  logic resv_share_ab_r;
  logic resv_c_apart_r;
  logic [OPEN_W-1:0] resv_qty_sum_r;

  // Write-port hits of every leg in S1, compared in the start cycle so that
  // S1 only picks one. Both writers that S1 can see hold their slot a cycle
  // ahead: the last leg of the decision ahead, whose reservation is held,
  // and the engine. An engine that starts beside a pair's early start still
  // names its old slot, and it does not write in the pair's S1, so it gets
  // no hit there.
  always_ff @(posedge i_clk) begin
    for (int leg = 0; leg < NUM_LEGS; leg++) begin
      s1_hit_resv_r[leg] <= resv_last_slot_r == head_slot[leg];
      s1_hit_eng_r[leg]  <= !eng_read && eng_slot == head_slot[leg];
    end
  end

  logic resv_in_s1;
  leg_mask_t s1_wr_hit;
  pos_rec_t s1_wr_data;
  pos_rec_t resv_data;
  leg_mask_t view_in_frame;
  leg_mask_t view_voided;
  logic signed [OPEN_W:0] check_adjust;
  logic [GROSS_W-1:0] gross_r;
  logic [OPEN_W-1:0] open_total_r;
  logic bucket_fail_global;
  logic bucket_fail_pair;

  // The global values came with the decision, in the bank of its epoch
  risk_global_cfg_t global_cfg1;

  assign global_cfg1 = s1_r.rcfg.global_cfg;

  pos_rec_t [NUM_LEGS-1:0] rec1;
  leg_mask_t leg_on1;
  qty_t [NUM_LEGS-1:0] buy1;
  qty_t [NUM_LEGS-1:0] sell1;
  qty_t [NUM_LEGS-1:0] other_1st1;
  qty_t [NUM_LEGS-1:0] other_2nd1;
  logic entry1;
  logic [OPEN_W-1:0] qty_sum1;
  logic signed [CHK_W-1:0] limit1[NUM_LEGS];
  logic signed [CHK_W-1:0] exposure1[NUM_LEGS];
  logic [QTY_W+1:0] open1[NUM_LEGS];
  leg_mask_t close1;
  leg_mask_t count1;
  logic signed [ROOM_W-1:0] gross_room1;
  logic [QTY_W+1:0] counted_qty1;
  logic counted_any1;
  logic fail_kill1;
  logic fail_size1;
  logic fail_band1;
  logic fail_pos1;
  logic fail_gross1;
  logic fail_rate_global1;
  logic fail_rate_pair1;
  reject_e reason1;
  logic pass1;
  qty_t [NUM_LEGS-1:0] add_buy1;
  qty_t [NUM_LEGS-1:0] add_sell1;
  pos_rec_t [NUM_LEGS-1:0] new1;

  always_comb begin
    for (int leg = 0; leg < NUM_LEGS; leg++) begin
      rec1[leg] = s1_snoop_r[leg] ? s1_snoop_data_r[leg] : mem_rdata[leg];
      if (s1_wr_hit[leg]) rec1[leg] = s1_wr_data;
      leg_on1[leg] = leg < 2 || s1_r.basket;
      buy1[leg] = (s1_r.leg[leg].side == SIDE_BUY) ? s1_r.leg[leg].qty : '0;
      sell1[leg] = (s1_r.leg[leg].side == SIDE_SELL) ? s1_r.leg[leg].qty : '0;
    end

    // Other legs on the slot and side of each leg
    other_1st1[0] = s1_count_ab_r ? s1_r.leg[1].qty : '0;
    other_2nd1[0] = s1_count_ac_r ? s1_r.leg[2].qty : '0;
    other_1st1[1] = s1_count_ab_r ? s1_r.leg[0].qty : '0;
    other_2nd1[1] = s1_count_bc_r ? s1_r.leg[2].qty : '0;
    other_1st1[2] = s1_count_ac_r ? s1_r.leg[0].qty : '0;
    other_2nd1[2] = s1_count_bc_r ? s1_r.leg[1].qty : '0;

    entry1 = is_entry(s1_r.action);
    qty_sum1 = OPEN_W'(s1_r.leg[0].qty) + OPEN_W'(s1_r.leg[1].qty) +
        (s1_r.basket ? OPEN_W'(s1_r.leg[2].qty) : '0);

    // Checks on every leg. A leg closes when every fill that it and the open
    // orders on its side can get moves the position toward zero.
    fail_kill1 = kill_r || !init_done;
    fail_size1 = 1'b0;
    fail_band1 = 1'b0;
    fail_pos1 = 1'b0;
    for (int leg = 0; leg < NUM_LEGS; leg++) begin
      limit1[leg] = held_limit(s1_r.rcfg.limit[leg]);
      exposure1[leg] = exposure(
        rec1[leg],
        view_voided[leg],
        s1_r.leg[leg].side,
        s1_r.leg[leg].qty,
        other_1st1[leg],
        other_2nd1[leg]
      );
      open1[leg] = side_open(
        rec1[leg],
        view_voided[leg],
        s1_r.leg[leg].side,
        s1_r.leg[leg].qty,
        other_1st1[leg],
        other_2nd1[leg]
      );
      if (s1_r.leg[leg].side == SIDE_BUY) close1[leg] = exposure1[leg] <= 0;
      else close1[leg] = exposure1[leg] >= 0;
      count1[leg] = leg_on1[leg] && (entry1 || !close1[leg]);
      if (leg_on1[leg]) begin
        fail_size1 = fail_size1 || s1_r.leg[leg].qty > global_cfg1.max_qty ||
            (entry1 && s1_r.leg[leg].qty == '0);
        fail_band1 = fail_band1 ||
            out_of_band(s1_r.leg[leg].price, s1_r.leg[leg].mid, global_cfg1.band);
        if (s1_r.leg[leg].side == SIDE_BUY) fail_pos1 = fail_pos1 || exposure1[leg] > limit1[leg];
        else fail_pos1 = fail_pos1 || exposure1[leg] < -limit1[leg];
        fail_pos1 = fail_pos1 || open1[leg][QTY_W+:2] != '0;
      end
    end

    // Gross over the legs that count, all of an entry and those of an exit
    // that do not close. The room can be negative after a commit or a reload,
    // so a decision that counts no lot is let through rather than compared.
    gross_room1 = ROOM_W'(global_cfg1.gross_limit) - ROOM_W'(gross_r) - ROOM_W'(open_total_r) -
        ROOM_W'(check_adjust);
    counted_qty1 = '0;
    counted_any1 = 1'b0;
    for (int leg = 0; leg < NUM_LEGS; leg++) begin
      if (count1[leg]) begin
        counted_qty1 = counted_qty1 + (QTY_W + 2)'(s1_r.leg[leg].qty);
        counted_any1 = counted_any1 || s1_r.leg[leg].qty != '0;
      end
    end
    fail_gross1 = counted_any1 && $signed(ROOM_W'(counted_qty1)) > gross_room1;
    fail_rate_global1 = entry1 && bucket_fail_global;
    fail_rate_pair1 = entry1 && bucket_fail_pair;

    // The first check that fails gives the reason, whichever leg failed it
    if (fail_kill1) reason1 = REJ_KILL;
    else if (fail_size1) reason1 = REJ_SIZE;
    else if (fail_band1) reason1 = REJ_BAND;
    else if (fail_pos1) reason1 = REJ_POSITION;
    else if (fail_gross1) reason1 = REJ_GROSS;
    else if (fail_rate_global1) reason1 = REJ_RATE_GLOBAL;
    else if (fail_rate_pair1) reason1 = REJ_RATE_PAIR;
    else reason1 = REJ_NONE;
    pass1 = s1_dec && reason1 == REJ_NONE;

    // A slot is written once, by the first leg that names it, with the
    // reservations of every leg on it, since they all read the same record
    add_buy1[0] = buy1[0] + (s1_share_ab_r ? buy1[1] : '0) + (s1_share_ac_r ? buy1[2] : '0);
    add_sell1[0] = sell1[0] + (s1_share_ab_r ? sell1[1] : '0) + (s1_share_ac_r ? sell1[2] : '0);
    add_buy1[1] = buy1[1] + (s1_share_bc_r ? buy1[2] : '0);
    add_sell1[1] = sell1[1] + (s1_share_bc_r ? sell1[2] : '0);
    add_buy1[2] = buy1[2];
    add_sell1[2] = sell1[2];
    for (int leg = 0; leg < NUM_LEGS; leg++) begin
      new1[leg] =
          reserve(rec1[leg], view_voided[leg], view_in_frame[leg], add_buy1[leg], add_sell1[leg]);
    end
  end

  // Token buckets, decided in S1
  ut_risk_buckets u_buckets (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init_done  (init_done),
      .i_walk       (walk_r[PAIR_W:0]),
      .i_now        (now_r),
      .i_start      (start_check),
      .i_start_pair (head.pair),
      .i_global     (global_cfg1.bucket),
      .i_pair       (s1_r.rcfg.bucket),
      .o_fail_global(bucket_fail_global),
      .o_fail_pair  (bucket_fail_pair),
      .i_take       (s2_pass_r && resv_entry_r),
      .i_take_pair  (s2_r.pair)
  );

  // ---------------------------------------------------------------------------
  // Results, from registers
  // ---------------------------------------------------------------------------
  // Queue rejects leave only in cycles with no checked result, so that risk
  // answers at most one decision a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r  <= 1'b0;
      s2_dec_r    <= 1'b0;
      s2_pass_r   <= 1'b0;
      dec_valid_r <= 1'b0;
      rej_valid_r <= 1'b0;
    end else begin
      s2_valid_r  <= s1_valid_r && !s1_drop;
      s2_dec_r    <= s1_dec;
      s2_pass_r   <= pass1;
      dec_valid_r <= s1_valid_r && !s1_drop && (!s1_dec || pass1);
      rej_valid_r <= (s1_dec && !pass1) || qrej_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_r <= s1_r;
    if (s1_dec) begin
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
      rej_r <= qrej;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_dec) begin
      resv_entry_r <= entry1;
      for (int leg = 0; leg < NUM_LEGS; leg++) resv_slot_r[leg] <= s1_r.leg[leg].slot;
      resv_rec_r <= new1;
      resv_last_slot_r <= s1_r.basket ? s1_r.leg[2].slot : s1_r.leg[1].slot;
      resv_share_ab_r <= s1_share_ab_r;
      resv_c_apart_r <= s1_r.basket && !s1_share_ac_r && !s1_share_bc_r;
      resv_qty_sum_r <= qty_sum1;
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

  // ---------------------------------------------------------------------------
  // Reservation writes
  // ---------------------------------------------------------------------------
  // A passed decision writes its slots in the cycles right after its result,
  // leg a first, and every leg whose slot an earlier leg wrote is skipped, so
  // that no engine write falls between S1 and a write that S1 formed
  logic  resv_2nd_r;
  logic  resv_3rd_due_r;
  logic  resv_3rd_r;
  logic  resv_3rd_pass_r;
  slot_t resv_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resv_2nd_r <= 1'b0;
      resv_3rd_due_r <= 1'b0;
      resv_3rd_r <= 1'b0;
      resv_3rd_pass_r <= 1'b0;
    end else begin
      resv_2nd_r <= s2_pass_r && (!resv_share_ab_r || resv_c_apart_r);
      resv_3rd_due_r <= s2_pass_r && !resv_share_ab_r && resv_c_apart_r;
      resv_3rd_r <= resv_3rd_due_r;
      resv_3rd_pass_r <= s2_pass_r;
    end
  end

  assign wr_resv = s2_pass_r || resv_2nd_r || resv_3rd_r;
  assign resv_in_s1 = resv_2nd_r || resv_3rd_r;

  always_comb begin
    if (s2_pass_r) begin
      resv_slot = resv_slot_r[0];
      resv_data = resv_rec_r[0];
    end else if (resv_2nd_r && !resv_share_ab_r) begin
      resv_slot = resv_slot_r[1];
      resv_data = resv_rec_r[1];
    end else begin
      resv_slot = resv_slot_r[2];
      resv_data = resv_rec_r[2];
    end
  end

  // ---------------------------------------------------------------------------
  // Update engine: position updates, software reads and reloads
  // ---------------------------------------------------------------------------
  slot_t eng_read_slot;
  logic eng_write;
  pos_rec_t eng_data;
  logic eng_pending;
  pos_rec_t eng_data_held;
  logic engine_voided;
  logic engine_voided_next;
  logic eng_update;
  logic eng_short;
  pos_t eng_old_pos;
  pos_t eng_new_pos;
  qty_t eng_amount;
  qty_t eng_open;

  // The engine reads through the third copy, which only a basket's start
  // reads. It gives way to every normal start and to a basket's early start,
  // and reads beside a pair's early start.
  assign start_basket = start_check && head.basket;
  assign eng_give_way = start_dec || (start_early && head.basket);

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
      .i_give_way    (eng_give_way),
      .i_start_early (start_early),
      .o_read        (eng_read),
      .o_read_slot   (eng_read_slot),
      .i_rdata       (mem_rdata[2]),
      .i_port_free   (!wr_resv),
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
      .i_check       (s1_dec),
      .o_pending     (eng_pending),
      .o_data_held   (eng_data_held),
      .o_update      (eng_update),
      .o_short       (eng_short),
      .o_old_pos     (eng_old_pos),
      .o_new_pos     (eng_new_pos),
      .o_amount      (eng_amount),
      .o_open        (eng_open)
  );

  assign mem2_ren   = start_basket || eng_read;
  assign mem2_raddr = start_basket ? head_slot[2] : eng_read_slot;

  // Write port
  always_comb begin
    wr_en   = 1'b0;
    wr_slot = '0;
    wr_data = '0;
    if (!init_done) begin
      wr_en   = 1'b1;
      wr_slot = walk_r[SLOT_W-1:0];
    end else if (wr_resv) begin
      wr_en   = 1'b1;
      wr_slot = resv_slot;
      wr_data = resv_data;
    end else if (eng_write) begin
      wr_en   = 1'b1;
      wr_slot = eng_slot;
      wr_data = eng_data;
    end
  end

  // While a decision is in S1 no result is out, so the write port can only
  // carry the walk, the last reservation of the decision ahead or an engine
  // write. The walk's writes are left out, because a decision checked during
  // the walk is rejected for KILL whatever it reads.
  always_comb begin
    for (int leg = 0; leg < NUM_LEGS; leg++) begin
      s1_wr_hit[leg] = resv_in_s1 ? s1_hit_resv_r[leg] : eng_pending && s1_hit_eng_r[leg];
    end
    s1_wr_data = resv_in_s1 ? resv_data : eng_data_held;
  end

  // ---------------------------------------------------------------------------
  // Reservations of a frame that ends bad
  // ---------------------------------------------------------------------------
  // A frame end settles the open frame as it leaves risk. Every decision of
  // the frame has written all its legs by then, and the first decision behind
  // it is in S1, which reads the flags as they stand after this cycle.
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
      .i_start_slot        (head_slot),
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
      .i_resv        (resv_3rd_pass_r),
      .i_resv_qty    (resv_qty_sum_r),
      .i_end         (frame_end2),
      .i_end_good    (s2_r.fend.good),
      .o_gross       (gross_r),
      .o_open_total  (open_total_r),
      .o_check_adjust(check_adjust),
      .o_acct_err    (acct_err_r)
  );

  assign o_gross = (gross_r > GROSS_W'({POS_W{1'b1}})) ? '1 : gross_r[POS_W-1:0];

`ifndef SYNTHESIS
  a_start_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_dec |=> !start_dec)
  else $error("ut_risk: decisions started in consecutive cycles");

  a_basket_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   start_dec && head.basket |=> !start_tok ##1 !(s2_pass_r && start_check))
  else $error("ut_risk: a decision or token started inside a basket's three cycles");

  a_early_basket_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   start_early && head.basket |=> s1_dec |-> !start_tok)
  else $error("ut_risk: a token started in the S1 cycle of an early basket");

  a_early_engine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   eng_read && start_check |-> start_early && !head.basket)
  else $error("ut_risk: the engine read beside a normal start or a basket's early start");

  a_drop_restart_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_drop && !s2_r.basket |-> start_dec)
  else $error("ut_risk: a dropped decision did not start again behind a pair");

  a_drop_restart_basket :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_drop && s2_r.basket |=> start_dec)
  else $error("ut_risk: a dropped decision did not start again behind a basket");

  a_drop_no_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_drop |=> !dec_valid_r && !s2_pass_r)
  else $error("ut_risk: a dropped start left a result");

  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {s2_pass_r, resv_2nd_r, resv_3rd_r}
  ))
  else $error("ut_risk: two reservations in one cycle");

  a_end_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   frame_end2 |=> !resv_2nd_r && !resv_3rd_r)
  else $error("ut_risk: a reservation of the ended frame written after its end");

  a_pass_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass1 |-> init_done)
  else $error("ut_risk: decision passed during the walk");

  a_s1_no_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_dec |-> !s2_pass_r)
  else $error("ut_risk: a result in a decision's S1");

  for (genvar leg = 0; leg < NUM_LEGS; leg++) begin : g_leg_checks
    a_s1_snoop_view :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     s1_dec && init_done |->
                     s1_wr_hit[leg] == (wr_en && wr_slot == s1_r.leg[leg].slot) &&
                     (!s1_wr_hit[leg] || s1_wr_data == wr_data))
    else $error("ut_risk: S1 write view of leg %0d differs from the write port", leg);

    a_no_open_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     pass1 && leg_on1[leg] |->
                     32'(rec1[leg].view.open_buy) - (view_voided[leg] ? 32'(rec1[leg].frame_buy) : '0) +
                     32'(add_buy1[leg]) < (32'd1 << QTY_W) &&
                     32'(rec1[leg].view.open_sell) - (view_voided[leg] ? 32'(rec1[leg].frame_sell) : '0) +
                     32'(add_sell1[leg]) < (32'd1 << QTY_W))
    else $error("ut_risk: open quantity overflow on leg %0d", leg);

    a_frame_within_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     s1_dec && leg_on1[leg] && view_voided[leg] |->
                     rec1[leg].frame_buy <= rec1[leg].view.open_buy &&
                     rec1[leg].frame_sell <= rec1[leg].view.open_sell)
    else $error("ut_risk: a voided frame reserved more than the slot holds open");
  end
`endif

endmodule
