// Per-slot flags of the book: stale, touched-in-frame and the two copies of
// the trading status with their current and dirty bits. A status written in
// a frame goes to the copy that current does not select, and the frame's
// verdict either flips current or drops the write, for every slot at once.
// A usable bit per slot (open and not stale) is kept beside them, so that
// every leg of an entry can be judged from one bit. Every effect reaches the
// flags a cycle after it comes in: for a message because the status result
// comes late in its cycle and would have to reach the flags of every slot, and
// for a frame end or loss to keep it behind the last leg check of the message
// ahead.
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
    input  slot_t          [         1:0] i_rd_slot,
    output logic           [         1:0] o_rd_stale,
    output trading_state_e [         1:0] o_rd_state,
    input  slot_t          [NUM_LEGS-1:0] i_usable_slot,
    output logic           [NUM_LEGS-1:0] o_usable
);

  // Message effects, a cycle late
  logic bbo_valid_r;
  slot_t bbo_slot_r;
  logic bbo_good_r;
  logic status_valid_r;
  slot_t status_slot_r;
  trading_state_e status_state_r;

  // Frame end and loss, a cycle late
  logic end_valid_r;
  logic end_good_r;
  logic loss_r;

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
  trading_state_e [NUM_INSTRUMENTS-1:0] copy0_nxt;
  trading_state_e [NUM_INSTRUMENTS-1:0] copy1_nxt;
  logic [NUM_INSTRUMENTS-1:0] usable_r;
  logic [NUM_INSTRUMENTS-1:0] usable_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bbo_valid_r <= 1'b0;
      status_valid_r <= 1'b0;
      end_valid_r <= 1'b0;
      loss_r <= 1'b0;
    end else begin
      bbo_valid_r <= i_bbo_valid;
      status_valid_r <= i_status_valid;
      end_valid_r <= i_end_valid;
      loss_r <= i_loss;
    end
  end

  always_ff @(posedge i_clk) begin
    bbo_slot_r <= i_bbo_slot;
    bbo_good_r <= i_bbo_good;
    status_slot_r <= i_status_slot;
    status_state_r <= i_status_state;
    end_good_r <= i_end_good;
  end

  // Message effects first, then the verdict or loss of a later token
  always_comb begin
    stale_nxt   = stale_r;
    touched_nxt = touched_r;
    current_nxt = current_r;
    dirty_nxt   = dirty_r;

    if (bbo_valid_r) begin
      stale_nxt[bbo_slot_r]   = !bbo_good_r;
      touched_nxt[bbo_slot_r] = 1'b1;
    end
    if (status_valid_r) begin
      dirty_nxt[status_slot_r]   = 1'b1;
      touched_nxt[status_slot_r] = 1'b1;
    end

    if (end_valid_r) begin
      if (end_good_r) begin
        current_nxt = current_nxt ^ dirty_nxt;
      end else begin
        stale_nxt = stale_nxt | touched_nxt;
      end
      dirty_nxt   = '0;
      touched_nxt = '0;
    end
    if (loss_r) begin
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
  always_comb begin
    copy0_nxt = copy0_r;
    copy1_nxt = copy1_r;
    if (status_valid_r) begin
      if (current_r[status_slot_r]) begin
        copy0_nxt[status_slot_r] = status_state_r;
      end else begin
        copy1_nxt[status_slot_r] = status_state_r;
      end
    end
  end

  // Usable: the status as reads see it is open and the slot is not stale
  always_comb begin
    for (int unsigned s = 0; s < NUM_INSTRUMENTS; s++) begin
      usable_nxt[s] = !stale_nxt[s] &&
          (((current_nxt[s] ^ dirty_nxt[s]) ? copy1_nxt[s] : copy0_nxt[s]) == TRD_OPEN);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy0_r  <= '{default: TRD_HALTED};
      copy1_r  <= '{default: TRD_HALTED};
      usable_r <= '0;
    end else begin
      copy0_r  <= copy0_nxt;
      copy1_r  <= copy1_nxt;
      usable_r <= usable_nxt;
    end
  end

  // Reads see the speculative copy while dirty
  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      o_rd_stale[p] = stale_r[i_rd_slot[p]];
      o_rd_state[p] = (current_r[i_rd_slot[p]] ^ dirty_r[i_rd_slot[p]]) ? copy1_r[i_rd_slot[p]] :
          copy0_r[i_rd_slot[p]];
    end
    for (int unsigned x = 0; x < NUM_LEGS; x++) begin
      o_usable[x] = usable_r[i_usable_slot[x]];
    end
  end

`ifndef SYNTHESIS
  a_one_message_effect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_bbo_valid && i_status_valid))
  else $error("ut_book_state: BBO and status in one cycle");

  a_token_effects_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (end_valid_r || loss_r) |-> !(bbo_valid_r || status_valid_r))
  else $error("ut_book_state: verdict or loss together with a message effect");

  for (genvar x = 0; x < NUM_LEGS; x++) begin : g_usable_check
    a_usable_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_usable[x] == (!stale_r[i_usable_slot[x]] &&
        (((current_r[i_usable_slot[x]] ^ dirty_r[i_usable_slot[x]]) ?
        copy1_r[i_usable_slot[x]] : copy0_r[i_usable_slot[x]]) == TRD_OPEN)))
    else $error("ut_book_state: usable bit of leg %0d differs from the flags", x);
  end

  a_dirty_touched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (dirty_r & ~touched_r) == '0)
  else $error("ut_book_state: dirty slot not touched");
`endif

endmodule
