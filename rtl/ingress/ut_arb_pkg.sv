// Feed arbiter sizes and standby buffer records
package ut_arb_pkg;
  import ut_pkg::*;

  parameter int unsigned RING_WORDS = 1024;
  parameter int unsigned MAX_FRAME_WORDS = (MAX_PAYLOAD_BYTES - PKT_HDR_BYTES) / 4;
  parameter int unsigned DESC_DEPTH = 16;

  parameter int unsigned RING_AW = $clog2(RING_WORDS);
  parameter int unsigned RING_PTR_W = RING_AW + 1;
  parameter int unsigned LEN_W = $clog2(MAX_FRAME_WORDS + 1);
  parameter int unsigned DESC_AW = $clog2(DESC_DEPTH);
  parameter int unsigned DESC_CNT_W = DESC_AW + 1;
  parameter int unsigned GAP_W = 24;
  parameter int unsigned TIME_W = 32;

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
