// Integrity monitor constants, reset configuration and internal records
package ut_mon_pkg;
  import ut_pkg::*;

  // Tap delay of each stage's event, in stage_e order. INGRESS and FIELD are
  // stamped at the port cycle of the word, two cycles before the token leaves
  // the arbiter, so their taps include those two cycles.
  parameter int unsigned STAGE_TAP[NUM_STAGES] = '{3, 1, 3, 4, 1, 1, 1, 0, 1, 1, 1, 0};

  function automatic int unsigned max_tap();
    int unsigned result = 0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (STAGE_TAP[s] > result) result = STAGE_TAP[s];
    end
    return result;
  endfunction

  parameter int unsigned MAX_TAP = max_tap();

  // An event of reference cycle T is on o_chk in cycle T + CHK_DELAY
  parameter int unsigned CHK_DELAY = MAX_TAP + 1;

  // Banks by tag[2:0], each with its own queue, records and two checkers
  parameter int unsigned NUM_BANKS = 8;
  parameter int unsigned BANK_W = $clog2(NUM_BANKS);
  parameter int unsigned BANK_TAGS = NUM_MSG_TAGS / NUM_BANKS;
  parameter int unsigned ROW_W = $clog2(BANK_TAGS);
  parameter int unsigned QUEUE_DEPTH = 8;

  // Timestamps inside the monitor keep their low bits only
  parameter int unsigned MTS_W = 17;
  parameter logic [MTS_W-1:0] MTS_SAT = '1;

  parameter int unsigned LANE_STAGES = NUM_STAGES - NUM_MSG_STAGES;
  parameter int unsigned LSTAGE_W = $clog2(LANE_STAGES);
  parameter int unsigned MSTAGE_W = $clog2(NUM_MSG_STAGES);

  typedef logic [MTS_W-1:0] mts_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [BANK_W-1:0] bank_t;

  // Stages whose window counts from the order port's last stall
  function automatic bit port_stage(stage_e stage);
    return stage == STG_ORDER || stage == STG_BEAT || stage == STG_VERDICT;
  endfunction

  // Trigger records
  typedef enum logic [1:0] {
    MSG_IDLE   = 2'd0,
    MSG_LIVE   = 2'd1,
    MSG_FANNED = 2'd2
  } msg_state_e;

  typedef struct packed {
    msg_state_e state;
    logic old;
    logic [MSTAGE_W-1:0] stage;
    mts_t ts;
  } msg_rec_t;

  typedef struct packed {
    logic live;
    logic used;
    logic old;
    logic [LSTAGE_W-1:0] stage;
    mts_t ts;
  } lane_rec_t;

  // One queue entry holds a bank's events of one reference cycle
  typedef struct packed {
    row_t  row;
    lane_t lane;
    logic  last;
  } qev_t;

  typedef struct packed {
    mts_t ts;
    mts_t stall_age_prev;
    logic stall;
    logic [NUM_STAGES-1:0] mask;
    qev_t [NUM_STAGES-1:0] ev;
  } qentry_t;

  // Deadline limits of a waiting stage: the largest MAX among the stages that
  // may follow it, apart from those under the order port rule
  typedef struct packed {
    logic has_n;
    logic [MON_WIN_W-1:0] max_n;
    logic has_p;
    logic [MON_WIN_W-1:0] max_p;
  } dl_t;

  // A violation on its way to the cause latch
  typedef struct packed {
    logic   valid;
    vio_e   kind;
    stage_e stage;
    row_t   row;
    lane_t  lane;
    logic   no_prev;
    mts_t   ts_prev;
    mts_t   ts_event;
  } bank_vio_t;

  // Reset map: exactly the transitions the design makes
  function automatic mon_cfg_t cfg_reset();
    mon_cfg_t cfg = '0;
    cfg.enable = 1'b1;

    cfg.map[STG_LOOKUP].prev_ok[STG_INGRESS] = 1'b1;
    cfg.map[STG_FIELD].prev_ok[STG_LOOKUP] = 1'b1;
    cfg.map[STG_BOOK].prev_ok[STG_INGRESS] = 1'b1;
    cfg.map[STG_BOOK].prev_ok[STG_LOOKUP] = 1'b1;
    cfg.map[STG_BOOK].prev_ok[STG_FIELD] = 1'b1;
    cfg.map[STG_FANOUT].prev_ok[STG_BOOK] = 1'b1;
    cfg.map[STG_ESTIMATE].prev_ok[STG_FANOUT] = 1'b1;
    cfg.map[STG_COMPARE].prev_ok[STG_ESTIMATE] = 1'b1;
    cfg.map[STG_DECIDE].prev_ok[STG_COMPARE] = 1'b1;
    cfg.map[STG_RISK].prev_ok[STG_DECIDE] = 1'b1;
    cfg.map[STG_ORDER].prev_ok[STG_RISK] = 1'b1;
    cfg.map[STG_BEAT].prev_ok[STG_ORDER] = 1'b1;
    cfg.map[STG_VERDICT].prev_ok[STG_RISK] = 1'b1;
    cfg.map[STG_VERDICT].prev_ok[STG_ORDER] = 1'b1;
    cfg.map[STG_VERDICT].prev_ok[STG_BEAT] = 1'b1;

    cfg.map[STG_LOOKUP].end_ok = 1'b1;
    cfg.map[STG_BOOK].end_ok = 1'b1;
    cfg.map[STG_DECIDE].end_ok = 1'b1;
    cfg.map[STG_RISK].end_ok = 1'b1;
    cfg.map[STG_VERDICT].end_ok = 1'b1;

    // Minima stay 0. Maxima leave room for replays, stalls and queues.
    cfg.win[STG_LOOKUP].max = 16'd1023;
    cfg.win[STG_FIELD].max = 16'd1023;
    cfg.win[STG_BOOK].max = 16'd1023;
    cfg.win[STG_FANOUT].max = 16'd1023;
    cfg.win[STG_ESTIMATE].max = 16'd1023;
    cfg.win[STG_COMPARE].max = 16'd255;
    cfg.win[STG_DECIDE].max = 16'd255;
    cfg.win[STG_RISK].max = 16'd1023;
    cfg.win[STG_ORDER].max = 16'd4095;
    cfg.win[STG_BEAT].max = 16'd4095;
    cfg.win[STG_VERDICT].max = 16'd16383;
    return cfg;
  endfunction

  parameter mon_cfg_t MON_CFG_RESET = cfg_reset();

  // Deadline limits of a configuration, as the monitor's sweep builds them
  typedef dl_t [NUM_STAGES-1:0] dl_table_t;

  function automatic dl_table_t deadline_limits(mon_map_t [NUM_STAGES-1:0] map,
                                                mon_win_t [NUM_STAGES-1:0] win);
    dl_table_t result = '0;
    for (int p = 0; p < NUM_STAGES; p++) begin
      for (int q = 1; q < NUM_STAGES; q++) begin
        if (map[q].prev_ok[p]) begin
          if (port_stage(stage_e'(q))) begin
            result[p].has_p = 1'b1;
            if (win[q].max > result[p].max_p) result[p].max_p = win[q].max;
          end else begin
            result[p].has_n = 1'b1;
            if (win[q].max > result[p].max_n) result[p].max_n = win[q].max;
          end
        end
      end
    end
    return result;
  endfunction

  parameter dl_table_t DL_RESET = deadline_limits(MON_CFG_RESET.map, MON_CFG_RESET.win);

endpackage
