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

endpackage
