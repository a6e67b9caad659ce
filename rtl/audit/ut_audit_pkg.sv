// Types shared by the decision log's submodules
package ut_audit_pkg;
  import ut_pkg::*;

  // Outcomes wait for the monitor in one queue per source
  parameter int unsigned AUD_QUEUE_DEPTH = 128;

  // Stages kept in the history tables, ingress to first beat
  parameter int unsigned AUD_HIST_STAGES = NUM_STAGES - 1;
  parameter int unsigned AUD_MSG_DEPTH = NUM_MSG_TAGS;
  parameter int unsigned AUD_LANE_DEPTH = NUM_TRIGGERS;
  parameter int unsigned AUD_WALK_CYCLES = AUD_LANE_DEPTH;

  parameter logic [LOG_DELTA_W-1:0] DELTA_SAT = 16'hFFFE;
  parameter logic [LOG_DELTA_W-1:0] DELTA_NONE = 16'hFFFF;
  parameter int unsigned DELTA_PARTS = TS_W / LOG_DELTA_W;
  parameter int unsigned SERIAL_HALF = 32;

  typedef logic [TS_W-1:0] ts_t;
  typedef logic [$clog2(LOG_DEPTH)-1:0] ring_ptr_t;
  typedef logic [$clog2(LOG_BEATS)-1:0] beat_t;

  // One outcome as it waits for the monitor, and its cycle
  typedef struct packed {
    logic      risk;
    order_id_t order_id;
    pair_t     pair;
    outcome_e  outcome;
    reject_e   reason;
    dec_info_t info;
  } aud_meta_t;

  typedef struct packed {
    aud_meta_t meta;
    ts_t       ts;
  } aud_out_t;

  // What the delta stage keeps of one stage
  typedef struct packed {
    logic reached;
    logic sat;
    logic [LOG_DELTA_W-1:0] low;
  } aud_delta_t;

endpackage
