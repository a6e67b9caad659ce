// Takes back the reservations of a frame that ends bad, in one cycle. Every
// slot record keeps the quantities that the latest frame to reserve on it
// added (frame_buy, frame_sell), and two flags per slot say what they are:
// in_frame while the open frame is reserving there, voided once that frame
// has ended bad. A frame end clears every in_frame flag as it leaves risk, and
// a bad one turns each into voided, so from then on every reader subtracts the
// frame's quantities. The next write of the slot folds them out of the record
// and clears voided.
module ut_risk_undo
  import ut_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Writes to the position store
    input logic  i_write,
    input logic  i_resv,
    input slot_t i_slot,

    // Frame end leaving risk
    input logic i_end,
    input logic i_end_good,

    // Flags of both legs in S1, as they stand after this cycle
    input  slot_t [1:0] i_view_slot,
    output logic  [1:0] o_view_in_frame,
    output logic  [1:0] o_view_voided,

    // Flag of the engine's slot as it stands in this cycle
    input  slot_t i_engine_slot,
    output logic  o_engine_voided
);

  logic [NUM_INSTRUMENTS-1:0] in_frame_r;
  logic [NUM_INSTRUMENTS-1:0] voided_r;
  logic [NUM_INSTRUMENTS-1:0] hit;
  logic drop;

  assign drop = i_end && !i_end_good;

  always_comb begin
    hit = '0;
    hit[i_slot] = i_write;
  end

  // A reservation written in the cycle of a frame end belongs to the frame
  // that ends, so the end takes it along
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= '0;
      voided_r   <= '0;
    end else begin
      in_frame_r <= i_end ? '0 : (in_frame_r | (i_resv ? hit : '0));
      voided_r   <= (voided_r & ~hit) | (drop ? (in_frame_r | (i_resv ? hit : '0)) : '0);
    end
  end

  // Views
  always_comb begin
    for (int leg = 0; leg < 2; leg++) begin
      logic write_here;
      write_here = i_write && i_slot == i_view_slot[leg];
      o_view_in_frame[leg] = !i_end && (in_frame_r[i_view_slot[leg]] || (i_resv && write_here));
      o_view_voided[leg] = (voided_r[i_view_slot[leg]] && !write_here) ||
          (drop && (in_frame_r[i_view_slot[leg]] || (i_resv && write_here)));
    end
  end

  assign o_engine_voided = voided_r[i_engine_slot];

`ifndef SYNTHESIS
  a_resv_is_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_resv |-> i_write)
  else $error("ut_risk_undo: reservation without a write");

  a_flags_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (in_frame_r & voided_r) == '0)
  else $error("ut_risk_undo: a slot both in the open frame and voided");
`endif

endmodule
