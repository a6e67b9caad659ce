// Feed arbiter port widths and standby buffer records
package ut_arb_pkg;
  import ut_pkg::*;

  parameter int unsigned GAP_W = 24;

  // One message word as the ring holds it; the line frame ID is not kept
  typedef struct packed {
    msg_idx_t msg_idx;
    msg_type_e mtype;
    field_t field;
    logic last;
    logic [31:0] data;
  } ring_word_t;

  parameter int unsigned RING_WORD_W = $bits(ring_word_t);

  // Sequence difference with the upper half formed for both borrows and
  // chosen by the lower half's, so that no borrow runs through all 64 bits.
  // The plain form ended in a 64-bit ripple chain at medium synthesis effort.
  localparam int unsigned SEQ_HALF = SEQ_W / 2;

  function automatic seq_t seq_minus(seq_t a, seq_t b);
    logic [  SEQ_HALF:0] low;
    logic [SEQ_HALF-1:0] high;
    logic [SEQ_HALF-1:0] high_borrow;
    low = {1'b0, a[SEQ_HALF-1:0]} - {1'b0, b[SEQ_HALF-1:0]};
    high = a[SEQ_W-1:SEQ_HALF] - b[SEQ_W-1:SEQ_HALF];
    high_borrow = a[SEQ_W-1:SEQ_HALF] - b[SEQ_W-1:SEQ_HALF] - 1'b1;
    return {low[SEQ_HALF] ? high_borrow : high, low[SEQ_HALF-1:0]};
  endfunction

endpackage
