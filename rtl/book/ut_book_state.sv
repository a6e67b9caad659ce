// Per-slot flags of the book: stale, touched-in-frame and the two copies of
// the trading status with their current and dirty bits. A status written in
// a frame goes to the copy that current does not select, and the frame's
// verdict either flips current or drops the write, for every slot at once.
module ut_book_state
  import ut_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // BBO at its ask price
    input logic  i_bbo_valid,
    input slot_t i_bbo_slot,
    input logic  i_bbo_good,

    // Status message
    input logic           i_status_valid,
    input slot_t          i_status_slot,
    input trading_state_e i_status_state,

    // Frame verdict and loss
    input logic i_end_valid,
    input logic i_end_good,
    input logic i_loss,

    // Read ports
    input  slot_t          [2:0] i_rd_slot,
    output logic           [2:0] o_rd_stale,
    output trading_state_e [2:0] o_rd_state
);

  logic [NUM_INSTRUMENTS-1:0] stale_r;
  logic [NUM_INSTRUMENTS-1:0] touched_r;
  logic [NUM_INSTRUMENTS-1:0] current_r;
  logic [NUM_INSTRUMENTS-1:0] dirty_r;
  trading_state_e [NUM_INSTRUMENTS-1:0] copy0_r;
  trading_state_e [NUM_INSTRUMENTS-1:0] copy1_r;

  logic [NUM_INSTRUMENTS-1:0] stale_nxt;
  logic [NUM_INSTRUMENTS-1:0] touched_nxt;
  logic [NUM_INSTRUMENTS-1:0] current_nxt;
  logic [NUM_INSTRUMENTS-1:0] dirty_nxt;

  // Message effects first, then the verdict or loss of a later token
  always_comb begin
    stale_nxt   = stale_r;
    touched_nxt = touched_r;
    current_nxt = current_r;
    dirty_nxt   = dirty_r;

    if (i_bbo_valid) begin
      stale_nxt[i_bbo_slot]   = !i_bbo_good;
      touched_nxt[i_bbo_slot] = 1'b1;
    end
    if (i_status_valid) begin
      dirty_nxt[i_status_slot]   = 1'b1;
      touched_nxt[i_status_slot] = 1'b1;
    end

    if (i_end_valid) begin
      if (i_end_good) begin
        current_nxt = current_nxt ^ dirty_nxt;
      end else begin
        stale_nxt = stale_nxt | touched_nxt;
      end
      dirty_nxt   = '0;
      touched_nxt = '0;
    end
    if (i_loss) begin
      stale_nxt = '1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r   <= '1;
      touched_r <= '0;
      current_r <= '0;
      dirty_r   <= '0;
    end else begin
      stale_r   <= stale_nxt;
      touched_r <= touched_nxt;
      current_r <= current_nxt;
      dirty_r   <= dirty_nxt;
    end
  end

  // Status copies: the write goes to the copy current does not select
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy0_r <= '{default: TRD_HALTED};
      copy1_r <= '{default: TRD_HALTED};
    end else if (i_status_valid) begin
      if (current_r[i_status_slot]) begin
        copy0_r[i_status_slot] <= i_status_state;
      end else begin
        copy1_r[i_status_slot] <= i_status_state;
      end
    end
  end

  // Reads see the speculative copy while dirty
  always_comb begin
    for (int unsigned p = 0; p < 3; p++) begin
      o_rd_stale[p] = stale_r[i_rd_slot[p]];
      o_rd_state[p] = (current_r[i_rd_slot[p]] ^ dirty_r[i_rd_slot[p]]) ? copy1_r[i_rd_slot[p]] :
          copy0_r[i_rd_slot[p]];
    end
  end

`ifndef SYNTHESIS
  a_one_message_effect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_bbo_valid && i_status_valid))
  else $error("ut_book_state: BBO and status in one cycle");

  a_token_effects_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_end_valid || i_loss) |-> !(i_bbo_valid || i_status_valid))
  else $error("ut_book_state: verdict or loss together with a message effect");

  a_dirty_touched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (dirty_r & ~touched_r) == '0)
  else $error("ut_book_state: dirty slot not touched");
`endif

endmodule
