// Risk's running totals over all slots: the gross position (sum of
// |position|) and the open quantity. Engine writes reach both a cycle after
// the write, together, and a passed decision's reservation joins the open
// total from S3. The open frame's reservations are summed apart as well, so
// that a bad frame end takes them out of the open total at once.
module ut_risk_totals
  import ut_pkg::*;
#(
    parameter int unsigned GROSS_W = POS_W + SLOT_W,
    parameter int unsigned OPEN_W  = QTY_W + SLOT_W + 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Engine write of one slot
    input logic i_write,
    input logic i_update,
    input logic i_short,
    input pos_t i_old_pos,
    input pos_t i_new_pos,
    input qty_t i_amount,
    input qty_t i_open,

    // Reservation of a passed decision, both legs
    input logic              i_resv,
    input logic [OPEN_W-1:0] i_resv_qty,

    // Frame end leaving risk
    input logic i_end,
    input logic i_end_good,

    output logic        [GROSS_W-1:0] o_gross,
    output logic        [ OPEN_W-1:0] o_open_total,
    // What the gross check adds to the two totals in this cycle
    output logic signed [   OPEN_W:0] o_check_adjust,
    output logic                      o_acct_err
);

  // Engine writes count one cycle late, which only overstates the sum
  logic delta_valid_r;
  logic acct_err_r;
  pos_t delta_old_r;
  pos_t delta_new_r;
  qty_t delta_removed_r;
  logic [POS_W-1:0] abs_old;
  logic [POS_W-1:0] abs_new;
  logic [GROSS_W-1:0] gross_r;
  logic [GROSS_W-1:0] gross_nxt;
  logic [OPEN_W-1:0] open_total_r;
  logic [OPEN_W-1:0] frame_open_r;
  logic [OPEN_W-1:0] resv_qty;
  logic drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delta_valid_r <= 1'b0;
      acct_err_r <= 1'b0;
    end else begin
      delta_valid_r <= i_write;
      acct_err_r <= i_write && i_short;
    end
  end

  always_ff @(posedge i_clk) begin
    delta_old_r <= i_old_pos;
    delta_new_r <= i_new_pos;
    delta_removed_r <= !i_update ? '0 : (i_short ? i_open : i_amount);
  end

  assign abs_old   = delta_old_r[POS_W-1] ? POS_W'(-delta_old_r) : POS_W'(delta_old_r);
  assign abs_new   = delta_new_r[POS_W-1] ? POS_W'(-delta_new_r) : POS_W'(delta_new_r);
  assign gross_nxt = gross_r + GROSS_W'(abs_new) - GROSS_W'(abs_old);

  // A reservation written in the cycle of a bad end is the ending frame's,
  // so it never reaches the open total
  assign resv_qty  = i_resv ? i_resv_qty : '0;
  assign drop      = i_end && !i_end_good;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_init_done) begin
      gross_r <= '0;
      open_total_r <= '0;
      frame_open_r <= '0;
    end else begin
      if (delta_valid_r) gross_r <= gross_nxt;
      open_total_r <= open_total_r + (drop ? '0 : resv_qty) - (drop ? frame_open_r : '0) -
          (delta_valid_r ? OPEN_W'(delta_removed_r) : '0);
      frame_open_r <= i_end ? '0 : frame_open_r + resv_qty;
    end
  end

  // The check sees this cycle's reservation and this cycle's bad end, but not
  // yet this cycle's engine delta
  assign o_check_adjust = drop ? -$signed({1'b0, frame_open_r}) : $signed({1'b0, resv_qty});

  assign o_gross = gross_r;
  assign o_open_total = open_total_r;
  assign o_acct_err = acct_err_r;

`ifndef SYNTHESIS
  a_short_is_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write && i_short |-> i_update)
  else $error("ut_risk_totals: an accounting error from a software write");
`endif

endmodule
