// Loden-RL shared definitions

package ldn_pkg;

  // Request beat fields
  localparam int unsigned REQ_BEAT_W = 320;
  localparam int unsigned DIGEST_W = 128;
  localparam int unsigned TENANT_W = 20;
  localparam int unsigned ROUTE_W = 16;
  localparam int unsigned METHOD_W = 4;
  localparam int unsigned COST_W = 16;
  localparam int unsigned TS_W = 64;
  localparam int unsigned REQ_TAG_W = 32;
  localparam int unsigned REQ_RSVD_W = 40;

  // Decision beat fields
  localparam int unsigned DEC_BEAT_W = 128;
  localparam int unsigned RESET_TIME_W = 48;
  localparam int unsigned RETRY_W = 16;
  localparam int unsigned RETRY_FRAC_W = 10;
  localparam int unsigned RETRY_EXP_W = 6;
  localparam logic [RETRY_W-1:0] RETRY_NO_TIME = '1;

  // Tiers, keys and counters
  localparam int unsigned MAX_TIERS = 3;
  localparam int unsigned TIER_IDX_W = 2;
  localparam int unsigned KEY_TAG_W = 48;
  localparam int unsigned COUNT_W = 24;
  localparam int unsigned EPOCH_W = 20;
  localparam int unsigned EXPIRY_W = 26;
  localparam int unsigned EXPIRY_SHIFT = 20;
  localparam int unsigned NUM_BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned NUM_WAYS = 4;
  localparam int unsigned WAY_IDX_W = 2;
  localparam int unsigned ROW_W_MAX = 13;
  localparam int unsigned CTR_ENTRIES_DEFAULT = 65536;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // Key words fed to the tier hash
  localparam int unsigned HASH_W = 64;
  localparam int unsigned KEY_WORDS = 3;
  localparam int unsigned FIELD_KEY_W = TENANT_W + ROUTE_W + METHOD_W;
  localparam int unsigned TEMPLATE_W = DIGEST_W + FIELD_KEY_W;
  localparam int unsigned NUM_TEMPLATES = 16;
  localparam int unsigned TEMPLATE_IDX_W = 4;
  localparam int unsigned SEED_W = 128;
  localparam int unsigned HASH_ROUNDS = 4;

  // Classification
  localparam int unsigned CLS_ROWS = 4096;
  localparam int unsigned CLS_ROW_W = 12;
  localparam int unsigned CLS_STASH = 8;
  localparam int unsigned CLS_STASH_IDX_W = 3;
  localparam int unsigned CLS_TCAM_ENTRIES = 256;
  localparam int unsigned CLS_TCAM_IDX_W = $clog2(CLS_TCAM_ENTRIES);

  // Policies
  localparam int unsigned NUM_POLICIES = 4096;
  localparam int unsigned POLICY_IDX_W = 12;
  localparam int unsigned WINDOW_W = 42;
  localparam int unsigned RECIP_W = 32;
  localparam int unsigned NORM_SHIFT_W = 5;
  localparam logic [WINDOW_W-1:0] WINDOW_MIN = WINDOW_W'(64'd1_000_000);
  localparam logic [WINDOW_W-1:0] WINDOW_MAX = WINDOW_W'(64'd3_600_000_000_000);
  localparam logic [TS_W-1:0] GATE_MARGIN = TS_W'(64'd1_000_000);

  // Fixed-point weight and estimate
  localparam int unsigned FRAC_W = 32;
  localparam int unsigned EST_FRAC_W = 8;

  // Bucket level U in units of 2^-BKT_FRAC_W, and the rate W / limit as a mantissa and shift
  localparam int unsigned BKT_FRAC_W = 10;
  localparam int unsigned BKT_INT_W = COUNT_W + 1;
  localparam int unsigned BKT_W = BKT_INT_W + BKT_FRAC_W;
  localparam int unsigned BKT_CMP_W = BKT_W + 3;
  localparam int unsigned DRAIN_RATE_W = BKT_INT_W + BKT_FRAC_W;
  localparam int unsigned RATE_W = 33;
  localparam int unsigned RATE_SHIFT_W = 6;

  // Control path
  localparam int unsigned CSR_ADDR_W = 16;
  localparam int unsigned CSR_DATA_W = 32;
  localparam int unsigned CSR_STRB_W = CSR_DATA_W / 8;
  localparam int unsigned STAT_W = 64;
  localparam int unsigned SCRUB_IDLE_INTERVAL = 64;
  localparam int unsigned SCRUB_FORCE_INTERVAL = 131072;

  // Host ring
  localparam int unsigned AXI_ADDR_W = 48;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned RECORD_W = 256;
  localparam int unsigned RECORD_BEATS = RECORD_W / AXI_DATA_W;
  localparam int unsigned RECORD_QUEUE_DEPTH = 128;
  localparam int unsigned RECORD_RSVD_W = 14;

  // Pipeline stages after the handshake
  localparam int unsigned STAGE_POLICY_LOOKUP = 5;
  localparam int unsigned STAGE_TIER = 12;
  localparam int unsigned CTR_RD_LATENCY = 3;
  localparam int unsigned STAGE_COMMIT = 20;
  localparam int unsigned STAGE_DECISION = 27;
  localparam int unsigned STAGE_LANE = STAGE_COMMIT + 1;
  localparam int unsigned STAGE_BEAT = 39;
  localparam int unsigned DECISION_LATENCY = STAGE_BEAT + 1;
  localparam int unsigned EGRESS_DEPTH = 64;
  localparam int unsigned WB_POOL_ENTRIES = 64;
  localparam int unsigned RESV_HOLD_MARGIN = 2;

  // Registers from rst_n to the reset of every unit
  localparam int unsigned RESET_STAGES = 2;

  typedef enum logic [1:0] {
    VERDICT_ALLOW = 2'd0,
    VERDICT_MARK  = 2'd1,
    VERDICT_DENY  = 2'd2
  } verdict_e;

  typedef enum logic [1:0] {
    ACTION_ALLOW = 2'd0,
    ACTION_MARK  = 2'd1,
    ACTION_DENY  = 2'd2
  } action_e;

  typedef enum logic [1:0] {
    PTYPE_SLIDING = 2'd0,
    PTYPE_TOKEN   = 2'd1,
    PTYPE_GCRA    = 2'd2,
    PTYPE_RSVD    = 2'd3
  } ptype_e;

  typedef enum logic [2:0] {
    OP_REQUEST    = 3'd0,
    OP_CTR_READ   = 3'd1,
    OP_CTR_CLEAR  = 3'd2,
    OP_STAT_READ  = 3'd3,
    OP_STAT_CLEAR = 3'd4,
    OP_SCRUB      = 3'd5
  } op_e;

  typedef struct packed {
    logic [REQ_RSVD_W-1:0] reserved;
    logic [REQ_TAG_W-1:0]  tag;
    logic [TS_W-1:0]       ts;
    logic [COST_W-1:0]     cost;
    logic [METHOD_W-1:0]   method;
    logic [ROUTE_W-1:0]    route;
    logic [TENANT_W-1:0]   tenant;
    logic [DIGEST_W-1:0]   digest;
  } req_beat_t;

  typedef struct packed {
    logic [1:0] reserved;
    logic       late_ts;
    logic       table_full;
  } dec_flags_t;

  typedef struct packed {
    logic [RETRY_W-1:0]      retry;
    logic [RESET_TIME_W-1:0] reset_ns;
    logic [COUNT_W-1:0]      remaining;
    dec_flags_t              flags;
    logic [TIER_IDX_W-1:0]   tier;
    verdict_e                verdict;
    logic [REQ_TAG_W-1:0]    tag;
  } dec_beat_t;

  typedef struct packed {
    logic                                     cost_per_call;
    logic [MAX_TIERS-1:0][TEMPLATE_IDX_W-1:0] template_idx;
    logic [MAX_TIERS-1:0][POLICY_IDX_W-1:0]   policy;
    logic [MAX_TIERS-1:0]                     tier_en;
  } profile_t;

  // Written through the register file
  typedef struct packed {
    ptype_e              ptype;
    logic [COUNT_W-1:0]  burst;
    logic                count_denied;
    action_e             action;
    logic [COUNT_W-1:0]  soft_mark;
    logic [COUNT_W-1:0]  limit;
    logic [WINDOW_W-1:0] window;
  } policy_cfg_t;

  // Static fields held per tier. The rate and drain fields are zero for a sliding window.
  typedef struct packed {
    logic [DRAIN_RATE_W-1:0] drain_rate;
    logic [RATE_SHIFT_W-1:0] rate_shift;
    logic [RATE_W-1:0]       rate;
    logic [NORM_SHIFT_W-1:0] norm_shift;
    logic [RECIP_W-1:0]      recip;
    policy_cfg_t             cfg;
  } policy_t;

  typedef struct packed {
    logic [TS_W-1:0]    start;
    logic [EPOCH_W-1:0] label;
  } anchor_t;

  // Counter entry as the customer defines it
  typedef struct packed {
    logic [COUNT_W-1:0]      prev;
    logic [COUNT_W-1:0]      curr;
    logic [EPOCH_W-1:0]      epoch;
    logic [POLICY_IDX_W-1:0] policy;
    logic [KEY_TAG_W-1:0]    key_tag;
  } ctr_entry_t;

  // One way as stored in a bank
  typedef struct packed {
    logic [EXPIRY_W-1:0] expiry;
    logic                event_sent;
    logic                valid;
    ctr_entry_t          entry;
  } ctr_way_t;

  localparam int unsigned CTR_WAY_W = $bits(ctr_way_t);

  typedef logic [NUM_WAYS-1:0][CTR_WAY_W-1:0] ctr_row_t;

  // Slot common to every tier, leaving the front end at STAGE_TIER
  typedef struct packed {
    op_e                     op;
    logic [REQ_TAG_W-1:0]    tag;
    logic [TS_W-1:0]         ts_eff;
    logic                    late_ts;
    logic [TS_W-1:0]         late_ns;
    logic [COST_W-1:0]       cost;
    logic [POLICY_IDX_W-1:0] stat_policy;
  } slot_t;

  // One tier's share of a slot, leaving the front end at STAGE_TIER
  typedef struct packed {
    logic                    en;
    logic [POLICY_IDX_W-1:0] policy;
    logic [KEY_TAG_W-1:0]    key_tag;
    logic [BANK_W-1:0]       bank;
    logic [ROW_W_MAX-1:0]    row;
    policy_t                 pol;
    logic [EPOCH_W-1:0]      label;
    logic [WINDOW_W-1:0]     elapsed;
    logic [TS_W-1:0]         win_start;
    logic [EXPIRY_W-1:0]     expiry;
    logic [EXPIRY_W-1:0]     now_coarse;
  } tier_req_t;

  // What the commit writes back for one tier
  typedef struct packed {
    logic [BANK_W-1:0]    bank;
    logic [ROW_W_MAX-1:0] row;
    logic [WAY_IDX_W-1:0] way;
    ctr_way_t             data;
  } ctr_write_t;

  // Exhaustion record, 32 bytes, little-endian in host memory
  typedef struct packed {
    logic [KEY_TAG_W-1:0]     key_tag;
    logic [RECORD_RSVD_W-1:0] reserved;
    logic [TIER_IDX_W-1:0]    tier;
    logic [POLICY_IDX_W-1:0]  policy;
    logic [EPOCH_W-1:0]       label;
    logic [REQ_TAG_W-1:0]     req_tag;
    logic [TS_W-1:0]          win_start;
    logic [TS_W-1:0]          ts;
  } record_t;

  // What one tier hands the retry lane, registered at STAGE_LANE
  typedef struct packed {
    logic                    active;
    logic                    has_way;
    logic                    full;
    ptype_e                  ptype;
    action_e                 action;
    logic [COST_W-1:0]       cost;
    logic [COUNT_W-1:0]      limit;
    logic [COUNT_W-1:0]      burst;
    logic [WINDOW_W-1:0]     window;
    logic [WINDOW_W-1:0]     elapsed;
    logic [RATE_W-1:0]       rate;
    logic [RATE_SHIFT_W-1:0] rate_shift;
    logic [COUNT_W-1:0]      curr;
    logic [COUNT_W-1:0]      prev;
    logic [BKT_W-1:0]        level;
    logic [EXPIRY_W-1:0]     free_dc;
    logic                    own_same;
    logic                    own_next;
  } rt_lane_t;

  typedef struct packed {
    logic                    table_full;
    logic                    denied;
    logic                    marked;
    logic                    allowed;
    logic [POLICY_IDX_W-1:0] policy;
  } stat_update_t;

  typedef struct packed {
    logic [STAT_W-1:0] table_full;
    logic [STAT_W-1:0] denied;
    logic [STAT_W-1:0] marked;
    logic [STAT_W-1:0] allowed;
  } stat_counts_t;

  // Counter read or clear by key, one tier
  typedef struct packed {
    logic                    en;
    logic                    hit;
    logic [WAY_IDX_W-1:0]    way;
    logic [BANK_W-1:0]       bank;
    logic [ROW_W_MAX-1:0]    row;
    logic [POLICY_IDX_W-1:0] policy;
    logic [EPOCH_W-1:0]      label;
    logic                    event_sent;
    logic [COUNT_W-1:0]      curr;
    logic [COUNT_W-1:0]      prev;
    logic [EPOCH_W-1:0]      epoch;
  } ctr_result_t;

  // AXI4 response codes
  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

endpackage
