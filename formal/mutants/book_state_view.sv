// Book flag state with its read ports shown from the first reset on
module book_state_view
  import ut_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic  i_bbo_valid,
    input slot_t i_bbo_slot,
    input logic  i_bbo_good,

    input logic           i_status_valid,
    input slot_t          i_status_slot,
    input trading_state_e i_status_state,

    input logic i_end_valid,
    input logic i_end_good,
    input logic i_loss,

    input  slot_t [1:0] i_rd_slot,
    input  slot_t [NUM_LEGS-1:0] i_usable_slot,
    output logic [2 + 2 * $bits(trading_state_e) + NUM_LEGS - 1:0] o_view
);

  logic [1:0] rd_stale;
  trading_state_e [1:0] rd_state;
  logic [NUM_LEGS-1:0] usable;
  logic reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  ut_book_state u_state (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_bbo_valid   (i_bbo_valid),
      .i_bbo_slot    (i_bbo_slot),
      .i_bbo_good    (i_bbo_good),
      .i_status_valid(i_status_valid),
      .i_status_slot (i_status_slot),
      .i_status_state(i_status_state),
      .i_end_valid   (i_end_valid),
      .i_end_good    (i_end_good),
      .i_loss        (i_loss),
      .i_rd_slot     (i_rd_slot),
      .o_rd_stale    (rd_stale),
      .o_rd_state    (rd_state),
      .i_usable_slot (i_usable_slot),
      .o_usable      (usable)
  );

  assign o_view = reset_seen_r ? {rd_stale, rd_state, usable} : '0;

endmodule
