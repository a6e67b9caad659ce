// Book records shared by the book's submodules
package ut_book_pkg;
  import ut_pkg::*;

  parameter int unsigned PUPD_QUEUE_DEPTH = 8;
  parameter int unsigned HOLD_DEPTH = 4;

  // Cycles from a book write or a cut to its BOOK event, enough for the
  // last of four lanes to resolve
  parameter int unsigned BOOK_EV_DELAY = 4;

  typedef struct packed {
    logic  valid;
    pair_t pair;
  } fo_lane_t;

  typedef fo_lane_t [FANOUT-1:0] fo_word_t;

  parameter int unsigned FO_WORD_W = $bits(fo_word_t);

  typedef struct packed {
    inst_id_t inst_id;
    price_t bid;
    price_t ask;
    bbo_qty_t bid_qty;
    bbo_qty_t ask_qty;
    seq_t seq;
  } book_word_t;

  parameter int unsigned BOOK_WORD_W = $bits(book_word_t);

  // One fan-out lane after its leg-table check
  typedef struct packed {
    logic ok;
    pair_t pair;
    lane_t lane;
    leg_mask_t leg_mask;
    slot_t [NUM_LEGS-1:0] slot;
    logic tradable;
    logic weighted;
  } lane_rec_t;

  // What every update of one message shares
  typedef struct packed {
    leg_quote_t quote;
    weight_t weight;
    epoch_t epoch;
    seq_t seq;
    msg_idx_t msg_idx;
    frame_id_t frame_id;
    msg_tag_t tag;
  } issue_ctx_t;

  // Frame-end and commit records on their way to the pair stream
  typedef struct packed {
    pk_kind_e kind;
    frame_end_t fend;
    epoch_t epoch;
    seq_t seq;
    frame_id_t frame_id;
  } ctl_rec_t;

  // A BOOK event on its way through the delay
  typedef struct packed {
    logic valid;
    msg_tag_t tag;
    logic cut;
  } book_ev_t;

endpackage
