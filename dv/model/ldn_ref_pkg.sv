// Loden-RL reference model

package ldn_ref_pkg;

  localparam int MAX_TIERS = 3;
  localparam int NUM_POLICIES = 4096;
  localparam int NUM_TEMPLATES = 16;
  localparam int CLS_WAY_ENTRIES = 4096;
  localparam int STASH_SLOTS = 8;
  localparam int TCAM_ENTRIES = 256;
  localparam int CLS_KEY_W = 40;
  localparam int NUM_BANKS = 8;
  localparam int NUM_WAYS = 4;
  // Cycles from acceptance to the commit's records, statistics and counter responses
  localparam int COMMIT_LATENCY = 28;
  localparam int DECISION_QUEUE_DEPTH = 64;
  localparam int RECORD_QUEUE_DEPTH = 128;
  localparam int unsigned COUNT_MAX = 24'hFF_FFFF;
  localparam int unsigned REMAINING_NONE = 24'hFF_FFFF;
  localparam longint unsigned WINDOW_MIN = 64'd1_000_000;
  localparam longint unsigned WINDOW_MAX = 64'd3_600_000_000_000;
  localparam longint unsigned GATE_NS = 64'd1_000_000;
  localparam int unsigned LABEL_MASK = 32'hF_FFFF;
  localparam int unsigned COARSE_MASK = 32'h3FF_FFFF;
  localparam int unsigned COARSE_HALF = 32'h200_0000;
  localparam int unsigned REPORTED_NONE = 3;

  // Retry field: {exp, frac}, exact below 2^11 ns
  localparam int RETRY_FRAC_W = 10;
  localparam logic [15:0] RETRY_NO_TIME = 16'hFFFF;
  localparam longint unsigned RETRY_EXACT_END = 64'd2048;

  // Bucket value U in units of 2^-10
  localparam int BUCKET_FRAC_W = 10;
  localparam longint BUCKET_ONE = 64'd1 << BUCKET_FRAC_W;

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
    TYPE_SLIDING  = 2'd0,
    TYPE_TOKEN    = 2'd1,
    TYPE_GCRA     = 2'd2,
    TYPE_RESERVED = 2'd3
  } policy_type_e;

  // Request beat fields
  typedef struct packed {
    logic [39:0]  reserved;
    logic [31:0]  tag;
    logic [63:0]  ts;
    logic [15:0]  cost;
    logic [3:0]   method;
    logic [15:0]  route;
    logic [19:0]  tenant;
    logic [127:0] digest;
  } request_t;

  // Decision beat fields
  typedef struct packed {
    logic [15:0] retry;
    logic [47:0] reset_ns;
    logic [23:0] remaining;
    logic [1:0]  reserved_low;
    logic        late;
    logic        table_full;
    logic [1:0]  tier;
    logic [1:0]  verdict;
    logic [31:0] tag;
  } decision_t;

  // Exhaustion record, 32 bytes
  typedef struct packed {
    logic [47:0] key_tag;
    logic [13:0] zero;
    logic [1:0]  tier;
    logic [11:0] policy;
    logic [19:0] label;
    logic [31:0] tag;
    logic [63:0] start;
    logic [63:0] ts_eff;
  } record_t;

  typedef struct packed {
    logic [2:0]  tier_enable;
    logic [11:0] policy0;
    logic [11:0] policy1;
    logic [11:0] policy2;
    logic [3:0]  template0;
    logic [3:0]  template1;
    logic [3:0]  template2;
    logic        cost_per_call;
  } profile_t;

  typedef struct packed {
    logic        valid;
    logic [19:0] tenant;
    logic [15:0] route;
    logic [3:0]  method;
    profile_t    profile;
  } cls_entry_t;

  typedef struct packed {
    logic [23:0] limit;
    logic [23:0] soft_mark;
    logic [41:0] window;
    logic [1:0]  action;
    logic        count_denied;
    logic [1:0]  policy_type;
    logic [23:0] burst;
  } policy_fields_t;

  typedef struct packed {
    logic        valid;
    logic [47:0] key_tag;
    logic [11:0] policy;
    logic [19:0] epoch;
    logic [23:0] curr;
    logic [23:0] prev;
    logic        event_sent;
    logic [25:0] expiry;
  } way_t;

  typedef struct packed {
    logic [63:0] allowed;
    logic [63:0] marked;
    logic [63:0] denied;
    logic [63:0] table_full;
  } stats_t;

  // One tier of a counter read or clear
  typedef struct packed {
    logic        enabled;
    logic        hit;
    logic [1:0]  way;
    logic [2:0]  bank;
    logic [12:0] row;
    way_t        stored;
    logic [19:0] label;
  } ctr_result_t;

  typedef ctr_result_t [MAX_TIERS-1:0] ctr_results_t;

  // Record as the model predicts it
  typedef struct {
    record_t     record;
    logic [31:0] index;
    logic [47:0] address;
    bit          after_drop;
    bit          burst_end;
  } expected_record_t;

  // Cover points
  typedef enum int {
    COVER_REQUEST,
    COVER_ALLOW,
    COVER_MARK,
    COVER_DENY,
    COVER_LATE,
    COVER_TABLE_FULL,
    COVER_FULL_ALLOW,
    COVER_FULL_MARK,
    COVER_FULL_DENY,
    COVER_NO_TIER,
    COVER_DEFAULT_ENTRY,
    COVER_STASH_HIT,
    COVER_WAY1_HIT,
    COVER_TCAM_HIT,
    COVER_TCAM_OVERLAP,
    COVER_TCAM_HIDDEN,
    COVER_TCAM_MISS,
    COVER_TCAM_INVALID_SKIPPED,
    COVER_BOUNDARY,
    COVER_ROLL_ONE,
    COVER_ROLL_STALE,
    COVER_EXPIRED_OWN,
    COVER_ALLOCATE,
    COVER_ALLOCATE_EXPIRED,
    COVER_ALLOCATE_STALE,
    COVER_RESTART,
    COVER_SATURATE,
    COVER_COUNT_DENIED,
    COVER_COST_ABOVE_LIMIT,
    COVER_SOFT_MARK,
    COVER_RECORD,
    COVER_RECORD_DROP,
    COVER_STRADDLE,
    COVER_KEY_HAZARD,
    COVER_ROW_HAZARD,
    COVER_SHARED_ROW,
    COVER_PREV_NONZERO,
    COVER_TOKEN_CALL,
    COVER_GCRA_CALL,
    COVER_BUCKET_DRAINED,
    COVER_BUCKET_PREV_FRAME,
    COVER_BUCKET_PREV_DRAINED,
    COVER_BUCKET_CAP,
    COVER_BUCKET_COST_ABOVE_BURST,
    COVER_BUCKET_DENY,
    COVER_BUCKET_MARK,
    COVER_BUCKET_REPORTED,
    COVER_MIXED_TYPES,
    COVER_BUCKET_RESTART,
    COVER_BUCKET_TOKEN_INSTANT,
    COVER_BUCKET_FILLED,
    COVER_BUCKET_ZERO_COST_FULL,
    COVER_BUCKET_RESET_NEXT_WINDOW,
    COVER_GATE_ADVANCE_1,
    COVER_GATE_ADVANCE_2,
    COVER_GATE_ADVANCE_3,
    COVER_GATE_RESTART,
    COVER_GATE_MIXED,
    COVER_GATE_BUCKET,
    COVER_RETRY_TIER_OFF_TIER0,
    COVER_RETRY_TIER_OFF_TIER1,
    COVER_RETRY_TIER_OFF_TIER2,
    COVER_RETRY_FULL_PASS_TIER0,
    COVER_RETRY_FULL_PASS_TIER1,
    COVER_RETRY_FULL_PASS_TIER2,
    COVER_RETRY_NO_TIME_TIER0,
    COVER_RETRY_NO_TIME_TIER1,
    COVER_RETRY_NO_TIME_TIER2,
    COVER_RETRY_FULL_WAIT_TIER0,
    COVER_RETRY_FULL_WAIT_TIER1,
    COVER_RETRY_FULL_WAIT_TIER2,
    COVER_RETRY_CLEAR_TIER0,
    COVER_RETRY_CLEAR_TIER1,
    COVER_RETRY_CLEAR_TIER2,
    COVER_RETRY_WITHIN_TIER0,
    COVER_RETRY_WITHIN_TIER1,
    COVER_RETRY_WITHIN_TIER2,
    COVER_RETRY_NEXT_WINDOW_TIER0,
    COVER_RETRY_NEXT_WINDOW_TIER1,
    COVER_RETRY_NEXT_WINDOW_TIER2,
    COVER_RETRY_BUCKET_TIER0,
    COVER_RETRY_BUCKET_TIER1,
    COVER_RETRY_BUCKET_TIER2,
    COVER_RETRY_LATE,
    COVER_RETRY_JOIN_TIER0,
    COVER_RETRY_JOIN_TIER1,
    COVER_RETRY_JOIN_TIER2,
    COVER_RETRY_1023,
    COVER_RETRY_1024,
    COVER_RETRY_2047,
    COVER_RETRY_2048,
    COVER_COUNT
  } cover_e;

  // What one tier adds to the retry of a denied request
  typedef enum int {
    RETRY_TIER_OFF,
    RETRY_FULL_PASS,
    RETRY_NO_TIME_CASE,
    RETRY_FULL_WAIT,
    RETRY_CLEAR,
    RETRY_WITHIN,
    RETRY_NEXT_WINDOW,
    RETRY_BUCKET
  } retry_case_e;

  // Faults that the self-test plants in the retry arithmetic
  typedef enum int {
    RETRY_FAULT_NONE,
    RETRY_FAULT_RECIP_HIGH,
    RETRY_FAULT_NO_LATE,
    RETRY_FAULT_NO_NEXT_OFFSET,
    RETRY_FAULT_NO_WINDOW_MIN
  } retry_fault_e;

  // One enabled tier after its request, as the retry reads it
  typedef struct {
    bit             on;
    bit             full;
    bit             bucket;
    int             policy;
    policy_fields_t fields;
    logic [41:0]    elapsed;
    logic [19:0]    label;
    logic [2:0]     bank;
    logic [12:0]    row;
    longint         curr;
    longint         prev;
    longint         value;
  } retry_tier_t;

  // Terms of one tier that the wait and its check both start from
  typedef struct {
    logic [127:0] window;
    logic [127:0] elapsed;
    longint       headroom;
    logic [127:0] divisor;
    logic [127:0] excess;
    logic [127:0] offset;
    longint       need;
  } retry_terms_t;

  // Hash constants
  localparam logic [63:0] HASH_C[4] = '{
      64'h9E37_79B9_7F4A_7C15,
      64'hBF58_476D_1CE4_E5B9,
      64'h94D0_49BB_1331_11EB,
      64'hD6E8_FEB8_6659_FD93
  };

  function automatic logic [63:0] rotl(input logic [63:0] x, input int amount);
    return (x << amount) | (x >> (64 - amount));
  endfunction

  function automatic logic [63:0] hash_round(input logic [63:0] x);
    return (rotl(x, 1) & rotl(x, 8)) ^ rotl(x, 2) ^ rotl(x, 19) ^ rotl(x, 41);
  endfunction

  function automatic logic [63:0] hash_words(input logic [127:0] seed, input logic [63:0] words[],
                                             input int count);
    logic [63:0] left;
    logic [63:0] right;
    logic [63:0] next_left;
    left  = seed[63:0];
    right = seed[127:64];
    for (int i = 0; i < count; i++) begin
      left = left ^ words[i];
      for (int j = 0; j < 4; j++) begin
        next_left = right ^ hash_round(left) ^ HASH_C[j];
        right = left;
        left = next_left;
      end
    end
    return left ^ right;
  endfunction

  function automatic logic [63:0] cls_hash(input logic [127:0] seed, input logic [19:0] tenant,
                                           input logic [15:0] route, input logic [3:0] method);
    logic [63:0] words[];
    words = new[1];
    words[0] = {24'd0, method, route, tenant};
    return hash_words(seed, words, 1);
  endfunction

  function automatic logic [63:0] tier_hash(input logic [127:0] seed, input logic [167:0] mask,
                                            input request_t request);
    logic [167:0] key;
    logic [ 63:0] words[];
    key = {request.method, request.route, request.tenant, request.digest} & mask;
    words = new[3];
    words[0] = key[63:0];
    words[1] = key[127:64];
    words[2] = {24'd0, key[167:128]};
    return hash_words(seed, words, 3);
  endfunction

  function automatic int floor_log2(input logic [63:0] value);
    for (int i = 63; i >= 0; i--) begin
      if (value[i]) return i;
    end
    return -1;
  endfunction

  function automatic logic [31:0] reciprocal(input logic [41:0] window);
    int p;
    logic [127:0] numerator;
    p = floor_log2(64'(window));
    numerator = (128'd1 << (p + 32)) - 128'd1;
    return 32'(numerator / 128'(window));
  endfunction

  // Fixed-point weight product: pw_int = ceil(prev*w / 2^32), fraction = ceil(prev*w / 2^24)
  function automatic void weighted_prev(input logic [41:0] window, input logic [41:0] elapsed,
                                        input logic [23:0] prev, output logic [31:0] pw_int,
                                        output logic [39:0] pw_eighths);
    int p;
    int shift;
    logic [127:0] recip;
    logic [127:0] q;
    logic [127:0] weight;
    logic [127:0] product;
    p = floor_log2(64'(window));
    shift = 41 - p;
    recip = 128'(reciprocal(window));
    q = ((128'(elapsed) << shift) * recip) >> 41;
    weight = (128'd1 << 32) - q;
    product = 128'(prev) * weight;
    pw_int = 32'((product + 128'hFFFF_FFFF) >> 32);
    pw_eighths = 40'((product + 128'hFF_FFFF) >> 24);
  endfunction

  // Drain of a bucket since its window start in units of 2^-10, exact floor on the type's grid
  function automatic longint bucket_drain(input logic [1:0] policy_type, input logic [41:0] window,
                                          input logic [23:0] limit, input logic [41:0] elapsed);
    logic [127:0] product;
    product = 128'(elapsed) * 128'(limit);
    if (policy_type == TYPE_TOKEN) return longint'((product / 128'(window)) << BUCKET_FRAC_W);
    return longint'((product << BUCKET_FRAC_W) / 128'(window));
  endfunction

  // U in the request's frame, the drain, and the tier's own verdict
  function automatic void bucket_verdict(
      input policy_fields_t fields, input logic [41:0] elapsed, input int age,
      input logic [34:0] stored, input logic [31:0] cost, output longint value,
      output longint drain, output bit drained, output bit denies);
    longint cost_scaled;
    longint burst_scaled;
    drain = bucket_drain(fields.policy_type, fields.window, fields.limit, elapsed);

    // A way of the previous window is taken over less one whole window of drain
    value = longint'(stored);
    if (age == 1) value = value - longint'(fields.limit) * BUCKET_ONE;
    cost_scaled = longint'(cost) * BUCKET_ONE;
    burst_scaled = longint'(fields.burst) * BUCKET_ONE;
    drained = value <= drain;
    denies = cost > 32'(fields.burst) || value + cost_scaled > burst_scaled + drain;
  endfunction

  // Rate T = ceil(W x 2^z / limit) and its shift z
  function automatic void bucket_rate(input logic [41:0] window, input logic [23:0] limit,
                                      output logic [32:0] rate, output int shift);
    logic [127:0] numerator;
    logic [127:0] denominator;
    shift = 31 + floor_log2(64'(limit)) - floor_log2(64'(window));
    numerator = 128'(window);
    denominator = 128'(limit);
    if (shift >= 0) numerator = numerator << shift;
    else denominator = denominator << (-shift);
    rate = 33'((numerator + denominator - 128'd1) / denominator);
  endfunction

  // Time until the bucket is full, from U after the decision
  function automatic logic [47:0] bucket_reset_time(input longint value, input logic [32:0] rate,
                                                    input int shift, input logic [41:0] elapsed);
    logic [127:0] scale;
    logic [127:0] full_at;
    scale   = 128'd1 << (shift + BUCKET_FRAC_W);
    full_at = (128'(value) * 128'(rate) + scale - 128'd1) / scale;
    if (full_at <= 128'(elapsed)) return '0;
    return 48'(full_at - 128'(elapsed));
  endfunction

  // Calls of cost one that would still conform at this level
  function automatic int unsigned bucket_remaining(input logic [23:0] burst, input longint level);
    longint whole;
    if (level <= 0) return 32'(burst);
    whole = (level + BUCKET_ONE - 1) >>> BUCKET_FRAC_W;
    if (whole >= longint'(burst)) return 0;
    return 32'(longint'(burst) - whole);
  endfunction

  // A policy write that answers SLVERR
  function automatic bit policy_fields_valid(input policy_fields_t fields);
    if (64'(fields.window) < WINDOW_MIN || 64'(fields.window) > WINDOW_MAX) return 1'b0;
    if (fields.policy_type == TYPE_RESERVED) return 1'b0;
    if (fields.policy_type != TYPE_SLIDING && (fields.burst == 0 || fields.burst > fields.limit)) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [25:0] coarse(input logic [63:0] t);
    return t[45:20];
  endfunction

  function automatic bit is_expired(input logic [25:0] expiry, input logic [63:0] t);
    logic [25:0] difference;
    difference = coarse(t) - expiry;
    return difference < 26'(COARSE_HALF);
  endfunction

  function automatic logic [25:0] expiry_of(input logic [63:0] start, input logic [41:0] window);
    logic [63:0] end_time;
    end_time = start + 64'(window) * 2;
    return 26'((end_time + 64'hF_FFFF) >> 20);
  endfunction

  function automatic int floor_log2_wide(input logic [127:0] value);
    for (int i = 127; i >= 0; i--) begin
      if (value[i]) return i;
    end
    return -1;
  endfunction

  // Reciprocal of a count with 34 fraction bits, from a table seed and two Newton steps
  function automatic logic [127:0] retry_reciprocal(input logic [23:0] divisor, output int shift,
                                                    input retry_fault_e fault = RETRY_FAULT_NONE);
    logic [127:0] normal;
    logic [127:0] index;
    logic [127:0] seed;
    logic [127:0] first;
    logic [127:0] second;
    shift  = 23 - floor_log2(64'(divisor));
    normal = 128'(divisor) << shift;
    index  = (normal >> 15) - 128'd256;
    seed   = (128'd1 << 19) / (2 * index + 128'd513);
    first  = (seed * ((128'd1 << 34) - normal * seed)) >> 23;
    second = (first * ((128'd1 << 44) - normal * first)) >> 29;
    if (fault == RETRY_FAULT_RECIP_HIGH) second = second + 128'd1;
    return second;
  endfunction

  // Elapsed time at which excess / divisor of the window has decayed, plus 1/32 of a call
  function automatic logic [127:0] retry_lane(input logic [41:0] window, input logic [23:0] divisor,
                                              input logic [23:0] excess,
                                              input retry_fault_e fault = RETRY_FAULT_NONE);
    int shift;
    int scale;
    logic [127:0] recip;
    logic [127:0] product;
    recip = retry_reciprocal(divisor, shift, fault);
    product = 128'(window) * (128'd32 * 128'(excess) + 128'd1) * recip;
    scale = 62 - shift;
    return (product + (128'd1 << scale) - 128'd1) >> scale;
  endfunction

  // Round a wait up onto the field's grid, all ones beyond its range
  function automatic logic [15:0] retry_encode(input logic [127:0] wait_ns);
    int top;
    int exponent;
    logic [127:0] mantissa;
    if (wait_ns < 128'(RETRY_EXACT_END)) return 16'(wait_ns);
    top = floor_log2_wide(wait_ns);
    exponent = top - 9;
    mantissa = (wait_ns + (128'd1 << (top - 10)) - 128'd1) >> (top - 10);
    if (mantissa == 128'd2048) begin
      exponent++;
      mantissa = 128'd1024;
    end
    if (exponent > 63 || (exponent == 63 && mantissa == 128'd2047)) return RETRY_NO_TIME;
    return {6'(exponent), 10'(mantissa - 128'd1024)};
  endfunction

  // Round a time down onto the field's grid, the largest code that decodes to at most it
  function automatic logic [15:0] retry_encode_down(input logic [63:0] value);
    int top;
    logic [63:0] mantissa;
    if (value < RETRY_EXACT_END) return 16'(value);
    top = floor_log2(value);
    mantissa = value >> (top - 10);
    return {6'(top - 9), 10'(mantissa - 64'd1024)};
  endfunction

  function automatic logic [127:0] retry_decode(input logic [15:0] field);
    if (field[15:RETRY_FRAC_W] == 0) return 128'(field[RETRY_FRAC_W-1:0]);
    return (128'd1024 + 128'(field[RETRY_FRAC_W-1:0])) << (field[15:RETRY_FRAC_W] - 1);
  endfunction

  // Elapsed time at which a bucket has drained what a call still needs, need in units of 2^-10
  function automatic logic [127:0] retry_bucket_time(input longint need, input logic [32:0] rate,
                                                     input int shift);
    int scale;
    if (need <= 0) return '0;
    scale = shift + BUCKET_FRAC_W;
    return (128'(need) * 128'(rate) + (128'd1 << scale) - 128'd1) >> scale;
  endfunction

  // Derive the terms of one tier for a call of this cost
  function automatic retry_terms_t retry_terms(input retry_tier_t info, input logic [31:0] cost);
    retry_terms_t terms;
    terms.window = 128'(info.fields.window);
    terms.elapsed = 128'(info.elapsed);
    terms.headroom = longint'(info.fields.limit) - longint'(cost) - info.curr;
    terms.need = info.value + (longint'(cost) - longint'(info.fields.burst)) * BUCKET_ONE;

    // Decay of prev in this window while headroom is left, else of curr' in the next
    if (terms.headroom >= 0) begin
      terms.divisor = 128'(info.prev);
      terms.excess  = 128'(info.prev - terms.headroom);
      terms.offset  = '0;
    end else begin
      terms.divisor = 128'(info.curr);
      terms.excess  = 128'(-terms.headroom);
      terms.offset  = terms.window - terms.elapsed;
    end
    return terms;
  endfunction

  function automatic logic [11:0] profile_policy(input profile_t profile, input int tier);
    case (tier)
      0: return profile.policy0;
      1: return profile.policy1;
      default: return profile.policy2;
    endcase
  endfunction

  function automatic logic [3:0] profile_template(input profile_t profile, input int tier);
    case (tier)
      0: return profile.template0;
      1: return profile.template1;
      default: return profile.template2;
    endcase
  endfunction

  // One pass over the wildcard table for a key
  typedef struct {
    int first;
    int second;
    int invalid;
    bit any_valid;
  } tcam_scan_t;

  // Undo records of the journal
  typedef struct {
    int   tier;
    int   index;
    way_t value;
  } way_undo_t;

  typedef struct {
    int     policy;
    stats_t value;
    stats_t total;
  } stats_undo_t;

  typedef struct {
    int             policy;
    logic [19:0]    label;
    logic [63:0]    start;
    int             generation;
    policy_fields_t fields;
  } policy_undo_t;

  typedef struct {
    int                   target;
    int                   index;
    cls_entry_t           value;
    logic [CLS_KEY_W-1:0] mask;
  } cls_undo_t;

  typedef struct {
    int     tier;
    int     index;
    longint way_written;
    longint row_written;
  } recency_undo_t;

  // Where a journal level begins, and the counters it puts back
  typedef struct {
    int              ways;
    int              stats;
    int              policies;
    int              cls;
    int              recency;
    int              records;
    int              ideal_ops;
    int              retry_failures;
    longint          cycle;
    logic [63:0]     now;
    logic [31:0]     issued;
    logic [31:0]     drop_count;
    logic [1:0]      irq_status;
    bit              drop_pending;
    longint unsigned hits[COVER_COUNT];
    longint unsigned tcam_hits[TCAM_ENTRIES];
    real             max_error;
    longint unsigned estimates;
    longint unsigned below_real;
    longint unsigned beyond_bound;
    longint unsigned bucket_overflows;
    longint unsigned retry_checked;
    longint unsigned retry_replays;
    logic [127:0]    retry_max_wait;
    logic [15:0]     retry_max_field;
  } journal_mark_t;

  // One bucket tier of one request, as the ideal forms take it
  class ldn_bucket_call;
    string key;
    int tier;
    int policy;
    int generation;
    logic [1:0] policy_type;
    logic [63:0] since_anchor;
    logic [41:0] window;
    logic [23:0] limit;
    logic [23:0] burst;
    logic [31:0] cost;
    bit count_denied;
    longint level;
    bit conforms;
    string replay_failure;
  endclass

  // Requests and counter clears in the order the model took them
  class ldn_ideal_op;
    bit is_request;
    logic [31:0] tag;
    ldn_bucket_call calls[$];
    string cleared[$];
  endclass

  typedef struct {
    int generation;
    logic [127:0] used;
  } ideal_state_t;

  // Token bucket on its exact refill grid and GCRA in exact arithmetic, moved by the verdicts
  // that the block gave. A token-bucket value counts whole tokens from the policy's anchor, and
  // a GCRA value is the theoretical arrival time times limit, also from the anchor.
  class ldn_bucket_ideal;
    ideal_state_t states[string];
    longint unsigned calls;
    longint unsigned admitted;
    longint unsigned denied_conforming;
    longint unsigned gcra_differing;
    real excess_max[2];
    real excess_min[2];

    function new();
      calls = 0;
      admitted = 0;
      denied_conforming = 0;
      gcra_differing = 0;
      foreach (excess_max[i]) begin
        excess_max[i] = 0.0;
        excess_min[i] = 0.0;
      end
    endfunction

    function void reset();
      states.delete();
    endfunction

    function void clear_keys(input string keys[$]);
      foreach (keys[i]) states.delete(keys[i]);
    endfunction

    // Judge one bucket tier and move its state, returning a failure text or an empty string
    function string judge(input ldn_bucket_call call, input bit block_admitted,
                          input logic [31:0] tag);
      logic [127:0] drained;
      logic [127:0] used;
      logic [127:0] level;
      logic [127:0] unit;
      logic [127:0] fixed_scaled;
      logic [127:0] ideal_scaled;
      logic [127:0] demand_scaled;
      logic [127:0] bound_scaled;
      bit conforms;
      bit just_above;
      bit gcra;
      real excess;
      string kind;
      string failures[$];
      string failure;
      gcra = call.policy_type == TYPE_GCRA;
      kind = "token bucket";
      if (gcra) kind = "GCRA";

      // Drain from the anchor, one call worth unit
      if (gcra) begin
        unit = 128'(call.window);
        drained = 128'(call.since_anchor) * 128'(call.limit);
      end else begin
        unit = 128'd1;
        drained = 128'(call.since_anchor) * 128'(call.limit) / 128'(call.window);
      end
      used = drained;
      if (states.exists(call.key) && states[call.key].generation == call.generation) begin
        used = states[call.key].used;
      end
      if (used < drained) used = drained;
      level = used - drained;
      conforms = call.cost <= 32'(call.burst)
          && level + 128'(call.cost) * unit <= 128'(call.burst) * unit;
      calls++;

      // Scale both levels to units of 2^-10 of a call times unit
      fixed_scaled = call.level > 0 ? 128'(call.level) * unit : 128'd0;
      ideal_scaled = level * 128'(BUCKET_ONE);
      excess = (real'(fixed_scaled) - real'(ideal_scaled)) / (real'(BUCKET_ONE) * real'(unit));
      if (excess > excess_max[gcra]) excess_max[gcra] = excess;
      if (excess < excess_min[gcra]) excess_min[gcra] = excess;

      // The exact level plus the cost, less than 2^-10 of a call above B
      demand_scaled = ideal_scaled + 128'(call.cost) * 128'(BUCKET_ONE) * unit;
      bound_scaled = 128'(call.burst) * 128'(BUCKET_ONE) * unit;
      just_above = demand_scaled > bound_scaled && demand_scaled < bound_scaled + unit;

      // Token bucket: the same level and the same decision
      if (!gcra) begin
        if (fixed_scaled != ideal_scaled) begin
          failures.push_back($sformatf("level differs from the exact level by %.6f calls", excess));
        end
        if (call.conforms != conforms) begin
          failures.push_back($sformatf(
                             "the model's tier %0s where the exact form %0s",
                             call.conforms ? "conforms" : "denies",
                             conforms ? "conforms" : "denies"
                             ));
        end
        if (block_admitted && !conforms) begin
          failures.push_back("block admitted a call that the exact form denies");
        end
      end

      // GCRA: the level within 2^-10 of a call on both sides, and admitted early only just above B
      if (gcra) begin
        if (fixed_scaled + unit <= ideal_scaled) begin
          failures.push_back(
              $sformatf("level %.6f calls below the exact level, under 2^-10 allowed", -excess));
        end
        if (fixed_scaled >= ideal_scaled + unit) begin
          failures.push_back(
              $sformatf("level %.6f calls above the exact level, under 2^-10 allowed", excess));
        end
        if (call.conforms != conforms) gcra_differing++;
        if (!call.conforms && conforms) begin
          failures.push_back("the model's tier denies where the exact form conforms");
        end
        if (call.conforms && !conforms && !just_above) begin
          failures.push_back(
              "the model's tier conforms where the exact form denies, 2^-10 of a call or more above B");
        end
        if (block_admitted && !conforms && !just_above) begin
          failures.push_back(
              "block admitted a call that the exact form denies, 2^-10 of a call or more above B");
        end
      end
      if (call.replay_failure != "") failures.push_back(call.replay_failure);

      failure = "";
      foreach (failures[i]) begin
        if (i != 0) failure = {failure, ", and "};
        failure = {failure, failures[i]};
      end
      if (failure != "") begin
        failure = $sformatf(
            "ideal %s, tag %h tier %0d policy %0d cost %0d burst %0d limit %0d W %0d at %0d ns from the anchor: %s (exact level %.6f, fixed level %.6f)",
            kind,
            tag,
            call.tier,
            call.policy,
            call.cost,
            call.burst,
            call.limit,
            call.window,
            call.since_anchor,
            failure,
            real'(level) / real'(unit),
            real'(call.level) / real'(BUCKET_ONE)
        );
      end

      // Move the state as the block did, with the count-denied cap at B
      if (block_admitted) begin
        admitted++;
        used = used + 128'(call.cost) * unit;
      end else begin
        if (conforms) denied_conforming++;
        if (call.count_denied) begin
          used = used + 128'(call.cost) * unit;
          if (used > drained + 128'(call.burst) * unit) used = drained + 128'(call.burst) * unit;
        end
      end
      states[call.key] = '{generation: call.generation, used: used};
      return failure;
    endfunction
  endclass

  class ldn_ref_model;
    int num_tiers;
    int ctr_entries;
    int row_bits;
    bit events_present;
    bit stats_present;

    // Ingress
    logic [127:0] cls_seed;
    logic [127:0] tier_seed[MAX_TIERS];
    logic [167:0] templates[NUM_TEMPLATES];
    logic [63:0] now;

    // Classification
    cls_entry_t cls_way0[CLS_WAY_ENTRIES];
    cls_entry_t cls_way1[CLS_WAY_ENTRIES];
    cls_entry_t cls_stash[STASH_SLOTS];
    cls_entry_t cls_default;

    // Wildcard table, its care masks, and whether any entry was written since reset
    cls_entry_t cls_tcam[TCAM_ENTRIES];
    logic [CLS_KEY_W-1:0] cls_tcam_mask[TCAM_ENTRIES];
    bit tcam_used;
    tcam_scan_t last_scan;

    // Policies and their anchors
    policy_fields_t policies[NUM_POLICIES];
    logic [19:0] anchor_label[NUM_POLICIES];
    logic [63:0] anchor_start[NUM_POLICIES];
    int generation[NUM_POLICIES];
    bit restarted[int];

    // Counter tables, one per tier
    way_t ways[MAX_TIERS][];
    longint way_written[MAX_TIERS][];
    longint row_written[MAX_TIERS][];
    longint cycle;

    // Statistics summed over tiers, and their totals since reset that no clear touches
    stats_t stats[NUM_POLICIES];
    stats_t stats_total[NUM_POLICIES];

    // Event engine
    bit evt_enable;
    bit evt_error;
    bit evt_draining;
    logic [47:0] ring_base;
    logic [31:0] ring_size;
    logic [31:0] cons_index;
    logic [31:0] issued;
    logic [31:0] drop_count;
    logic [1:0] irq_status;
    bit drop_pending;
    expected_record_t records[$];
    record_t ring_image[longint unsigned];

    // Accuracy bookkeeping
    real max_error;
    longint unsigned estimates;
    longint unsigned below_real;
    longint unsigned beyond_bound;
    longint unsigned bucket_overflows;

    // Bucket tiers waiting for the block's verdict, and the ideal forms they drive
    ldn_ideal_op ideal_ops[$];
    ldn_bucket_ideal ideal;

    longint unsigned hits[COVER_COUNT];
    longint unsigned tcam_hits[TCAM_ENTRIES];

    // Retry promises: failures not yet reported, and what was checked
    retry_fault_e retry_fault;
    bit probing;
    bit probe_policies[int];
    string retry_failures[$];
    longint unsigned retry_checked;
    longint unsigned retry_replays;
    logic [127:0] retry_max_wait;
    logic [15:0] retry_max_field;

    // Journal for trying a table write at several places in the stream, and for replays. Levels
    // nest, and a level taken back restores what it began with.
    bit journaling;
    journal_mark_t journal_marks[$];
    way_undo_t way_undo[$];
    stats_undo_t stats_undo[$];
    policy_undo_t policy_undo[$];
    cls_undo_t cls_undo[$];
    recency_undo_t recency_undo[$];

    function new(input int num_tiers, input int ctr_entries, input bit events_present,
                 input bit stats_present);
      this.num_tiers = num_tiers;
      this.ctr_entries = ctr_entries;
      this.events_present = events_present;
      this.stats_present = stats_present;
      row_bits = floor_log2(64'(ctr_entries / 32));
      for (int t = 0; t < MAX_TIERS; t++) begin
        ways[t] = new[ctr_entries];
        way_written[t] = new[ctr_entries];
        row_written[t] = new[ctr_entries / 4];
      end
      max_error = 0.0;
      estimates = 0;
      below_real = 0;
      beyond_bound = 0;
      bucket_overflows = 0;
      foreach (hits[i]) hits[i] = 0;
      foreach (tcam_hits[i]) tcam_hits[i] = 0;
      retry_fault = RETRY_FAULT_NONE;
      probing = 1'b0;
      retry_checked = 0;
      retry_replays = 0;
      retry_max_wait = '0;
      retry_max_field = '0;
      journaling = 1'b0;
      ideal = new();
      reset();
    endfunction

    // Return every table to its state after reset and initialization
    function void reset();
      cls_seed = '0;
      foreach (tier_seed[t]) tier_seed[t] = '0;
      foreach (templates[i]) templates[i] = '0;
      now = '0;
      foreach (cls_way0[i]) cls_way0[i] = '0;
      foreach (cls_way1[i]) cls_way1[i] = '0;
      foreach (cls_stash[i]) cls_stash[i] = '0;
      cls_default = '0;
      foreach (cls_tcam[i]) begin
        cls_tcam[i] = '0;
        cls_tcam_mask[i] = '0;
      end
      tcam_used = 1'b0;
      foreach (policies[i]) begin
        policies[i] = '0;
        policies[i].window = 42'(WINDOW_MIN);
        anchor_label[i] = '0;
        anchor_start[i] = '0;
        generation[i] = 0;
        stats[i] = '0;
        stats_total[i] = '0;
      end
      for (int t = 0; t < MAX_TIERS; t++) begin
        for (int i = 0; i < ctr_entries; i++) begin
          ways[t][i] = '0;
          way_written[t][i] = -1000;
        end
        for (int i = 0; i < ctr_entries / NUM_WAYS; i++) begin
          row_written[t][i] = -1000;
        end
      end
      evt_enable = 1'b0;
      evt_error = 1'b0;
      evt_draining = 1'b0;
      ring_base = '0;
      ring_size = 32'd1;
      cons_index = '0;
      issued = '0;
      drop_count = '0;
      irq_status = '0;
      drop_pending = 1'b0;
      records.delete();
      ring_image.delete();
      ideal_ops.delete();
      ideal.reset();
    endfunction

    // Start recording every change so that it can be taken back
    function void journal_begin();
      journal_mark_t mark;
      if (journal_marks.size() == 0) begin
        way_undo.delete();
        stats_undo.delete();
        policy_undo.delete();
        cls_undo.delete();
        recency_undo.delete();
      end
      mark.ways = way_undo.size();
      mark.stats = stats_undo.size();
      mark.policies = policy_undo.size();
      mark.cls = cls_undo.size();
      mark.recency = recency_undo.size();
      mark.records = records.size();
      mark.ideal_ops = ideal_ops.size();
      mark.retry_failures = retry_failures.size();
      mark.cycle = cycle;
      mark.now = now;
      mark.issued = issued;
      mark.drop_count = drop_count;
      mark.irq_status = irq_status;
      mark.drop_pending = drop_pending;
      mark.hits = hits;
      mark.tcam_hits = tcam_hits;
      mark.max_error = max_error;
      mark.estimates = estimates;
      mark.below_real = below_real;
      mark.beyond_bound = beyond_bound;
      mark.bucket_overflows = bucket_overflows;
      mark.retry_checked = retry_checked;
      mark.retry_replays = retry_replays;
      mark.retry_max_wait = retry_max_wait;
      mark.retry_max_field = retry_max_field;
      journal_marks.push_back(mark);
      journaling = 1'b1;
    endfunction

    // Keep the changes, which an outer level can still take back
    function void journal_commit();
      void'(journal_marks.pop_back());
      journaling = journal_marks.size() != 0;
      if (!journaling) begin
        way_undo.delete();
        stats_undo.delete();
        policy_undo.delete();
        cls_undo.delete();
        recency_undo.delete();
      end
    endfunction

    // Take back every change since the matching journal_begin
    function void journal_undo();
      journal_mark_t mark;
      mark = journal_marks.pop_back();
      while (way_undo.size() > mark.ways) begin
        way_undo_t entry;
        entry = way_undo.pop_back();
        ways[entry.tier][entry.index] = entry.value;
      end
      while (stats_undo.size() > mark.stats) begin
        stats_undo_t entry;
        entry = stats_undo.pop_back();
        stats[entry.policy] = entry.value;
        stats_total[entry.policy] = entry.total;
      end
      while (policy_undo.size() > mark.policies) begin
        policy_undo_t entry;
        entry = policy_undo.pop_back();
        anchor_label[entry.policy] = entry.label;
        anchor_start[entry.policy] = entry.start;
        generation[entry.policy] = entry.generation;
        policies[entry.policy] = entry.fields;
      end
      while (cls_undo.size() > mark.cls) begin
        cls_undo_t entry;
        entry = cls_undo.pop_back();
        case (entry.target)
          0: cls_way0[entry.index] = entry.value;
          1: cls_way1[entry.index] = entry.value;
          2: cls_stash[entry.index] = entry.value;
          3: cls_default = entry.value;
          default: begin
            cls_tcam[entry.index] = entry.value;
            cls_tcam_mask[entry.index] = entry.mask;
          end
        endcase
      end
      while (recency_undo.size() > mark.recency) begin
        recency_undo_t entry;
        entry = recency_undo.pop_back();
        way_written[entry.tier][entry.index] = entry.way_written;
        row_written[entry.tier][entry.index/NUM_WAYS] = entry.row_written;
      end
      while (records.size() > mark.records) void'(records.pop_back());
      while (ideal_ops.size() > mark.ideal_ops) void'(ideal_ops.pop_back());
      while (retry_failures.size() > mark.retry_failures) void'(retry_failures.pop_back());
      cycle = mark.cycle;
      now = mark.now;
      issued = mark.issued;
      drop_count = mark.drop_count;
      irq_status = mark.irq_status;
      drop_pending = mark.drop_pending;
      hits = mark.hits;
      tcam_hits = mark.tcam_hits;
      max_error = mark.max_error;
      estimates = mark.estimates;
      below_real = mark.below_real;
      beyond_bound = mark.beyond_bound;
      bucket_overflows = mark.bucket_overflows;
      retry_checked = mark.retry_checked;
      retry_replays = mark.retry_replays;
      retry_max_wait = mark.retry_max_wait;
      retry_max_field = mark.retry_max_field;
      journaling = journal_marks.size() != 0;
    endfunction

    // Keep the recency marks of one way before they change
    function void keep_recency(input int tier, input int index);
      if (journaling) begin
        recency_undo_t entry;
        entry.tier = tier;
        entry.index = index;
        entry.way_written = way_written[tier][index];
        entry.row_written = row_written[tier][index/NUM_WAYS];
        recency_undo.push_back(entry);
      end
    endfunction

    function void set_way(input int tier, input int index, input way_t value);
      if (journaling) begin
        way_undo_t entry;
        entry.tier  = tier;
        entry.index = index;
        entry.value = ways[tier][index];
        way_undo.push_back(entry);
      end
      ways[tier][index] = value;
    endfunction

    function void keep_stats(input int policy);
      if (journaling) begin
        stats_undo_t entry;
        entry.policy = policy;
        entry.value  = stats[policy];
        entry.total  = stats_total[policy];
        stats_undo.push_back(entry);
      end
    endfunction

    function void keep_policy(input int policy);
      if (journaling) begin
        policy_undo_t entry;
        entry.policy = policy;
        entry.label = anchor_label[policy];
        entry.start = anchor_start[policy];
        entry.generation = generation[policy];
        entry.fields = policies[policy];
        policy_undo.push_back(entry);
      end
    endfunction

    function void keep_cls(input int target, input int index);
      if (journaling) begin
        cls_undo_t entry;
        entry.target = target;
        entry.index  = index;
        entry.mask   = '0;
        case (target)
          0: entry.value = cls_way0[index];
          1: entry.value = cls_way1[index];
          2: entry.value = cls_stash[index];
          3: entry.value = cls_default;
          default: begin
            entry.value = cls_tcam[index];
            entry.mask  = cls_tcam_mask[index];
          end
        endcase
        cls_undo.push_back(entry);
      end
    endfunction

    // Classification
    function profile_t classify(input logic [19:0] tenant, input logic [15:0] route,
                                input logic [3:0] method, output int source);
      logic [63:0] h;
      logic [11:0] bucket0;
      logic [11:0] bucket1;
      tcam_scan_t scan;
      h = cls_hash(cls_seed, tenant, route, method);
      bucket0 = h[11:0];
      bucket1 = h[43:32];
      if (entry_matches(cls_way0[bucket0], tenant, route, method)) begin
        source = 0;
        return cls_way0[bucket0].profile;
      end
      if (entry_matches(cls_way1[bucket1], tenant, route, method)) begin
        source = 1;
        return cls_way1[bucket1].profile;
      end
      for (int slot = 0; slot < STASH_SLOTS; slot++) begin
        if (entry_matches(cls_stash[slot], tenant, route, method)) begin
          source = 2;
          return cls_stash[slot].profile;
        end
      end
      tcam_scan({method, route, tenant}, scan);
      last_scan = scan;
      if (scan.first >= 0) begin
        source = 4;
        return cls_tcam[scan.first].profile;
      end
      source = 3;
      return cls_default.profile;
    endfunction

    function bit tcam_matches(input int index, input logic [CLS_KEY_W-1:0] key);
      logic [CLS_KEY_W-1:0] value;
      value = {cls_tcam[index].method, cls_tcam[index].route, cls_tcam[index].tenant};
      return ((key ^ value) & cls_tcam_mask[index]) == '0;
    endfunction

    // Lowest valid match, a second valid match, the lowest invalid entry that would match, and
    // whether any entry is valid
    function void tcam_scan(input logic [CLS_KEY_W-1:0] key, output tcam_scan_t scan);
      scan.first = -1;
      scan.second = -1;
      scan.invalid = -1;
      scan.any_valid = 1'b0;
      if (!tcam_used) return;
      for (int index = 0; index < TCAM_ENTRIES; index++) begin
        if (cls_tcam[index].valid) scan.any_valid = 1'b1;
        if (!tcam_matches(index, key)) continue;
        if (!cls_tcam[index].valid) begin
          if (scan.invalid < 0) scan.invalid = index;
        end else if (scan.first < 0) begin
          scan.first = index;
        end else if (scan.second < 0) begin
          scan.second = index;
        end
      end
    endfunction

    // Count what the wildcard table did for one request, from the scan of its lookup. An exact
    // match returns before the scan, so that case scans again.
    function void count_tcam(input logic [CLS_KEY_W-1:0] key, input int source);
      tcam_scan_t scan;
      if (source < 3) tcam_scan(key, scan);
      else scan = last_scan;
      if (source == 4) begin
        hits[COVER_TCAM_HIT]++;
        tcam_hits[scan.first]++;
        if (scan.second >= 0) hits[COVER_TCAM_OVERLAP]++;
      end
      if (source < 3 && scan.first >= 0) hits[COVER_TCAM_HIDDEN]++;
      if (source == 3 && scan.any_valid) hits[COVER_TCAM_MISS]++;
      if (source >= 3 && scan.invalid >= 0 && (scan.first < 0 || scan.invalid < scan.first)) begin
        hits[COVER_TCAM_INVALID_SKIPPED]++;
      end
    endfunction

    function int tcam_indices_answered();
      int count;
      count = 0;
      foreach (tcam_hits[i]) if (tcam_hits[i] != 0) count++;
      return count;
    endfunction

    function bit entry_matches(input cls_entry_t entry, input logic [19:0] tenant,
                               input logic [15:0] route, input logic [3:0] method);
      return entry.valid && entry.tenant == tenant && entry.route == route
          && entry.method == method;
    endfunction

    function void cls_buckets(input logic [19:0] tenant, input logic [15:0] route,
                              input logic [3:0] method, output logic [11:0] bucket0,
                              output logic [11:0] bucket1);
      logic [63:0] h;
      h = cls_hash(cls_seed, tenant, route, method);
      bucket0 = h[11:0];
      bucket1 = h[43:32];
    endfunction

    // Clear the fields of absent tiers, which read as zero
    function profile_t trim_profile(input profile_t profile);
      profile_t trimmed;
      trimmed = profile;
      if (num_tiers < 3) begin
        trimmed.policy2 = '0;
        trimmed.template2 = '0;
        trimmed.tier_enable[2] = 1'b0;
      end
      if (num_tiers < 2) begin
        trimmed.policy1 = '0;
        trimmed.template1 = '0;
        trimmed.tier_enable[1] = 1'b0;
      end
      return trimmed;
    endfunction

    // A command that answers SLVERR: a stash slot or wildcard index out of range, or targets 5 to 7
    function bit cls_refused(input logic [2:0] target, input logic [11:0] index);
      if (target == 3'd2) return index >= STASH_SLOTS;
      if (target == 3'd4) return index >= TCAM_ENTRIES;
      return target > 3'd4;
    endfunction

    // Returns 0 when the command answers SLVERR. The mask is written only to the wildcard table.
    function bit cls_write(input logic [2:0] target, input logic [11:0] index,
                           input cls_entry_t entry, input logic [CLS_KEY_W-1:0] mask = '0);
      if (cls_refused(target, index)) return 1'b0;
      entry.profile = trim_profile(entry.profile);
      keep_cls(int'(target), int'(index));
      case (target)
        3'd0: cls_way0[index] = entry;
        3'd1: cls_way1[index] = entry;
        3'd2: cls_stash[index] = entry;
        3'd3: cls_default = entry;
        default: begin
          cls_tcam[index] = entry;
          cls_tcam_mask[index] = mask;
          tcam_used = 1'b1;
        end
      endcase
      return 1'b1;
    endfunction

    function bit cls_read(input logic [2:0] target, input logic [11:0] index,
                          output cls_entry_t entry, output logic [CLS_KEY_W-1:0] mask);
      mask = '0;
      entry = '0;
      if (cls_refused(target, index)) return 1'b0;
      case (target)
        3'd0: entry = cls_way0[index];
        3'd1: entry = cls_way1[index];
        3'd2: entry = cls_stash[index];
        3'd3: entry = cls_default;
        default: begin
          entry = cls_tcam[index];
          mask  = cls_tcam_mask[index];
        end
      endcase
      return 1'b1;
    endfunction

    // Window of a policy that contains time t
    function void window_at(input int policy, input logic [63:0] t, output logic [19:0] label,
                            output logic [63:0] start);
      logic [63:0] window;
      logic [63:0] count;
      window = 64'(policies[policy].window);
      count  = (t - anchor_start[policy]) / window;
      label  = 20'(anchor_label[policy] + 20'(count));
      start  = anchor_start[policy] + count * window;
    endfunction

    // Returns 0 when the write answers SLVERR and nothing is written
    function bit policy_write(input int policy, input policy_fields_t fields);
      policy_fields_t old;
      logic [19:0] label;
      logic [63:0] start;
      bit restart;
      if (!policy_fields_valid(fields)) return 1'b0;
      keep_policy(policy);
      old = policies[policy];
      restart = fields.window != old.window || fields.policy_type != old.policy_type;
      if (fields.policy_type != TYPE_SLIDING && (fields.limit != old.limit || fields.burst != old.burst)) begin
        restart = 1'b1;
      end
      if (restart) begin
        window_at(policy, now, label, start);
        anchor_label[policy] = 20'(label + 20'd3);
        anchor_start[policy] = now;
        generation[policy]++;
        if (fields.policy_type != TYPE_SLIDING) hits[COVER_BUCKET_RESTART]++;
      end
      policies[policy] = fields;
      return 1'b1;
    endfunction

    // Restart every policy that the new time has left four windows behind
    function void apply_restarts(input logic [63:0] t);
      if (t - now <= 3 * WINDOW_MIN) return;

      // Restarts of policies that a replayed request does not use cannot change its verdict
      if (probing) begin
        foreach (probe_policies[policy]) restart_stale(policy, t);
        return;
      end
      for (int policy = 0; policy < NUM_POLICIES; policy++) restart_stale(policy, t);
    endfunction

    function void restart_stale(input int policy, input logic [63:0] t);
      logic [19:0] label;
      logic [63:0] start;
      window_at(policy, now, label, start);
      if (t >= start + 4 * 64'(policies[policy].window)) begin
        keep_policy(policy);
        anchor_label[policy] = 20'(label + 20'd3);
        anchor_start[policy] = t;
        generation[policy]++;
        restarted[policy] = 1'b1;
        hits[COVER_RESTART]++;
      end
    endfunction

    // Windows that a beat surely past the time gate moves a policy on, 4 for a restart
    function int gate_step(input int policy, input logic [63:0] t, input logic [63:0] previous_now,
                           input logic [19:0] label);
      logic [19:0] label_before;
      logic [63:0] start_before;
      if (t - previous_now < GATE_NS) return 0;
      if (restarted.exists(policy)) return 4;
      window_at(policy, previous_now, label_before, start_before);
      return int'(20'(label - label_before));
    endfunction

    function void count_gate_steps(input bit tier_on[MAX_TIERS], input bit tier_bucket[MAX_TIERS],
                                   input int steps[MAX_TIERS]);
      bit advanced;
      bit restarts;
      advanced = 1'b0;
      restarts = 1'b0;
      for (int tier = 0; tier < MAX_TIERS; tier++) begin
        if (!tier_on[tier]) continue;
        case (steps[tier])
          1: hits[COVER_GATE_ADVANCE_1]++;
          2: hits[COVER_GATE_ADVANCE_2]++;
          3: hits[COVER_GATE_ADVANCE_3]++;
          4: hits[COVER_GATE_RESTART]++;
          default: ;
        endcase
        if (steps[tier] >= 1 && steps[tier] <= 3) advanced = 1'b1;
        if (steps[tier] == 4) restarts = 1'b1;
        if (steps[tier] != 0 && tier_bucket[tier]) hits[COVER_GATE_BUCKET]++;
      end
      if (advanced && restarts) hits[COVER_GATE_MIXED]++;
    endfunction

    function void tier_address(input int tier, input logic [63:0] h, output logic [2:0] bank,
                               output logic [12:0] row, output logic [47:0] key_tag);
      bank = h[2:0];
      row = 13'((h >> 3) & ((64'd1 << row_bits) - 1));
      key_tag = h[63:16];
    endfunction

    function int way_index(input logic [2:0] bank, input logic [12:0] row, input int way);
      return ((int'(bank) << row_bits) + int'(row)) * NUM_WAYS + way;
    endfunction

    // Check the fixed-point estimate against the real-valued formula
    function void check_accuracy(input logic [41:0] window, input logic [41:0] elapsed,
                                 input logic [23:0] prev, input logic [39:0] pw_eighths);
      logic [127:0] scaled_estimate;
      logic [127:0] scaled_real;
      real error;
      scaled_estimate = 128'(pw_eighths) * 128'(window);
      scaled_real = 128'd256 * 128'(prev) * 128'(window - elapsed);
      estimates++;
      if (scaled_estimate < scaled_real) below_real++;
      else if (scaled_estimate - scaled_real >= 128'd4 * 128'(window)) beyond_bound++;
      error = real'(pw_eighths) / 256.0 - real'(prev) * (1.0 - real'(elapsed) / real'(window));
      if (error > max_error) max_error = error;
    endfunction

    // Decide one request accepted in the given cycle and update every table
    function logic [127:0] decide(input logic [319:0] beat, input longint accept_cycle);
      request_t request;
      decision_t decision;
      profile_t profile;
      int source;
      logic [63:0] t;
      logic [31:0] cost;
      bit tier_on[MAX_TIERS];
      bit tier_full[MAX_TIERS];
      bit tier_has_way[MAX_TIERS];
      bit tier_denies[MAX_TIERS];
      bit tier_own_deny[MAX_TIERS];
      bit tier_bucket[MAX_TIERS];
      bit tier_drained[MAX_TIERS];
      int tier_way[MAX_TIERS];
      int tier_policy[MAX_TIERS];
      int tier_age[MAX_TIERS];
      logic [19:0] tier_label[MAX_TIERS];
      logic [63:0] tier_start[MAX_TIERS];
      logic [41:0] tier_elapsed[MAX_TIERS];
      logic [47:0] tier_key_tag[MAX_TIERS];
      logic [2:0] tier_bank[MAX_TIERS];
      logic [12:0] tier_row[MAX_TIERS];
      logic [31:0] tier_curr[MAX_TIERS];
      logic [23:0] tier_prev[MAX_TIERS];
      logic [34:0] tier_stored[MAX_TIERS];
      bit tier_event_sent[MAX_TIERS];
      logic [31:0] tier_pw_int[MAX_TIERS];
      logic [31:0] tier_remaining[MAX_TIERS];
      longint tier_value[MAX_TIERS];
      longint tier_drain[MAX_TIERS];
      longint tier_after[MAX_TIERS];
      retry_tier_t retry_info[MAX_TIERS];
      logic [47:0] tier_reset[MAX_TIERS];
      bit allowed;
      bit marked;
      bit any_on;
      bit any_sliding;
      bit any_bucket;
      int reported;
      logic [31:0] remaining;
      logic [63:0] previous_now;
      int gate_steps[MAX_TIERS];
      ldn_ideal_op op;

      request = request_t'(beat);
      cycle   = accept_cycle;
      hits[COVER_REQUEST]++;
      op = new();
      op.is_request = 1'b1;
      op.tag = request.tag;

      // Time and restarts
      decision = '0;
      decision.tag = request.tag;
      decision.late = request.ts < now;
      t = decision.late ? now : request.ts;
      if (decision.late) hits[COVER_LATE]++;
      previous_now = now;
      restarted.delete();
      apply_restarts(t);
      now = t;

      // Classification
      profile = classify(request.tenant, request.route, request.method, source);
      if (source == 3) hits[COVER_DEFAULT_ENTRY]++;
      if (source == 2) hits[COVER_STASH_HIT]++;
      if (source == 1) hits[COVER_WAY1_HIT]++;
      count_tcam({request.method, request.route, request.tenant}, source);
      cost = profile.cost_per_call ? 32'd1 : 32'(request.cost);

      // Look up every tier
      any_on = 1'b0;
      any_sliding = 1'b0;
      any_bucket = 1'b0;
      for (int tier = 0; tier < MAX_TIERS; tier++) begin
        logic [63:0] h;
        tier_on[tier] = tier < num_tiers && profile.tier_enable[tier];
        tier_full[tier] = 1'b0;
        tier_has_way[tier] = 1'b0;
        tier_denies[tier] = 1'b0;
        tier_own_deny[tier] = 1'b0;
        tier_bucket[tier] = 1'b0;
        tier_remaining[tier] = REMAINING_NONE;
        if (!tier_on[tier]) continue;
        any_on = 1'b1;
        tier_policy[tier] = int'(profile_policy(profile, tier));
        tier_bucket[tier] = policies[tier_policy[tier]].policy_type != TYPE_SLIDING;
        if (tier_bucket[tier]) any_bucket = 1'b1;
        else any_sliding = 1'b1;
        h = tier_hash(tier_seed[tier], templates[profile_template(profile, tier)], request);
        tier_address(tier, h, tier_bank[tier], tier_row[tier], tier_key_tag[tier]);
        window_at(tier_policy[tier], t, tier_label[tier], tier_start[tier]);
        tier_elapsed[tier] = 42'(t - tier_start[tier]);
        if (tier_elapsed[tier] == 0) hits[COVER_BOUNDARY]++;
        gate_steps[tier] = gate_step(tier_policy[tier], t, previous_now, tier_label[tier]);
        lookup_row(tier, t, tier_policy[tier], tier_label[tier], tier_bank[tier], tier_row[tier],
                   tier_key_tag[tier], tier_way[tier], tier_curr[tier], tier_prev[tier],
                   tier_event_sent[tier], tier_age[tier], tier_stored[tier]);
        tier_has_way[tier] = tier_way[tier] >= 0;
        tier_full[tier] = !tier_has_way[tier];
      end
      if (!any_on) hits[COVER_NO_TIER]++;
      if (any_sliding && any_bucket) hits[COVER_MIXED_TYPES]++;
      count_gate_steps(tier_on, tier_bucket, gate_steps);

      // Compare each tier against its limit
      allowed = 1'b1;
      marked  = 1'b0;
      for (int tier = 0; tier < MAX_TIERS; tier++) begin
        policy_fields_t fields;
        logic [39:0] pw_eighths;
        if (!tier_on[tier]) continue;
        fields = policies[tier_policy[tier]];
        if (tier_full[tier]) begin
          hits[COVER_TABLE_FULL]++;
          case (fields.action)
            ACTION_ALLOW: hits[COVER_FULL_ALLOW]++;
            ACTION_MARK: begin
              hits[COVER_FULL_MARK]++;
              marked = 1'b1;
            end
            default: begin
              hits[COVER_FULL_DENY]++;
              tier_denies[tier] = 1'b1;
            end
          endcase
        end else if (tier_bucket[tier]) begin
          bucket_compare(fields, tier_elapsed[tier], tier_age[tier], tier_stored[tier], cost,
                         tier_value[tier], tier_drain[tier], tier_drained[tier],
                         tier_own_deny[tier]);
          tier_denies[tier] = tier_own_deny[tier];
        end else begin
          weighted_prev(fields.window, tier_elapsed[tier], tier_prev[tier], tier_pw_int[tier],
                        pw_eighths);
          check_accuracy(fields.window, tier_elapsed[tier], tier_prev[tier], pw_eighths);
          if (tier_prev[tier] != 0) hits[COVER_PREV_NONZERO]++;
          if (cost > 32'(fields.limit)) hits[COVER_COST_ABOVE_LIMIT]++;
          if (tier_curr[tier] + cost + tier_pw_int[tier] > 32'(fields.limit)) begin
            tier_denies[tier]   = 1'b1;
            tier_own_deny[tier] = 1'b1;
          end
          if (tier_curr[tier] + cost + tier_pw_int[tier] > 32'(fields.soft_mark)) begin
            marked = 1'b1;
          end
        end
        if (tier_denies[tier]) allowed = 1'b0;
      end

      // Count, mark and emit records
      for (int tier = 0; tier < MAX_TIERS; tier++) begin
        policy_fields_t fields;
        way_t way;
        if (!tier_on[tier] || !tier_has_way[tier]) continue;
        fields = policies[tier_policy[tier]];
        if (tier_bucket[tier]) begin
          ldn_bucket_call call;
          longint value;
          longint level;

          // Hand the level before the decision to the ideal forms
          call = new();
          call.key = ideal_key(tier, tier_policy[tier], tier_bank[tier], tier_row[tier],
                               tier_key_tag[tier]);
          call.tier = tier;
          call.policy = tier_policy[tier];
          call.generation = generation[tier_policy[tier]];
          call.policy_type = fields.policy_type;
          call.since_anchor = t - anchor_start[tier_policy[tier]];
          call.window = fields.window;
          call.limit = fields.limit;
          call.burst = fields.burst;
          call.cost = cost;
          call.count_denied = fields.count_denied;
          call.level = tier_value[tier] - tier_drain[tier];
          call.conforms = !tier_own_deny[tier];
          op.calls.push_back(call);

          // Update U and report from the level after the decision
          if (!allowed && fields.count_denied) hits[COVER_COUNT_DENIED]++;
          value = bucket_update(
              fields,
              allowed,
              tier_drained[tier],
              tier_age[tier] == 1,
              cost,
              tier_value[tier],
              tier_drain[tier]
          );
          tier_after[tier] = value;
          level = value - tier_drain[tier];
          tier_remaining[tier] = bucket_remaining(fields.burst, level);
          if (allowed && level > longint'(fields.soft_mark) * BUCKET_ONE) begin
            marked = 1'b1;
            hits[COVER_BUCKET_MARK]++;
          end
          tier_reset[tier] = bucket_reset_time(
              value,
              rate_of(
                  tier_policy[tier]
              ),
              rate_shift_of(
                  tier_policy[tier]
              ),
              tier_elapsed[tier]
          );

          // The bucket must be drained for a call of cost B after the reset time
          call.replay_failure = bucket_replay(tier_policy[tier], tier_start[tier], tier_label[tier],
                                              value, t, tier_reset[tier]);
          tier_curr[tier] = 32'(value[23:0]);
          tier_prev[tier] = {13'd0, 11'(value >> 24)};
        end else begin
          if (allowed || fields.count_denied) begin
            if (!allowed) hits[COVER_COUNT_DENIED]++;
            if (tier_curr[tier] + cost > COUNT_MAX) begin
              tier_curr[tier] = COUNT_MAX;
              hits[COVER_SATURATE]++;
            end else begin
              tier_curr[tier] = tier_curr[tier] + cost;
            end
          end
          if (tier_curr[tier] + tier_pw_int[tier] < 32'(fields.limit)) begin
            tier_remaining[tier] = 32'(fields.limit) - (tier_curr[tier] + tier_pw_int[tier]);
          end else begin
            tier_remaining[tier] = 0;
          end
        end
        if (tier_own_deny[tier] && !tier_event_sent[tier]) begin
          tier_event_sent[tier] = 1'b1;
          emit_record(t, tier_start[tier], request.tag, tier_label[tier], tier_policy[tier], tier,
                      tier_key_tag[tier]);
        end
        way.valid = 1'b1;
        way.key_tag = tier_key_tag[tier];
        way.policy = 12'(tier_policy[tier]);
        way.epoch = tier_label[tier];
        way.curr = 24'(tier_curr[tier]);
        way.prev = tier_prev[tier];
        way.event_sent = tier_event_sent[tier];
        way.expiry = expiry_of(tier_start[tier], fields.window);
        set_way(tier, way_index(tier_bank[tier], tier_row[tier], tier_way[tier]), way);
        keep_recency(tier, way_index(tier_bank[tier], tier_row[tier], tier_way[tier]));
        way_written[tier][way_index(tier_bank[tier], tier_row[tier], tier_way[tier])] = cycle;
        row_written[tier][way_index(tier_bank[tier], tier_row[tier], 0)/NUM_WAYS] = cycle;
      end
      if (allowed && marked) hits[COVER_SOFT_MARK]++;
      ideal_ops.push_back(op);

      // Report the denying tier or the tightest one
      reported  = REPORTED_NONE;
      remaining = REMAINING_NONE;
      for (int tier = 0; tier < MAX_TIERS; tier++) begin
        if (!tier_on[tier] || !tier_has_way[tier]) continue;
        if (tier_remaining[tier] < remaining) remaining = tier_remaining[tier];
      end
      if (!allowed) begin
        for (int tier = MAX_TIERS - 1; tier >= 0; tier--) begin
          if (tier_on[tier] && tier_denies[tier]) reported = tier;
        end
      end else begin
        for (int tier = MAX_TIERS - 1; tier >= 0; tier--) begin
          if (tier_on[tier] && tier_has_way[tier] && tier_remaining[tier] == remaining) begin
            reported = tier;
          end
        end
      end
      decision.remaining = 24'(remaining);
      decision.tier = 2'(reported);
      if (reported != REPORTED_NONE) begin
        if (tier_bucket[reported] && tier_has_way[reported]) begin
          decision.reset_ns = tier_reset[reported];
          hits[COVER_BUCKET_REPORTED]++;
        end else begin
          decision.reset_ns = 48'(policies[tier_policy[reported]].window - tier_elapsed[reported]);
        end
      end
      decision.table_full = tier_full[0] || tier_full[1] || tier_full[2];
      decision.verdict = !allowed ? VERDICT_DENY : marked ? VERDICT_MARK : VERDICT_ALLOW;
      case (decision.verdict)
        VERDICT_DENY: hits[COVER_DENY]++;
        VERDICT_MARK: hits[COVER_MARK]++;
        default: hits[COVER_ALLOW]++;
      endcase

      // Statistics of every enabled tier
      for (int tier = 0; tier < MAX_TIERS; tier++) begin
        if (!tier_on[tier]) continue;
        keep_stats(tier_policy[tier]);
        case (decision.verdict)
          VERDICT_DENY: begin
            stats[tier_policy[tier]].denied++;
            stats_total[tier_policy[tier]].denied++;
          end
          VERDICT_MARK: begin
            stats[tier_policy[tier]].marked++;
            stats_total[tier_policy[tier]].marked++;
          end
          default: begin
            stats[tier_policy[tier]].allowed++;
            stats_total[tier_policy[tier]].allowed++;
          end
        endcase
        if (tier_full[tier]) begin
          stats[tier_policy[tier]].table_full++;
          stats_total[tier_policy[tier]].table_full++;
        end
      end

      // Retry of a denied request from every tier's state after it
      if (decision.verdict == VERDICT_DENY) begin
        for (int tier = 0; tier < MAX_TIERS; tier++) begin
          retry_info[tier].on = tier_on[tier];
          if (!tier_on[tier]) continue;
          retry_info[tier].full = tier_full[tier];
          retry_info[tier].bucket = tier_bucket[tier];
          retry_info[tier].policy = tier_policy[tier];
          retry_info[tier].fields = policies[tier_policy[tier]];
          retry_info[tier].elapsed = tier_elapsed[tier];
          retry_info[tier].label = tier_label[tier];
          retry_info[tier].bank = tier_bank[tier];
          retry_info[tier].row = tier_row[tier];
          retry_info[tier].curr = longint'(tier_curr[tier]);
          retry_info[tier].prev = longint'(tier_prev[tier]);
          retry_info[tier].value = tier_after[tier];
        end
        decision.retry = retry_field(request, t, cost, retry_info);
      end
      return 128'(decision);
    endfunction

    // Retry field of a denied request, the longest wait over the tiers plus the lateness
    function logic [15:0] retry_field(input request_t request, input logic [63:0] t,
                                      input logic [31:0] cost, input retry_tier_t info[MAX_TIERS]);
      retry_case_e kind[MAX_TIERS];
      logic [127:0] waits[MAX_TIERS];
      logic [127:0] longest;
      logic [127:0] total;
      logic [63:0] late;
      logic [15:0] code;
      logic [15:0] field;
      bit no_time;
      int chosen;
      no_time = 1'b0;
      longest = '0;
      chosen  = -1;
      for (int tier = 0; tier < MAX_TIERS; tier++) begin
        retry_tier(tier, info[tier], t, cost, kind[tier], waits[tier]);
        if (kind[tier] == RETRY_NO_TIME_CASE) no_time = 1'b1;
        if (waits[tier] > longest) begin
          longest = waits[tier];
          chosen  = tier;
        end
      end
      late  = t - request.ts;
      total = longest;
      if (retry_fault != RETRY_FAULT_NO_LATE) total = total + 128'(late);
      code  = no_time ? RETRY_NO_TIME : retry_encode(total);

      // Give no time when ts plus the decoded wait passes 2^64 - 1, compared as codes
      field = code > retry_encode_down(~request.ts) ? RETRY_NO_TIME : code;
      if (probing) return field;

      // Count the cases, then check what a client is promised
      for (int tier = 0; tier < num_tiers; tier++) hits[int'(retry_cover(kind[tier]))+tier]++;
      if (no_time) return field;
      retry_checked++;
      if (late != 0) hits[COVER_RETRY_LATE]++;
      if (chosen >= 0) hits[int'(COVER_RETRY_JOIN_TIER0)+chosen]++;
      if (total == 128'd1023) hits[COVER_RETRY_1023]++;
      if (total == 128'd1024) hits[COVER_RETRY_1024]++;
      if (total == 128'd2047) hits[COVER_RETRY_2047]++;
      if (total == 128'd2048) hits[COVER_RETRY_2048]++;
      if (field != RETRY_NO_TIME && total > retry_max_wait) begin
        retry_max_wait  = total;
        retry_max_field = field;
      end
      check_retry(request, t, cost, info, kind, waits, total, code, field);
      return field;
    endfunction

    // Cover point of a tier's case in tier 0, the other tiers follow it
    function cover_e retry_cover(input retry_case_e kind);
      case (kind)
        RETRY_TIER_OFF: return COVER_RETRY_TIER_OFF_TIER0;
        RETRY_FULL_PASS: return COVER_RETRY_FULL_PASS_TIER0;
        RETRY_NO_TIME_CASE: return COVER_RETRY_NO_TIME_TIER0;
        RETRY_FULL_WAIT: return COVER_RETRY_FULL_WAIT_TIER0;
        RETRY_CLEAR: return COVER_RETRY_CLEAR_TIER0;
        RETRY_WITHIN: return COVER_RETRY_WITHIN_TIER0;
        RETRY_NEXT_WINDOW: return COVER_RETRY_NEXT_WINDOW_TIER0;
        default: return COVER_RETRY_BUCKET_TIER0;
      endcase
    endfunction

    // Wait of one tier from ts_eff, and which case gave it
    function void retry_tier(input int tier, input retry_tier_t info, input logic [63:0] t,
                             input logic [31:0] cost, output retry_case_e kind,
                             output logic [127:0] wait_ns);
      policy_fields_t fields;
      retry_terms_t terms;
      logic [127:0] reach;
      fields = info.fields;
      terms = retry_terms(info, cost);
      wait_ns = '0;
      kind = RETRY_TIER_OFF;
      if (!info.on) return;
      kind = RETRY_NO_TIME_CASE;
      if (info.bucket && cost > 32'(fields.burst)) return;
      if (!info.bucket && cost > 32'(fields.limit)) return;
      kind = RETRY_FULL_PASS;
      if (info.full && (fields.action == ACTION_ALLOW || fields.action == ACTION_MARK)) return;
      if (info.full) begin
        kind = RETRY_FULL_WAIT;
        wait_ns = retry_full_wait(tier, info, t);
        return;
      end

      // Bucket: the drain the call still needs, in the frame of its window
      if (info.bucket) begin
        kind  = RETRY_BUCKET;
        reach = retry_bucket_time(terms.need, rate_of(info.policy), rate_shift_of(info.policy));
        if (reach > 2 * terms.window) reach = 2 * terms.window;
        if (reach > terms.elapsed) wait_ns = reach - terms.elapsed;
        return;
      end

      // Sliding window: decay of prev in this window, or of curr' in the next
      kind = RETRY_CLEAR;
      if (terms.headroom >= info.prev) return;
      kind  = terms.headroom >= 0 ? RETRY_WITHIN : RETRY_NEXT_WINDOW;
      reach = retry_lane(fields.window, 24'(terms.divisor), 24'(terms.excess), retry_fault);
      if (reach > terms.window && retry_fault != RETRY_FAULT_NO_WINDOW_MIN) reach = terms.window;
      if (kind == RETRY_WITHIN) begin
        if (reach > terms.elapsed) wait_ns = reach - terms.elapsed;
      end else begin
        wait_ns = reach;
        if (retry_fault != RETRY_FAULT_NO_NEXT_OFFSET) wait_ns = wait_ns + terms.offset;
      end
    endfunction

    // Full set: the first expiry of a way, or the start of the window two after a way of the policy
    function logic [127:0] retry_full_wait(input int tier, input retry_tier_t info,
                                           input logic [63:0] t);
      logic [25:0] nearest;
      logic [127:0] wait_ns;
      int base;
      base = way_index(info.bank, info.row, 0);
      nearest = '1;
      for (int w = 0; w < NUM_WAYS; w++) begin
        logic [25:0] distance;
        distance = ways[tier][base+w].expiry - coarse(t);
        if (distance < nearest) nearest = distance;
      end
      wait_ns = (128'(nearest) << 20) - 128'(t[19:0]);
      for (int w = 0; w < NUM_WAYS; w++) begin
        way_t entry;
        logic [19:0] difference;
        logic [127:0] frees;
        entry = ways[tier][base+w];
        difference = info.label - entry.epoch;
        if (!entry.valid || is_expired(entry.expiry, t)) continue;
        if (entry.policy != 12'(info.policy) || difference > 1) continue;
        frees = (128'd2 - 128'(difference)) * 128'(info.fields.window) - 128'(info.elapsed);
        if (frees < wait_ns) wait_ns = frees;
      end
      return wait_ns;
    endfunction

    // A way of the row is free for this request at time x
    function bit row_free(input int tier, input retry_tier_t info, input logic [63:0] x);
      logic [19:0] label;
      logic [63:0] start;
      int base;
      base = way_index(info.bank, info.row, 0);
      window_at(info.policy, x, label, start);
      for (int w = 0; w < NUM_WAYS; w++) begin
        way_t entry;
        logic [19:0] difference;
        entry = ways[tier][base+w];
        difference = label - entry.epoch;
        if (!entry.valid || is_expired(entry.expiry, x)) return 1'b1;
        if (entry.policy == 12'(info.policy) && difference >= 2) return 1'b1;
      end
      return 1'b0;
    endfunction

    function string retry_tier_text(input int tier, input retry_tier_t info,
                                    input retry_case_e kind, input logic [127:0] wait_ns);
      policy_fields_t fields;
      fields = info.fields;
      return $sformatf(
          "tier %0d %s: type %0d W %0d limit %0d B %0d action %0d, curr' %0d prev %0d U' %0d, e %0d, wait %0d",
          tier,
          kind.name(),
          fields.policy_type,
          fields.window,
          fields.limit,
          fields.burst,
          fields.action,
          info.curr,
          info.prev,
          info.value,
          info.elapsed,
          wait_ns
      );
    endfunction

    // Promises of a retry: its rounding, each tier's bound, and a replay that is allowed
    function void check_retry(input request_t request, input logic [63:0] t, input logic [31:0] cost,
                              input retry_tier_t info[MAX_TIERS], input retry_case_e kind[MAX_TIERS],
                              input logic [127:0] waits[MAX_TIERS], input logic [127:0] total,
                              input logic [15:0] code, input logic [15:0] field);
      logic [127:0] shown;
      bit beyond;
      request_t replay_request;
      decision_t replay;
      string where;
      shown = retry_decode(code);
      beyond = 128'(request.ts) + shown > 128'(64'hFFFF_FFFF_FFFF_FFFF);
      where = $sformatf("retry of tag %h (ts %0d, ts_eff %0d, cost %0d, wait %0d, code %h, field %h)",
                        request.tag, request.ts, t, cost, total, code, field);

      // Field rounds up by less than 2^-10 of the wait
      if (shown < total || 128'd1024 * shown >= 128'd1025 * total + 128'd1024) begin
        retry_failures.push_back($sformatf(
                                 "%s: field decodes to %0d, expected from %0d to below %0d x (1 + 2^-10) + 1",
                                 where, shown, total, total));
      end

      // Each tier within its real-valued bound
      for (int tier = 0; tier < MAX_TIERS; tier++) begin
        string failure;
        failure = check_retry_tier(tier, info[tier], t, cost, kind[tier], waits[tier]);
        if (failure != "") begin
          retry_failures.push_back($sformatf("%s, %s: %s", where, retry_tier_text(
                                             tier, info[tier], kind[tier], waits[tier]), failure));
        end
      end

      // A time exactly when ts plus the decoded wait is at most 2^64 - 1, found by adding
      if (field == RETRY_NO_TIME && !beyond) begin
        retry_failures.push_back($sformatf(
                                 "%s: no time, but ts plus %0d is %0d, within 2^64 - 1",
                                 where, shown, 128'(request.ts) + shown));
      end
      if (field != RETRY_NO_TIME && beyond) begin
        retry_failures.push_back($sformatf(
                                 "%s: ts plus %0d is %0d, beyond 2^64 - 1, so expected no time",
                                 where, shown, 128'(request.ts) + shown));
      end
      if (field == RETRY_NO_TIME || beyond) return;

      // Replay on a copy of the tables with nothing between, restarting only the request's
      // policies to keep it fast
      replay_request = request;
      replay_request.ts = request.ts + 64'(shown);
      probe_policies.delete();
      for (int tier = 0; tier < MAX_TIERS; tier++) begin
        if (info[tier].on) probe_policies[info[tier].policy] = 1'b1;
      end
      journal_begin();
      probing = 1'b1;
      replay  = decision_t'(decide(320'(replay_request), cycle));
      probing = 1'b0;
      journal_undo();
      retry_replays++;
      if (replay.verdict == VERDICT_DENY) begin
        retry_failures.push_back($sformatf(
                                 "%s: the same request at ts %0d is denied (tier %0d, remaining %0d, table_full %0d), expected allow or mark",
                                 where,
                                 replay_request.ts,
                                 replay.tier,
                                 replay.remaining,
                                 replay.table_full
                                 ));
      end
    endfunction

    // One tier's wait against its real-valued bound, an empty text when it holds
    function string check_retry_tier(input int tier, input retry_tier_t info, input logic [63:0] t,
                                     input logic [31:0] cost, input retry_case_e kind,
                                     input logic [127:0] wait_ns);
      retry_terms_t terms;
      logic [127:0] reach;
      logic [127:0] bound;
      terms = retry_terms(info, cost);
      case (kind)
        RETRY_WITHIN, RETRY_NEXT_WINDOW: begin
          // First whole ns at which the real estimate is at most limit - c - 1/32
          reach = (terms.window * (32 * terms.excess + 1) + 32 * terms.divisor - 1)
              / (32 * terms.divisor);
          if (kind == RETRY_WITHIN) bound = reach > terms.elapsed ? reach - terms.elapsed : '0;
          else bound = terms.offset + reach;
          if (wait_ns > bound) return $sformatf("wait above the bound %0d", bound);

          // Never before the real estimate reaches limit - c - 1/64, unless at a window start
          reach = kind == RETRY_WITHIN ? terms.elapsed + wait_ns : wait_ns - terms.offset;
          if ((kind == RETRY_NEXT_WINDOW || wait_ns != 0) && reach < terms.window
              && 64 * terms.divisor * reach < terms.window * (64 * terms.excess + 1)) begin
            return $sformatf("elapsed %0d is before the real time of level limit - c - 1/64", reach);
          end
        end
        RETRY_BUCKET: begin
          bound = '0;
          if (terms.need > 0) begin
            reach = ((32 * 128'(terms.need) + 128'(BUCKET_ONE)) * terms.window + 32
                     * 128'(BUCKET_ONE) * 128'(info.fields.limit) - 1)
                / (32 * 128'(BUCKET_ONE) * 128'(info.fields.limit));
            if (reach > terms.elapsed) bound = reach - terms.elapsed;
          end
          if (wait_ns > bound) return $sformatf("wait above the bound %0d", bound);
          reach = terms.elapsed + wait_ns;
          if (wait_ns != 0 && reach < 2 * terms.window && reach * 128'(info.fields.limit)
              * 128'(BUCKET_ONE) < 128'(terms.need) * terms.window) begin
            return $sformatf("elapsed %0d is before the real drain reaches %0d / 2^10", reach,
                             terms.need);
          end
        end
        RETRY_FULL_WAIT: begin
          if (wait_ns == 0 || !row_free(tier, info, t + 64'(wait_ns))
              || row_free(tier, info, t + 64'(wait_ns) - 1)) begin
            return "not the first time at which a way of the row frees";
          end
        end
        default: begin
          if (wait_ns != 0) return "wait not zero";
        end
      endcase
      return "";
    endfunction

    // Bucket tier with a way: U in the request's frame, the drain, and its own verdict
    function void bucket_compare(input policy_fields_t fields, input logic [41:0] elapsed,
                                 input int age, input logic [34:0] stored, input logic [31:0] cost,
                                 output longint value, output longint drain, output bit drained,
                                 output bit denies);
      bit token;
      token = fields.policy_type == TYPE_TOKEN;
      hits[token?COVER_TOKEN_CALL : COVER_GCRA_CALL]++;
      bucket_verdict(fields, elapsed, age, stored, cost, value, drain, drained, denies);
      if (age == 1) hits[COVER_BUCKET_PREV_FRAME]++;
      if (token && elapsed != 0 && drain != bucket_drain(
              fields.policy_type, fields.window, fields.limit, elapsed - 1
          )) begin
        hits[COVER_BUCKET_TOKEN_INSTANT]++;
      end
      if (cost == 0 && value - drain >= longint'(fields.burst) * BUCKET_ONE) begin
        hits[COVER_BUCKET_ZERO_COST_FULL]++;
      end
      if (drained) hits[COVER_BUCKET_DRAINED]++;
      if (drained && age == 1) hits[COVER_BUCKET_PREV_DRAINED]++;
      if (cost > 32'(fields.burst)) hits[COVER_BUCKET_COST_ABOVE_BURST]++;
      if (denies) hits[COVER_BUCKET_DENY]++;
    endfunction

    // New U of a bucket tier with a way, once the verdict of the request is known
    function longint bucket_update(input policy_fields_t fields, input bit allowed,
                                   input bit drained, input bit previous_frame,
                                   input logic [31:0] cost, input longint value,
                                   input longint drain);
      longint cost_scaled;
      longint burst_scaled;
      longint result;
      cost_scaled  = longint'(cost) * BUCKET_ONE;
      burst_scaled = longint'(fields.burst) * BUCKET_ONE;
      if (allowed && drained) begin
        result = drain + cost_scaled;
      end else if (allowed) begin
        result = value + cost_scaled;
      end else if (fields.count_denied && drained) begin
        result = drain + (cost > 32'(fields.burst) ? burst_scaled : cost_scaled);
        hits[COVER_BUCKET_CAP]++;
      end else if (fields.count_denied) begin
        result = value + cost_scaled;
        if (result > drain + burst_scaled) result = drain + burst_scaled;
        hits[COVER_BUCKET_CAP]++;
      end else if (drained && previous_frame) begin
        result = drain;
      end else begin
        result = value;
      end
      if (allowed && result - drain == burst_scaled) hits[COVER_BUCKET_FILLED]++;

      // U stays below limit + B, so it fits the 35 bits of the two count fields
      if (result < 0 || result >= longint'(fields.limit) * BUCKET_ONE + burst_scaled) begin
        bucket_overflows++;
      end
      return result;
    endfunction

    // Replay a call of cost B at a later time on a copy of the way that the request left. The
    // text is empty when the call conforms, and the model's tables are left as they are.
    function string bucket_replay(input int policy, input logic [63:0] start,
                                  input logic [19:0] label, input longint value,
                                  input logic [63:0] t, input logic [47:0] reset_time);
      policy_fields_t fields;
      logic [63:0] later;
      logic [19:0] later_label;
      logic [63:0] later_start;
      logic [19:0] difference;
      logic [34:0] stored;
      longint later_value;
      longint drain;
      bit drained;
      bit denies;
      int age;
      fields = policies[policy];
      later  = t + 64'(reset_time);
      window_at(policy, later, later_label, later_start);
      difference = later_label - label;
      stored = 35'(value);
      age = difference > 1 ? 2 : int'(difference);
      if (is_expired(expiry_of(start, fields.window), later)) age = 2;
      if (age >= 2) stored = '0;
      if (age != 0) hits[COVER_BUCKET_RESET_NEXT_WINDOW]++;
      bucket_verdict(fields, 42'(later - later_start), age, stored, {8'd0, fields.burst},
                     later_value, drain, drained, denies);
      if (!denies) return "";
      return $sformatf(
          "a call of cost B %0d at ts_eff + reset_ns (%0d + %0d ns) is denied: U %0d, %0d windows on, drain %0d at elapsed %0d",
          fields.burst,
          t,
          reset_time,
          later_value,
          age,
          drain,
          later - later_start
      );
    endfunction

    function logic [32:0] rate_of(input int policy);
      logic [32:0] rate;
      int shift;
      bucket_rate(policies[policy].window, policies[policy].limit, rate, shift);
      return rate;
    endfunction

    function int rate_shift_of(input int policy);
      logic [32:0] rate;
      int shift;
      bucket_rate(policies[policy].window, policies[policy].limit, rate, shift);
      return shift;
    endfunction

    // Find the matching way or allocate the lowest free one, -1 for a full set. An expired way
    // never matches, also when it holds the request's own key, so that a way the scrubber has
    // not cleared yet decides nothing.
    function void lookup_row(
        input int tier, input logic [63:0] t, input int policy, input logic [19:0] label,
        input logic [2:0] bank, input logic [12:0] row, input logic [47:0] key_tag, output int way,
        output logic [31:0] curr, output logic [23:0] prev, output bit event_sent, output int age,
        output logic [34:0] stored_value);
      int base;
      int live;
      bit row_busy;
      base = way_index(bank, row, 0);
      row_busy = cycle - row_written[tier][base/NUM_WAYS] < COMMIT_LATENCY;
      way = -1;
      curr = 0;
      prev = 0;
      event_sent = 1'b0;
      age = 2;
      stored_value = '0;
      live = 0;
      for (int w = 0; w < NUM_WAYS; w++) begin
        way_t entry;
        logic [19:0] difference;
        entry = ways[tier][base+w];
        if (entry.valid) live++;
        if (!way_matches(entry, t, key_tag, policy)) begin
          if (entry.valid && entry.key_tag == key_tag && entry.policy == 12'(policy)) begin
            hits[COVER_EXPIRED_OWN]++;
          end
          continue;
        end
        difference = label - entry.epoch;
        way = w;
        if (cycle - way_written[tier][base+w] < COMMIT_LATENCY) begin
          hits[COVER_KEY_HAZARD]++;
        end else if (row_busy) begin
          hits[COVER_ROW_HAZARD]++;
        end
        if (difference == 0) begin
          curr = 32'(entry.curr);
          prev = entry.prev;
          event_sent = entry.event_sent;
          age = 0;
          stored_value = {entry.prev[10:0], entry.curr};
        end else if (difference == 1) begin
          prev = entry.curr;
          age = 1;
          stored_value = {entry.prev[10:0], entry.curr};
          hits[COVER_ROLL_ONE]++;
          if (cycle - way_written[tier][base+w] < COMMIT_LATENCY) hits[COVER_STRADDLE]++;
        end else begin
          hits[COVER_ROLL_STALE]++;
        end
        return;
      end
      if (live > 0) hits[COVER_SHARED_ROW]++;
      if (row_busy) hits[COVER_ROW_HAZARD]++;
      for (int w = 0; w < NUM_WAYS; w++) begin
        way_t entry;
        logic [19:0] difference;
        entry = ways[tier][base+w];
        difference = label - entry.epoch;
        if (!entry.valid) begin
          way = w;
        end else if (is_expired(entry.expiry, t)) begin
          way = w;
          hits[COVER_ALLOCATE_EXPIRED]++;
        end else if (entry.policy == 12'(policy) && difference >= 2) begin
          way = w;
          hits[COVER_ALLOCATE_STALE]++;
        end
        if (way >= 0) begin
          hits[COVER_ALLOCATE]++;
          return;
        end
      end
    endfunction

    // A way matches a key at time x when it is valid, live at x, and holds the key's tag and policy
    function bit way_matches(input way_t entry, input logic [63:0] x, input logic [47:0] key_tag,
                             input int policy);
      return entry.valid && !is_expired(entry.expiry, x) && entry.key_tag == key_tag
          && entry.policy == 12'(policy);
    endfunction

    // Place a record in the ring or drop it
    function void emit_record(input logic [63:0] t, input logic [63:0] start,
                              input logic [31:0] tag, input logic [19:0] label, input int policy,
                              input int tier, input logic [47:0] key_tag);
      expected_record_t expected;
      if (!events_present) return;
      hits[COVER_RECORD]++;
      expected.record = '0;
      expected.record.ts_eff = t;
      expected.record.start = start;
      expected.record.tag = tag;
      expected.record.label = label;
      expected.record.policy = 12'(policy);
      expected.record.tier = 2'(tier);
      expected.record.key_tag = key_tag;
      if (!evt_enable || evt_error || evt_draining || issued - cons_index >= ring_size) begin
        drop_count++;
        irq_status[1] = 1'b1;
        drop_pending  = 1'b1;
        hits[COVER_RECORD_DROP]++;
        return;
      end
      expected.index = issued;
      expected.address = ring_base + 48'(32 * (issued & (ring_size - 1)));
      expected.after_drop = drop_pending;
      drop_pending = 1'b0;

      // A burst must end at a page end and in the ring's last slot
      expected.burst_end = expected.address[11:5] == 7'h7F
          || (issued & (ring_size - 1)) == ring_size - 1;
      issued++;
      records.push_back(expected);
    endfunction

    // Record seen in host memory
    function void record_written(input expected_record_t expected);
      ring_image[64'(expected.address)] = expected.record;
    endfunction

    // Counter read or clear by key, at now
    function void ctr_request(input request_t key, input bit clear, output ctr_results_t result);
      profile_t profile;
      int source;
      logic [63:0] start;
      string cleared[$];
      ldn_ideal_op op;
      profile = classify(key.tenant, key.route, key.method, source);
      for (int tier = 0; tier < MAX_TIERS; tier++) begin
        logic [63:0] h;
        int base;
        int policy;
        result[tier] = '0;
        if (tier >= num_tiers || !profile.tier_enable[tier]) continue;
        result[tier].enabled = 1'b1;
        policy = int'(profile_policy(profile, tier));
        h = tier_hash(tier_seed[tier], templates[profile_template(profile, tier)], key);
        tier_address(tier, h, result[tier].bank, result[tier].row, result[tier].stored.key_tag);
        window_at(policy, now, result[tier].label, start);
        base = way_index(result[tier].bank, result[tier].row, 0);
        for (int w = 0; w < NUM_WAYS; w++) begin
          way_t entry;
          entry = ways[tier][base+w];
          if (way_matches(entry, now, result[tier].stored.key_tag, policy)) begin
            result[tier].hit = 1'b1;
            result[tier].way = 2'(w);
            result[tier].stored = entry;
            if (clear) begin
              entry.valid = 1'b0;
              set_way(tier, base + w, entry);
              cleared.push_back(
                  ideal_key(
                  tier, policy, result[tier].bank, result[tier].row, result[tier].stored.key_tag));
            end
            break;
          end
        end
        if (!result[tier].hit) result[tier].stored.policy = 12'(policy);
      end
      if (clear) begin
        op = new();
        op.is_request = 1'b0;
        op.cleared = cleared;
        ideal_ops.push_back(op);
      end
    endfunction

    function string ideal_key(input int tier, input int policy, input logic [2:0] bank,
                              input logic [12:0] row, input logic [47:0] key_tag);
      return $sformatf("%0d/%0d/%0d/%0d/%h", tier, policy, bank, row, key_tag);
    endfunction

    // Clear that took effect at an earlier place, whose sums are given, with the later counts kept
    function void stat_clear_at(input int policy, input stats_t taken);
      keep_stats(policy);
      stats[policy].allowed -= taken.allowed;
      stats[policy].marked -= taken.marked;
      stats[policy].denied -= taken.denied;
      stats[policy].table_full -= taken.table_full;
    endfunction

    // Event engine soft reset
    function void evt_soft_reset();
      evt_error = 1'b0;
      issued = '0;
      cons_index = '0;
      drop_pending = 1'b0;
      records.delete();
    endfunction

    function string cover_name(input int index);
      cover_e point;
      point = cover_e'(index);
      return point.name();
    endfunction

  endclass

endpackage
