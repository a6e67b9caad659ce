// Report pipe of the pair FSM. Session reports and release jobs (aborted or
// builder-rejected groups) pass one item a cycle: a report reads the entry's
// group record and held quantities, updates the held quantities, queues its
// position update for risk and, eight cycles after it started, hands the
// entry flops a retire record that may end the entry's pending state. A
// release job reads its group from the release record and only queues
// position updates, one item a leg on consecutive cycles. Two items of one
// entry are kept apart, so each sees the flops the previous one left.
module ut_fsm_reports
  import ut_pkg::*;
  import ut_decision_pkg::*;
  import ut_fsm_pkg::*;
#(
    parameter int unsigned RPT_DEPTH = 8,
    parameter int unsigned POS_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ready_ok,

    // Session reports
    input  logic i_rpt_valid,
    output logic o_rpt_ready,
    input  rpt_t i_rpt,
    input  logic i_rpt_live,
    output logic o_unmatched,

    // Release jobs. A take names the record it frees, which need not be the
    // one offered in its cycle.
    input  logic  i_rel_valid,
    input  pair_t i_rel_pair,
    input  logic  i_rel_par,
    input  logic  i_rel_basket,
    output logic  o_rel_take,
    output pair_t o_rel_take_pair,
    output logic  o_rel_take_par,

    // Release records, addressed by parity and pair
    output logic                    o_rel_ren,
    output logic         [PAIR_W:0] o_rel_raddr,
    input  release_rec_t            i_rel_rdata,

    // Entry flags of the item in P1
    output pair_t       o_view_pair,
    input  entry_view_t i_view,

    // Group records and held quantities
    output logic       o_ref_ren,
    output pair_t      o_ref_raddr,
    input  group_rec_t i_ref_rdata,
    output logic       o_held_ren,
    output pair_t      o_held_raddr,
    input  leg_qty_t   i_held_rdata,
    output logic       o_held_wen,
    output pair_t      o_held_waddr,
    output leg_qty_t   o_held_wdata,

    // Retire records
    output logic        o_ret_valid,
    output retire_rec_t o_ret,

    // Position updates to risk
    output logic     o_pos_valid,
    input  logic     i_pos_ready,
    output pos_upd_t o_pos
);

  localparam int unsigned LAST_STAGE = 8;
  localparam int unsigned POS_COUNT_W = $clog2(POS_DEPTH + 1);
  localparam logic signed [QTY_W+1:0] OPEN_WRAP = (QTY_W + 2)'(1) <<< QTY_W;

  // Report queue
  logic rq_full;
  logic rq_empty;
  logic rq_pop;
  rpt_t rq_head;
  logic rq_head_live;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(RPT_DEPTH+1)-1:0] rq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ut_fifo #(
      .DEPTH(RPT_DEPTH),
      .WIDTH($bits(rpt_t) + 1)
  ) u_rpt_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_rpt_valid && o_rpt_ready),
      .i_wdata({i_rpt_live, i_rpt}),
      .o_full (rq_full),
      .i_pop  (rq_pop),
      .o_rdata({rq_head_live, rq_head}),
      .o_empty(rq_empty),
      .o_count(rq_count)
  );

  assign o_rpt_ready = i_ready_ok && !rq_full;

  // Position update queue
  logic pq_full;
  logic pq_empty;
  logic pq_push;
  pos_upd_t pq_wdata;
  logic [POS_COUNT_W-1:0] pq_count;

  ut_fifo #(
      .DEPTH(POS_DEPTH),
      .WIDTH($bits(pos_upd_t))
  ) u_pos_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (pq_push),
      .i_wdata(pq_wdata),
      .o_full (pq_full),
      .i_pop  (o_pos_valid && i_pos_ready),
      .o_rdata(o_pos),
      .o_empty(pq_empty),
      .o_count(pq_count)
  );

  assign o_pos_valid = !pq_empty;

  // Pipe registers
  logic [LAST_STAGE:1] stage_valid_r;
  pair_t stage_pair_r[1:LAST_STAGE];

  logic p1_release_r;
  leg_t p1_leg_r;
  logic p1_live_r;
  rpt_t p1_rpt_r;

  // Release in progress: the leg that follows and whether one does
  logic rel_more_r;
  leg_t rel_leg_r;
  logic rel_basket_r;
  pair_t rel_pair_r;
  logic rel_par_r;

  // Selection
  logic hazard_rel;
  logic hazard_rpt;
  logic [POS_COUNT_W+1:0] pos_used;
  logic [POS_COUNT_W+1:0] rel_room;
  logic sel_rel0;
  logic sel_rel_next;
  logic sel_rpt;
  pair_t sel_pair;
  pair_t rpt_pair;

  assign rpt_pair = rq_head.order_id[ORDER_ID_W-1-:PAIR_W];

  always_comb begin
    hazard_rel = 1'b0;
    hazard_rpt = 1'b0;
    for (int unsigned s = 1; s <= LAST_STAGE; s++) begin
      if (stage_valid_r[s] && stage_pair_r[s] == i_rel_pair) hazard_rel = 1'b1;
      if (stage_valid_r[s] && stage_pair_r[s] == rpt_pair) hazard_rpt = 1'b1;
    end
  end

  assign pos_used = (POS_COUNT_W + 2)'(pq_count) + (POS_COUNT_W + 2)'(stage_valid_r[1]) +
                    (POS_COUNT_W + 2)'(stage_valid_r[2]) + (POS_COUNT_W + 2)'(stage_valid_r[3]);
  assign rel_room = i_rel_basket ? (POS_COUNT_W + 2)'(3) : (POS_COUNT_W + 2)'(2);

  // A release's legs follow each other without a gap, so its first leg
  // waits for room for all of its updates
  assign sel_rel_next = rel_more_r;
  assign sel_rel0 = !rel_more_r && i_rel_valid && !hazard_rel &&
                    (pos_used + rel_room <= (POS_COUNT_W + 2)'(POS_DEPTH));
  assign sel_rpt = !rel_more_r && !sel_rel0 && !rq_empty && !hazard_rpt &&
                   (pos_used + 1 <= (POS_COUNT_W + 2)'(POS_DEPTH));
  assign rq_pop = sel_rpt;

  // The record is freed in the cycle before its last leg is read. A
  // decision in the next cycle writes it a cycle later, after that read.
  assign o_rel_take = rel_more_r ? (rel_basket_r && rel_leg_r == LEG_B) : (sel_rel0 && !i_rel_basket);
  assign o_rel_take_pair = rel_more_r ? rel_pair_r : i_rel_pair;
  assign o_rel_take_par = rel_more_r ? rel_par_r : i_rel_par;

  always_comb begin
    sel_pair = rpt_pair;
    if (sel_rel_next) sel_pair = rel_pair_r;
    else if (sel_rel0) sel_pair = i_rel_pair;
  end

  assign o_ref_ren = sel_rpt;
  assign o_ref_raddr = sel_pair;
  assign o_held_ren = sel_rel0 || sel_rel_next || sel_rpt;
  assign o_held_raddr = sel_pair;
  assign o_rel_ren = sel_rel0 || sel_rel_next;
  assign o_rel_raddr = sel_rel_next ? {rel_par_r, rel_pair_r} : {i_rel_par, i_rel_pair};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_more_r <= 1'b0;
      stage_valid_r <= '0;
    end else begin
      rel_more_r <= sel_rel0 || (sel_rel_next && rel_basket_r && rel_leg_r == LEG_B);
      stage_valid_r <= {stage_valid_r[LAST_STAGE-1:1], o_held_ren};
    end
  end

  always_ff @(posedge i_clk) begin
    if (sel_rel0) begin
      rel_pair_r   <= i_rel_pair;
      rel_par_r    <= i_rel_par;
      rel_basket_r <= i_rel_basket;
      rel_leg_r    <= LEG_B;
    end else if (sel_rel_next) begin
      rel_leg_r <= LEG_C;
    end
    stage_pair_r[1] <= sel_pair;
    for (int unsigned s = 2; s <= LAST_STAGE; s++) begin
      stage_pair_r[s] <= stage_pair_r[s-1];
    end
    p1_release_r <= !sel_rpt;
    if (sel_rel_next) p1_leg_r <= rel_leg_r;
    else if (sel_rel0) p1_leg_r <= '0;
    else p1_leg_r <= rpt_leg(rq_head);
    p1_live_r <= rq_head_live;
    p1_rpt_r  <= rq_head;
  end

  // P1: the read data is registered before any arithmetic. A release takes
  // its quantities, slots and sides from the release record.
  group_rec_t ref_in;
  group_rec_t ref_r;
  leg_qty_t held_r;
  logic p2_release_r;
  leg_t p2_leg_r;
  logic p2_live_r;
  // The leg travels in p2_leg_r, which release items set too
  /* verilator lint_off UNUSEDSIGNAL */
  rpt_t p2_rpt_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    ref_in = i_ref_rdata;
    if (p1_release_r) begin
      ref_in.ord  = i_rel_rdata.ord;
      ref_in.slot = i_rel_rdata.slot;
      ref_in.side = i_rel_rdata.side;
    end
  end

  always_ff @(posedge i_clk) begin
    ref_r <= ref_in;
    held_r <= i_held_rdata;
    p2_release_r <= p1_release_r;
    p2_leg_r <= p1_leg_r;
    p2_live_r <= p1_live_r;
    p2_rpt_r <= p1_rpt_r;
  end

  // P2: report arithmetic
  group_rec_t ref1;
  leg_qty_t held1;
  logic leg_none1;
  leg_t leg1;
  logic accept1;
  qty_t ord1;
  qty_t held_leg1;
  qty_t open1;
  qty_t fill1;
  qty_t release1;
  qty_t held_new1;
  leg_qty_t held_next1;
  logic final1;
  leg_mask_t fin1;
  slot_t slot1;
  side_e side1;
  logic fin_leg1;

  assign ref1 = ref_r;
  assign held1 = held_r;
  assign o_view_pair = stage_pair_r[2];

  // Leg 3 names no leg and is never accepted, so leg a's fields stand in for
  // its arithmetic. The pick compares each leg number rather than indexing,
  // because a two-bit index would reach past the three-entry arrays.
  assign leg_none1 = p2_leg_r == LEG_NONE;
  assign leg1 = leg_none1 ? LEG_A : p2_leg_r;

  always_comb begin
    ord1 = ref1.ord[0];
    held_leg1 = held1[0];
    slot1 = ref1.slot[0];
    side1 = ref1.side[0];
    fin_leg1 = i_view.fin[0];
    for (int unsigned l = 1; l < NUM_LEGS; l++) begin
      if (leg_t'(l) == leg1) begin
        ord1 = ref1.ord[l];
        held_leg1 = held1[l];
        slot1 = ref1.slot[l];
        side1 = ref1.side[l];
        fin_leg1 = i_view.fin[l];
      end
    end
  end

  // The fill is min(qty, open) with open = ord - held on entries and held on
  // exits. Every sum below starts from flops and only the compare picks
  // among them, so no carry chain waits for another.
  qty_t qty1;
  logic zero_fill1;
  logic ord_short1;
  logic signed [QTY_W+1:0] entry_left1;
  logic below1;
  qty_t held_add1;
  qty_t held_sub1;

  always_comb begin
    accept1 = !p2_release_r && p2_live_r && i_view.st == FS_PENDING && i_view.sent &&
              ref1.serial == p2_rpt_r.order_id[SERIAL_W-1:0] && !leg_none1 &&
              !fin_leg1;
    qty1 = p2_rpt_r.qty;
    zero_fill1 = p2_rpt_r.reject || p2_release_r;
    final1 = p2_rpt_r.final_rpt || p2_rpt_r.reject;

    // Open quantity and qty < open, with open wrapping as a qty_t does
    open1 = ref1.entry ? ord1 - held_leg1 : held_leg1;
    ord_short1 = ord1 < held_leg1;
    entry_left1 = (QTY_W + 2)'(ord1) - (QTY_W + 2)'(held_leg1) - (QTY_W + 2)'(qty1);
    if (ref1.entry) begin
      below1 = ord_short1 ? (entry_left1 > -OPEN_WRAP) : (entry_left1 > 0);
    end else begin
      below1 = qty1 < held_leg1;
    end
    held_add1 = held_leg1 + qty1;
    held_sub1 = held_leg1 - qty1;

    // Fill, release and the new held quantity
    if (zero_fill1) fill1 = '0;
    else if (below1) fill1 = qty1;
    else fill1 = open1;

    if (p2_release_r) release1 = ord1;
    else if (!final1) release1 = '0;
    else if (zero_fill1) release1 = open1;
    else if (!below1) release1 = '0;
    else if (ref1.entry) release1 = entry_left1[QTY_W-1:0];
    else release1 = held_sub1;

    if (zero_fill1) held_new1 = held_leg1;
    else if (ref1.entry) held_new1 = below1 ? held_add1 : ord1;
    else held_new1 = below1 ? held_sub1 : '0;

    held_next1 = held1;
    fin1 = i_view.fin;
    for (int unsigned l = 0; l < NUM_LEGS; l++) begin
      if (leg_t'(l) == leg1) begin
        held_next1[l] = held_new1;
        if (accept1 && final1) fin1[l] = 1'b1;
      end
    end
  end

  // Whether the update carries a quantity, from the compares rather than the
  // sums. A partial final fill always releases the rest, which is not zero.
  // Whether the held quantities end at zero is picked the same way, from
  // zero tests of each candidate sum and of the other legs.
  logic open_some1;
  logic fill_some1;
  logic release_some1;
  logic held_new_zero1;
  logic others_zero1;
  logic held_zero1;

  always_comb begin
    open_some1 = ref1.entry ? ord1 != held_leg1 : held_leg1 != '0;
    fill_some1 = !zero_fill1 && (below1 ? qty1 != '0 : open_some1);
    if (p2_release_r) release_some1 = ord1 != '0;
    else if (!final1) release_some1 = 1'b0;
    else if (zero_fill1) release_some1 = open_some1;
    else release_some1 = below1;

    if (zero_fill1) held_new_zero1 = held_leg1 == '0;
    else if (ref1.entry) held_new_zero1 = below1 ? held_add1 == '0 : ord1 == '0;
    else held_new_zero1 = below1 ? held_sub1 == '0 : 1'b1;
    others_zero1 = 1'b1;
    for (int unsigned l = 0; l < NUM_LEGS; l++) begin
      if (leg_t'(l) != leg1 && held1[l] != '0) others_zero1 = 1'b0;
    end
    held_zero1 = held_new_zero1 && others_zero1;
  end

  assign o_held_wen   = stage_valid_r[2] && accept1;
  assign o_unmatched  = stage_valid_r[2] && !p2_release_r && !accept1;
  assign o_held_waddr = stage_pair_r[2];
  assign o_held_wdata = held_next1;

  // P3: position update
  logic p3_push_r;
  pos_upd_t p3_pos_r;
  retire_rec_t ret_r[3:LAST_STAGE];

  always_ff @(posedge i_clk) begin
    p3_push_r <= stage_valid_r[2] && (accept1 || p2_release_r) && (fill_some1 || release_some1);
    p3_pos_r.slot <= slot1;
    p3_pos_r.side <= side1;
    p3_pos_r.fill_qty <= fill1;
    p3_pos_r.release_qty <= release1;
    ret_r[3].pair <= stage_pair_r[2];
    ret_r[3].release_job <= p2_release_r;
    ret_r[3].accepted <= accept1;
    ret_r[3].leg <= leg1;
    ret_r[3].final_leg <= accept1 && final1;
    ret_r[3].group_end <= accept1 && &fin1;
    ret_r[3].held_zero <= held_zero1;
    ret_r[3].legged <= 1'b0;
    for (int unsigned s = 4; s <= LAST_STAGE; s++) begin
      ret_r[s] <= ret_r[s-1];
    end
  end

  assign pq_push  = stage_valid_r[3] && p3_push_r;
  assign pq_wdata = p3_pos_r;

  // Hedge test, its result in the last stage
  logic hedged;

  ut_fsm_hedge u_hedge (
      .i_clk      (i_clk),
      .i_held     (held_next1),
      .i_cfg_qty  (ref1.cfg_qty),
      .i_hedge_tol(ref1.hedge_tol),
      .o_hedged   (hedged)
  );

  always_comb begin
    o_ret = ret_r[LAST_STAGE];
    o_ret.legged = !hedged;
  end

  assign o_ret_valid = stage_valid_r[LAST_STAGE];

`ifndef SYNTHESIS
  a_pos_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pq_push |-> !pq_full)
  else $error("ut_fsm_reports: position queue overflow");

  a_push_some :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   stage_valid_r[2] |-> (fill_some1 || release_some1) == (fill1 != '0 || release1 != '0))
  else $error("ut_fsm_reports: quantity test differs from the update");

  a_held_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   stage_valid_r[2] |-> held_zero1 == (held_next1 == '0))
  else $error("ut_fsm_reports: zero test differs from the held quantities");

  a_release_legs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   sel_rel0 |=> sel_rel_next && p1_leg_r == '0 ##1 p1_leg_r == LEG_B)
  else $error("ut_fsm_reports: release job lost its second leg");

  a_release_basket :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   sel_rel0 && i_rel_basket |=> ##1 sel_rel_next ##1 p1_leg_r == LEG_C)
  else $error("ut_fsm_reports: basket release lost its third leg");

  a_release_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sel_rel0 && !i_rel_basket |=> ##1 !sel_rel_next)
  else $error("ut_fsm_reports: pair release with a third leg");

  a_take_leg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   sel_rel0 |-> o_rel_take == !i_rel_basket ##1 o_rel_take == rel_basket_r)
  else $error("ut_fsm_reports: release record freed at the wrong leg");
`endif

endmodule
