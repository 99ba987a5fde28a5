// Loden-RL register map

package ldn_regs_pkg;

  // Windows
  localparam logic [15:0] WIN_GLOBAL = 16'h0000;
  localparam logic [15:0] WIN_INGRESS = 16'h1000;
  localparam logic [15:0] WIN_CLASSIFY = 16'h2000;
  localparam logic [15:0] WIN_POLICY = 16'h3000;
  localparam logic [15:0] WIN_COUNTER = 16'h4000;
  localparam logic [15:0] WIN_EVENT = 16'h5000;
  localparam logic [15:0] WIN_STATS = 16'h6000;
  localparam logic [15:0] WIN_MASK = 16'hF000;

  // Global
  localparam logic [15:0] REG_ID = WIN_GLOBAL + 16'h000;
  localparam logic [15:0] REG_VERSION = WIN_GLOBAL + 16'h004;
  localparam logic [15:0] REG_CONFIG = WIN_GLOBAL + 16'h008;
  localparam logic [15:0] REG_CTRL = WIN_GLOBAL + 16'h010;
  localparam logic [15:0] REG_STATUS = WIN_GLOBAL + 16'h014;
  localparam logic [15:0] REG_IRQ_STATUS = WIN_GLOBAL + 16'h018;
  localparam logic [15:0] REG_IRQ_ENABLE = WIN_GLOBAL + 16'h01C;

  localparam logic [31:0] ID_VALUE = 32'h4C44_4E52;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0003;

  localparam int CONFIG_TIERS_LSB = 0;
  localparam int CONFIG_EVENTS_BIT = 8;
  localparam int CONFIG_STATS_BIT = 9;
  localparam int CONFIG_RETRY_BIT = 10;
  localparam int CONFIG_TCAM_BIT = 11;
  localparam int CONFIG_LOG2_ENTRIES_LSB = 16;
  localparam int CONFIG_LOG2_TCAM_LSB = 24;

  localparam int CTRL_ENABLE_BIT = 0;
  localparam int STATUS_INIT_DONE_BIT = 0;
  localparam int STATUS_GATE_PASS_BIT = 1;
  localparam int IRQ_EVENT_ERROR_BIT = 0;
  localparam int IRQ_DROP_BIT = 1;

  // Ingress
  localparam logic [15:0] REG_CLS_SEED = WIN_INGRESS + 16'h000;
  localparam logic [15:0] REG_TIER_SEED = WIN_INGRESS + 16'h010;
  localparam logic [15:0] TIER_SEED_STRIDE = 16'h010;
  localparam logic [15:0] REG_NOW_LO = WIN_INGRESS + 16'h080;
  localparam logic [15:0] REG_NOW_HI = WIN_INGRESS + 16'h084;
  localparam logic [15:0] REG_TDONE_LO = WIN_INGRESS + 16'h088;
  localparam logic [15:0] REG_TDONE_HI = WIN_INGRESS + 16'h08C;
  localparam logic [15:0] REG_TEMPLATE = WIN_INGRESS + 16'h100;
  localparam logic [15:0] TEMPLATE_STRIDE = 16'h020;
  localparam int TEMPLATE_WORDS = 6;
  localparam int NUM_TEMPLATES = 16;

  // Classification
  localparam logic [15:0] REG_CLS_TENANT = WIN_CLASSIFY + 16'h000;
  localparam logic [15:0] REG_CLS_ROUTE_METHOD = WIN_CLASSIFY + 16'h004;
  localparam logic [15:0] REG_CLS_PROF0 = WIN_CLASSIFY + 16'h008;
  localparam logic [15:0] REG_CLS_PROF1 = WIN_CLASSIFY + 16'h00C;
  localparam logic [15:0] REG_CLS_CMD = WIN_CLASSIFY + 16'h010;
  localparam logic [15:0] REG_CLS_BUCKETS = WIN_CLASSIFY + 16'h014;
  localparam logic [15:0] REG_CLS_MASK_TENANT = WIN_CLASSIFY + 16'h018;
  localparam logic [15:0] REG_CLS_MASK_ROUTE_METHOD = WIN_CLASSIFY + 16'h01C;

  localparam logic [2:0] CLS_TARGET_WAY0 = 3'd0;
  localparam logic [2:0] CLS_TARGET_WAY1 = 3'd1;
  localparam logic [2:0] CLS_TARGET_STASH = 3'd2;
  localparam logic [2:0] CLS_TARGET_DEFAULT = 3'd3;
  localparam logic [2:0] CLS_TARGET_TCAM = 3'd4;
  localparam int CLS_CMD_INDEX_LSB = 4;
  localparam int CMD_READ_BIT = 31;
  localparam int PROF1_TIER_EN_LSB = 16;
  localparam int PROF1_COST_PER_CALL_BIT = 20;
  localparam int PROF1_VALID_BIT = 24;

  // Policies
  localparam logic [15:0] REG_POL_LIMIT = WIN_POLICY + 16'h000;
  localparam logic [15:0] REG_POL_SOFT = WIN_POLICY + 16'h004;
  localparam logic [15:0] REG_POL_WINDOW_LO = WIN_POLICY + 16'h008;
  localparam logic [15:0] REG_POL_WINDOW_HI = WIN_POLICY + 16'h00C;
  localparam logic [15:0] REG_POL_FLAGS = WIN_POLICY + 16'h010;
  localparam logic [15:0] REG_POL_CMD = WIN_POLICY + 16'h014;
  localparam logic [15:0] REG_POL_RECIP = WIN_POLICY + 16'h018;
  localparam logic [15:0] REG_POL_LABEL = WIN_POLICY + 16'h01C;
  localparam logic [15:0] REG_POL_START_LO = WIN_POLICY + 16'h020;
  localparam logic [15:0] REG_POL_START_HI = WIN_POLICY + 16'h024;
  localparam logic [15:0] REG_POL_BURST = WIN_POLICY + 16'h028;

  localparam int POL_FLAGS_COUNT_DENIED_BIT = 4;
  localparam int POL_FLAGS_TYPE_LSB = 8;

  // Policy types
  localparam int POLICY_SLIDING = 0;
  localparam int POLICY_TOKEN = 1;
  localparam int POLICY_GCRA = 2;
  localparam int POLICY_RESERVED = 3;

  // Counters
  localparam logic [15:0] REG_KEY_DIGEST = WIN_COUNTER + 16'h000;
  localparam logic [15:0] REG_KEY_TENANT = WIN_COUNTER + 16'h010;
  localparam logic [15:0] REG_KEY_ROUTE_METHOD = WIN_COUNTER + 16'h014;
  localparam logic [15:0] REG_CTR_CMD = WIN_COUNTER + 16'h018;
  localparam logic [15:0] REG_CTR_RESULT = WIN_COUNTER + 16'h100;
  localparam logic [15:0] CTR_RESULT_STRIDE = 16'h020;
  localparam logic [15:0] CTR_STATUS_OFFSET = 16'h000;
  localparam logic [15:0] CTR_ROW_OFFSET = 16'h004;
  localparam logic [15:0] CTR_EPOCH_OFFSET = 16'h008;
  localparam logic [15:0] CTR_CURR_OFFSET = 16'h00C;
  localparam logic [15:0] CTR_PREV_OFFSET = 16'h010;
  localparam logic [15:0] CTR_LABEL_OFFSET = 16'h014;

  localparam int CTR_STATUS_ENABLED_BIT = 0;
  localparam int CTR_STATUS_HIT_BIT = 1;
  localparam int CTR_STATUS_WAY_LSB = 2;
  localparam int CTR_STATUS_EVENT_SENT_BIT = 4;
  localparam int CTR_STATUS_BANK_LSB = 8;

  // Events
  localparam logic [15:0] REG_EVT_CTRL = WIN_EVENT + 16'h000;
  localparam logic [15:0] REG_EVT_STATUS = WIN_EVENT + 16'h004;
  localparam logic [15:0] REG_RING_BASE_LO = WIN_EVENT + 16'h008;
  localparam logic [15:0] REG_RING_BASE_HI = WIN_EVENT + 16'h00C;
  localparam logic [15:0] REG_RING_SIZE = WIN_EVENT + 16'h010;
  localparam logic [15:0] REG_PROD_INDEX = WIN_EVENT + 16'h014;
  localparam logic [15:0] REG_CONS_INDEX = WIN_EVENT + 16'h018;
  localparam logic [15:0] REG_DROP_COUNT = WIN_EVENT + 16'h01C;

  localparam int EVT_CTRL_ENABLE_BIT = 0;
  localparam int EVT_CTRL_SOFT_RESET_BIT = 1;
  localparam int EVT_STATUS_ERROR_BIT = 0;
  localparam int EVT_STATUS_SOFT_RESET_DONE_BIT = 1;
  localparam int EVT_STATUS_OUTSTANDING_BIT = 2;

  // Statistics
  localparam logic [15:0] REG_STAT_POLICY = WIN_STATS + 16'h000;
  localparam logic [15:0] REG_STAT_CMD = WIN_STATS + 16'h004;
  localparam logic [15:0] REG_STAT_ALLOWED = WIN_STATS + 16'h010;
  localparam logic [15:0] REG_STAT_MARKED = WIN_STATS + 16'h018;
  localparam logic [15:0] REG_STAT_DENIED = WIN_STATS + 16'h020;
  localparam logic [15:0] REG_STAT_TABLE_FULL = WIN_STATS + 16'h028;

  // Responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

endpackage
