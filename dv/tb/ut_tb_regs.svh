// Register addresses and fields, from the register map

localparam logic [APB_AW-1:0] REG_ID = 20'h00000;
localparam logic [APB_AW-1:0] REG_STATUS = 20'h00004;
localparam logic [APB_AW-1:0] REG_GAP_WINDOW = 20'h00010;
localparam logic [APB_AW-1:0] REG_PEND_TIMEOUT = 20'h00014;
localparam logic [APB_AW-1:0] REG_FSM_CTRL = 20'h00018;
localparam logic [APB_AW-1:0] REG_KILL = 20'h00020;
localparam logic [APB_AW-1:0] REG_GROSS = 20'h00024;
localparam logic [APB_AW-1:0] REG_COMMIT = 20'h00030;
localparam logic [APB_AW-1:0] REG_COMMIT_STATUS = 20'h00034;
localparam logic [APB_AW-1:0] REG_EPOCH = 20'h00038;
localparam logic [APB_AW-1:0] REG_IRQ_STATUS = 20'h00040;
localparam logic [APB_AW-1:0] REG_IRQ_ENABLE = 20'h00044;
localparam logic [APB_AW-1:0] REG_STAT_CLEAR = 20'h00048;

localparam logic [APB_AW-1:0] REG_RISK_BAND = 20'h00060;
localparam logic [APB_AW-1:0] REG_RISK_MAX_QTY = 20'h00064;
localparam logic [APB_AW-1:0] REG_RISK_GROSS_LIMIT = 20'h00068;
localparam logic [APB_AW-1:0] REG_RISK_BUCKET = 20'h0006C;
localparam logic [APB_AW-1:0] REG_RISK_ACTIVE = 20'h00070;

localparam logic [APB_AW-1:0] REG_LK_KEY = 20'h00080;
localparam logic [APB_AW-1:0] REG_LK_CMD = 20'h00084;
localparam logic [APB_AW-1:0] REG_LK_STATUS = 20'h00088;
localparam logic [APB_AW-1:0] REG_FO_CMD = 20'h00090;
localparam logic [APB_AW-1:0] REG_FO_STATUS = 20'h00094;
localparam logic [APB_AW-1:0] REG_BK_CMD = 20'h000A0;
localparam logic [APB_AW-1:0] REG_BK_STATUS = 20'h000A4;
localparam logic [APB_AW-1:0] REG_POS_CMD = 20'h000D0;
localparam logic [APB_AW-1:0] REG_POS_WDATA = 20'h000D4;
localparam logic [APB_AW-1:0] REG_POS_STATUS = 20'h000D8;
localparam logic [APB_AW-1:0] REG_POS_POSITION = 20'h000DC;
localparam logic [APB_AW-1:0] REG_POS_OPEN_BUY = 20'h000E0;
localparam logic [APB_AW-1:0] REG_POS_OPEN_SELL = 20'h000E4;

localparam logic [APB_AW-1:0] REG_LINE_BASE = 20'h00100;
localparam logic [APB_AW-1:0] REG_LINE_STRIDE = 20'h00040;
localparam logic [APB_AW-1:0] LINE_CTRL = 20'h00;
localparam logic [APB_AW-1:0] LINE_UDP_PORT = 20'h04;
localparam logic [APB_AW-1:0] LINE_GROUP_VALID = 20'h08;
localparam logic [APB_AW-1:0] LINE_GROUP0 = 20'h20;

localparam logic [APB_AW-1:0] REG_DRAIN_REQ = 20'h00200;
localparam logic [APB_AW-1:0] REG_DRAINED = 20'h00220;

localparam logic [APB_AW-1:0] REG_STAT_BASE = 20'h01000;
localparam logic [APB_AW-1:0] REG_LOST = 20'h01200;
localparam logic [APB_AW-1:0] REG_DROP_BASE = 20'h01400;

localparam logic [APB_AW-1:0] REG_PAIR_SHADOW = 20'h10000;
localparam logic [APB_AW-1:0] REG_PAIR_ACTIVE = 20'h14000;
localparam logic [APB_AW-1:0] PAIR_STRIDE = 20'h00040;
localparam logic [APB_AW-1:0] PAIR_CTRL = 20'h00;
localparam logic [APB_AW-1:0] PAIR_LEGS = 20'h04;
localparam logic [APB_AW-1:0] PAIR_BETA = 20'h08;
localparam logic [APB_AW-1:0] PAIR_K = 20'h0C;
localparam logic [APB_AW-1:0] PAIR_THETA = 20'h10;
localparam logic [APB_AW-1:0] PAIR_SIZE = 20'h14;
localparam logic [APB_AW-1:0] PAIR_HEDGE_TOL = 20'h18;
localparam logic [APB_AW-1:0] PAIR_WARM = 20'h1C;
localparam logic [APB_AW-1:0] PAIR_COOLDOWN = 20'h20;
localparam logic [APB_AW-1:0] PAIR_SEED_VAR = 20'h24;
localparam logic [APB_AW-1:0] PAIR_BUCKET = 20'h28;
localparam logic [APB_AW-1:0] PAIR_GEN = 20'h2C;
localparam logic [APB_AW-1:0] PAIR_QTY_B = 20'h34;
localparam logic [APB_AW-1:0] PAIR_STATE = 20'h38;
localparam int unsigned PAIR_CTRL_ENABLE = 0;
localparam int unsigned PAIR_CTRL_WEIGHTED = 1;
localparam int unsigned PAIR_STATE_PENDING = 0;
localparam int unsigned PAIR_STATE_STRUCT = 1;

localparam logic [APB_AW-1:0] REG_LIMIT_SHADOW = 20'h18000;
localparam logic [APB_AW-1:0] REG_LIMIT_ACTIVE = 20'h19000;

localparam int unsigned ID_VALUE = 32'h55543254;

localparam logic [APB_AW-1:0] REG_MON_CTRL = 20'h00300;
localparam logic [APB_AW-1:0] REG_MON_CAUSE = 20'h00304;
localparam logic [APB_AW-1:0] REG_MON_TS_PREV = 20'h00308;
localparam logic [APB_AW-1:0] REG_MON_TS_EVENT = 20'h00310;
localparam logic [APB_AW-1:0] REG_MON_NOW = 20'h00318;
localparam logic [APB_AW-1:0] REG_MON_MAP = 20'h00340;
localparam logic [APB_AW-1:0] REG_MON_WIN = 20'h00380;
localparam logic [APB_AW-1:0] REG_LOG_CTRL = 20'h003C0;
localparam logic [APB_AW-1:0] REG_LOG_LEVEL = 20'h003C4;
localparam logic [APB_AW-1:0] REG_LOG_FILL = 20'h003C8;

localparam logic [APB_AW-1:0] REG_BASKET_SHADOW = 20'h1A000;
localparam logic [APB_AW-1:0] REG_BASKET_ACTIVE = 20'h1B000;
localparam logic [APB_AW-1:0] BASKET_STRIDE = 20'h00010;
localparam logic [APB_AW-1:0] BASKET_LEG_C = 20'h0;
localparam logic [APB_AW-1:0] BASKET_BETA_C = 20'h4;
localparam logic [APB_AW-1:0] BASKET_QTY_C = 20'h8;
localparam int unsigned BASKET_BIT = 16;
