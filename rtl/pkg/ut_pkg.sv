// Shared parameters, protocol encodings and the records passed between units
package ut_pkg;

  // Build sizes. Only the reduced layout build overrides them by define.
`ifdef UT_NUM_INSTRUMENTS
  parameter int unsigned NUM_INSTRUMENTS = `UT_NUM_INSTRUMENTS;
`else
  parameter int unsigned NUM_INSTRUMENTS = 1024;
`endif
`ifdef UT_NUM_PAIRS
  parameter int unsigned NUM_PAIRS = `UT_NUM_PAIRS;
`else
  parameter int unsigned NUM_PAIRS = 256;
`endif
  parameter int unsigned FANOUT = 4;
  parameter int unsigned SLOT_W = $clog2(NUM_INSTRUMENTS);
  parameter int unsigned PAIR_W = $clog2(NUM_PAIRS);
  parameter int unsigned LANE_W = $clog2(FANOUT);

  // A pair-table entry is a pair (legs a and b) or a basket (legs a, b, c)
  parameter int unsigned NUM_LEGS = 3;
  parameter int unsigned LEG_W = 2;

  // Pair updates the book may send ahead of the estimator's credit returns
  parameter int unsigned PUPD_CREDITS = 3;

  // Port widths
  parameter int unsigned FEED_W = 32;
  parameter int unsigned KEEP_W = FEED_W / 8;
  parameter int unsigned ORD_W = 512;
  parameter int unsigned ORD_BYTES = ORD_W / 8;
  parameter int unsigned LOG_W = 64;
  parameter int unsigned APB_AW = 20;
  parameter int unsigned APB_DW = 32;

  // Field widths
  parameter int unsigned SEQ_W = 64;
  parameter int unsigned MSG_IDX_W = 16;
  parameter int unsigned FRAME_ID_W = 16;
  parameter int unsigned EPOCH_W = 16;
  parameter int unsigned INST_ID_W = 32;
  parameter int unsigned PRICE_W = 32;
  parameter int unsigned MID_W = PRICE_W + 1;
  parameter int unsigned BBO_QTY_W = 32;
  parameter int unsigned MID_FRAC = 12;
  parameter int unsigned WMID_W = MID_W + MID_FRAC;
  parameter int unsigned WEIGHT_FRAC = 12;
  parameter int unsigned WEIGHT_W = WEIGHT_FRAC + 2;
  parameter int unsigned QTY_W = 24;
  parameter int unsigned POS_W = 32;
  parameter int unsigned ORDER_ID_W = 32;
  parameter int unsigned GEN_W = 8;
  parameter int unsigned TS_W = 64;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [PAIR_W-1:0] pair_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [LEG_W-1:0] leg_t;
  typedef logic [NUM_LEGS-1:0] leg_mask_t;

  // Leg numbers within an entry
  parameter leg_t LEG_A = leg_t'(0);
  parameter leg_t LEG_B = leg_t'(1);
  parameter leg_t LEG_C = leg_t'(2);
  parameter leg_t LEG_NONE = leg_t'(NUM_LEGS);

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [MSG_IDX_W-1:0] msg_idx_t;
  typedef logic [FRAME_ID_W-1:0] frame_id_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [INST_ID_W-1:0] inst_id_t;
  typedef logic signed [PRICE_W-1:0] price_t;
  typedef logic signed [MID_W-1:0] mid_t;
  typedef logic [BBO_QTY_W-1:0] bbo_qty_t;

  // Mid with MID_FRAC fraction bits of a half tick, and the weight u of a
  // BBO, value u / 2^WEIGHT_FRAC in [-1, 1]
  typedef logic signed [WMID_W-1:0] wmid_t;
  typedef logic signed [WEIGHT_W-1:0] weight_t;
  typedef logic [QTY_W-1:0] qty_t;
  typedef logic signed [POS_W-1:0] pos_t;
  typedef logic [ORDER_ID_W-1:0] order_id_t;
  typedef logic [GEN_W-1:0] gen_t;

  // ---------------------------------------------------------------------------
  // Feed protocol
  // ---------------------------------------------------------------------------
  parameter int unsigned ETH_HDR_BYTES = 14;
  parameter int unsigned VLAN_TAG_BYTES = 4;
  parameter int unsigned IPV4_MIN_HDR_BYTES = 20;
  parameter int unsigned UDP_HDR_BYTES = 8;
  parameter int unsigned PKT_HDR_BYTES = 16;
  parameter int unsigned FCS_BYTES = 4;
  parameter int unsigned MIN_FRAME_BYTES = 64;
  parameter int unsigned MAX_FRAME_BYTES = 1522;
  parameter int unsigned MAX_PAYLOAD_BYTES = 1472;
  parameter logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  parameter logic [15:0] ETHERTYPE_VLAN = 16'h8100;
  parameter logic [7:0] IP_PROTO_UDP = 8'd17;

  typedef enum logic [7:0] {
    MSG_BBO = 8'h01,
    MSG_TRADE = 8'h02,
    MSG_STATUS = 8'h03,
    MSG_HEARTBEAT = 8'h04
  } msg_type_e;

  parameter int unsigned BBO_BYTES = 32;
  parameter int unsigned TRADE_BYTES = 24;
  parameter int unsigned STATUS_BYTES = 16;
  parameter int unsigned HEARTBEAT_BYTES = 8;

  // A field is one 32-bit word of a message, numbered from the message start
  parameter int unsigned FIELD_W = 3;
  typedef logic [FIELD_W-1:0] field_t;

  parameter field_t FLD_HDR = 3'd0;
  parameter field_t FLD_INST = 3'd1;
  parameter field_t FLD_BBO_BID_QTY = 3'd2;
  parameter field_t FLD_BBO_ASK_QTY = 3'd3;
  parameter field_t FLD_BBO_BID_PX = 3'd4;
  parameter field_t FLD_BBO_ASK_PX = 3'd5;
  parameter field_t FLD_BBO_TS_LO = 3'd6;
  parameter field_t FLD_BBO_TS_HI = 3'd7;
  parameter field_t FLD_TRADE_QTY = 3'd2;
  parameter field_t FLD_TRADE_PX = 3'd3;
  parameter field_t FLD_TRADE_TS_LO = 3'd4;
  parameter field_t FLD_TRADE_TS_HI = 3'd5;
  parameter field_t FLD_STATUS_STATE = 3'd2;
  parameter field_t FLD_STATUS_RSVD = 3'd3;
  parameter field_t FLD_HB_RSVD = 3'd1;

  typedef enum logic [1:0] {
    TRD_HALTED = 2'd0,
    TRD_OPEN = 2'd1,
    TRD_CLOSED = 2'd2,
    TRD_AUCTION = 2'd3
  } trading_state_e;

  // Frame verdicts
  typedef enum logic [3:0] {
    VRD_GOOD = 4'd0,
    VRD_FCS = 4'd1,
    VRD_MAC_ERR = 4'd2,
    VRD_RUNT = 4'd3,
    VRD_TRUNC = 4'd4,
    VRD_UDP_LEN = 4'd5,
    VRD_MSG_COUNT = 4'd6,
    VRD_MSG_FORMAT = 4'd7,
    VRD_RESET = 4'd8,
    VRD_LONG = 4'd9
  } verdict_e;

  // Header drop reasons, counted per line
  typedef enum logic [3:0] {
    DROP_NONE = 4'd0,
    DROP_NOT_MCAST = 4'd1,
    DROP_VLAN = 4'd2,
    DROP_ETHERTYPE = 4'd3,
    DROP_IP_VERSION = 4'd4,
    DROP_IP_CSUM = 4'd5,
    DROP_IP_FRAG = 4'd6,
    DROP_IP_PROTO = 4'd7,
    DROP_UDP_PORT = 4'd8,
    DROP_GROUP = 4'd9,
    DROP_DISABLED = 4'd10,
    DROP_INIT = 4'd11,
    DROP_RUNT_HDR = 4'd12
  } drop_e;

  // ---------------------------------------------------------------------------
  // Parser to arbiter, one record per line
  // ---------------------------------------------------------------------------
  parameter int unsigned LINE_FRAME_ID_W = 8;
  typedef logic [LINE_FRAME_ID_W-1:0] line_frame_id_t;

  typedef struct packed {
    line_frame_id_t frame_id;
    seq_t seq;
    msg_idx_t count;
  } pkt_hdr_t;

  typedef struct packed {
    line_frame_id_t frame_id;
    msg_idx_t msg_idx;
    msg_type_e mtype;
    field_t field;
    logic last;
    logic [31:0] data;
  } line_field_t;

  typedef struct packed {
    line_frame_id_t frame_id;
    verdict_e verdict;
  } line_verdict_t;

  // ---------------------------------------------------------------------------
  // Message stream: arbiter output, one token a cycle, no backpressure
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    TOK_FIELD = 3'd0,
    TOK_FRAME_START = 3'd1,
    TOK_FRAME_END = 3'd2,
    TOK_COMMIT = 3'd3,
    TOK_LOSS = 3'd4
  } tok_kind_e;

  // data: FIELD holds the word in [31:0]; FRAME_START the packet sequence;
  // FRAME_END the verdict in [3:0]; COMMIT the epoch; LOSS the lost count
  typedef struct packed {
    tok_kind_e kind;
    frame_id_t frame_id;
    msg_idx_t msg_idx;
    msg_type_e mtype;
    field_t field;
    logic last;
    logic [63:0] data;
  } msg_tok_t;

  // ---------------------------------------------------------------------------
  // Instrument lookup
  // ---------------------------------------------------------------------------
  parameter int unsigned LOOKUP_LAT = 2;
  parameter int unsigned STASH_ENTRIES = 8;

  typedef struct packed {
    logic  hit;
    slot_t slot;
  } lk_res_t;

  typedef enum logic [1:0] {
    LKC_INSERT = 2'd0,
    LKC_DELETE = 2'd1
  } lk_op_e;

  typedef enum logic [2:0] {
    LKR_OK = 3'd0,
    LKR_FULL = 3'd1,
    LKR_DUPLICATE = 3'd2,
    LKR_ABSENT = 3'd3,
    LKR_SLOT_RANGE = 3'd4
  } lk_result_e;

  typedef struct packed {
    lk_op_e op;
    inst_id_t key;
    slot_t slot;
  } lk_cmd_t;

  // ---------------------------------------------------------------------------
  // Per-message trace carried down the decision path
  // ---------------------------------------------------------------------------
  // Every BBO message gets a monitor tag at ingress; with the fan-out lane it
  // names one trigger
  parameter int unsigned MSG_TAG_W = 7;
  parameter int unsigned NUM_MSG_TAGS = 2 ** MSG_TAG_W;
  parameter int unsigned NUM_TRIGGERS = NUM_MSG_TAGS * FANOUT;
  typedef logic [MSG_TAG_W-1:0] msg_tag_t;

  // One bit a message tag
  typedef logic [NUM_MSG_TAGS-1:0] msg_tag_vec_t;

  typedef struct packed {
    seq_t seq;
    msg_idx_t msg_idx;
    frame_id_t frame_id;
    msg_tag_t tag;
    lane_t lane;
  } trace_t;

  typedef struct packed {
    logic good;
    verdict_e verdict;
  } frame_end_t;

  // ---------------------------------------------------------------------------
  // Pair stream: book fan-out to estimator
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PK_UPD = 2'd0,
    PK_FRAME_END = 2'd1,
    PK_COMMIT = 2'd2
  } pk_kind_e;

  typedef struct packed {
    slot_t slot;
    inst_id_t inst_id;
    price_t bid;
    price_t ask;
  } leg_quote_t;

  // leg_mask names every leg of the entry whose slot is the update's slot,
  // except that a pair with both legs on one slot names leg a alone, as
  // before baskets. tradable holds only when every leg is fresh and open.
  // The leg's mid is the sum of the two mid vectors modulo 2^WMID_W.
  typedef struct packed {
    pk_kind_e kind;
    pair_t pair;
    leg_mask_t leg_mask;
    slot_t [NUM_LEGS-1:0] slot;
    leg_quote_t quote;
    wmid_t [1:0] mid_vec;
    logic tradable;
    epoch_t epoch;
    trace_t trace;
    frame_end_t fend;
  } pupd_t;

  // ---------------------------------------------------------------------------
  // Comparator signal: estimator and comparators to the pair FSM
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SIG_NONE = 2'd0,
    SIG_ENTER_LONG = 2'd1,
    SIG_ENTER_SHORT = 2'd2,
    SIG_EXIT = 2'd3
  } sig_e;

  typedef struct packed {
    pk_kind_e kind;
    pair_t pair;
    sig_e sig;
    logic sampled;
    logic tradable;
    logic warm;
    leg_quote_t [NUM_LEGS-1:0] leg;
    epoch_t epoch;
    trace_t trace;
    frame_end_t fend;
  } sig_t;

  // ---------------------------------------------------------------------------
  // Decisions: pair FSM to risk to order builder
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    DK_DEC = 2'd0,
    DK_FRAME_END = 2'd1,
    DK_COMMIT = 2'd2
  } dk_kind_e;

  typedef enum logic [1:0] {
    ACT_ENTER_LONG = 2'd0,
    ACT_ENTER_SHORT = 2'd1,
    ACT_EXIT = 2'd2,
    ACT_DRAIN_EXIT = 2'd3
  } action_e;

  typedef enum logic {
    SIDE_BUY  = 1'b0,
    SIDE_SELL = 1'b1
  } side_e;

  typedef struct packed {
    slot_t slot;
    inst_id_t inst_id;
    side_e side;
    qty_t qty;
    price_t price;
    mid_t mid;
  } leg_order_t;

  typedef struct packed {
    logic [15:0] rate;
    logic [15:0] burst;
  } bucket_cfg_t;

  typedef logic [POS_W-1:0] inst_limit_t;

  typedef struct packed {
    logic [PRICE_W-1:0] band;
    qty_t max_qty;
    logic [POS_W-1:0] gross_limit;
    bucket_cfg_t bucket;
  } risk_global_cfg_t;

  // Risk values of a decision, read ahead of its signal
  typedef struct packed {
    inst_limit_t [NUM_LEGS-1:0] limit;
    bucket_cfg_t bucket;
    risk_global_cfg_t global_cfg;
  } risk_cfg_t;

  // Leg c is meaningful only in a basket's decision
  typedef struct packed {
    dk_kind_e kind;
    order_id_t order_id;
    pair_t pair;
    action_e action;
    logic basket;
    leg_order_t [NUM_LEGS-1:0] leg;
    risk_cfg_t rcfg;
    epoch_t epoch;
    trace_t trace;
    frame_end_t fend;
  } dec_t;

  // Risk reject reasons, also used for builder-side rejects
  typedef enum logic [3:0] {
    REJ_NONE = 4'd0,
    REJ_KILL = 4'd1,
    REJ_BAND = 4'd2,
    REJ_SIZE = 4'd3,
    REJ_POSITION = 4'd4,
    REJ_GROSS = 4'd5,
    REJ_RATE_GLOBAL = 4'd6,
    REJ_RATE_PAIR = 4'd7,
    REJ_RISK_QUEUE = 4'd8,
    REJ_BUILD_QUEUE = 4'd9
  } reject_e;

  // What the decision log needs of a decision, carried with its outcome
  typedef struct packed {
    trace_t  trace;
    epoch_t  epoch;
    action_e action;
    logic    basket;
  } dec_info_t;

  typedef struct packed {
    order_id_t order_id;
    pair_t pair;
    reject_e reason;
    dec_info_t info;
  } risk_rej_t;

  typedef enum logic [1:0] {
    OUT_SENT = 2'd0,
    OUT_ABORT_FRAME = 2'd1,
    OUT_ABORT_KILL = 2'd2,
    OUT_REJECT = 2'd3
  } outcome_e;

  typedef struct packed {
    order_id_t order_id;
    pair_t pair;
    outcome_e outcome;
    reject_e reason;
    dec_info_t info;
  } bld_out_t;

  // Position and open-quantity updates, pair FSM to risk
  typedef struct packed {
    slot_t slot;
    side_e side;
    qty_t  fill_qty;
    qty_t  release_qty;
  } pos_upd_t;

  // ---------------------------------------------------------------------------
  // Session engine reports
  // ---------------------------------------------------------------------------
  // The leg number is split: its low bit stays where a pair's leg bit was
  typedef struct packed {
    logic leg_hi;
    logic reject;
    logic final_rpt;
    logic leg_lo;
    qty_t qty;
    order_id_t order_id;
  } rpt_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic leg_t rpt_leg(rpt_t rpt);
    return {rpt.leg_hi, rpt.leg_lo};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  parameter int unsigned RPT_W = $bits(rpt_t);

  // ---------------------------------------------------------------------------
  // Banked configuration entries, each read by one stage
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic  enable;
    logic  weighted;
    logic  basket;
    slot_t slot_a;
    slot_t slot_b;
    slot_t slot_c;
  } leg_cfg_t;

  parameter int unsigned BETA_W = 16;
  parameter int unsigned BETA_FRAC = 12;
  parameter int unsigned K_W = 5;
  parameter int unsigned THETA_W = 8;
  parameter int unsigned THETA2_W = 16;
  parameter int unsigned SEED_VAR_W = 32;
  parameter int unsigned WARM_W = 16;
  parameter int unsigned K_MIN = 2;
  parameter int unsigned K_MAX = 16;

  typedef struct packed {
    logic basket;
    logic signed [BETA_W-1:0] beta;
    logic signed [BETA_W-1:0] beta_c;
    logic [K_W-1:0] k;
    logic [SEED_VAR_W-1:0] seed_var;
    logic [WARM_W-1:0] warm_len;
    gen_t gen;
  } est_cfg_t;

  typedef struct packed {
    logic [THETA2_W-1:0] theta_in2;
    logic [THETA2_W-1:0] theta_out2;
  } cmp_cfg_t;

  typedef struct packed {
    logic basket;
    qty_t qty_a;
    qty_t qty_b;
    qty_t qty_c;
    logic beta_neg;
    logic beta_c_neg;
    qty_t hedge_tol;
    logic [15:0] cooldown;
  } fsm_cfg_t;

  // Global values read outside the decision path, not banked
  typedef struct packed {
    logic [23:0] pend_timeout;
    logic kill_on_legged;
  } fsm_global_cfg_t;

  // Line and filter configuration, taken by a parser at each frame start
  parameter int unsigned NUM_GROUPS = 8;

  typedef enum logic [1:0] {
    VLAN_NONE = 2'd0,
    VLAN_REQUIRED = 2'd1,
    VLAN_OPTIONAL = 2'd2
  } vlan_mode_e;

  typedef struct packed {
    logic enable;
    vlan_mode_e vlan_mode;
    logic [11:0] vlan_id;
    logic [15:0] udp_port;
    logic [NUM_GROUPS-1:0] group_valid;
    logic [NUM_GROUPS-1:0][31:0] group_addr;
  } line_cfg_t;


  // ---------------------------------------------------------------------------
  // Book entry as software reads it
  // ---------------------------------------------------------------------------
  typedef struct packed {
    inst_id_t inst_id;
    price_t bid;
    price_t ask;
    logic [31:0] bid_qty;
    logic [31:0] ask_qty;
    trading_state_e state;
    logic stale;
    seq_t seq;
  } book_view_t;

  typedef struct packed {
    pos_t position;
    qty_t open_buy;
    qty_t open_sell;
  } pos_view_t;

  // ---------------------------------------------------------------------------
  // Statistics events, one increment a bit a cycle
  // ---------------------------------------------------------------------------
  typedef enum int unsigned {
    ST_A_FRAMES = 0,
    ST_A_BAD_FRAMES,
    ST_A_FILTERED,
    ST_A_INIT_DROPS,
    ST_B_FRAMES,
    ST_B_BAD_FRAMES,
    ST_B_FILTERED,
    ST_B_INIT_DROPS,
    ST_PKT_FORWARDED,
    ST_PKT_DUPLICATE,
    ST_PKT_BUSY_DROP,
    ST_PKT_WITHDRAWN,
    ST_PKT_REPLAYED,
    ST_GAP_OPENED,
    ST_GAP_FILLED,
    ST_GAP_EXPIRED,
    ST_LOOKUP_MISS,
    ST_BOOK_INVALID,
    ST_FANOUT_DROP,
    ST_EST_STALL,
    ST_DECISIONS,
    ST_LEGGED,
    ST_PEND_TIMEOUT,
    ST_REJ_KILL,
    ST_REJ_BAND,
    ST_REJ_SIZE,
    ST_REJ_POSITION,
    ST_REJ_GROSS,
    ST_REJ_RATE_GLOBAL,
    ST_REJ_RATE_PAIR,
    ST_REJ_RISK_QUEUE,
    ST_REJ_BUILD_QUEUE,
    ST_ORDERS_SENT,
    ST_BURSTS,
    ST_ABORT_FRAME,
    ST_ABORT_KILL,
    ST_COMMITS,
    ST_COMMITS_REFUSED,
    ST_MONITOR_TRIPS,
    ST_A_LONG_FRAMES,
    ST_B_LONG_FRAMES,
    ST_LOG_RECORDS,
    ST_LOG_OVERFLOW,
    ST_RPT_UNMATCHED,
    ST_COUNT
  } stat_e;

  typedef logic [ST_COUNT-1:0] stat_vec_t;

  // Per-line header drop counters sit beside these, one per drop reason
  parameter int unsigned NUM_DROP_REASONS = 16;

  // Interrupt sources
  typedef enum int unsigned {
    IRQ_KILL = 0,
    IRQ_GAP_LOSS,
    IRQ_LEGGED,
    IRQ_PEND_TIMEOUT,
    IRQ_COMMIT_DONE,
    IRQ_COMMIT_REFUSED,
    IRQ_DRAINED,
    IRQ_LOOKUP_DONE,
    IRQ_FANOUT_DONE,
    IRQ_MONITOR,
    IRQ_LOG_LEVEL,
    IRQ_COUNT
  } irq_e;

  typedef logic [IRQ_COUNT-1:0] irq_vec_t;

  // ---------------------------------------------------------------------------
  // Decision-path stages seen by the integrity monitor
  // ---------------------------------------------------------------------------
  // Stages below STG_FANOUT are recorded once per message, the rest per lane
  typedef enum logic [3:0] {
    STG_INGRESS = 4'd0,
    STG_LOOKUP = 4'd1,
    STG_FIELD = 4'd2,
    STG_BOOK = 4'd3,
    STG_FANOUT = 4'd4,
    STG_ESTIMATE = 4'd5,
    STG_COMPARE = 4'd6,
    STG_DECIDE = 4'd7,
    STG_RISK = 4'd8,
    STG_ORDER = 4'd9,
    STG_BEAT = 4'd10,
    STG_VERDICT = 4'd11
  } stage_e;

  parameter int unsigned NUM_STAGES = 12;
  parameter int unsigned NUM_MSG_STAGES = 4;

  // One stage event from a unit; last marks the end of the message's or the
  // lane's path
  typedef struct packed {
    logic valid;
    msg_tag_t tag;
    lane_t lane;
    logic last;
  } stage_ev_t;

  // An event after its check, with the timestamp attached at push
  typedef struct packed {
    logic valid;
    msg_tag_t tag;
    lane_t lane;
    logic last;
    logic [TS_W-1:0] ts;
  } stage_chk_t;

  // Transition map row of a stage: the stages allowed just before it, and
  // whether a path may end with it
  typedef struct packed {
    logic end_ok;
    logic [NUM_STAGES-1:0] prev_ok;
  } mon_map_t;

  parameter int unsigned MON_WIN_W = 16;

  typedef struct packed {
    logic [MON_WIN_W-1:0] max;
    logic [MON_WIN_W-1:0] min;
  } mon_win_t;

  typedef struct packed {
    logic enable;
    mon_map_t [NUM_STAGES-1:0] map;
    mon_win_t [NUM_STAGES-1:0] win;
  } mon_cfg_t;

  typedef enum logic [2:0] {
    VIO_NONE = 3'd0,
    VIO_MAP = 3'd1,
    VIO_EARLY = 3'd2,
    VIO_LATE = 3'd3,
    VIO_DEADLINE = 3'd4,
    VIO_FIFO_FULL = 3'd5,
    VIO_TAG_REUSE = 3'd6
  } vio_e;

  // First violation since software last cleared it
  typedef struct packed {
    logic valid;
    vio_e kind;
    stage_e stage;
    msg_tag_t tag;
    lane_t lane;
    logic [TS_W-1:0] ts_prev;
    logic [TS_W-1:0] ts_event;
  } mon_cause_t;

  // ---------------------------------------------------------------------------
  // Decision log
  // ---------------------------------------------------------------------------
  parameter int unsigned LOG_BEATS = 8;
  parameter int unsigned LOG_DEPTH = 256;
  parameter int unsigned LOG_FILL_W = $clog2(LOG_DEPTH + 1);
  parameter int unsigned LOG_DELTA_W = 16;

  typedef struct packed {
    logic enable;
    logic [LOG_FILL_W-1:0] irq_level;
  } log_cfg_t;

  // One record, beat 0 in the low 64 bits. Deltas count cycles from the
  // ingress timestamp; all ones marks a stage the trigger did not reach
  typedef struct packed {
    // beat 7
    logic [63:0] serial;
    // beat 6
    logic [31:0] rsvd6;
    logic [LOG_DELTA_W-1:0] d_verdict;
    logic [LOG_DELTA_W-1:0] d_beat;
    // beat 5
    logic [LOG_DELTA_W-1:0] d_order;
    logic [LOG_DELTA_W-1:0] d_risk;
    logic [LOG_DELTA_W-1:0] d_decide;
    logic [LOG_DELTA_W-1:0] d_compare;
    // beat 4
    logic [LOG_DELTA_W-1:0] d_estimate;
    logic [LOG_DELTA_W-1:0] d_fanout;
    logic [LOG_DELTA_W-1:0] d_book;
    logic [LOG_DELTA_W-1:0] d_field;
    // beat 3
    logic [LOG_DELTA_W-1:0] d_lookup;
    frame_id_t frame_id;
    order_id_t order_id;
    // beat 2
    logic [4:0] rsvd2;
    logic [1:0] legs;
    logic [6:0] tag;
    logic [1:0] lane;
    reject_e reason;
    outcome_e outcome;
    action_e action;
    epoch_t epoch;
    logic [7:0] pair;
    msg_idx_t msg_idx;
    // beat 1
    logic [TS_W-1:0] ts_base;
    // beat 0
    seq_t seq;
  } log_rec_t;

endpackage
