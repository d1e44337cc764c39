package stg_regmap_pkg;

  localparam int unsigned ADDR_W = 22;

  // windows
  localparam logic [ADDR_W-1:0] WIN_GLOBAL_BASE = 22'h00_0000;
  localparam logic [ADDR_W-1:0] WIN_GLOBAL_SIZE = 22'h00_1000;
  localparam logic [ADDR_W-1:0] WIN_PTC_BASE = 22'h00_1000;
  localparam logic [ADDR_W-1:0] WIN_PTC_SIZE = 22'h00_1000;
  localparam logic [ADDR_W-1:0] WIN_CAL_CTRL_BASE = 22'h00_2000;
  localparam logic [ADDR_W-1:0] WIN_CAL_CTRL_SIZE = 22'h00_0400;
  localparam logic [ADDR_W-1:0] WIN_BG_BASE = 22'h00_3000;
  localparam logic [ADDR_W-1:0] WIN_BG_SIZE = 22'h00_0400;
  localparam logic [ADDR_W-1:0] WIN_STAT_PORT_BASE = 22'h00_4000;
  localparam logic [ADDR_W-1:0] WIN_STAT_PORT_SIZE = 22'h00_0800;
  localparam logic [ADDR_W-1:0] WIN_TS_BASE = 22'h00_5000;
  localparam logic [ADDR_W-1:0] WIN_TS_SIZE = 22'h00_0100;
  localparam logic [ADDR_W-1:0] WIN_STRM_CTRL_BASE = 22'h00_6000;
  localparam logic [ADDR_W-1:0] WIN_STRM_CTRL_SIZE = 22'h00_0100;
  localparam logic [ADDR_W-1:0] WIN_LAYOUT_BASE = 22'h01_0000;
  localparam logic [ADDR_W-1:0] WIN_LAYOUT_SIZE = 22'h00_8000;
  localparam logic [ADDR_W-1:0] WIN_MODDEF_BASE = 22'h02_0000;
  localparam logic [ADDR_W-1:0] WIN_MODDEF_SIZE = 22'h01_0000;
  localparam logic [ADDR_W-1:0] WIN_TMPL_BASE = 22'h03_0000;
  localparam logic [ADDR_W-1:0] WIN_TMPL_SIZE = 22'h01_0000;
  localparam logic [ADDR_W-1:0] WIN_DESC_BASE = 22'h04_0000;
  localparam logic [ADDR_W-1:0] WIN_DESC_SIZE = 22'h04_0000;
  localparam logic [ADDR_W-1:0] WIN_CAL_BANK_BASE = 22'h08_0000;
  localparam logic [ADDR_W-1:0] WIN_CAL_BANK_SIZE = 22'h04_0000;
  localparam logic [ADDR_W-1:0] WIN_STAT_STRM_BASE = 22'h0C_0000;
  localparam logic [ADDR_W-1:0] WIN_STAT_STRM_SIZE = 22'h04_0000;
  localparam logic [ADDR_W-1:0] WIN_LIST_BASE = 22'h10_0000;
  localparam logic [ADDR_W-1:0] WIN_LIST_SIZE = 22'h04_0000;
  localparam logic [ADDR_W-1:0] WIN_RX_BASE = 22'h00_7000;
  localparam logic [ADDR_W-1:0] WIN_RX_SIZE = 22'h00_1000;
  localparam logic [ADDR_W-1:0] WIN_RX_STRM_BASE = 22'h18_0000;
  localparam logic [ADDR_W-1:0] WIN_RX_STRM_SIZE = 22'h08_0000;
  localparam logic [ADDR_W-1:0] WIN_REPLAY_BASE = 22'h00_8000;
  localparam logic [ADDR_W-1:0] WIN_REPLAY_SIZE = 22'h00_1000;

  // strides
  localparam int unsigned CAL_CTRL_STRIDE = 'h100;
  localparam int unsigned BG_PORT_STRIDE = 'h100;
  localparam int unsigned BG_SLOT_STRIDE = 'h10;
  localparam int unsigned STAT_PORT_STRIDE = 'h100;
  localparam int unsigned LAYOUT_STRIDE = 'h40;
  localparam int unsigned MODDEF_STRIDE = 'h80;
  localparam int unsigned MODDEF_SLOT_STRIDE = 'h10;
  localparam int unsigned TMPL_STRIDE = 'h80;
  localparam int unsigned DESC_STRIDE = 'h40;
  localparam int unsigned CAL_BANK_STRIDE = 'h1_0000;
  localparam int unsigned CAL_ENTRY_STRIDE = 'h8;
  localparam int unsigned STAT_STRM_STRIDE = 'h40;
  localparam int unsigned LIST_STRIDE = 'h200;
  localparam int unsigned LIST_SLOT_STRIDE = 'h40;
  localparam int unsigned RX_PORT_STRIDE = 'h100;
  localparam int unsigned RX_STRM_STRIDE = 'h80;
  localparam int unsigned REPLAY_PORT_STRIDE = 'h100;

  // global registers (host)
  localparam int unsigned G_ID = 'h000;
  localparam int unsigned G_VERSION = 'h004;
  localparam int unsigned G_CFG_SIZE = 'h008;
  localparam int unsigned G_CFG_PORTS = 'h00C;
  localparam int unsigned G_IRQ_STATUS = 'h010;
  localparam int unsigned G_IRQ_ENABLE = 'h014;
  localparam int unsigned G_SCRATCH = 'h018;
  localparam int unsigned G_STRM_CHANGE_SEC_HI = 'h020;
  localparam int unsigned G_STRM_CHANGE_SEC_LO = 'h024;
  localparam int unsigned G_STRM_CHANGE_NS = 'h028;
  localparam int unsigned G_STRM_COMMIT = 'h02C;
  localparam int unsigned G_STRM_STATUS = 'h030;
  localparam int unsigned G_CAL_COMMIT_BASE = 'h100;
  localparam int unsigned G_CAL_COMMIT_STRIDE = 'h20;
  localparam int unsigned G_CAL_CHANGE_SEC_HI = 'h00;
  localparam int unsigned G_CAL_CHANGE_SEC_LO = 'h04;
  localparam int unsigned G_CAL_CHANGE_NS = 'h08;
  localparam int unsigned G_CAL_COMMIT = 'h0C;
  localparam int unsigned G_CAL_STATUS = 'h10;

  localparam logic [31:0] ID_VALUE = 32'h5354_4731;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0200;

  // irq bits
  localparam int unsigned IRQ_CAL_DONE = 0;
  localparam int unsigned IRQ_CAL_REFUSED = 4;
  localparam int unsigned IRQ_STRM_DONE = 8;
  localparam int unsigned IRQ_STRM_REFUSED = 9;
  localparam int unsigned IRQ_TS = 10;
  localparam int unsigned IRQ_STEP_DONE = 11;
  localparam int unsigned IRQ_RP_DONE = 12;
  localparam int unsigned IRQ_RP_STOPPED = 16;
  localparam int unsigned IRQ_RP_ERROR = 20;
  localparam int unsigned IRQ_BITS = 24;

  // commit status: state in [1:0], reason in [6:4]
  localparam logic [1:0] CS_IDLE = 2'd0;
  localparam logic [1:0] CS_PENDING = 2'd1;
  localparam logic [1:0] CS_DONE = 2'd2;
  localparam logic [1:0] CS_REFUSED = 2'd3;
  localparam logic [2:0] CR_NONE = 3'd0;
  localparam logic [2:0] CR_TIME = 3'd1;
  localparam logic [2:0] CR_BUSY = 3'd2;
  localparam logic [2:0] CR_PARAM = 3'd3;
  localparam logic [2:0] CR_REPLAY = 3'd4;

  // clock (ptc)
  localparam int unsigned P_CTRL = 'h000;
  localparam int unsigned P_TIME_SEC_HI = 'h004;
  localparam int unsigned P_TIME_SEC_LO = 'h008;
  localparam int unsigned P_TIME_NS = 'h00C;
  localparam int unsigned P_TIME_FRAC = 'h010;
  localparam int unsigned P_SET_SEC_HI = 'h014;
  localparam int unsigned P_SET_SEC_LO = 'h018;
  localparam int unsigned P_SET_NS = 'h01C;
  localparam int unsigned P_STEP_SEC_HI = 'h020;
  localparam int unsigned P_STEP_SEC_LO = 'h024;
  localparam int unsigned P_STEP_NS = 'h028;
  localparam int unsigned P_INC_NS = 'h030;
  localparam int unsigned P_INC_FRAC = 'h034;
  localparam int unsigned P_ADJ_PPB = 'h038;
  localparam int unsigned P_EVENT_SEC_HI = 'h040;
  localparam int unsigned P_EVENT_SEC_LO = 'h044;
  localparam int unsigned P_EVENT_NS = 'h048;
  localparam int unsigned P_EVENT_COUNT = 'h04C;
  localparam int unsigned P_PPS_SEC_HI = 'h050;
  localparam int unsigned P_PPS_SEC_LO = 'h054;
  localparam int unsigned P_PPS_NS = 'h058;
  localparam int unsigned P_PPS_COUNT = 'h05C;
  localparam int unsigned P_LAUNCH_LATENCY = 'h060;
  localparam int unsigned P_STATUS = 'h064;

  // ptc control bits, written as one-shot commands
  localparam int unsigned P_CTRL_LATCH = 0;
  localparam int unsigned P_CTRL_SET = 1;
  localparam int unsigned P_CTRL_STEP = 2;
  localparam int unsigned P_CTRL_STEP_NEG = 3;
  localparam int unsigned P_CTRL_PPS_EN = 8;

  // calendar control, per port
  localparam int unsigned C_ADMIN_BASE_SEC_HI = 'h00;
  localparam int unsigned C_ADMIN_BASE_SEC_LO = 'h04;
  localparam int unsigned C_ADMIN_BASE_NS = 'h08;
  localparam int unsigned C_ADMIN_CYCLE_NS = 'h0C;
  localparam int unsigned C_ADMIN_COUNT = 'h10;
  localparam int unsigned C_OPER_BASE_SEC_HI = 'h20;
  localparam int unsigned C_OPER_BASE_SEC_LO = 'h24;
  localparam int unsigned C_OPER_BASE_NS = 'h28;
  localparam int unsigned C_OPER_CYCLE_NS = 'h2C;
  localparam int unsigned C_OPER_COUNT = 'h30;
  localparam int unsigned C_STATE = 'h40;
  localparam int unsigned C_SWAP_SEC_HI = 'h44;
  localparam int unsigned C_SWAP_SEC_LO = 'h48;
  localparam int unsigned C_SWAP_NS = 'h4C;

  localparam int unsigned CYCLE_NS_MIN = 1_000;
  localparam int unsigned CYCLE_NS_MAX = 1_000_000_000;

  // calendar entry words
  localparam int unsigned E_OFFSET_NS = 'h0;
  localparam int unsigned E_STREAM = 'h4;

  // background slot words
  localparam int unsigned B_CTRL = 'h0;
  localparam int unsigned B_RATE = 'h4;
  localparam int unsigned B_DEPTH = 'h8;
  localparam int unsigned B_GAP = 'hC;
  localparam int unsigned B_CTRL_EN = 0;
  localparam int unsigned B_CTRL_GAP_MODE = 1;
  localparam int unsigned B_CTRL_STREAM_LSB = 16;
  localparam int unsigned BG_RATE_CYCLES = 64;

  // per-port counters, 64 bits as low then high word
  localparam int unsigned S_FRAMES = 'h00;
  localparam int unsigned S_BYTES = 'h08;
  localparam int unsigned S_LATE = 'h10;
  localparam int unsigned S_FLUSHED = 'h18;
  localparam int unsigned S_BE_FRAMES = 'h20;
  localparam int unsigned S_SKIPPED = 'h28;
  localparam int unsigned S_DROPPED = 'h30;
  localparam int unsigned S_TS_OVERFLOW = 'h38;
  localparam int unsigned S_RP_FRAMES = 'h40;
  localparam int unsigned S_RP_BYTES = 'h48;
  localparam int unsigned S_RP_LATE = 'h50;
  localparam int unsigned S_RP_FLUSHED = 'h58;
  localparam int unsigned S_SNAPSHOT = 'h400;
  localparam int unsigned S_SNAPSHOT_STATUS = 'h404;

  // per-stream counters
  localparam int unsigned SS_FRAMES = 'h00;
  localparam int unsigned SS_BYTES = 'h08;
  localparam int unsigned SS_LATE = 'h10;
  localparam int unsigned SS_FLUSHED = 'h18;

  // timestamp fifo
  localparam int unsigned T_STATUS = 'h00;
  localparam int unsigned T_POP = 'h04;
  localparam int unsigned T_ID = 'h08;
  localparam int unsigned T_SEQ = 'h0C;
  localparam int unsigned T_SEC_HI = 'h10;
  localparam int unsigned T_SEC_LO = 'h14;
  localparam int unsigned T_NS = 'h18;
  localparam int unsigned T_ID_PORT_LSB = 16;
  localparam int unsigned T_ID_REPLAY = 30;
  localparam int unsigned T_ID_LATE = 31;

  // stream control
  localparam int unsigned M_MARK_STREAM = 'h00;
  localparam int unsigned M_MARK_TEMPLATE = 'h04;
  localparam int unsigned M_MARK_CLEAR = 'h08;
  localparam int unsigned M_MARK_COUNT = 'h0C;
  localparam int unsigned M_TMPL_BUSY_ANY = 'h10;
  localparam int unsigned M_TMPL_BUSY = 'h80;

  // descriptor words
  localparam int unsigned D_CTRL = 'h00;
  localparam int unsigned D_LEN_MODE = 'h04;
  localparam int unsigned D_LEN_MIN = 'h08;
  localparam int unsigned D_LEN_MAX = 'h0C;
  localparam int unsigned D_PAY_MODE = 'h10;
  localparam int unsigned D_PAY_WORD = 'h14;
  localparam int unsigned D_START_SEC_HI = 'h18;
  localparam int unsigned D_START_SEC_LO = 'h1C;
  localparam int unsigned D_START_NS = 'h20;
  localparam int unsigned D_STOP_SEC_HI = 'h24;
  localparam int unsigned D_STOP_SEC_LO = 'h28;
  localparam int unsigned D_STOP_NS = 'h2C;
  localparam int unsigned D_INJ_CTRL = 'h30;
  localparam int unsigned D_INJ_N = 'h34;
  localparam int unsigned D_INJ_COUNT = 'h38;

  localparam int unsigned D_CTRL_EN = 0;
  localparam int unsigned D_CTRL_BE = 1;
  localparam int unsigned D_CTRL_PORT_LSB = 4;
  localparam int unsigned D_CTRL_TS = 8;
  localparam int unsigned D_CTRL_TMPL_LSB = 16;

  // template layout words
  localparam int unsigned L_LAYOUT = 'h00;
  localparam int unsigned L_FLAGS = 'h04;
  localparam int unsigned L_MOD_POS = 'h10;
  localparam int unsigned L_FLAG_IPV4 = 0;
  localparam int unsigned L_FLAG_UDP_LEN = 1;
  localparam int unsigned L_FLAG_UDP_CSUM = 2;
  localparam int unsigned L_FLAG_SIG = 3;
  localparam int unsigned L_MOD_POS_EN = 15;

  // modifier definition words
  localparam int unsigned F_OP = 'h0;
  localparam int unsigned F_STEP = 'h4;
  localparam int unsigned F_MIN = 'h8;
  localparam int unsigned F_MAX = 'hC;
  localparam int unsigned F_OP_LIST_LSB = 8;

  // receive port control and counters, per port
  localparam int unsigned R_CTRL = 'h00;
  localparam int unsigned R_SIG_OFF0 = 'h04;
  localparam int unsigned R_SIG_OFF1 = 'h08;
  localparam int unsigned R_SIG_OFF2 = 'h0C;
  localparam int unsigned R_SIG_OFF3 = 'h10;
  localparam int unsigned R_MAX_LEN = 'h14;
  localparam int unsigned R_LAT_MAX = 'h18;
  localparam int unsigned R_GOOD_FRAMES = 'h40;
  localparam int unsigned R_GOOD_BYTES = 'h48;
  localparam int unsigned R_FCS_ERRORS = 'h50;
  localparam int unsigned R_RUNTS = 'h58;
  localparam int unsigned R_OVERSIZE = 'h60;
  localparam int unsigned R_CODE_ERRORS = 'h68;
  localparam int unsigned R_PREAMBLE_ERRORS = 'h70;
  localparam int unsigned R_NO_SIGNATURE = 'h78;
  localparam int unsigned R_NO_LATENCY = 'h80;

  localparam int unsigned R_CTRL_EN = 0;
  localparam int unsigned R_SIG_OFF_EN = 15;
  localparam int unsigned R_MAX_LEN_RESET = 9216;
  localparam int unsigned R_MAX_LEN_LIMIT = 16383;
  localparam int unsigned R_LAT_MAX_RESET = 999_999_999;

  // receive analyzer, shared registers
  localparam int unsigned R_CLEAR = 'h800;
  localparam int unsigned R_STATUS = 'h804;
  localparam int unsigned R_CLEAR_COUNT = 'h808;
  localparam int unsigned R_OVERFLOWS = 'h80C;
  localparam int unsigned R_STATUS_OVERFLOW = 0;

  // receive per-stream figures
  localparam int unsigned RS_FRAMES = 'h00;
  localparam int unsigned RS_BYTES = 'h08;
  localparam int unsigned RS_LATE = 'h10;
  localparam int unsigned RS_LOST = 'h18;
  localparam int unsigned RS_REORDERED = 'h20;
  localparam int unsigned RS_DUPLICATE = 'h28;
  localparam int unsigned RS_BEYOND = 'h30;
  localparam int unsigned RS_LAT_MIN = 'h38;
  localparam int unsigned RS_LAT_MAX = 'h3C;
  localparam int unsigned RS_LAT_SUM = 'h40;
  localparam int unsigned RS_LAT_COUNT = 'h48;
  localparam int unsigned RS_JITTER = 'h50;

  // capture replay, per port
  localparam int unsigned RP_BASE_LO = 'h00;
  localparam int unsigned RP_BASE_HI = 'h04;
  localparam int unsigned RP_SIZE = 'h08;
  localparam int unsigned RP_START_SEC_HI = 'h0C;
  localparam int unsigned RP_START_SEC_LO = 'h10;
  localparam int unsigned RP_START_NS = 'h14;
  localparam int unsigned RP_LOOPS = 'h18;
  localparam int unsigned RP_PERIOD_SEC = 'h1C;
  localparam int unsigned RP_PERIOD_NS = 'h20;
  localparam int unsigned RP_CTRL = 'h24;
  localparam int unsigned RP_STATE = 'h28;
  localparam int unsigned RP_REFUSAL = 'h2C;
  localparam int unsigned RP_ERR_ADDR_LO = 'h30;
  localparam int unsigned RP_ERR_ADDR_HI = 'h34;
  localparam int unsigned RP_LOOPS_DONE = 'h38;

  // capture replay, shared
  localparam int unsigned RP_AXI_ATTR = 'h800;
  localparam int unsigned RP_AXI_CACHE_LSB = 0;
  localparam int unsigned RP_AXI_PROT_LSB = 4;
  localparam int unsigned RP_AXI_QOS_LSB = 8;

  // replay control bits, written as one-shot commands
  localparam int unsigned RP_CTRL_ARM = 0;
  localparam int unsigned RP_CTRL_STOP = 1;

  // replay states
  localparam logic [2:0] RPS_IDLE = 3'd0;
  localparam logic [2:0] RPS_ARMED = 3'd1;
  localparam logic [2:0] RPS_RUNNING = 3'd2;
  localparam logic [2:0] RPS_DRAINING = 3'd3;
  localparam logic [2:0] RPS_DONE = 3'd4;
  localparam logic [2:0] RPS_STOPPED = 3'd5;
  localparam logic [2:0] RPS_FORMAT_ERROR = 3'd6;
  localparam logic [2:0] RPS_BUS_ERROR = 3'd7;

  // reasons of a refused arm
  localparam logic [2:0] RPR_NONE = 3'd0;
  localparam logic [2:0] RPR_TIME = 3'd1;
  localparam logic [2:0] RPR_CALENDAR = 3'd2;
  localparam logic [2:0] RPR_BUSY = 3'd3;
  localparam logic [2:0] RPR_PARAM = 3'd4;

  // capture record header, bytes in memory order
  localparam int unsigned RH_SEC = 0;
  localparam int unsigned RH_NS = 4;
  localparam int unsigned RH_LEN = 8;
  localparam int unsigned RH_FLAGS = 10;
  localparam int unsigned RH_SIG_OFF = 11;
  localparam int unsigned RH_TAG = 12;
  localparam int unsigned RH_FLAG_BAD_FCS = 0;
  localparam int unsigned RH_FLAG_TS = 1;
  localparam int unsigned RH_FLAG_SIG = 2;

endpackage
