// Report pipe of the pair FSM. Session reports and release jobs (aborted or
// builder-rejected groups) pass one item a cycle: a report reads the pair's
// group record and held quantities, updates the held quantities, queues its
// position update for risk and, eight cycles after it started, hands the pair
// flops a retire record that may end the pair's pending state. A release job
// reads its group from the release record and only queues position updates.
// Two items of one pair are kept apart, so each sees the flops the previous
// one left.
module ut_fsm_reports
  import ut_pkg::*;
  import ut_decision_pkg::*;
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

    // Release jobs
    input  logic  i_rel_valid,
    input  pair_t i_rel_pair,
    input  logic  i_rel_par,
    output logic  o_rel_take,

    // Release records, addressed by parity and pair
    output logic                o_rel_ren,
    output logic     [PAIR_W:0] o_rel_raddr,
    input  rel_ref_t            i_rel_rdata,

    // Pair flags of the item in P1
    output pair_t      o_view_pair,
    input  pair_view_t i_view,

    // Group records and held quantities
    output logic       o_ref_ren,
    output pair_t      o_ref_raddr,
    input  group_ref_t i_ref_rdata,
    output logic       o_held_ren,
    output pair_t      o_held_raddr,
    input  held_t      i_held_rdata,
    output logic       o_held_wen,
    output pair_t      o_held_waddr,
    output held_t      o_held_wdata,

    // Retire records
    output logic    o_ret_valid,
    output retire_t o_ret,

    // Position updates to risk
    output logic     o_pos_valid,
    input  logic     i_pos_ready,
    output pos_upd_t o_pos
);

  localparam int unsigned LAST_STAGE = 8;
  localparam int unsigned POS_COUNT_W = $clog2(POS_DEPTH + 1);
  localparam int unsigned PROD_W = 2 * (QTY_W + 1);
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
  logic p1_leg_r;
  logic p1_last_r;
  logic p1_live_r;
  rpt_t p1_rpt_r;

  logic rel_leg1_r;
  pair_t rel_pair_r;
  logic rel_par_r;

  // Selection
  logic hazard_rel;
  logic hazard_rpt;
  logic [POS_COUNT_W+1:0] pos_used;
  logic sel_rel0;
  logic sel_rel1;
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

  assign sel_rel1 = rel_leg1_r;
  assign sel_rel0 = !rel_leg1_r && i_rel_valid && !hazard_rel &&
                    (pos_used + 2 <= (POS_COUNT_W + 2)'(POS_DEPTH));
  assign sel_rpt = !rel_leg1_r && !sel_rel0 && !rq_empty && !hazard_rpt &&
                   (pos_used + 1 <= (POS_COUNT_W + 2)'(POS_DEPTH));
  assign o_rel_take = sel_rel0;
  assign rq_pop = sel_rpt;

  always_comb begin
    sel_pair = rpt_pair;
    if (sel_rel1) sel_pair = rel_pair_r;
    else if (sel_rel0) sel_pair = i_rel_pair;
  end

  assign o_ref_ren = sel_rpt;
  assign o_ref_raddr = sel_pair;
  assign o_held_ren = sel_rel0 || sel_rel1 || sel_rpt;
  assign o_held_raddr = sel_pair;
  assign o_rel_ren = sel_rel0 || sel_rel1;
  assign o_rel_raddr = sel_rel1 ? {rel_par_r, rel_pair_r} : {i_rel_par, i_rel_pair};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_leg1_r <= 1'b0;
      stage_valid_r <= '0;
    end else begin
      rel_leg1_r <= sel_rel0;
      stage_valid_r <= {stage_valid_r[LAST_STAGE-1:1], o_held_ren};
    end
  end

  always_ff @(posedge i_clk) begin
    if (sel_rel0) begin
      rel_pair_r <= i_rel_pair;
      rel_par_r  <= i_rel_par;
    end
    stage_pair_r[1] <= sel_pair;
    for (int unsigned s = 2; s <= LAST_STAGE; s++) begin
      stage_pair_r[s] <= stage_pair_r[s-1];
    end
    p1_release_r <= !sel_rpt;
    p1_leg_r <= sel_rel1 ? 1'b1 : (sel_rel0 ? 1'b0 : rq_head.leg_lo);
    p1_last_r <= sel_rel1;
    p1_live_r <= rq_head_live;
    p1_rpt_r <= rq_head;
  end

  // P1: the read data is registered before any arithmetic. A release takes
  // its quantities, slots and sides from the release record.
  group_ref_t ref_in;
  group_ref_t ref_r;
  held_t held_r;
  logic p2_release_r;
  logic p2_leg_r;
  logic p2_last_r;
  logic p2_live_r;
  // The leg travels in p2_leg_r, which release items set too
  /* verilator lint_off UNUSEDSIGNAL */
  rpt_t p2_rpt_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    ref_in = i_ref_rdata;
    if (p1_release_r) begin
      ref_in.ord_a  = i_rel_rdata.ord_a;
      ref_in.ord_b  = i_rel_rdata.ord_b;
      ref_in.slot_a = i_rel_rdata.slot_a;
      ref_in.slot_b = i_rel_rdata.slot_b;
      ref_in.side_a = i_rel_rdata.side_a;
      ref_in.side_b = i_rel_rdata.side_b;
    end
  end

  always_ff @(posedge i_clk) begin
    ref_r <= ref_in;
    held_r <= i_held_rdata;
    p2_release_r <= p1_release_r;
    p2_leg_r <= p1_leg_r;
    p2_last_r <= p1_last_r;
    p2_live_r <= p1_live_r;
    p2_rpt_r <= p1_rpt_r;
  end

  // P2: report arithmetic
  group_ref_t ref1;
  held_t held1;
  logic accept1;
  qty_t ord1;
  qty_t held_leg1;
  qty_t open1;
  qty_t fill1;
  qty_t release1;
  qty_t held_new1;
  held_t held_next1;
  logic final1;
  logic fin_a1;
  logic fin_b1;

  assign ref1 = ref_r;
  assign held1 = held_r;
  assign o_view_pair = stage_pair_r[2];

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
              ref1.serial == p2_rpt_r.order_id[SERIAL_W-1:0] && !p2_rpt_r.leg_hi &&
              !(p2_leg_r ? i_view.fin_b : i_view.fin_a);
    ord1 = p2_leg_r ? ref1.ord_b : ref1.ord_a;
    held_leg1 = p2_leg_r ? held1.b : held1.a;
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
    if (p2_leg_r) held_next1.b = held_new1;
    else held_next1.a = held_new1;
    fin_a1 = i_view.fin_a || (accept1 && final1 && !p2_leg_r);
    fin_b1 = i_view.fin_b || (accept1 && final1 && p2_leg_r);
  end

  // Whether the update carries a quantity, from the compares rather than the
  // sums. A partial final fill always releases the rest, which is not zero.
  // Whether the held quantities end at zero is picked the same way, from
  // zero tests of each candidate sum.
  logic open_some1;
  logic fill_some1;
  logic release_some1;
  logic held_new_zero1;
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
    held_zero1 = held_new_zero1 && ((p2_leg_r ? held1.a : held1.b) == '0);
  end

  assign o_held_wen   = stage_valid_r[2] && accept1;
  assign o_unmatched  = stage_valid_r[2] && !p2_release_r && !accept1;
  assign o_held_waddr = stage_pair_r[2];
  assign o_held_wdata = held_next1;

  // P3: position update
  logic p3_push_r;
  pos_upd_t p3_pos_r;
  retire_t ret_r[3:LAST_STAGE];

  always_ff @(posedge i_clk) begin
    p3_push_r <= stage_valid_r[2] && (accept1 || p2_release_r) && (fill_some1 || release_some1);
    p3_pos_r.slot <= p2_leg_r ? ref1.slot_b : ref1.slot_a;
    p3_pos_r.side <= p2_leg_r ? ref1.side_b : ref1.side_a;
    p3_pos_r.fill_qty <= fill1;
    p3_pos_r.release_qty <= release1;
    ret_r[3].pair <= stage_pair_r[2];
    ret_r[3].release_job <= p2_release_r;
    ret_r[3].accepted <= accept1;
    ret_r[3].leg <= p2_leg_r;
    ret_r[3].final_leg <= p2_last_r || (accept1 && final1);
    ret_r[3].group_end <= accept1 && fin_a1 && fin_b1;
    ret_r[3].held_zero <= held_zero1;
    ret_r[3].legged <= 1'b0;
    for (int unsigned s = 4; s <= LAST_STAGE; s++) begin
      ret_r[s] <= ret_r[s-1];
    end
  end

  assign pq_push  = stage_valid_r[3] && p3_push_r;
  assign pq_wdata = p3_pos_r;

  // Hedge test, |held_b * qty_a - held_a * qty_b| <= tol * qty_a. The
  // multipliers register their inputs straight from P2, so the products are
  // ready in P5 and the two bounds get two stages of half-width sums.
  logic signed [PROD_W-1:0] prod_a;
  logic signed [PROD_W-1:0] prod_b;
  logic signed [PROD_W-1:0] prod_tol;

  ut_mult #(
      .A_W   (QTY_W + 1),
      .B_W   (QTY_W + 1),
      .STAGES(3)
  ) u_mult_a (
      .i_clk(i_clk),
      .i_a  ({1'b0, held_next1.a}),
      .i_b  ({1'b0, ref1.cfg_qty_b}),
      .o_p  (prod_a)
  );

  ut_mult #(
      .A_W   (QTY_W + 1),
      .B_W   (QTY_W + 1),
      .STAGES(3)
  ) u_mult_b (
      .i_clk(i_clk),
      .i_a  ({1'b0, held_next1.b}),
      .i_b  ({1'b0, ref1.cfg_qty_a}),
      .o_p  (prod_b)
  );

  ut_mult #(
      .A_W   (QTY_W + 1),
      .B_W   (QTY_W + 1),
      .STAGES(3)
  ) u_mult_tol (
      .i_clk(i_clk),
      .i_a  ({1'b0, ref1.hedge_tol}),
      .i_b  ({1'b0, ref1.cfg_qty_a}),
      .o_p  (prod_tol)
  );

  // With d = prod_b - prod_a and t = prod_tol, the pair is hedged when
  // d - t <= 0 and -d - t <= 0, that is when d - t - 1 and -d - t - 1 are
  // negative. Each is one sum of three words and a one: x + ~y + ~t + 1.
  localparam int unsigned SUM_W = PROD_W + 2;
  localparam int unsigned LO_W = SUM_W / 2;
  localparam int unsigned HI_W = SUM_W - LO_W;

  logic [SUM_W-1:0] word_a;
  logic [SUM_W-1:0] word_b;
  logic [SUM_W-1:0] word_not_a;
  logic [SUM_W-1:0] word_not_b;
  logic [SUM_W-1:0] word_tol;
  // Only the carries of the low halves are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LO_W+1:0] upper_lo;
  logic [LO_W+1:0] lower_lo;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] upper_carry_r;
  logic [1:0] lower_carry_r;
  logic [HI_W-1:0] a_hi_r;
  logic [HI_W-1:0] b_hi_r;
  logic [HI_W-1:0] not_a_hi_r;
  logic [HI_W-1:0] not_b_hi_r;
  logic [HI_W-1:0] tol_hi_r;
  logic [HI_W-1:0] upper_hi;
  logic [HI_W-1:0] lower_hi;
  logic upper_neg_r;
  logic lower_neg_r;
  logic hedged_r;

  assign word_a = SUM_W'(prod_a);
  assign word_b = SUM_W'(prod_b);
  assign word_not_a = ~word_a;
  assign word_not_b = ~word_b;
  assign word_tol = ~SUM_W'(prod_tol);

  // P5: low halves
  assign upper_lo = (LO_W + 2)'(word_b[LO_W-1:0]) + (LO_W + 2)'(word_not_a[LO_W-1:0]) +
                    (LO_W + 2)'(word_tol[LO_W-1:0]) + (LO_W + 2)'(1);
  assign lower_lo = (LO_W + 2)'(word_a[LO_W-1:0]) + (LO_W + 2)'(word_not_b[LO_W-1:0]) +
                    (LO_W + 2)'(word_tol[LO_W-1:0]) + (LO_W + 2)'(1);

  always_ff @(posedge i_clk) begin
    upper_carry_r <= upper_lo[LO_W+:2];
    lower_carry_r <= lower_lo[LO_W+:2];
    a_hi_r <= word_a[LO_W+:HI_W];
    b_hi_r <= word_b[LO_W+:HI_W];
    not_a_hi_r <= word_not_a[LO_W+:HI_W];
    not_b_hi_r <= word_not_b[LO_W+:HI_W];
    tol_hi_r <= word_tol[LO_W+:HI_W];
  end

  // P6: high halves and their signs
  assign upper_hi = b_hi_r + not_a_hi_r + tol_hi_r + HI_W'(upper_carry_r);
  assign lower_hi = a_hi_r + not_b_hi_r + tol_hi_r + HI_W'(lower_carry_r);

  always_ff @(posedge i_clk) begin
    upper_neg_r <= upper_hi[HI_W-1];
    lower_neg_r <= lower_hi[HI_W-1];
    hedged_r <= upper_neg_r && lower_neg_r;
  end

  always_comb begin
    o_ret = ret_r[LAST_STAGE];
    o_ret.legged = !hedged_r;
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
                   stage_valid_r[2] |-> held_zero1 == (held_next1.a == '0 && held_next1.b == '0))
  else $error("ut_fsm_reports: zero test differs from the held quantities");

  a_release_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sel_rel0 |=> sel_rel1)
  else $error("ut_fsm_reports: release job lost its second leg");
`endif

endmodule
