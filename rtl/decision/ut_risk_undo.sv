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

    // Flags of every leg in S1, as they stand after this cycle, looked up
    // with the slots of the start cycle
    input  slot_t     [NUM_LEGS-1:0] i_start_slot,
    input  leg_mask_t                i_view_write,
    output leg_mask_t                o_view_in_frame,
    output leg_mask_t                o_view_voided,

    // Flag of the engine's slot in this cycle and after it
    input  slot_t i_engine_slot,
    output logic  o_engine_voided,
    output logic  o_engine_voided_next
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

  // Views. Every leg's flags are looked up in the start cycle, as they will
  // stand in S1, and S1 adds only its own write, whose hit the caller also
  // compared in the start cycle. This keeps the lookups and the slot
  // compares out of the S1 paths.
  leg_mask_t leg_in_frame_r;
  leg_mask_t leg_voided_r;

  always_ff @(posedge i_clk) begin
    for (int leg = 0; leg < NUM_LEGS; leg++) begin
      logic start_write;
      start_write = i_write && i_slot == i_start_slot[leg];
      leg_in_frame_r[leg] <= !i_end && (in_frame_r[i_start_slot[leg]] || (i_resv && start_write));
      leg_voided_r[leg] <= (voided_r[i_start_slot[leg]] && !start_write) ||
          (drop && (in_frame_r[i_start_slot[leg]] || (i_resv && start_write)));
    end
  end

  always_comb begin
    for (int leg = 0; leg < NUM_LEGS; leg++) begin
      o_view_in_frame[leg] = !i_end && (leg_in_frame_r[leg] || (i_resv && i_view_write[leg]));
      o_view_voided[leg] = (leg_voided_r[leg] && !i_view_write[leg]) ||
          (drop && (leg_in_frame_r[leg] || (i_resv && i_view_write[leg])));
    end
  end

  // Engine's slot
  logic engine_write;

  assign engine_write = i_write && i_slot == i_engine_slot;
  assign o_engine_voided = voided_r[i_engine_slot];
  assign o_engine_voided_next = (voided_r[i_engine_slot] && !engine_write) ||
      (drop && (in_frame_r[i_engine_slot] || (i_resv && engine_write)));

`ifndef SYNTHESIS
  a_resv_is_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_resv |-> i_write)
  else $error("ut_risk_undo: reservation without a write");

  // Slots and the engine's flag of the cycle before, for the checks below
  slot_t [NUM_LEGS-1:0] start_slot_r;
  slot_t engine_slot_r;
  logic engine_voided_next_r;
  logic after_reset_r;

  always_ff @(posedge i_clk) begin
    start_slot_r <= i_start_slot;
    engine_slot_r <= i_engine_slot;
    engine_voided_next_r <= o_engine_voided_next;
    after_reset_r <= i_rst_n;
  end

  for (genvar leg = 0; leg < NUM_LEGS; leg++) begin : g_leg_checks
    a_leg_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     after_reset_r |->
                     leg_in_frame_r[leg] == in_frame_r[start_slot_r[leg]] &&
                     leg_voided_r[leg] == voided_r[start_slot_r[leg]])
    else $error("ut_risk_undo: leg %0d flags differ from the flags of its slot", leg);
  end

  a_engine_flag_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   after_reset_r && i_engine_slot == engine_slot_r |->
                   o_engine_voided == engine_voided_next_r)
  else $error("ut_risk_undo: engine's next flag differs from the flag a cycle later");

  a_flags_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (in_frame_r & voided_r) == '0)
  else $error("ut_risk_undo: a slot both in the open frame and voided");
`endif

endmodule
