// Risk's update engine: position updates from the FSM, software reads and
// reloads, one at a time. It reads its slot through the third position RAM
// copy in a cycle in which no decision starts normally and no basket starts
// early, keeps the record up to date with every write to the slot, and
// writes in the first cycle that the write port is free. A voided frame's
// quantities are folded out of the record as it writes.
module ut_risk_engine
  import ut_pkg::*;
  import ut_decision_pkg::*;
#(
    parameter int unsigned POS_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Position updates from the FSM
    input  logic     i_pos_valid,
    output logic     o_pos_ready,
    input  pos_upd_t i_pos,

    // Software access
    input  logic      i_pos_rd_valid,
    input  slot_t     i_pos_rd_slot,
    output logic      o_pos_rd_done,
    output pos_view_t o_pos_rd_data,
    input  logic      i_pos_wr_valid,
    input  slot_t     i_pos_wr_slot,
    input  pos_t      i_pos_wr_data,
    output logic      o_pos_wr_done,

    // The third copy's read port, which a normal start and a basket's early
    // start take first
    input  logic     i_give_way,
    input  logic     i_start_early,
    output logic     o_read,
    output slot_t    o_read_slot,
    input  pos_rec_t i_rdata,

    // The write port, watched for the engine's slot
    input  logic     i_port_free,
    input  logic     i_wr_en,
    input  slot_t    i_wr_slot,
    input  pos_rec_t i_wr_data,
    output logic     o_write,
    output slot_t    o_slot,
    output pos_rec_t o_data,
    input  logic     i_resv,
    input  pos_rec_t i_resv_data,
    input  logic     i_voided,
    input  logic     i_voided_next,

    // The write as a check in S1 sees it
    input  logic     i_check,
    output logic     o_pending,
    output pos_rec_t o_data_held,

    // The write's effect on the totals
    output logic o_update,
    output logic o_short,
    output pos_t o_old_pos,
    output pos_t o_new_pos,
    output qty_t o_amount,
    output qty_t o_open
);

  typedef enum logic [1:0] {
    OP_UPDATE = 2'd0,
    OP_READ   = 2'd1,
    OP_WRITE  = 2'd2
  } op_e;

  localparam pos_t POS_MAX = {1'b0, {(POS_W - 1) {1'b1}}};
  localparam pos_t POS_MIN = {1'b1, {(POS_W - 1) {1'b0}}};

  // Fill and release together, one bit wider than either so that the
  // accounting check sees their exact sum
  function automatic logic [QTY_W:0] update_amount(qty_t fill, qty_t release_qty);
    return (QTY_W + 1)'(fill) + (QTY_W + 1)'(release_qty);
  endfunction

  // A fill past the signed range only follows an accounting error or a
  // reload over open orders, and the position stops at the end of the range
  function automatic pos_t filled(pos_t position, side_e side, qty_t fill);
    logic signed [POS_W:0] sum;
    if (side == SIDE_BUY) sum = (POS_W + 1)'(position) + (POS_W + 1)'(fill);
    else sum = (POS_W + 1)'(position) - (POS_W + 1)'(fill);
    if (sum[POS_W] == sum[POS_W-1]) return sum[POS_W-1:0];
    return (side == SIDE_BUY) ? POS_MAX : POS_MIN;
  endfunction

  // The record after the operation. An update that would take open quantity
  // below zero leaves it, and the frame's share of it, at zero. The update's
  // slot is not read here, it travels in e1_slot_r.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pos_rec_t engine_next(pos_rec_t rec, op_e op, pos_t value, pos_upd_t upd);
    /* verilator lint_on UNUSEDSIGNAL */
    pos_rec_t next;
    logic [QTY_W:0] amount;
    logic short_open;
    next = rec;
    amount = update_amount(upd.fill_qty, upd.release_qty);
    short_open = op == OP_UPDATE &&
        amount > (QTY_W + 1)'((upd.side == SIDE_BUY) ? rec.view.open_buy : rec.view.open_sell);
    if (op == OP_WRITE) begin
      next.view.position = value;
    end else begin
      next.view.position = filled(rec.view.position, upd.side, upd.fill_qty);
      if (upd.side == SIDE_BUY) begin
        next.view.open_buy = short_open ? '0 : rec.view.open_buy - QTY_W'(amount);
        if (short_open) next.frame_buy = '0;
      end else begin
        next.view.open_sell = short_open ? '0 : rec.view.open_sell - QTY_W'(amount);
        if (short_open) next.frame_sell = '0;
      end
    end
    return next;
  endfunction

  // Position update queue
  logic pq_empty;
  logic pq_full;
  logic pq_pop;
  pos_upd_t pq_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(POS_DEPTH+1)-1:0] pq_count;
  /* verilator lint_on UNUSEDSIGNAL */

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

  // Start
  logic e1_valid_r;
  op_e e1_op_r;
  slot_t e1_slot_r;
  // The slot travels in e1_slot_r
  /* verilator lint_off UNUSEDSIGNAL */
  pos_upd_t e1_upd_r;
  /* verilator lint_on UNUSEDSIGNAL */
  pos_t e1_value_r;
  logic e1_have_r;
  pos_rec_t e1_rec_r;
  logic rd_busy_r;
  logic wr_busy_r;
  logic start;
  op_e start_op;
  slot_t start_slot;

  always_comb begin
    start = i_init_done && !i_give_way && !e1_valid_r &&
        ((i_pos_wr_valid && !wr_busy_r) || (i_pos_rd_valid && !rd_busy_r) || !pq_empty);
    if (i_pos_wr_valid && !wr_busy_r) begin
      start_op   = OP_WRITE;
      start_slot = i_pos_wr_slot;
    end else if (i_pos_rd_valid && !rd_busy_r) begin
      start_op   = OP_READ;
      start_slot = i_pos_rd_slot;
    end else begin
      start_op   = OP_UPDATE;
      start_slot = pq_head.slot;
    end
  end

  assign pq_pop = start && start_op == OP_UPDATE;
  assign o_read = start;
  assign o_read_slot = start_slot;

  // Beside a pair's early start the engine does not write in the next cycle,
  // which is the pair's S1, because S1's copy of the engine's record is not
  // loaded yet. When the early start is dropped instead, that cycle carries a
  // reservation of the decision ahead, so the hold needs no drop term.
  logic e1_beside_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) e1_beside_r <= 1'b0;
    else e1_beside_r <= start && i_start_early;
  end

  // Write
  pos_rec_t e1_rec;
  pos_rec_t e1_base;
  pos_rec_t e1_next;
  logic e1_port;
  logic e1_write;
  logic e1_done;
  logic [QTY_W:0] e1_amount;
  qty_t e1_open;

  always_comb begin
    e1_rec = e1_have_r ? e1_rec_r : i_rdata;
    e1_base = settled(e1_rec, i_voided);
    e1_amount = update_amount(e1_upd_r.fill_qty, e1_upd_r.release_qty);
    e1_open = (e1_upd_r.side == SIDE_BUY) ? e1_base.view.open_buy : e1_base.view.open_sell;
    e1_next = engine_next(e1_base, e1_op_r, e1_value_r, e1_upd_r);
    e1_port = i_port_free && !e1_beside_r;
    e1_write = e1_valid_r && e1_op_r != OP_READ && e1_port;
    e1_done = e1_valid_r && (e1_op_r == OP_READ || e1_port);
  end

  assign o_write = e1_write;
  assign o_slot  = e1_slot_r;
  assign o_data  = e1_next;

  // S1 takes the engine's write from a register, loaded with the record that
  // the engine would write in the next cycle. It is exact whenever the engine
  // does not start in this cycle, and it keeps the flag lookup, the RAM read
  // and the engine's subtracts out of the S1 paths. Only a reservation can
  // overwrite the held record, so the engine's own write data stays out of
  // the register's input.
  pos_rec_t held_rec;
  pos_rec_t held_next_r;

  assign held_rec = (i_resv && i_wr_slot == e1_slot_r) ? i_resv_data : e1_rec;

  always_ff @(posedge i_clk) begin
    held_next_r <= engine_next(settled(held_rec, i_voided_next), e1_op_r, e1_value_r, e1_upd_r);
  end

  assign o_pending = e1_valid_r && e1_op_r != OP_READ;
  assign o_data_held = held_next_r;

  assign o_update = e1_op_r == OP_UPDATE;
  assign o_short = e1_op_r == OP_UPDATE && e1_amount > (QTY_W + 1)'(e1_open);
  assign o_old_pos = e1_base.view.position;
  assign o_new_pos = e1_next.view.position;
  // Taken only when the update is not short, and then it fits
  assign o_amount = QTY_W'(e1_amount);
  assign o_open = e1_open;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e1_valid_r <= 1'b0;
    end else if (start) begin
      e1_valid_r <= 1'b1;
    end else if (e1_done) begin
      e1_valid_r <= 1'b0;
    end
  end

  // The record read for the engine is replaced by every later write to its slot
  always_ff @(posedge i_clk) begin
    if (start) begin
      e1_op_r <= start_op;
      e1_slot_r <= start_slot;
      e1_upd_r <= (start_op == OP_UPDATE) ? pq_head : '0;
      e1_value_r <= i_pos_wr_data;
      e1_have_r <= i_wr_en && i_wr_slot == start_slot;
      e1_rec_r <= i_wr_data;
    end else if (e1_valid_r) begin
      e1_have_r <= 1'b1;
      e1_rec_r  <= (i_wr_en && !e1_write && i_wr_slot == e1_slot_r) ? i_wr_data : e1_rec;
    end
  end

  // Software handshakes; a read answers with the record as it stands in the
  // cycle it completes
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
      if (start && start_op == OP_READ) rd_busy_r <= 1'b1;
      else if (rd_done_r) rd_busy_r <= 1'b0;
      if (start && start_op == OP_WRITE) wr_busy_r <= 1'b1;
      else if (wr_done_r) wr_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (e1_done && e1_op_r == OP_READ) begin
      rd_data_r <= e1_base.view;
    end
  end

  assign o_pos_rd_done = rd_done_r;
  assign o_pos_rd_data = rd_data_r;
  assign o_pos_wr_done = wr_done_r;

`ifndef SYNTHESIS
  logic started_r;

  always_ff @(posedge i_clk) started_r <= start;

  a_held_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_check && o_write |-> o_data_held == o_data)
  else $error("ut_risk_engine: held write for S1 differs from the engine's write");

  a_held_for_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_check && started_r |-> !o_write)
  else $error("ut_risk_engine: write in the S1 cycle after the engine's start");

  a_pos_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rd_busy_r && !rd_done_r |-> i_pos_rd_valid)
  else $error("ut_risk_engine: software read dropped before done");
`endif

endmodule
