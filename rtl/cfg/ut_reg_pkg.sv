// Register map of the configuration unit: byte addresses, fields and records
package ut_reg_pkg;
  import ut_pkg::*;

  // The map lists every address, though the decoder names some regions by
  // their upper bits alone and leaves a few constants unread
  /* verilator lint_off UNUSEDPARAM */

  typedef logic [APB_AW-1:0] addr_t;

  parameter logic [31:0] ID_VALUE = 32'h5554_3254;

  // Global registers
  parameter addr_t A_ID = 20'h00000;
  parameter addr_t A_STATUS = 20'h00004;
  parameter addr_t A_GAP_WINDOW = 20'h00010;
  parameter addr_t A_PEND_TIMEOUT = 20'h00014;
  parameter addr_t A_FSM_CTRL = 20'h00018;
  parameter addr_t A_KILL = 20'h00020;
  parameter addr_t A_GROSS = 20'h00024;
  parameter addr_t A_COMMIT = 20'h00030;
  parameter addr_t A_COMMIT_STATUS = 20'h00034;
  parameter addr_t A_EPOCH = 20'h00038;
  parameter addr_t A_IRQ_STATUS = 20'h00040;
  parameter addr_t A_IRQ_ENABLE = 20'h00044;
  parameter addr_t A_STAT_CLEAR = 20'h00048;

  // Global risk values, shadow then active
  parameter addr_t A_RISK_SHADOW = 20'h00060;
  parameter addr_t A_RISK_ACTIVE = 20'h00070;
  parameter int unsigned RISK_BAND = 0;
  parameter int unsigned RISK_MAX_QTY = 1;
  parameter int unsigned RISK_GROSS_LIMIT = 2;
  parameter int unsigned RISK_BUCKET = 3;

  // Instrument lookup command
  parameter addr_t A_LK_KEY = 20'h00080;
  parameter addr_t A_LK_CMD = 20'h00084;
  parameter addr_t A_LK_STATUS = 20'h00088;

  // Fan-out write command
  parameter addr_t A_FO_CMD = 20'h00090;
  parameter addr_t A_FO_STATUS = 20'h00094;

  // Book read command and its result
  parameter addr_t A_BK_CMD = 20'h000A0;
  parameter addr_t A_BK_STATUS = 20'h000A4;
  parameter addr_t A_BK_INST_ID = 20'h000A8;
  parameter addr_t A_BK_BID = 20'h000AC;
  parameter addr_t A_BK_ASK = 20'h000B0;
  parameter addr_t A_BK_BID_QTY = 20'h000B4;
  parameter addr_t A_BK_ASK_QTY = 20'h000B8;
  parameter addr_t A_BK_STATE = 20'h000BC;
  parameter addr_t A_BK_SEQ_LO = 20'h000C0;
  parameter addr_t A_BK_SEQ_HI = 20'h000C4;

  // Position read and reload command
  parameter addr_t A_POS_CMD = 20'h000D0;
  parameter addr_t A_POS_WDATA = 20'h000D4;
  parameter addr_t A_POS_STATUS = 20'h000D8;
  parameter addr_t A_POS_POSITION = 20'h000DC;
  parameter addr_t A_POS_OPEN_BUY = 20'h000E0;
  parameter addr_t A_POS_OPEN_SELL = 20'h000E4;

  // Line configuration, one block per line
  parameter addr_t A_LINE_BASE = 20'h00100;
  parameter int unsigned LINE_STRIDE = 'h40;
  parameter int unsigned LINE_CTRL = 'h00;
  parameter int unsigned LINE_UDP_PORT = 'h04;
  parameter int unsigned LINE_GROUP_VALID = 'h08;
  parameter int unsigned LINE_GROUP = 'h20;

  // Drain requests and drained status, 32 pairs a word
  parameter addr_t A_DRAIN_REQ = 20'h00200;
  parameter addr_t A_DRAINED = 20'h00220;
  parameter int unsigned DRAIN_WORDS = NUM_PAIRS / 32;

  // Integrity monitor and decision log
  parameter addr_t A_MON_BASE = 20'h00300;
  parameter addr_t A_MON_CTRL = 20'h00300;
  parameter addr_t A_MON_CAUSE = 20'h00304;
  parameter addr_t A_MON_TS_PREV_LO = 20'h00308;
  parameter addr_t A_MON_TS_PREV_HI = 20'h0030C;
  parameter addr_t A_MON_TS_EVENT_LO = 20'h00310;
  parameter addr_t A_MON_TS_EVENT_HI = 20'h00314;
  parameter addr_t A_MON_NOW_LO = 20'h00318;
  parameter addr_t A_MON_NOW_HI = 20'h0031C;
  parameter addr_t A_MON_MAP = 20'h00340;
  parameter addr_t A_MON_WIN = 20'h00380;
  parameter addr_t A_LOG_CTRL = 20'h003C0;
  parameter addr_t A_LOG_LEVEL = 20'h003C4;
  parameter addr_t A_LOG_FILL = 20'h003C8;

  // Counters: low word at +0, high word at +4
  parameter addr_t A_STAT_BASE = 20'h01000;
  parameter addr_t A_LOST = 20'h01200;
  parameter addr_t A_DROP_BASE = 20'h01400;
  parameter int unsigned DROP_LINE_STRIDE = 'h80;

  // Counter index inside the statistics block
  parameter int unsigned CNT_IDX_W = 7;
  parameter int unsigned CNT_LOST = 48;
  parameter int unsigned CNT_DROP = 64;

  // Pair and limit windows
  parameter addr_t A_PAIR_SHADOW = 20'h10000;
  parameter addr_t A_PAIR_ACTIVE = 20'h14000;
  parameter int unsigned PAIR_STRIDE = 'h40;
  parameter addr_t A_LIMIT_SHADOW = 20'h18000;
  parameter addr_t A_LIMIT_ACTIVE = 20'h19000;
  parameter addr_t A_BASKET_SHADOW = 20'h1A000;
  parameter addr_t A_BASKET_ACTIVE = 20'h1B000;
  parameter int unsigned BASKET_STRIDE = 'h10;

  // Word index of an entry: the pair block's words, then the basket block's
  // words with the top bit set
  parameter int unsigned PAIR_WORD_W = 5;
  typedef logic [PAIR_WORD_W-1:0] pair_word_t;
  parameter pair_word_t PW_CTRL = 5'd0;
  parameter pair_word_t PW_LEGS = 5'd1;
  parameter pair_word_t PW_BETA = 5'd2;
  parameter pair_word_t PW_K = 5'd3;
  parameter pair_word_t PW_THETA = 5'd4;
  parameter pair_word_t PW_SIZE = 5'd5;
  parameter pair_word_t PW_HEDGE_TOL = 5'd6;
  parameter pair_word_t PW_WARM = 5'd7;
  parameter pair_word_t PW_COOLDOWN = 5'd8;
  parameter pair_word_t PW_SEED_VAR = 5'd9;
  parameter pair_word_t PW_BUCKET = 5'd10;
  parameter pair_word_t PW_GEN = 5'd11;
  parameter pair_word_t PW_THETA2 = 5'd12;
  parameter pair_word_t PW_QTY_B = 5'd13;
  parameter pair_word_t PW_STATE = 5'd14;
  parameter pair_word_t PW_LEG_C = 5'd16;
  parameter pair_word_t PW_BETA_C = 5'd17;
  parameter pair_word_t PW_QTY_C = 5'd18;

  // Field positions
  parameter int unsigned STATUS_INIT_DONE = 0;
  parameter int unsigned STATUS_COMMIT_BUSY = 1;
  parameter int unsigned STATUS_KILL = 2;
  parameter int unsigned KILL_SET = 0;
  parameter int unsigned KILL_CLR = 1;
  parameter int unsigned COMMIT_ST_BUSY = 0;
  parameter int unsigned COMMIT_ST_REFUSED = 1;
  parameter int unsigned CTRL_ENABLE = 0;
  parameter int unsigned CTRL_WEIGHTED = 1;
  parameter int unsigned LEGS_SLOT_B_LSB = 16;
  parameter int unsigned THETA_OUT_LSB = 8;
  parameter int unsigned BUCKET_BURST_LSB = 16;
  parameter int unsigned LINE_VLAN_MODE_LSB = 1;
  parameter int unsigned LINE_VLAN_ID_LSB = 16;
  parameter int unsigned LK_SLOT_LSB = 16;
  parameter int unsigned LK_RESULT_LSB = 4;
  parameter int unsigned FO_LANE_LSB = 12;
  parameter int unsigned FO_PAIR_LSB = 16;
  parameter int unsigned FO_ENABLE = 31;
  parameter int unsigned POS_WRITE = 31;
  parameter int unsigned BK_STALE = 2;
  parameter int unsigned QTY_B_BETA_NEG = 31;
  parameter int unsigned LEG_C_BASKET = 16;
  parameter int unsigned QTY_C_BETA_C_NEG = 31;
  parameter int unsigned STATE_PENDING = 0;
  parameter int unsigned STATE_STRUCT = 1;
  parameter int unsigned MON_CTRL_ENABLE = 0;
  parameter int unsigned MON_CTRL_CAUSE_CLR = 1;
  parameter int unsigned MON_MAP_END_OK = 16;
  parameter int unsigned MON_WIN_MAX_LSB = 16;
  parameter int unsigned MON_CAUSE_KIND_LSB = 1;
  parameter int unsigned MON_CAUSE_STAGE_LSB = 4;
  parameter int unsigned MON_CAUSE_TAG_LSB = 8;
  parameter int unsigned MON_CAUSE_LANE_LSB = 16;
  parameter int unsigned LOG_CTRL_ENABLE = 0;

  // Defined bits of the command words
  parameter logic [31:0] FO_CMD_MASK = 32'h80FF_33FF;
  parameter logic [31:0] POS_CMD_MASK = 32'h8000_03FF;

  // Command index for busy status
  parameter int unsigned NUM_CMDS = 4;
  parameter int unsigned CMD_LOOKUP = 0;
  parameter int unsigned CMD_FANOUT = 1;
  parameter int unsigned CMD_BOOK = 2;
  parameter int unsigned CMD_POSITION = 3;

  // Default values out of reset
  parameter logic [23:0] GAP_WINDOW_RESET = 24'd1024;
  parameter logic [23:0] PEND_TIMEOUT_RESET = 24'hFF_FFFF;
  parameter logic [LOG_FILL_W-1:0] LOG_LEVEL_RESET = LOG_FILL_W'(LOG_DEPTH / 2);

  // Everything software keeps for one pair in one bank
  typedef struct packed {
    leg_cfg_t leg;
    est_cfg_t est;
    cmp_cfg_t cmp;
    fsm_cfg_t fsm;
    bucket_cfg_t bkt;
    logic [THETA_W-1:0] theta_in;
    logic [THETA_W-1:0] theta_out;
  } pair_rec_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
