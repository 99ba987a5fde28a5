// Retry-after field of the decision beat

module ldn_retry_tb;
  timeunit 1ns; timeprecision 1ps;
  import ldn_pkg::*;
  import ldn_tb_check_pkg::*;
  import ldn_retry_ref_pkg::*;
  import ldn_ref_pkg::retry_encode;
  import ldn_ref_pkg::retry_decode;

  localparam int unsigned NUM_TIERS = MAX_TIERS;
  localparam int unsigned VERDICT_DELAY = STAGE_DECISION - STAGE_LANE;
  localparam int unsigned LANE_DELAY = 14;
  localparam int unsigned BEAT_DELAY = STAGE_BEAT - STAGE_LANE;
  localparam int unsigned RANDOM_SLOTS = 30000;
  localparam longint unsigned MILLISECOND = 64'd1_000_000;
  localparam longint unsigned HOUR = 64'd3_600_000_000_000;
  localparam longint unsigned COUNT_TOP = (64'd1 << COUNT_W) - 1;
  localparam longint unsigned COST_TOP = (64'd1 << COST_W) - 1;
  localparam longint unsigned DC_TOP = 64'd1 << (EXPIRY_W - 1);

  typedef struct {
    bit              valid;
    bit              dropped;
    logic [TS_W-1:0] late_ns;
    logic [TS_W-1:0] ts_eff;
    rt_lane_t        lane[NUM_TIERS];
    tier_wait_t      tier[NUM_TIERS];
    dec_beat_t       beat;
    bit              reset;
    string           phase;
  } slot_t;

  logic clk = 1'b0;
  logic rst_n;

  ldn_rt_if rt ();
  ldn_dec_if verdict ();
  ldn_dec_if dec ();

  ldn_retry #(
      .NUM_TIERS(NUM_TIERS)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .rt     (rt),
      .verdict(verdict),
      .dec    (dec)
  );

  always #1 clk = ~clk;

  slot_t flight[$];
  slot_t plan[$];
  int unsigned slots = 0;
  int unsigned denied = 0;
  int unsigned no_time = 0;
  int unsigned promises = 0;
  int unsigned window_cases[3] = '{0, 0, 0};
  int unsigned bucket_waits = 0;
  int unsigned free_waits = 0;
  int unsigned past_end_count = 0;

  // Draw log-uniformly from [low, high]
  function automatic longint unsigned log_uniform(input longint unsigned low,
                                                  input longint unsigned high);
    longint unsigned value;
    int bits;
    do begin
      bits  = $urandom_range(floor_log2(wide_t'(high)) + 1, floor_log2(wide_t'(low)) + 1);
      value = {$urandom, $urandom} & ((64'd1 << bits) - 1);
    end while (value < low || value > high);
    return value;
  endfunction

  function automatic longint unsigned pick_window();
    case ($urandom_range(
        5
    ))
      0: return MILLISECOND;
      1: return HOUR;
      2: return (64'd1 << 20) - 1;
      3: return 64'd1 << 20;
      default: return log_uniform(MILLISECOND, HOUR);
    endcase
  endfunction

  function automatic longint unsigned pick_elapsed(input longint unsigned window);
    case ($urandom_range(
        4
    ))
      0: return 0;
      1: return window - 1;
      2: return 1;
      default: return {$urandom, $urandom} % window;
    endcase
  endfunction

  function automatic longint unsigned pick_count();
    case ($urandom_range(
        5
    ))
      0: return 0;
      1: return 1;
      2: return COUNT_TOP;
      3: return log_uniform(1, 1000);
      default: return log_uniform(1, COUNT_TOP);
    endcase
  endfunction

  // Draw a cost, above the bound now and then
  function automatic longint unsigned pick_cost(input longint unsigned bound);
    longint unsigned top;
    top = bound > COST_TOP ? COST_TOP : bound;
    case ($urandom_range(
        15
    ))
      0: return 0;
      1: return 1;
      2: return top;
      3: return bound + 1 > COST_TOP ? COST_TOP : bound + 1;
      4: return COST_TOP;
      default: return top == 0 ? 0 : log_uniform(1, top);
    endcase
  endfunction

  function automatic longint unsigned clip_count(input longint signed value);
    if (value < 0) return 0;
    if (value > longint'(COUNT_TOP)) return COUNT_TOP;
    return 64'(value);
  endfunction

  // Policy rate of a bucket: z = 31 + floor(log2 limit) - floor(log2 W),
  // T = ceil(W x 2^z / limit), and the stored shift z + 10
  function automatic void set_rate(inout rt_lane_t lane);
    int z;
    wide_t rate;
    z = 31 + floor_log2(wide_t'(lane.limit)) - floor_log2(wide_t'(lane.window));
    if (z >= 0) rate = ceil_div(wide_t'(lane.window) << z, wide_t'(lane.limit));
    else rate = ceil_div(wide_t'(lane.window), wide_t'(lane.limit) << (-z));
    lane.rate = RATE_W'(rate);
    lane.rate_shift = RATE_SHIFT_W'(z + 10);
  endfunction

  // A sliding window with a way, aimed at one headroom case or at an edge
  function automatic rt_lane_t window_lane();
    rt_lane_t lane;
    longint signed room;
    longint signed head;
    lane = '0;
    lane.active = 1'b1;
    lane.has_way = 1'b1;
    lane.ptype = $urandom_range(3) == 0 ? PTYPE_RSVD : PTYPE_SLIDING;
    lane.action = action_e'($urandom_range(2));
    lane.window = WINDOW_W'(pick_window());
    lane.elapsed = WINDOW_W'(pick_elapsed(64'(lane.window)));
    lane.limit = COUNT_W'(pick_count());
    lane.cost = COST_W'(pick_cost(64'(lane.limit)));
    lane.prev = COUNT_W'(pick_count());
    lane.curr = COUNT_W'(pick_count());
    room = longint'(lane.limit) - longint'(lane.cost);
    case ($urandom_range(
        9
    ))
      0: head = longint'(lane.prev) - 1;
      1: head = 0;
      2: head = $urandom_range(32'(lane.prev)) - 1;
      3: head = -longint'($urandom_range(1000, 1));
      4: head = -longint'(log_uniform(1, COUNT_TOP));
      5: begin
        lane.prev = 0;
        head = $urandom_range(3) - 1;
      end
      6: begin
        lane.cost = COST_W'(log_uniform(1, COST_TOP));
        lane.limit = COUNT_W'(clip_count(longint'(lane.cost) + $urandom_range(1)));
        room = longint'(lane.limit) - longint'(lane.cost);
        head = -longint'($urandom_range(COUNT_W, 1));
      end
      default: head = longint'(lane.limit) - longint'(lane.curr) - longint'(lane.cost);
    endcase
    lane.curr = COUNT_W'(clip_count(room - head));
    if ($urandom_range(15) == 0) lane.curr = COUNT_W'(COUNT_TOP);
    return lane;
  endfunction

  // A token or GCRA bucket with a way, its level on the type's grid
  function automatic rt_lane_t bucket_lane();
    rt_lane_t lane;
    wide_t level;
    wide_t top;
    lane = '0;
    lane.active = 1'b1;
    lane.has_way = 1'b1;
    lane.ptype = $urandom_range(1) == 0 ? PTYPE_TOKEN : PTYPE_GCRA;
    lane.action = action_e'($urandom_range(2));
    lane.window = WINDOW_W'(pick_window());
    lane.elapsed = WINDOW_W'(pick_elapsed(64'(lane.window)));
    lane.limit = COUNT_W'(pick_count());
    if (lane.limit == 0) lane.limit = 1;
    lane.burst = $urandom_range(3) == 0 ? lane.limit : COUNT_W'(log_uniform(1, COUNT_TOP));
    lane.cost  = COST_W'(pick_cost(64'(lane.burst)));
    set_rate(lane);
    top = (wide_t'(lane.burst) + wide_t'(lane.limit) + 2) << BKT_FRAC_W;
    case ($urandom_range(
        5
    ))
      0: level = '0;
      1: level = (wide_t'(lane.burst) - wide_t'(lane.cost)) << BKT_FRAC_W;
      2: level = ((wide_t'(lane.burst) - wide_t'(lane.cost)) << BKT_FRAC_W) + 1;
      default: level = {$urandom, $urandom, $urandom} % top;
    endcase
    if (lane.ptype == PTYPE_TOKEN) level = level >> BKT_FRAC_W << BKT_FRAC_W;
    lane.level = BKT_W'(level);
    lane.curr  = COUNT_W'($urandom);
    lane.prev  = COUNT_W'($urandom);
    return lane;
  endfunction

  // A tier whose set is full
  function automatic rt_lane_t full_lane();
    rt_lane_t lane;
    lane = $urandom_range(1) == 0 ? window_lane() : bucket_lane();
    lane.has_way = 1'b0;
    lane.full = 1'b1;
    lane.action = $urandom_range(3) == 0 ? action_e'($urandom_range(1)) : ACTION_DENY;
    case ($urandom_range(
        3
    ))
      0: lane.free_dc = 1;
      1: lane.free_dc = EXPIRY_W'(DC_TOP);
      default: lane.free_dc = EXPIRY_W'($urandom_range(32'(DC_TOP), 1));
    endcase
    lane.own_same = 1'($urandom);
    lane.own_next = 1'($urandom);
    return lane;
  endfunction

  // A disabled tier carries noise
  function automatic rt_lane_t idle_lane();
    rt_lane_t lane;
    lane = window_lane();
    lane.active = 1'b0;
    lane.has_way = 1'($urandom);
    lane.full = !lane.has_way;
    return lane;
  endfunction

  function automatic rt_lane_t random_lane();
    case ($urandom_range(
        9
    ))
      0: return idle_lane();
      1, 2: return full_lane();
      3, 4, 5: return bucket_lane();
      default: return window_lane();
    endcase
  endfunction

  function automatic logic [TS_W-1:0] pick_late();
    case ($urandom_range(
        7
    ))
      0: return '1;
      1: return 64'($urandom_range(5000));
      2: return {$urandom, $urandom};
      default: return '0;
    endcase
  endfunction

  // Draw the request's timestamp so that ts + late fits 64 bits, near the top now and then
  function automatic logic [TS_W-1:0] pick_ts(input logic [TS_W-1:0] late_ns);
    logic [TS_W-1:0] top;
    top = ~late_ns;
    case ($urandom_range(
        7
    ))
      0: return '0;
      1: return top;
      2: return top < 64'd2047 ? '0 : top - TS_W'($urandom_range(2047));
      3: return top < 64'd1 << 46 ? '0 : top - (64'(log_uniform(1, 64'd1 << 46)));
      default: return {$urandom, $urandom} % (top == '1 ? top : top + 1);
    endcase
  endfunction

  function automatic dec_beat_t random_beat();
    dec_beat_t beat;
    beat = {$urandom, $urandom, $urandom, $urandom};
    beat.retry = '0;
    case ($urandom_range(
        5
    ))
      0: beat.verdict = VERDICT_ALLOW;
      1: beat.verdict = VERDICT_MARK;
      default: beat.verdict = VERDICT_DENY;
    endcase
    return beat;
  endfunction

  function automatic slot_t random_slot();
    slot_t slot;
    slot.valid   = $urandom_range(15) != 0;
    slot.dropped = 1'b0;
    slot.reset   = 1'b0;
    slot.late_ns = pick_late();
    slot.ts_eff  = pick_ts(slot.late_ns) + slot.late_ns;
    foreach (slot.lane[t]) slot.lane[t] = random_lane();
    slot.beat = random_beat();
    return slot;
  endfunction

  // A denied slot whose waits are all zero, so that the field encodes the late time
  function automatic slot_t late_slot(input logic [TS_W-1:0] late_ns);
    slot_t slot;
    slot = random_slot();
    slot.valid = 1'b1;
    slot.late_ns = late_ns;
    slot.ts_eff = late_ns;
    foreach (slot.lane[t]) slot.lane[t] = idle_lane();
    slot.beat.verdict = VERDICT_DENY;
    return slot;
  endfunction

  // Reference field of a slot
  function automatic logic [RETRY_W-1:0] expected_retry(input slot_t slot);
    bit any_no_time;
    wide_t longest;
    logic [RETRY_W-1:0] code;
    any_no_time = 1'b0;
    longest = '0;
    if (slot.beat.verdict != VERDICT_DENY) return '0;
    foreach (slot.tier[t]) begin
      any_no_time |= slot.tier[t].no_time;
      longest = max_of(longest, slot.tier[t].wait_ns);
    end
    if (any_no_time) return RETRY_NO_TIME;
    code = retry_encode(wide_t'(slot.late_ns) + longest);
    if (past_end(code, slot.ts_eff - slot.late_ns)) return RETRY_NO_TIME;
    return code;
  endfunction

  function automatic string describe(input rt_lane_t lane);
    return $sformatf(
        "active %0b way %0b full %0b %s %s W %0d e %0d limit %0d B %0d c %0d curr %0d prev %0d U %0d T %0d shift %0d dc %0d own %0b%0b",
        lane.active,
        lane.has_way,
        lane.full,
        lane.ptype.name(),
        lane.action.name(),
        lane.window,
        lane.elapsed,
        lane.limit,
        lane.burst,
        lane.cost,
        lane.curr,
        lane.prev,
        lane.level,
        lane.rate,
        lane.rate_shift,
        lane.free_dc,
        lane.own_same,
        lane.own_next
    );
  endfunction

  // Check that a sliding window wait lets the counter path allow, and stays within
  // ceil(W (a + 1/32) / d) of the window it ends in
  function automatic void check_window(input rt_lane_t lane, input wide_t wait_ns);
    wide_t window;
    wide_t elapsed;
    wide_t prev;
    wide_t curr;
    wide_t room;
    wide_t at;
    wide_t bound;
    signed_wide_t head;
    bit ok;
    window = wide_t'(lane.window);
    elapsed = wide_t'(lane.elapsed);
    prev = wide_t'(lane.prev);
    curr = wide_t'(lane.curr);
    room = wide_t'(lane.limit) - wide_t'(lane.cost);
    head = signed_wide_t'(room) - signed_wide_t'(curr);
    if (head >= signed_wide_t'(prev)) begin
      window_cases[0]++;
      ok = wait_ns == 0 && window_allows(window, elapsed, prev, head);
    end else if (head >= 0) begin
      window_cases[1]++;
      at = elapsed + wait_ns;
      bound = ceil_div(window * (32 * wide_t'(prev - wide_t'(head)) + 1), 32 * prev);
      ok = at <= window && (at == window || window_allows(window, at, prev, head)) &&
          (wait_ns == 0 || at <= bound);
    end else begin
      window_cases[2]++;
      at = wait_ns - (window - elapsed);
      bound = ceil_div(window * (32 * (curr - room) + 1), 32 * curr);
      ok = wait_ns >= window - elapsed && at <= window && at <= bound &&
          (at == window || window_allows(window, at, curr, signed_wide_t'(room)));
    end
    promises++;
    check(ok, ok ? "" : $sformatf(
          "sliding wait %0d breaks its promise (%s)", wait_ns, describe(lane)));
  endfunction

  // Check that a bucket wait lets the exact drain reach Nq, and stays within the first
  // whole ns at which the real level is at most B - c - 1/32
  function automatic void check_bucket(input rt_lane_t lane, input wide_t wait_ns);
    wide_t window;
    wide_t limit;
    wide_t at;
    wide_t bound;
    signed_wide_t need;
    bit ok;
    window = wide_t'(lane.window);
    limit = wide_t'(lane.limit);
    need = need_of(lane);
    at = wide_t'(lane.elapsed) + wait_ns;
    bucket_waits++;
    if (need <= 0) begin
      ok = wait_ns == 0;
    end else begin
      bound = ceil_div((wide_t'(need) + 32) * window, limit << BKT_FRAC_W);
      if (at < window) begin
        ok = signed_wide_t'(drain_of(lane.ptype, window, limit, at)) >= need;
      end else if (at < 2 * window) begin
        ok = signed_wide_t'(drain_of(lane.ptype, window, limit, at - window)) >=
            need - signed_wide_t'(limit << BKT_FRAC_W);
      end else begin
        ok = at == 2 * window;
      end
      ok = ok && (wait_ns == 0 || at <= bound);
    end
    promises++;
    check(ok, ok ? "" : $sformatf("bucket wait %0d breaks its promise (%s)", wait_ns, describe(lane)
          ));
  endfunction

  // Read one lane's registered wait
  function automatic wide_t lane_wait(input int t);
    case (t)
      0: return wide_t'(u_dut.g_lane[0].u_lane.wait_ns);
      1: return wide_t'(u_dut.g_lane[1].u_lane.wait_ns);
      default: return wide_t'(u_dut.g_lane[2].u_lane.wait_ns);
    endcase
  endfunction

  function automatic bit lane_no_time(input int t);
    case (t)
      0: return u_dut.g_lane[0].u_lane.no_time;
      1: return u_dut.g_lane[1].u_lane.no_time;
      default: return u_dut.g_lane[2].u_lane.no_time;
    endcase
  endfunction

  // Compare every lane of a slot with the reference, then check the promises
  function automatic void check_lanes(input slot_t slot);
    tier_wait_t expected;
    wide_t actual;
    bit ok;
    if (slot.dropped) return;
    foreach (slot.lane[t]) begin
      expected = slot.tier[t];
      if (!slot.valid) expected = '{no_time: 1'b0, wait_ns: '0};
      actual = lane_wait(t);
      ok = lane_no_time(t) == expected.no_time && (expected.no_time || actual == expected.wait_ns);
      check(ok, ok ? "" : $sformatf(
            "tier %0d: wait %0d no time %0b, expected %0d no time %0b (%s ts_eff %0d)",
            t,
            actual,
            lane_no_time(
                t
            ),
            expected.wait_ns,
            expected.no_time,
            describe(
                slot.lane[t]
            ),
            slot.ts_eff
            ));
      if (!slot.valid || !slot.lane[t].active || expected.no_time) continue;
      if (slot.lane[t].has_way && is_bucket(slot.lane[t].ptype)) begin
        check_bucket(slot.lane[t], actual);
      end else if (slot.lane[t].has_way) begin
        check_window(slot.lane[t], actual);
      end else if (slot.lane[t].action == ACTION_DENY) begin
        free_waits++;
        check(actual >= 1, $sformatf("full set wait %0d is below 1 ns", actual));
      end
    end
  endfunction

  // Compare the beat with the verdict and the reference field
  function automatic void check_beat(input slot_t slot);
    dec_beat_t expected;
    wide_t value;
    wide_t decoded;
    wide_t ts;
    bit any_no_time;
    bit ok;
    ok = dec.valid == (slot.valid && !slot.dropped);
    check(ok, ok ? "" : $sformatf("beat valid %0b, expected %0b", dec.valid, !dec.valid));
    if (!slot.valid || slot.dropped) return;
    expected = slot.beat;
    expected.retry = expected_retry(slot);
    ok = dec.beat == expected;
    check(ok, ok ? "" : $sformatf(
          "beat %h retry %h, expected %h retry %h (late %0d)",
          dec.beat,
          dec.beat.retry,
          expected,
          expected.retry,
          slot.late_ns
          ));
    if (slot.beat.verdict != VERDICT_DENY) return;
    denied++;
    value = wide_t'(slot.late_ns);
    any_no_time = 1'b0;
    foreach (slot.tier[t]) begin
      value = max_of(value, wide_t'(slot.late_ns) + slot.tier[t].wait_ns);
      any_no_time |= slot.tier[t].no_time;
    end
    ts = '0;
    ts[TS_W-1:0] = slot.ts_eff - slot.late_ns;

    // A field with a time can be presented, and one past 2^64 - 1 could not be
    if (!any_no_time) begin
      decoded = retry_decode(retry_encode(value));
      ok = (dec.beat.retry == RETRY_NO_TIME) == (ts + decoded > (ONE << TS_W) - 1);
      check(ok, ok ? "" : $sformatf(
            "field %h for ts %0d and wait %0d, decoded %0d", dec.beat.retry, ts, value, decoded));
      if (dec.beat.retry == RETRY_NO_TIME) past_end_count++;
    end
    if (dec.beat.retry == RETRY_NO_TIME) begin
      no_time++;
      return;
    end

    // The decoded field is never below the wait and within 2^-10 of it
    decoded = retry_decode(dec.beat.retry);
    ok = decoded >= value && (decoded << 10) < (value << 10) + value + (value == 0);
    check(ok, ok ? "" : $sformatf("field %h decodes to %0d for %0d", dec.beat.retry, decoded, value
          ));
  endfunction

  // Check what leaves, and drive one slot with the verdict six stages behind it
  function automatic void present(input slot_t slot);
    int count;
    slot_t behind;
    for (int t = 0; t < NUM_TIERS; t++) begin
      slot.tier[t] = tier_wait_of(slot.lane[t], slot.ts_eff[EXPIRY_SHIFT-1:0]);
    end
    if (slot.reset && rst_n) begin
      for (int i = 1; i < flight.size(); i++) flight[i].dropped = 1'b1;
    end
    rst_n = !slot.reset;
    flight.push_back(slot);
    count = flight.size();
    if (count > BEAT_DELAY) check_beat(flight[count-1-BEAT_DELAY]);
    if (count > LANE_DELAY) check_lanes(flight[count-1-LANE_DELAY]);
    rt.valid   = slot.valid && !slot.dropped;
    rt.late_ns = slot.late_ns;
    rt.ts_eff  = slot.ts_eff;
    for (int t = 0; t < NUM_TIERS; t++) begin
      rt.lane[t] = slot.lane[t];
    end
    if (count > VERDICT_DELAY) begin
      behind = flight[count-1-VERDICT_DELAY];
      verdict.valid = behind.valid && !behind.dropped;
      verdict.beat = behind.beat;
    end else begin
      verdict.valid = 1'b0;
      verdict.beat  = '0;
    end
    if (count > BEAT_DELAY) void'(flight.pop_front());
    slots++;
  endfunction

  // Queue a slot under the name of its phase
  function automatic void plan_slot(input slot_t slot, input string phase);
    slot.phase = phase;
    plan.push_back(slot);
  endfunction

  function automatic void plan_random(input int unsigned count);
    for (int unsigned i = 0; i < count; i++) plan_slot(random_slot(), "random");
  endfunction

  // Encode late times alone, on the field's edges
  function automatic void plan_encoding();
    longint unsigned values[12] = '{
        0,
        1,
        1023,
        1024,
        2047,
        2048,
        2049,
        4095,
        4096,
        1_000_000,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'h8000_0000_0000_0000
    };
    foreach (values[i]) plan_slot(late_slot(values[i]), "encoding");
    for (int k = 11; k < 64; k++) begin
      plan_slot(late_slot((64'd1 << k) - 1), "encoding");
      plan_slot(late_slot(64'd1 << k), "encoding");
      plan_slot(late_slot((64'd1 << k) + 1), "encoding");
    end
  endfunction

  // Late times alone whose decoded field added to ts ends exactly at 2^64 - 1, or one past
  // it where the rounding leaves room, and waits that decode to 2^64 and above
  function automatic void plan_room();
    slot_t slot;
    wide_t decoded;
    longint unsigned values[10] = '{
        0,
        2047,
        2048,
        2049,
        4095,
        4096,
        1_000_000,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'hFFFC_0000_000F_4240,
        64'h8000_0000_0000_0001
    };
    foreach (values[i]) begin
      decoded = retry_decode(retry_encode(wide_t'(values[i])));
      slot = late_slot(values[i]);
      if (decoded > (ONE << TS_W) - 1) begin
        plan_slot(slot, "room");
        continue;
      end
      slot.ts_eff = TS_W'((ONE << TS_W) - 1 - decoded) + values[i];
      plan_slot(slot, "room");
      if (decoded > wide_t'(values[i])) begin
        slot.ts_eff = slot.ts_eff + 1;
        plan_slot(slot, "room");
      end
    end
    for (int k = 11; k < 64; k++) begin
      slot = late_slot((64'd1 << k) + 1);
      decoded = retry_decode(retry_encode(wide_t'(slot.late_ns)));
      slot.ts_eff = TS_W'((ONE << TS_W) - 1 - decoded) + slot.late_ns;
      plan_slot(slot, "room");
      slot.ts_eff = slot.ts_eff + 1;
      plan_slot(slot, "room");
    end
  endfunction

  // Denied slots with active lanes whose joined wait, decoded and added to ts, ends exactly at
  // 2^64 - 1 or 1 ns past it. Full sets under deny are drawn again, because their wait depends
  // on the low bits of ts_eff, which the target timestamp changes.
  function automatic void plan_room_lanes(input int unsigned count);
    slot_t slot;
    wide_t value;
    wide_t decoded;
    bit any_no_time;
    int unsigned placed;
    placed = 0;
    while (placed < count) begin
      slot = random_slot();
      slot.valid = 1'b1;
      slot.beat.verdict = VERDICT_DENY;
      foreach (slot.lane[t]) begin
        while (slot.lane[t].active && !slot.lane[t].has_way) slot.lane[t] = random_lane();
      end

      // Join the waits as the field does
      value = wide_t'(slot.late_ns);
      any_no_time = 1'b0;
      foreach (slot.lane[t]) begin
        tier_wait_t wait_of;
        wait_of = tier_wait_of(slot.lane[t], '0);
        value   = max_of(value, wide_t'(slot.late_ns) + wait_of.wait_ns);
        any_no_time |= wait_of.no_time;
      end
      decoded = retry_decode(retry_encode(value));
      if (any_no_time || decoded > (ONE << TS_W) - 1) continue;
      if (decoded < wide_t'(slot.late_ns) + wide_t'(placed % 2)) continue;

      // Put ts where the decoded field ends at 2^64 - 1, then 1 ns later
      slot.ts_eff = TS_W'((ONE << TS_W) - 1 - decoded) + TS_W'(placed % 2) + slot.late_ns;
      plan_slot(slot, "room with lanes");
      placed++;
    end
  endfunction

  // Full sets with each own flag pair, action and nearest expiry
  function automatic void plan_full_sets();
    slot_t slot;
    for (int flags = 0; flags < 4; flags++) begin
      for (int action = 0; action < 3; action++) begin
        for (int edge_dc = 0; edge_dc < 2; edge_dc++) begin
          for (int fine = 0; fine < 2; fine++) begin
            slot = random_slot();
            slot.valid = 1'b1;
            slot.beat.verdict = VERDICT_DENY;
            slot.late_ns = '0;
            slot.ts_eff[EXPIRY_SHIFT-1:0] = fine == 0 ? '0 : '1;
            slot.lane[0] = full_lane();
            slot.lane[0].action = action_e'(action);
            slot.lane[0].own_same = flags[0];
            slot.lane[0].own_next = flags[1];
            slot.lane[0].free_dc = edge_dc == 0 ? 1 : EXPIRY_W'(DC_TOP);
            slot.lane[0].cost = 0;
            slot.lane[1] = idle_lane();
            slot.lane[2] = idle_lane();
            plan_slot(slot, "full sets");
          end
        end
      end
    end
  endfunction

  // Sliding windows on one tier at the corners of W and elapsed
  function automatic void plan_window_corners();
    slot_t slot;
    longint unsigned windows[2] = '{MILLISECOND, HOUR};
    for (int w = 0; w < 2; w++) begin
      for (int e = 0; e < 2; e++) begin
        for (int i = 0; i < 200; i++) begin
          slot = random_slot();
          slot.valid = 1'b1;
          slot.beat.verdict = VERDICT_DENY;
          slot.late_ns = '0;
          slot.lane[0] = window_lane();
          slot.lane[0].window = WINDOW_W'(windows[w]);
          slot.lane[0].elapsed = e == 0 ? '0 : WINDOW_W'(windows[w] - 1);
          slot.lane[1] = idle_lane();
          slot.lane[2] = $urandom_range(1) == 0 ? idle_lane() : bucket_lane();
          plan_slot(slot, "window corners");
        end
      end
    end
  endfunction

  // Reset in mid-traffic for three cycles. Slots in flight are lost, except the oldest,
  // which has left already, and the first slot after the reset counts.
  function automatic void plan_reset();
    slot_t slot;
    repeat (3) begin
      slot = random_slot();
      slot.reset = 1'b1;
      slot.dropped = 1'b1;
      plan_slot(slot, "reset");
    end
  endfunction

  // Move the last slots out
  function automatic void plan_drain();
    slot_t slot;
    repeat (BEAT_DELAY) begin
      slot = random_slot();
      slot.valid = 1'b0;
      plan_slot(slot, "drain");
    end
  endfunction

  initial begin
    slot_t slot;
    string phase;
    rst_n = 1'b0;
    rt.valid = 1'b0;
    rt.late_ns = '0;
    rt.ts_eff = '0;
    rt.lane = '0;
    verdict.valid = 1'b0;
    verdict.beat = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    plan_encoding();
    plan_room();
    plan_room_lanes(2000);
    plan_full_sets();
    plan_window_corners();
    plan_random(RANDOM_SLOTS / 2);
    plan_reset();
    plan_random(RANDOM_SLOTS / 2);
    plan_drain();

    // Drive the plan, one slot a cycle
    phase = plan[0].phase;
    while (plan.size() != 0) begin
      slot = plan.pop_front();
      if (slot.phase != phase) begin
        $display("%s: done after %0d slots", phase, slots);
        phase = slot.phase;
      end
      present(slot);
      if (slots % 10000 == 0) $display("%s: %0d slots", phase, slots);
      @(negedge clk);
    end

    $display(
        "%0d slots, %0d denied, %0d with no time, %0d of them past 2^64 - 1, %0d promises checked",
        slots, denied, no_time, past_end_count, promises);
    $display(
        "sliding waits: %0d none, %0d in the window, %0d into the next; %0d bucket, %0d full set",
        window_cases[0], window_cases[1], window_cases[2], bucket_waits, free_waits);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
