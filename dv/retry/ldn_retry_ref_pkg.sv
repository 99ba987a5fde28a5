// Retry-after reference arithmetic

package ldn_retry_ref_pkg;
  import ldn_pkg::*;
  import ldn_ref_pkg::retry_lane;
  import ldn_ref_pkg::retry_bucket_time;
  import ldn_ref_pkg::retry_encode_down;

  typedef logic [127:0] wide_t;
  typedef logic signed [127:0] signed_wide_t;

  // Reciprocal with the intermediate values that its facts are stated on
  typedef struct {
    wide_t        recip;
    int           zeros;
    wide_t        norm;
    wide_t        seed;
    signed_wide_t error0;
    wide_t        y1;
    signed_wide_t error1;
  } recip_t;

  typedef struct {
    bit    no_time;
    wide_t wait_ns;
  } tier_wait_t;

  localparam wide_t ONE = 128'd1;

  function automatic wide_t min_of(input wide_t a, input wide_t b);
    return a < b ? a : b;
  endfunction

  function automatic wide_t max_of(input wide_t a, input wide_t b);
    return a > b ? a : b;
  endfunction

  // Round a quotient of non-negative integers up
  function automatic wide_t ceil_div(input wide_t numerator, input wide_t denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  function automatic int floor_log2(input wide_t value);
    for (int i = 127; i >= 0; i--) begin
      if (value[i]) return i;
    end
    return -1;
  endfunction

  // Reciprocal of a divisor of 24 bits: table seed, then two Newton steps. Every value
  // fits 64 bits. It stays apart from the model's retry_reciprocal to expose the intermediate
  // values that the reciprocal testbench checks.
  function automatic recip_t recip_of(input longint unsigned divisor);
    recip_t          result;
    longint unsigned norm;
    longint unsigned index;
    longint unsigned seed;
    longint unsigned y1;
    longint signed   error0;
    longint signed   error1;
    result.zeros = COUNT_W - 1 - floor_log2(wide_t'(divisor));
    norm = divisor << result.zeros;
    index = (norm >> 15) - 256;
    seed = (64'd1 << 19) / (2 * index + 513);
    error0 = (64'sd1 <<< 34) - longint'(norm * seed);
    y1 = (seed * 64'(error0)) >> 23;
    error1 = (64'sd1 <<< 44) - longint'(norm * y1);
    result.norm = wide_t'(norm);
    result.seed = wide_t'(seed);
    result.error0 = signed_wide_t'(error0);
    result.y1 = wide_t'(y1);
    result.error1 = signed_wide_t'(error1);
    result.recip = wide_t'((y1 * 64'(error1)) >> 29);
    return result;
  endfunction

  function automatic bit is_bucket(input ptype_e ptype);
    return ptype inside {PTYPE_TOKEN, PTYPE_GCRA};
  endfunction

  // Drain still needed by the call, Uq' + (c - B) x 2^10
  function automatic signed_wide_t need_of(input rt_lane_t lane);
    return signed_wide_t'(lane.level) + ((signed_wide_t'(lane.cost) - signed_wide_t'(lane.burst))
        <<< BKT_FRAC_W);
  endfunction

  // Wait of one tier, relative to the effective time, or no time. The model's retry_tier
  // reads its own tables, so the lane's inputs are composed here around the model's lane and
  // drain.
  function automatic tier_wait_t tier_wait_of(input rt_lane_t lane,
                                              input logic [EXPIRY_SHIFT-1:0] ts_fine);
    tier_wait_t   result;
    bit           deny;
    bit           over;
    wide_t        window;
    wide_t        elapsed;
    wide_t        cost;
    wide_t        free;
    wide_t        excess;
    wide_t        lane_end;
    wide_t        drain_end;
    signed_wide_t head;
    signed_wide_t need;
    result.no_time = 1'b0;
    result.wait_ns = '0;
    window = wide_t'(lane.window);
    elapsed = wide_t'(lane.elapsed);
    cost = wide_t'(lane.cost);
    deny = !(lane.action inside {ACTION_ALLOW, ACTION_MARK});
    over = is_bucket(lane.ptype) ? cost > wide_t'(lane.burst) : cost > wide_t'(lane.limit);

    // Disabled tier, a cost above the cap, or a full set that lets the call through
    if (!lane.active) return result;
    if (over) begin
      result.no_time = 1'b1;
      return result;
    end
    if (!lane.has_way && !(lane.full && deny)) return result;

    // Full set under deny: the first way to free with time alone
    if (!lane.has_way) begin
      free = (wide_t'(lane.free_dc) << EXPIRY_SHIFT) - wide_t'(ts_fine);
      if (lane.own_next) free = min_of(free, window - elapsed);
      if (lane.own_same) free = min_of(free, 2 * window - elapsed);
      result.wait_ns = free;
      return result;
    end

    // Bucket: drain down to B - c
    if (is_bucket(lane.ptype)) begin
      // Take the fraction bits of the level off the stored shift, because the model adds them
      need = need_of(lane);
      drain_end = retry_bucket_time(longint'(need), lane.rate,
                                    int'(lane.rate_shift) - ldn_ref_pkg::BUCKET_FRAC_W);
      drain_end = min_of(drain_end, 2 * window);
      result.wait_ns = drain_end > elapsed ? drain_end - elapsed : '0;
      return result;
    end

    // Sliding window, within this window or into the next
    head = signed_wide_t'(lane.limit) - signed_wide_t'(lane.cost) - signed_wide_t'(lane.curr);
    if (head >= signed_wide_t'(lane.prev)) return result;
    if (head >= 0) begin
      excess = wide_t'(signed_wide_t'(lane.prev) - head);
      lane_end = min_of(window, retry_lane(lane.window, lane.prev, COUNT_W'(excess)));
      result.wait_ns = lane_end > elapsed ? lane_end - elapsed : '0;
    end else begin
      excess = wide_t'(lane.curr) - (wide_t'(lane.limit) - cost);
      lane_end = min_of(window, retry_lane(lane.window, lane.curr, COUNT_W'(excess)));
      result.wait_ns = window - elapsed + lane_end;
    end
    return result;
  endfunction

  // The counter path's weight: q = floor((x << s) x R / 2^41) with p = floor(log2 W),
  // s = 41 - p and R the model's reciprocal of W
  function automatic wide_t weight_of(input wide_t window, input wide_t elapsed);
    int    p;
    wide_t reciprocal;
    p = floor_log2(window);
    reciprocal = wide_t'(ldn_ref_pkg::reciprocal(WINDOW_W'(window)));
    return ((elapsed << (41 - p)) * reciprocal) >> 41;
  endfunction

  // The counter path allows at elapsed x when prev x (2^32 - q) <= h x 2^32
  function automatic bit window_allows(input wide_t window, input wide_t elapsed, input wide_t prev,
                                       input signed_wide_t head);
    if (head < 0) return 1'b0;
    return prev * ((ONE << 32) - weight_of(window, elapsed)) <= wide_t'(head) << 32;
  endfunction

  // Exact bucket drain at elapsed x, in units of 2^-10
  function automatic wide_t drain_of(input ptype_e ptype, input wide_t window, input wide_t limit,
                                     input wide_t elapsed);
    if (ptype == PTYPE_GCRA) return (elapsed * limit << BKT_FRAC_W) / window;
    return (elapsed * limit / window) << BKT_FRAC_W;
  endfunction

  // A code gives no time when ts plus its decoded value passes 2^64 - 1, which the codes
  // compare with the room left after ts rounded down by the model
  function automatic bit past_end(input logic [RETRY_W-1:0] code, input logic [TS_W-1:0] ts);
    return code > retry_encode_down(~ts);
  endfunction

endpackage
