// Reference model self-test

module ldn_ref_selftest_tb;
  import ldn_ref_pkg::*;
  import ldn_tb_check_pkg::*;

  localparam longint unsigned MS = 64'd1_000_000;
  localparam longint unsigned HOUR = 64'd3_600_000_000_000;
  localparam int LIMIT_MAX = 16_777_215;
  localparam int STREAM_CALLS = 20000;

  function automatic policy_fields_t bucket_policy(input int policy_type, input longint window,
                                                   input int limit, input int burst,
                                                   input bit count_denied = 1'b0);
    policy_fields_t fields;
    fields = '0;
    fields.policy_type = 2'(policy_type);
    fields.window = 42'(window);
    fields.limit = 24'(limit);
    fields.burst = 24'(burst);
    fields.soft_mark = 24'(burst);
    fields.count_denied = count_denied;
    return fields;
  endfunction

  function automatic string type_name(input int policy_type);
    if (policy_type == TYPE_GCRA) return "GCRA";
    return "token bucket";
  endfunction

  // Drain by a second method: a truncated rate, then one step up chosen on 44-bit differences
  function automatic longint drain_by_rate(input int policy_type, input longint window,
                                           input int limit, input longint elapsed,
                                           output bit one_step, output bit low_bits_agree);
    int p;
    int grid;
    logic [127:0] rate;
    logic [127:0] first;
    logic [127:0] scaled;
    logic [127:0] next_mark;
    logic [43:0] difference;
    bit above;
    grid = policy_type == TYPE_GCRA ? BUCKET_FRAC_W : 0;
    p = floor_log2(64'(window));
    rate = (128'(limit) << (p + 1 + grid)) / 128'(window);
    first = (128'(elapsed) * rate) >> (p + 1);

    // Step up once when the next grid mark has been reached
    scaled = (128'(elapsed) * 128'(limit)) << grid;
    next_mark = (first + 128'd1) * 128'(window);
    above = scaled >= next_mark;
    one_step = first * 128'(window) <= scaled && scaled < (first + 128'd2) * 128'(window);
    difference = 44'(scaled) - 44'(next_mark);
    low_bits_agree = difference[43] == !above;
    if (above) first = first + 128'd1;
    if (policy_type == TYPE_TOKEN) return longint'(first << BUCKET_FRAC_W);
    return longint'(first);
  endfunction

  task automatic expect_drain(input string name, input int policy_type, input longint window,
                              input int limit, input longint elapsed, input longint expected);
    longint drain;
    drain = bucket_drain(2'(policy_type), 42'(window), 24'(limit), 42'(elapsed));
    check(drain == expected, $sformatf("%s: D %0d, expected %0d", name, drain, expected));
  endtask

  task automatic expect_rate(input string name, input longint window, input int limit,
                             input longint rate_expected, input int shift_expected);
    logic [32:0] rate;
    int shift;
    bucket_rate(42'(window), 24'(limit), rate, shift);
    check(64'(rate) == rate_expected && shift == shift_expected, $sformatf(
          "%s: T %0d z %0d, expected %0d and %0d", name, rate, shift, rate_expected, shift_expected
          ));
  endtask

  // Check one drain three ways: the floor's bracket, real arithmetic and the rate method
  task automatic judge_drain(input int policy_type, input longint window, input int limit,
                             input longint elapsed);
    longint drain;
    longint by_rate;
    bit one_step;
    bit low_bits_agree;
    logic [127:0] marks;
    logic [127:0] scaled;
    real exact;
    string where;
    drain = bucket_drain(2'(policy_type), 42'(window), 24'(limit), 42'(elapsed));
    where = $sformatf("%s W %0d limit %0d e %0d: D %0d", type_name(policy_type), window, limit,
                      elapsed, drain);

    // Whole marks of the grid passed, and the product they are compared with
    if (policy_type == TYPE_TOKEN) begin
      marks  = 128'(drain) >> BUCKET_FRAC_W;
      scaled = 128'(elapsed) * 128'(limit);
      exact  = real'(elapsed) * real'(limit) / real'(window);
      check(drain[BUCKET_FRAC_W-1:0] == 0, {where, " is not whole tokens"});
    end else begin
      marks  = 128'(drain);
      scaled = (128'(elapsed) * 128'(limit)) << BUCKET_FRAC_W;
      exact  = real'(elapsed) * real'(limit) * real'(BUCKET_ONE) / real'(window);
    end
    check(drain >= 0 && marks * 128'(window) <= scaled && scaled < (marks + 1) * 128'(window), {
          where, " is not the floor of the drain"});
    check(real'(marks) <= exact + 1.0e-3 && real'(marks) > exact - 1.0 - 1.0e-3, $sformatf(
          "%s against %.6f in real arithmetic", where, exact));
    by_rate = drain_by_rate(policy_type, window, limit, elapsed, one_step, low_bits_agree);
    check(by_rate == drain && one_step && low_bits_agree, $sformatf(
          "%s, the rate method gives %0d (one step %0d, 44-bit sign %0d)",
          where,
          by_rate,
          one_step,
          low_bits_agree
          ));
  endtask

  // The first nanosecond of grid mark k and the one before it
  task automatic judge_mark(input int policy_type, input longint window, input int limit,
                            input logic [127:0] mark);
    logic [127:0] per_window;
    logic [127:0] instant;
    longint drain_before;
    longint drain_at;
    per_window = 128'(limit);
    if (policy_type == TYPE_GCRA) per_window = per_window << BUCKET_FRAC_W;
    instant = (mark * 128'(window) + per_window - 1) / per_window;
    if (instant == 0 || instant >= 128'(window)) return;
    drain_before = bucket_drain(2'(policy_type), 42'(window), 24'(limit), 42'(instant - 1));
    drain_at = bucket_drain(2'(policy_type), 42'(window), 24'(limit), 42'(instant));
    if (policy_type == TYPE_TOKEN) begin
      drain_before = drain_before >>> BUCKET_FRAC_W;
      drain_at = drain_at >>> BUCKET_FRAC_W;
    end
    check(128'(drain_at) >= mark && 128'(drain_before) < mark, $sformatf(
          "%s W %0d limit %0d: mark %0d at e %0d, drain %0d there and %0d 1 ns before",
          type_name(
              policy_type
          ),
          window,
          limit,
          mark,
          instant,
          drain_at,
          drain_before
          ));
    judge_drain(policy_type, window, limit, longint'(instant));
    judge_drain(policy_type, window, limit, longint'(instant - 1));
  endtask

  // Exact drains at the edges of the ranges, on grid marks and at random
  task automatic sweep_drains();
    longint windows[4];
    int limits[4];
    windows = '{MS, HOUR, 64'd2_199_023_255_551, 64'd3_333_333};
    limits  = '{1, LIMIT_MAX, 1000, 3};
    foreach (windows[w]) begin
      foreach (limits[l]) begin
        for (int policy_type = TYPE_TOKEN; policy_type <= TYPE_GCRA; policy_type++) begin
          logic [127:0] last;
          judge_drain(policy_type, windows[w], limits[l], 0);
          judge_drain(policy_type, windows[w], limits[l], 1);
          judge_drain(policy_type, windows[w], limits[l], windows[w] - 1);
          judge_drain(policy_type, windows[w], limits[l], windows[w] / 2);
          last = 128'(
              bucket_drain(2'(policy_type), 42'(windows[w]), 24'(limits[l]), 42'(windows[w] - 1)));
          if (policy_type == TYPE_TOKEN) last = last >> BUCKET_FRAC_W;
          for (longint mark = 1; 128'(mark) <= last && mark <= 20; mark++) begin
            judge_mark(policy_type, windows[w], limits[l], 128'(mark));
            judge_mark(policy_type, windows[w], limits[l], last + 1 - 128'(mark));
          end
        end
      end
    end
    for (int i = 0; i < 20000; i++) begin
      longint window;
      longint elapsed;
      int limit;
      int policy_type;
      logic [127:0] last;
      window = longint'($urandom_range(3600, 1)) * MS;
      if (i % 4 == 0) window = MS + longint'($urandom_range(999_999));
      if (i % 4 == 1) window = HOUR - longint'($urandom_range(1000));
      limit = (i % 3 == 0) ? LIMIT_MAX : $urandom_range(LIMIT_MAX, 1);
      if (i % 5 == 0) limit = $urandom_range(1000, 1);
      elapsed = longint'(64'({$urandom, $urandom}) % 64'(window));
      if (i % 7 == 0) elapsed = window - 1;
      policy_type = (i % 2 == 0) ? TYPE_TOKEN : TYPE_GCRA;
      judge_drain(policy_type, window, limit, elapsed);
      last = 128'(limit);
      if (policy_type == TYPE_GCRA) last = last << BUCKET_FRAC_W;
      judge_mark(policy_type, window, limit, 128'({$urandom, $urandom}) % last + 1);
    end
    $display("drain sweep done");
  endtask

  // Rate, shift, reset time and the first drained instant against the exact U x W / limit
  task automatic sweep_reset_times(ldn_ref_model model);
    for (int i = 0; i < 20000; i++) begin
      policy_fields_t fields;
      longint window;
      longint elapsed;
      longint value;
      int limit;
      int burst;
      int policy_type;
      logic [32:0] rate;
      int shift;
      logic [47:0] reset_time;
      logic [127:0] exact_scaled;
      logic [127:0] seen_scaled;
      logic [127:0] drained_at;
      logic [63:0] start;
      string late_failure;
      string early_failure;
      window = longint'($urandom_range(3600, 1)) * MS + longint'($urandom_range(999_999));
      if (window > HOUR) window = HOUR;
      limit = (i % 3 == 0) ? LIMIT_MAX : $urandom_range(LIMIT_MAX, 1);
      if (i % 5 == 0) limit = $urandom_range(100, 1);
      burst = $urandom_range(limit, 1);
      policy_type = (i % 2 == 0) ? TYPE_TOKEN : TYPE_GCRA;
      elapsed = longint'(64'({$urandom, $urandom}) % 64'(window));
      value = longint'(64'({$urandom, $urandom}) % 64'((longint'(limit) + burst) * BUCKET_ONE));
      if (policy_type == TYPE_TOKEN) value = value & ~(BUCKET_ONE - 1);
      bucket_rate(42'(window), 24'(limit), rate, shift);
      check(rate > 33'(1 << 30) && rate <= 33'(64'd1 << 32) && shift + 10 >= 0 && shift + 10 <= 45,
            $sformatf("W %0d limit %0d: T %0d z %0d out of range", window, limit, rate, shift));
      reset_time   = bucket_reset_time(value, rate, shift, 42'(elapsed));

      // The real-valued instant U x W / limit, scaled by limit x 2^10 to stay exact
      exact_scaled = 128'(value) * 128'(window);
      seen_scaled  = (128'(reset_time) + 128'(elapsed)) * 128'(limit) * 128'(BUCKET_ONE);
      if (reset_time != 0) begin
        check(
            seen_scaled >= exact_scaled && seen_scaled - exact_scaled
                  <= exact_scaled / (128'd1 << 30) + 128'(limit) * 128'(BUCKET_ONE),
            $sformatf(
            "W %0d limit %0d U %0d e %0d: reset time %0d off the real-valued instant",
            window,
            limit,
            value,
            elapsed,
            reset_time
            ));
      end else begin
        check(exact_scaled <= 128'(elapsed) * 128'(limit) * 128'(BUCKET_ONE), $sformatf(
              "W %0d limit %0d U %0d e %0d: reset time 0 before the bucket is full",
              window,
              limit,
              value,
              elapsed
              ));
      end

      // A call of cost B conforms at the reset time and 1 ns before the drained instant it does not
      fields = bucket_policy(policy_type, window, limit, burst);
      model.policies[1] = fields;
      model.anchor_start[1] = '0;
      model.anchor_label[1] = '0;
      start = 64'(window) * 5;
      late_failure = model.bucket_replay(1, start, 20'd5, value, start + 64'(elapsed), reset_time);
      check(late_failure == "", $sformatf(
            "%s W %0d limit %0d B %0d U %0d e %0d: %s",
            type_name(
                policy_type
            ),
            window,
            limit,
            burst,
            value,
            elapsed,
            late_failure
            ));
      drained_at = (exact_scaled + 128'(limit) * 128'(BUCKET_ONE) - 1)
          / (128'(limit) * 128'(BUCKET_ONE));
      if (drained_at > 128'(elapsed)) begin
        early_failure = model.bucket_replay(1, start, 20'd5, value, start + 64'(elapsed),
                                            48'(drained_at - 128'(elapsed) - 1));
        check(early_failure != "", $sformatf(
              "%s W %0d limit %0d B %0d U %0d e %0d: a call of cost B conforms 1 ns before %0d",
              type_name(
                  policy_type
              ),
              window,
              limit,
              burst,
              value,
              elapsed,
              drained_at
              ));
        check(128'(reset_time) + 128'(elapsed) >= drained_at, $sformatf(
              "W %0d limit %0d U %0d e %0d: reset time %0d before the drained instant %0d",
              window,
              limit,
              value,
              elapsed,
              reset_time,
              drained_at
              ));
      end
    end
    $display("reset time sweep done");
  endtask

  // Cases worked by hand from the rules
  task automatic hand_cases(ldn_ref_model model);
    policy_fields_t fields;
    longint value;
    longint drain;
    longint next;
    bit drained;
    bit denies;

    // Token k arrives at the first ns with e x limit >= k x W
    expect_drain("token bucket W 1 ms limit 1000 e 0", TYPE_TOKEN, MS, 1000, 0, 0);
    expect_drain("token bucket W 1 ms limit 1000 e 999", TYPE_TOKEN, MS, 1000, 999, 0);
    expect_drain("token bucket W 1 ms limit 1000 e 1000", TYPE_TOKEN, MS, 1000, 1000, 1024);
    expect_drain("token bucket W 1 ms limit 1000 e 1001", TYPE_TOKEN, MS, 1000, 1001, 1024);
    expect_drain("token bucket W 1 ms limit 1000 e W - 1", TYPE_TOKEN, MS, 1000, MS - 1,
                 999 * 1024);
    expect_drain("token bucket W 1 ms limit 3 e 333333", TYPE_TOKEN, MS, 3, 333_333, 0);
    expect_drain("token bucket W 1 ms limit 3 e 333334", TYPE_TOKEN, MS, 3, 333_334, 1024);
    expect_drain("token bucket W 1 ms limit 3 e 666666", TYPE_TOKEN, MS, 3, 666_666, 1024);
    expect_drain("token bucket W 1 ms limit 3 e 666667", TYPE_TOKEN, MS, 3, 666_667, 2048);
    expect_drain("token bucket W 1 ms limit 2^24 - 1 e 1", TYPE_TOKEN, MS, LIMIT_MAX, 1, 16 * 1024);
    expect_drain("token bucket W 1 ms limit 2^24 - 1 e W - 1", TYPE_TOKEN, MS, LIMIT_MAX, MS - 1,
                 64'd17_179_850_752);
    expect_drain("token bucket W 3600 s limit 1 e W - 1", TYPE_TOKEN, HOUR, 1, HOUR - 1, 0);
    expect_drain("token bucket W 3600 s limit 3 e 1,199,999,999,999", TYPE_TOKEN, HOUR, 3,
                 64'd1_199_999_999_999, 0);
    expect_drain("token bucket W 3600 s limit 3 e 1,200 s", TYPE_TOKEN, HOUR, 3,
                 64'd1_200_000_000_000, 1024);
    expect_drain("token bucket W 3600 s limit 2^24 - 1 e 214,576", TYPE_TOKEN, HOUR, LIMIT_MAX,
                 214_576, 0);
    expect_drain("token bucket W 3600 s limit 2^24 - 1 e 214,577", TYPE_TOKEN, HOUR, LIMIT_MAX,
                 214_577, 1024);
    expect_drain("token bucket W 3600 s limit 2^24 - 1 e W - 1", TYPE_TOKEN, HOUR, LIMIT_MAX,
                 HOUR - 1, 64'd17_179_867_136);

    // GCRA keeps ten fraction bits of the same floor
    expect_drain("GCRA W 1 ms limit 1000 e 0", TYPE_GCRA, MS, 1000, 0, 0);
    expect_drain("GCRA W 1 ms limit 1000 e 500", TYPE_GCRA, MS, 1000, 500, 512);
    expect_drain("GCRA W 1 ms limit 1000 e 1000", TYPE_GCRA, MS, 1000, 1000, 1024);
    expect_drain("GCRA W 1 ms limit 1000 e 10007", TYPE_GCRA, MS, 1000, 10007, 10247);
    expect_drain("GCRA W 1 ms limit 1000 e W - 1", TYPE_GCRA, MS, 1000, MS - 1, 1_023_998);
    expect_drain("GCRA W 1 ms limit 2^24 - 1 e 1", TYPE_GCRA, MS, LIMIT_MAX, 1, 17179);
    expect_drain("GCRA W 1 ms limit 2^24 - 1 e W - 1", TYPE_GCRA, MS, LIMIT_MAX, MS - 1,
                 64'd17_179_850_980);
    expect_drain("GCRA W 3600 s limit 1 e 3,515,624,999", TYPE_GCRA, HOUR, 1, 64'd3_515_624_999, 0);
    expect_drain("GCRA W 3600 s limit 1 e 3,515,625,000", TYPE_GCRA, HOUR, 1, 64'd3_515_625_000, 1);
    expect_drain("GCRA W 3600 s limit 1 e W / 2", TYPE_GCRA, HOUR, 1, HOUR / 2, 512);
    expect_drain("GCRA W 3600 s limit 1 e W - 1", TYPE_GCRA, HOUR, 1, HOUR - 1, 1023);
    expect_drain("GCRA W 3600 s limit 2^24 - 1 e 1", TYPE_GCRA, HOUR, LIMIT_MAX, 1, 0);
    expect_drain("GCRA W 3600 s limit 2^24 - 1 e W - 1", TYPE_GCRA, HOUR, LIMIT_MAX, HOUR - 1,
                 64'd17_179_868_159);

    // Rates at both ends of the ranges
    expect_rate("W 1 ms limit 1000", MS, 1000, 64'd2_097_152_000, 21);
    expect_rate("W 3600 s limit 1", HOUR, 1, 64'd3_515_625_000, -10);
    expect_rate("W 3600 s limit 2^24 - 1", HOUR, LIMIT_MAX, 64'd1_757_812_605, 13);
    expect_rate("W 1 ms limit 2^24 - 1", MS, LIMIT_MAX, 64'd2_048_000_123, 35);

    // Limit 1 per hour and B 1: a call at 3,599 s is full again 1 s later
    fields = bucket_policy(TYPE_TOKEN, HOUR, 1, 1);
    model.policies[1] = fields;
    model.bucket_compare(fields, 42'(HOUR - 1_000_000_000), 2, '0, 1, value, drain, drained,
                         denies);
    check(!denies && drained, "limit 1 per hour: first call at 3,599 s denied or not drained");
    next = model.bucket_update(fields, 1'b1, drained, 1'b0, 1, value, drain);
    check(next == 1024, $sformatf("limit 1 per hour: U %0d after the call, expected 1024", next));
    check(bucket_reset_time(
          next, model.rate_of(1), model.rate_shift_of(1), 42'(HOUR - 1_000_000_000)
          ) == 48'd1_000_000_000, "limit 1 per hour: reset time is not 1 s");
    check(bucket_remaining(fields.burst, next - drain) == 0,
          "limit 1 per hour: remaining after the call is not 0");

    // The same key at 3,600 s takes the refilled token in the next window
    model.bucket_compare(fields, 42'd0, 1, 35'(next), 1, value, drain, drained, denies);
    check(!denies && drained && value == 0, $sformatf(
          "limit 1 per hour: call at 3,600 s gave U %0d drained %0d denied %0d",
          value,
          drained,
          denies
          ));

    // Every row of the update table, GCRA W 1 ms limit 1000 B 10 at e 500 (D 512)
    fields = bucket_policy(TYPE_GCRA, MS, 1000, 10, 1'b1);
    check(model.bucket_update(fields, 1'b1, 1'b1, 1'b0, 2, 0, 512) == 512 + 2048,
          "allowed and drained: U is not D + c");
    check(model.bucket_update(fields, 1'b1, 1'b0, 1'b0, 2, 3072, 512) == 3072 + 2048,
          "allowed and not drained: U is not U + c");
    check(model.bucket_update(fields, 1'b0, 1'b1, 1'b0, 20, 0, 512) == 512 + 10240,
          "denied, counted and drained: U is not D + min(c, B)");
    check(model.bucket_update(fields, 1'b0, 1'b1, 1'b0, 3, 100, 512) == 512 + 3072,
          "denied, counted and drained, c below B: U is not D + c");
    check(model.bucket_update(fields, 1'b0, 1'b0, 1'b0, 3, 9728, 512) == 512 + 10240,
          "denied, counted, not drained: U is not capped at D + B");
    check(model.bucket_update(fields, 1'b0, 1'b0, 1'b0, 1, 2048, 512) == 3072,
          "denied, counted, below the cap: U is not U + c");
    fields.count_denied = 1'b0;
    check(model.bucket_update(fields, 1'b0, 1'b1, 1'b1, 20, -1000, 512) == 512,
          "denied in the previous frame, drained: U is not D");
    check(model.bucket_update(fields, 1'b0, 1'b1, 1'b0, 20, 300, 512) == 300,
          "denied and drained in its own frame: U changed");
    check(model.bucket_update(fields, 1'b0, 1'b0, 1'b1, 1, 9000, 512) == 9000,
          "denied, not drained, previous frame: U changed");

    // The conformance bound and the drained test at the drain itself
    model.bucket_compare(fields, 42'd500, 0, 35'(512 + 9 * 1024), 1, value, drain, drained, denies);
    check(drain == 512 && !denies && !drained, $sformatf(
          "level 9 of B 10, cost 1: D %0d denied %0d drained %0d", drain, denies, drained));
    model.bucket_compare(fields, 42'd500, 0, 35'(512 + 9 * 1024 + 1), 1, value, drain, drained,
                         denies);
    check(denies, "level 9 + 2^-10 of B 10, cost 1: not denied");
    model.bucket_compare(fields, 42'd500, 0, 35'(512), 10, value, drain, drained, denies);
    check(drained && !denies, "U equal to D: not drained or cost B denied");
    model.bucket_compare(fields, 42'd500, 0, 35'(513), 10, value, drain, drained, denies);
    check(!drained && denies, "U 2^-10 above D: drained or cost B allowed");
    model.bucket_compare(fields, 42'd500, 0, 35'(512 + 10 * 1024), 0, value, drain, drained,
                         denies);
    check(!denies, "cost 0 on a bucket filled to B was denied");

    // A way of the previous window is read less one window of drain
    model.bucket_compare(fields, 42'd500, 1, 35'(1000 * 1024 + 100), 1, value, drain, drained,
                         denies);
    check(value == 100 && drained && !denies, $sformatf(
          "previous frame: U %0d drained %0d denied %0d, expected 100, 1 and 0",
          value,
          drained,
          denies
          ));

    // Cost above B is denied whatever the level
    model.bucket_compare(fields, 42'd500, 2, '0, 11, value, drain, drained, denies);
    check(denies && drained, "cost 11 above B 10 on a drained bucket was not denied");

    // Whole calls left, and the full-again time of five calls at e 0
    check(bucket_remaining(24'd10, 3584) == 6, "remaining at level 3.5 of B 10 is not 6");
    check(bucket_remaining(24'd10, -100) == 10, "remaining below a drained level is not B");
    check(bucket_remaining(24'd10, 10241) == 0, "remaining above B is not 0");
    check(bucket_reset_time(5 * 1024, 33'd2_097_152_000, 21, 42'd0) == 48'd5000,
          "five GCRA calls at 1 per microsecond are not full after 5,000 ns");

    // U at or above limit + B counts as an overflow
    fields = bucket_policy(TYPE_GCRA, MS, 1000, 10, 1'b0);
    model.bucket_overflows = 0;
    void'(model.bucket_update(fields, 1'b1, 1'b0, 1'b0, 1, 1009 * 1024 - 1, 512));
    check(model.bucket_overflows == 0, "U just below limit + B counted as an overflow");
    void'(model.bucket_update(fields, 1'b1, 1'b0, 1'b0, 1, 1009 * 1024, 512));
    check(model.bucket_overflows == 1, "U at limit + B not counted as an overflow");
    model.bucket_overflows = 0;

    // Writes that answer SLVERR
    check(!policy_fields_valid(bucket_policy(TYPE_RESERVED, MS, 10, 5)), "type 3 accepted");
    check(!policy_fields_valid(bucket_policy(TYPE_GCRA, MS, 10, 0)), "B of 0 accepted");
    check(!policy_fields_valid(bucket_policy(TYPE_TOKEN, MS, 10, 11)), "B above limit accepted");
    check(policy_fields_valid(bucket_policy(TYPE_TOKEN, MS, 10, 10)), "B equal to limit refused");
    check(policy_fields_valid(bucket_policy(TYPE_SLIDING, MS, 10, 0)), "sliding with B 0 refused");
    check(!policy_fields_valid(bucket_policy(TYPE_GCRA, MS - 1, 10, 5)), "W below 1 ms accepted");
    $display("hand-worked cases done");
  endtask

  function automatic ldn_bucket_call ideal_call(input string key, input int policy_type,
                                                input longint window, input int limit,
                                                input int burst);
    ldn_bucket_call call;
    call = new();
    call.key = key;
    call.policy_type = 2'(policy_type);
    call.window = 42'(window);
    call.limit = 24'(limit);
    call.burst = 24'(burst);
    call.cost = 1;
    call.generation = 0;
    call.conforms = 1'b1;
    call.replay_failure = "";
    return call;
  endfunction

  // Judge one crafted call and expect a failure or none
  task automatic expect_judge(ldn_bucket_ideal ideal, ldn_bucket_call call,
                              input logic [63:0] since_anchor, input longint level,
                              input bit conforms, input bit admitted, input bit fails,
                              input string name);
    string failure;
    call.since_anchor = since_anchor;
    call.level = level;
    call.conforms = conforms;
    failure = ideal.judge(call, admitted, 32'(since_anchor));
    if (fails) begin
      check(failure != "", {name, ": passed"});
      $display("expected ideal failure: %s", failure);
    end else begin
      check(failure == "", $sformatf("%s: %s", name, failure));
    end
  endtask

  // The ideal forms reject what they must
  task automatic ideal_cases();
    ldn_bucket_ideal ideal;
    ldn_bucket_call  call;
    ideal = new();

    // GCRA with B 1 admits one call per microsecond
    call  = ideal_call("gcra", TYPE_GCRA, MS, 1000, 1);
    expect_judge(ideal, call, 10_000, 0, 1'b1, 1'b1, 1'b0, "first GCRA call");
    expect_judge(ideal, call, 10_500, 512, 1'b1, 1'b1, 1'b1,
                 "GCRA call 500 ns after the last one conforming and admitted");

    // The GCRA level may stray less than 2^-10 of a call either way (exact level 768 units)
    call = ideal_call("gcra below", TYPE_GCRA, MS, 1000, 1);
    expect_judge(ideal, call, 20_000, 0, 1'b1, 1'b1, 1'b0, "first call");
    expect_judge(ideal, call, 20_250, 767, 1'b0, 1'b0, 1'b1, "GCRA level 2^-10 below exact");
    call = ideal_call("gcra above", TYPE_GCRA, MS, 1000, 1);
    expect_judge(ideal, call, 30_000, 0, 1'b1, 1'b1, 1'b0, "first call");
    expect_judge(ideal, call, 30_250, 769, 1'b0, 1'b0, 1'b1, "GCRA level 2^-10 above exact");
    call = ideal_call("gcra equal", TYPE_GCRA, MS, 1000, 1);
    expect_judge(ideal, call, 40_000, 0, 1'b1, 1'b1, 1'b0, "first call");
    expect_judge(ideal, call, 40_250, 768, 1'b0, 1'b0, 1'b0, "GCRA level equal to exact");

    // Exact level 1023.66 units: 1023 and 1024 are within 2^-10, 1022 and 1025 are not
    for (int level = 1022; level <= 1025; level++) begin
      call = ideal_call($sformatf("gcra fraction %0d", level), TYPE_GCRA, 3 * MS, 1000, 2);
      expect_judge(ideal, call, 30_000, 0, 1'b1, 1'b1, 1'b0, "first call");
      expect_judge(ideal, call, 30_001, level, 1'b1, 1'b0, level == 1022 || level == 1025,
                   $sformatf("GCRA level %0d against exact 1023.66", level));
    end

    // A GCRA tier never denies where the exact form conforms
    call = ideal_call("gcra late", TYPE_GCRA, 3 * MS, 1000, 2);
    expect_judge(ideal, call, 50_000, 0, 1'b1, 1'b1, 1'b0, "first call");
    expect_judge(ideal, call, 50_001, 1024, 1'b0, 1'b0, 1'b1,
                 "GCRA denied at exact level 1023.66 units, B 2, cost 1");

    // It may conform where the exact level plus the cost is less than 2^-10 above B
    call = ideal_call("gcra early", TYPE_GCRA, 3 * MS, 1000, 1);
    expect_judge(ideal, call, 80_000, 0, 1'b1, 1'b1, 1'b0, "first call");
    expect_judge(ideal, call, 82_999, 0, 1'b1, 1'b1, 1'b0,
                 "GCRA admitted at exact level 0.34 units, B 1, cost 1");
    call = ideal_call("gcra far", TYPE_GCRA, 3 * MS, 1000, 1);
    expect_judge(ideal, call, 60_000, 0, 1'b1, 1'b1, 1'b0, "first call");
    expect_judge(ideal, call, 61_500, 512, 1'b1, 1'b0, 1'b1,
                 "GCRA conforming at exact level 0.5, B 1, cost 1");
    call = ideal_call("gcra block", TYPE_GCRA, 3 * MS, 1000, 1);
    expect_judge(ideal, call, 70_000, 0, 1'b1, 1'b1, 1'b0, "first call");
    expect_judge(ideal, call, 71_500, 512, 1'b0, 1'b1, 1'b1,
                 "GCRA admitted by the block at exact level 0.5, B 1, cost 1");

    // Token bucket decisions and levels equal the exact ones
    call = ideal_call("token early", TYPE_TOKEN, MS, 1000, 1);
    expect_judge(ideal, call, 5_000, 0, 1'b1, 1'b1, 1'b0, "first token");
    expect_judge(ideal, call, 5_999, 0, 1'b1, 1'b1, 1'b1, "token taken 1 ns before its instant");
    call = ideal_call("token late", TYPE_TOKEN, MS, 1000, 1);
    expect_judge(ideal, call, 7_000, 0, 1'b1, 1'b1, 1'b0, "first token");
    expect_judge(ideal, call, 8_000, 0, 1'b0, 1'b0, 1'b1,
                 "token denied by the model at its instant");
    call = ideal_call("token decision", TYPE_TOKEN, MS, 1000, 1);
    expect_judge(ideal, call, 14_000, 0, 1'b1, 1'b1, 1'b0, "first token");
    expect_judge(ideal, call, 14_500, 1024, 1'b1, 1'b0, 1'b1,
                 "token conforming in the model before its instant");
    call = ideal_call("token block", TYPE_TOKEN, MS, 1000, 1);
    expect_judge(ideal, call, 16_000, 0, 1'b1, 1'b1, 1'b0, "first token");
    expect_judge(ideal, call, 16_500, 1024, 1'b0, 1'b1, 1'b1,
                 "token admitted by the block before its instant");
    call = ideal_call("token level", TYPE_TOKEN, MS, 1000, 2);
    expect_judge(ideal, call, 9_000, 0, 1'b1, 1'b1, 1'b0, "first token");
    expect_judge(ideal, call, 9_500, 1023, 1'b1, 1'b1, 1'b1, "token level 2^-10 below exact");
    call = ideal_call("token", TYPE_TOKEN, MS, 1000, 1);
    expect_judge(ideal, call, 11_000, 0, 1'b1, 1'b1, 1'b0, "first token");
    expect_judge(ideal, call, 12_000, 0, 1'b1, 1'b1, 1'b0, "token taken at its instant");

    // A restart of the policy empties the ideal bucket
    call.generation = 1;
    expect_judge(ideal, call, 10, 0, 1'b1, 1'b1, 1'b0, "call after a restart");

    // A failed replay of the reset time is reported
    call = ideal_call("replay", TYPE_TOKEN, MS, 1000, 1);
    call.replay_failure = "replay denied";
    expect_judge(ideal, call, 13_000, 0, 1'b1, 1'b1, 1'b1, "failed replay");
    $display("ideal form cases done");
  endtask

  // Point the default profile's one tier at policy 1 with these fields
  task automatic one_policy(ldn_ref_model model, input policy_fields_t fields);
    cls_entry_t entry;
    model.reset();
    void'(model.policy_write(1, fields));
    entry = '0;
    entry.profile.tier_enable = 3'b001;
    entry.profile.policy0 = 12'd1;
    void'(model.cls_write(3'd3, 12'd0, entry));
  endtask

  // Decide one call of the hot key and judge it with the model's own verdict
  function automatic bit hot_call(ldn_ref_model model, input logic [63:0] t, input int cost,
                                  input int number, inout longint unsigned failures);
    request_t request;
    decision_t decision;
    ldn_ideal_op op;
    request = '0;
    request.digest = 128'h1234;
    request.ts = t;
    request.tag = 32'(number);
    request.cost = 16'(cost);
    decision = decision_t'(model.decide(320'(request), longint'(number)));
    op = model.ideal_ops.pop_front();
    foreach (op.calls[j]) begin
      string failure;
      failure = model.ideal.judge(op.calls[j], decision.verdict != VERDICT_DENY, op.tag);
      if (failure != "") begin
        failures++;
        if (failures <= 5) $display("%s", failure);
      end
    end
    return decision.verdict != VERDICT_DENY;
  endfunction

  // One hot key of each bucket type through the whole model, judged by the ideal forms
  task automatic stream(ldn_ref_model model, input int policy_type, input longint window,
                        input int limit, input int burst, input bit count_denied, input int spacing,
                        input logic [63:0] start = 64'd5_000_000);
    longint unsigned admitted;
    longint unsigned failures;
    logic [63:0] t;
    one_policy(model, bucket_policy(policy_type, window, limit, burst, count_denied));
    t = start;
    admitted = 0;
    failures = 0;
    for (int i = 0; i < STREAM_CALLS; i++) begin
      t = t + 64'($urandom_range(2 * spacing));
      if ($urandom_range(999) == 0 && window < 100 * MS) t = t + 64'(window);
      if (hot_call(model, t, $urandom_range(3, 1), i, failures)) admitted++;
    end
    $display(
        "stream %s W %0d limit %0d B %0d count_denied %0d: %0d of %0d admitted, %0d ideal failures",
        type_name(policy_type), window, limit, burst, count_denied, admitted, STREAM_CALLS,
        failures);
    check(failures == 0 && admitted != 0 && admitted != STREAM_CALLS && model.bucket_overflows == 0,
          "stream judged by the ideal forms failed");
  endtask

  // An idle key takes B calls of cost one at one instant, then a call of cost 0
  task automatic burst_at_once(ldn_ref_model model, input int policy_type, input longint window,
                               input int limit, input int burst, input logic [63:0] t);
    longint unsigned failures;
    longint unsigned filled;
    int admitted;
    bit last;
    one_policy(model, bucket_policy(policy_type, window, limit, burst));
    failures = 0;
    admitted = 0;
    filled   = model.hits[COVER_BUCKET_FILLED];
    for (int i = 0; i < burst; i++) begin
      if (hot_call(model, t, 1, i, failures)) admitted++;
    end
    last = hot_call(model, t, 1, burst, failures);
    check(admitted == burst && !last && failures == 0, $sformatf(
          "%s W %0d limit %0d B %0d at %0d: %0d of the first B calls admitted, call B + 1 %0s, %0d ideal failures",
          type_name(
              policy_type
          ),
          window,
          limit,
          burst,
          t,
          admitted,
          last ? "admitted" : "denied",
          failures
          ));
    check(model.hits[COVER_BUCKET_FILLED] == filled + 1, "bucket filled to B was not counted");
    check(hot_call(model, t, 0, burst + 1, failures) && failures == 0,
          "a call of cost 0 on a bucket filled to B was denied");
    $display("burst of %0d at one instant, %s W %0d limit %0d: %0d admitted", burst, type_name(
             policy_type), window, limit, admitted);
  endtask

  // With B 1, take token k at the first ns with e x limit >= k x W, and try again 1 ns before
  // the next one. Tokens are counted from the anchor, which the first call may restart.
  task automatic token_grid(ldn_ref_model model, input longint window, input int limit,
                            input logic [63:0] first, input int tokens);
    longint unsigned taken;
    longint unsigned early;
    longint unsigned failures;
    logic [63:0] anchor;
    logic [127:0] mark;
    one_policy(model, bucket_policy(TYPE_TOKEN, window, limit, 1));
    failures = 0;
    void'(hot_call(model, first, 1, 0, failures));
    anchor = model.anchor_start[1];
    mark   = 128'(first - anchor) * 128'(limit) / 128'(window);
    taken  = 0;
    early  = 0;
    for (int i = 1; i <= tokens; i++) begin
      logic [127:0] instant;
      logic [127:0] next_instant;
      instant = ((mark + i) * 128'(window) + 128'(limit) - 1) / 128'(limit);
      next_instant = ((mark + i + 1) * 128'(window) + 128'(limit) - 1) / 128'(limit);
      if (hot_call(model, anchor + 64'(instant), 1, 2 * i, failures)) taken++;
      if (hot_call(model, anchor + 64'(next_instant) - 1, 1, 2 * i + 1, failures)) early++;
    end
    $display(
        "token grid W %0d limit %0d: %0d tokens taken at their instant, %0d 1 ns before, %0d ideal failures",
        window, limit, taken, early, failures);
    check(failures == 0 && early == 0 && taken == tokens,
          "token grid judged by the ideal forms failed");
  endtask

  // Retry checks: planted faults count their catches instead of failing
  bit planting = 1'b0;
  int unsigned catches;
  request_t retry_request;

  function automatic void expect_retry(input bit ok, input string what);
    if (planting) begin
      if (!ok) catches++;
    end else begin
      check(ok, what);
    end
  endfunction

  // Take the promise failures that the model found as failed checks
  function automatic void take_promises(ldn_ref_model model);
    while (model.retry_failures.size() != 0) expect_retry(1'b0, model.retry_failures.pop_front());
    model.ideal_ops.delete();
  endfunction

  function automatic policy_fields_t sliding_policy(input longint window, input int limit,
                                                    input bit count_denied = 1'b0,
                                                    input int action = ACTION_DENY);
    policy_fields_t fields;
    fields = '0;
    fields.policy_type = TYPE_SLIDING;
    fields.window = 42'(window);
    fields.limit = 24'(limit);
    fields.soft_mark = 24'(limit);
    fields.count_denied = count_denied;
    fields.action = 2'(action);
    return fields;
  endfunction

  // Give tier t policy t + 1 with these fields, from a reset at time 0
  task automatic retry_profile(ldn_ref_model model, input policy_fields_t fields[$]);
    cls_entry_t entry;
    model.reset();
    entry = '0;
    foreach (fields[tier]) begin
      void'(model.policy_write(tier + 1, fields[tier]));
      entry.profile.tier_enable[tier] = 1'b1;
    end
    entry.profile.policy0 = 12'd1;
    entry.profile.policy1 = 12'd2;
    entry.profile.policy2 = 12'd3;
    void'(model.cls_write(3'd3, 12'd0, entry));
  endtask

  // First way of the hot key's row in one tier, and its key tag
  function automatic int hot_row(ldn_ref_model model, input int tier, output logic [2:0] bank,
                                 output logic [12:0] row, output logic [47:0] key_tag);
    logic [63:0] h;
    h = tier_hash(model.tier_seed[tier], model.templates[0], retry_request);
    model.tier_address(tier, h, bank, row, key_tag);
    return model.way_index(bank, row, 0);
  endfunction

  // Write one way of the hot key's row as a request of this policy at time t would have left it
  task automatic place_way(ldn_ref_model model, input int tier, input int way, input int policy,
                           input logic [63:0] t, input int curr, input int prev,
                           input logic [47:0] key_flip = '0, input int epoch_back = 0);
    logic [2:0] bank;
    logic [12:0] row;
    logic [47:0] key_tag;
    logic [19:0] label;
    logic [63:0] start;
    way_t entry;
    int base;
    base = hot_row(model, tier, bank, row, key_tag);
    model.window_at(policy, t, label, start);
    entry = '0;
    entry.valid = 1'b1;
    entry.key_tag = key_tag ^ key_flip;
    entry.policy = 12'(policy);
    entry.epoch = 20'(label - 20'(epoch_back));
    entry.curr = 24'(curr);
    entry.prev = 24'(prev);
    entry.expiry = expiry_of(start - 64'(epoch_back) * 64'(model.policies[policy].window),
                             model.policies[policy].window);
    model.ways[tier][base+way] = entry;
  endtask

  function automatic int hot_base(ldn_ref_model model, input int tier);
    logic [ 2:0] bank;
    logic [12:0] row;
    logic [47:0] key_tag;
    return hot_row(model, tier, bank, row, key_tag);
  endfunction

  function automatic decision_t retry_call(ldn_ref_model model, input logic [63:0] ts,
                                           input int cost, input int tag);
    request_t  request;
    decision_t decision;
    request = retry_request;
    request.ts = ts;
    request.cost = 16'(cost);
    request.tag = 32'(tag);
    decision = decision_t'(model.decide(320'(request), longint'(tag)));
    take_promises(model);
    return decision;
  endfunction

  // Decide one call and compare its verdict and retry field
  task automatic expect_field(ldn_ref_model model, input string name, input logic [63:0] ts,
                              input int cost, input logic [1:0] verdict, input logic [15:0] field);
    decision_t decision;
    decision = retry_call(model, ts, cost, 100);
    expect_retry(decision.verdict == verdict && decision.retry == field, $sformatf(
                 "%s: verdict %0d retry %h, expected %0d and %h",
                 name,
                 decision.verdict,
                 decision.retry,
                 verdict,
                 field
                 ));
  endtask

  // The call is denied 1 ns before the given time and allowed at it, with the tables kept
  task automatic expect_first_allow(ldn_ref_model model, input string name, input logic [63:0] t,
                                    input int cost);
    decision_t earlier;
    decision_t at;
    model.journal_begin();
    earlier = retry_call(model, t - 1, cost, 101);
    model.journal_undo();
    model.journal_begin();
    at = retry_call(model, t, cost, 102);
    model.journal_undo();
    expect_retry(earlier.verdict == VERDICT_DENY && at.verdict != VERDICT_DENY, $sformatf(
                 "%s: verdicts %0d at %0d and %0d at %0d, expected the first allow at %0d",
                 name,
                 earlier.verdict,
                 t - 1,
                 at.verdict,
                 t,
                 t
                 ));
  endtask

  task automatic expect_lane(input string name, input longint window, input int divisor,
                             input int excess, input logic [127:0] expected,
                             input retry_fault_e fault);
    logic [127:0] lane;
    lane = retry_lane(42'(window), 24'(divisor), 24'(excess), fault);
    expect_retry(lane == expected, $sformatf(
                 "%s: lane(W %0d, d %0d, a %0d) %0d, expected %0d",
                 name,
                 window,
                 divisor,
                 excess,
                 lane,
                 expected
                 ));
  endtask

  // Encoder, lanes and whole decisions worked by hand from the definition
  task automatic retry_hand_cases(ldn_ref_model model, input retry_fault_e fault);
    policy_fields_t fields[$];
    logic [127:0] values[8];
    logic [15:0] fields_expected[8];
    logic [63:0] t;
    model.retry_fault = fault;

    // Encoder: exact below 2,048 ns, then 10 bits rounded up
    values = '{0, 1023, 1024, 2047, 2048, 2049, 4095, 1_000_000};
    fields_expected = '{
        16'h0000,
        16'h03FF,
        16'h0400,
        16'h07FF,
        16'h0800,
        16'h0801,
        16'h0C00,
        16'h2BA2
    };
    foreach (values[i]) begin
      expect_retry(
          retry_encode(values[i]) == fields_expected[i], $sformatf(
          "encode %0d: %h, expected %h", values[i], retry_encode(values[i]), fields_expected[i]));
    end
    expect_retry(retry_decode(16'h0801) == 2050 && retry_decode(16'h0C00) == 4096 && retry_decode(
                 16'h2BA2) == 1_000_448, "decode of 0801, 0C00 or 2BA2");
    expect_retry(retry_encode(retry_decode(16'hFFFE)) == 16'hFFFE && retry_encode(
                 retry_decode(16'hFFFE) + 1) == RETRY_NO_TIME,
                 "largest field or the first wait beyond it");

    // Lanes: A4, h = 0, and W 3,600 s with d = 3, where the reciprocal's last bit shows
    expect_lane("A4", MS, 999_999, 600_000, 600_001, fault);
    expect_lane("h = 0", MS, 5, 5, 1_006_250, fault);
    expect_lane("A1 tier 0", 64'd1_000_000_000, 10, 5, 503_125_000, fault);
    expect_lane("A1 tier 1", 64'd1_000_000_000, 8, 3, 378_906_250, fault);
    expect_lane("W 3,600 s d 3 a 1", HOUR, 3, 1, 64'd1_237_499_999_928, fault);
    expect_lane("W 3,600 s d 3 a 2", HOUR, 3, 2, 64'd2_437_499_999_859, fault);

    // A4: first allowed at 600,001 ns, so the wait from e 500,000 is 100,001 ns
    fields = '{sliding_policy(MS, 1_000_000)};
    retry_profile(model, fields);
    place_way(model, 0, 0, 1, 64'd1_500_000, 600_000, 999_999);
    expect_field(model, "A4", 64'd1_500_000, 1, VERDICT_DENY, 16'h1E1B);
    expect_first_allow(model, "A4", 64'd1_600_001, 1);

    // The same call 10,000 ns late waits 110,001 ns from its own timestamp
    expect_field(model, "A4 late by 10,000 ns", 64'd1_490_000, 1, VERDICT_DENY, 16'h1EB7);

    // h = 0 with prev 5: the window start allows, 800,000 ns from e 200,000
    fields = '{sliding_policy(MS, 10)};
    retry_profile(model, fields);
    place_way(model, 0, 0, 1, 64'd1_200_000, 9, 5);
    expect_field(model, "h = 0", 64'd1_200_000, 1, VERDICT_DENY, 16'h2A1B);

    // A1: the counting tier that allowed needs the longer wait, 603,125,000 ns
    fields = '{sliding_policy(64'd1_000_000_000, 10, 1'b1), sliding_policy(64'd1_000_000_000, 10)};
    retry_profile(model, fields);
    place_way(model, 0, 0, 1, 64'd900_000_000, 5, 0);
    place_way(model, 1, 0, 2, 64'd900_000_000, 8, 0);
    expect_field(model, "A1", 64'd900_000_000, 5, VERDICT_DENY, 16'h507F);

    // GCRA W 1 ms limit 3 B 2: the third call at e 100 waits for 1,024 units of drain
    fields = '{bucket_policy(TYPE_GCRA, MS, 3, 2)};
    retry_profile(model, fields);
    expect_field(model, "GCRA first", 64'd1_000_100, 1, VERDICT_ALLOW, 16'h0000);
    expect_field(model, "GCRA second", 64'd1_000_100, 1, VERDICT_ALLOW, 16'h0000);
    expect_field(model, "GCRA third", 64'd1_000_100, 1, VERDICT_DENY, 16'h2516);
    expect_field(model, "GCRA cost above B", 64'd1_000_100, 3, VERDICT_DENY, RETRY_NO_TIME);

    // Token bucket W 1 ms limit 1000 B 1: a wait of 1,000 ns plus lateness at the field's steps
    fields = '{bucket_policy(TYPE_TOKEN, MS, 1000, 1)};
    retry_profile(model, fields);
    expect_field(model, "token first", 64'd1_002_000, 1, VERDICT_ALLOW, 16'h0000);
    expect_field(model, "token 23 ns late", 64'd1_001_977, 1, VERDICT_DENY, 16'h03FF);
    expect_field(model, "token 24 ns late", 64'd1_001_976, 1, VERDICT_DENY, 16'h0400);
    expect_field(model, "token 1,047 ns late", 64'd1_000_953, 1, VERDICT_DENY, 16'h07FF);
    expect_field(model, "token 1,048 ns late", 64'd1_000_952, 1, VERDICT_DENY, 16'h0800);

    // A5: four other keys of the policy in this window free at the start of window + 2
    fields = '{sliding_policy(MS, 10)};
    retry_profile(model, fields);
    t = 64'd1_900_000;
    for (int way = 0; way < NUM_WAYS; way++) place_way(model, 0, way, 1, t, 1, 0, 48'(way + 1));
    expect_field(model, "A5 full set", t, 1, VERDICT_DENY, 16'h2C33);
    expect_field(model, "full set, cost above limit", t, 11, VERDICT_DENY, RETRY_NO_TIME);

    // Full set of another policy whose ways expire at coarse time 2, 197,152 ns on
    retry_profile(model, fields);
    for (int way = 0; way < NUM_WAYS; way++) begin
      place_way(model, 0, way, 1, t, 1, 0, 48'(way + 1));
      model.ways[0][hot_base(model, 0)+way].policy = 12'd7;
      model.ways[0][hot_base(model, 0)+way].expiry = 26'd2 + 26'(way);
    end
    expect_field(model, "full set expiring", t, 1, VERDICT_DENY, 16'h2205);

    // One way of the policy from the window before frees first, 100,000 ns on
    retry_profile(model, fields);
    for (int way = 0; way < NUM_WAYS; way++) begin
      place_way(model, 0, way, 1, t, 1, 0, 48'(way + 1), way == 2);
      if (way != 2) begin
        model.ways[0][hot_base(model, 0)+way].policy = 12'd7;
        model.ways[0][hot_base(model, 0)+way].expiry = 26'd3;
      end
    end
    expect_field(model, "full set with a way one window old", t, 1, VERDICT_DENY, 16'h1E1B);

    // Full set under allow and a tier with room add nothing, and a cost above the limit has no time
    fields = '{
        sliding_policy(MS, 10, 1'b0, ACTION_ALLOW),
        sliding_policy(MS, 10),
        sliding_policy(MS, 10)
    };
    retry_profile(model, fields);
    for (int way = 0; way < NUM_WAYS; way++) place_way(model, 0, way, 1, t, 1, 0, 48'(way + 1));
    place_way(model, 1, 0, 2, t, 10, 0);
    place_way(model, 2, 0, 3, t, 2, 0);
    expect_field(model, "full set under allow beside a full count", t, 1, VERDICT_DENY, 16'h2233);
    expect_field(model, "cost above the limit", t, 11, VERDICT_DENY, RETRY_NO_TIME);
    retry_reach_cases(model);
    model.retry_fault = RETRY_FAULT_NONE;
  endtask

  // Fill limit 5 per 1 ms at a jump, so that a call of cost 5 at ts_eff = jump waits 2W and
  // ts + v is jump + 2 ms
  task automatic reach_jump(ldn_ref_model model, input string name, input logic [63:0] jump);
    policy_fields_t fields[$];
    fields = '{sliding_policy(MS, 5)};
    retry_profile(model, fields);
    expect_field(model, {name, ": jump"}, jump, 5, VERDICT_ALLOW, 16'h0000);
  endtask

  // The field is a time exactly when ts plus its decoded value is at most 2^64 - 1
  task automatic retry_reach_cases(ldn_ref_model model);
    logic [63:0] values[16];
    logic [15:0] codes [16];
    logic [63:0] jump;

    // Round down at code values and one below them
    values = '{
        0,
        2047,
        2048,
        2049,
        2050,
        4095,
        4096,
        2_000_895,
        2_000_896,
        64'h7FFF_FFFF_FFFF_FFFF,
        64'h8000_0000_0000_0000,
        64'h8020_0000_0000_0000 - 1,
        64'h8020_0000_0000_0000,
        64'hFFE0_0000_0000_0000 - 1,
        64'hFFE0_0000_0000_0000,
        64'hFFFF_FFFF_FFFF_FFFF
    };
    codes = '{
        16'h0000,
        16'h07FF,
        16'h0800,
        16'h0800,
        16'h0801,
        16'h0BFF,
        16'h0C00,
        16'h2FA1,
        16'h2FA2,
        16'hD7FF,
        16'hD800,
        16'hD800,
        16'hD801,
        16'hDBFE,
        16'hDBFF,
        16'hDBFF
    };
    foreach (values[i]) begin
      expect_retry(
          retry_encode_down(values[i]) == codes[i], $sformatf(
          "encode down %0d: %h, expected %h", values[i], retry_encode_down(values[i]), codes[i]));
    end

    // Check the largest code at or below a time on the edges and at random
    for (int i = 0; i < 4000; i++) begin
      logic [63:0] value;
      logic [15:0] code;
      int top_bit;
      top_bit = $urandom_range(63);
      value   = {$urandom, $urandom} >> (63 - top_bit);
      if (i < 128) value = (64'd1 << (i / 2)) - 64'(i % 2);
      code = retry_encode_down(value);
      expect_retry(retry_decode(code) <= 128'(value) && retry_decode(code + 16'd1) > 128'(value),
                   $sformatf("encode down %0d: %h decodes to %0d", value, code, retry_decode(code)
                   ));
    end

    // Waits worth 2^64 and above
    expect_retry(retry_encode(128'd1 << 64) == 16'hDC00 && retry_encode((128'd1 << 64) + 1
                 ) == 16'hDC01 && retry_encode((128'd1 << 64) + 500_000) == 16'hDC01,
                 "encode of 2^64, 2^64 + 1 or 2^64 + 500,000");

    // Sum ts + v = 2^64 - 2^53 + 1: v = 2^63 + 2 rounds up to 1025 x 2^53, one more with v - 1
    jump = 64'hFFE0_0000_0000_0001 - 2 * MS;
    reach_jump(model, "sum 2^64 - 1 at 2^63", jump);
    expect_field(model, "ts 2^63 - 2^53 - 1, sum 2^64 - 1", 64'h7FE0_0000_0000_0000 - 1, 5,
                 VERDICT_DENY, 16'hD801);
    expect_field(model, "ts 2^63 - 2^53, sum 2^64", 64'h7FE0_0000_0000_0000, 5, VERDICT_DENY,
                 RETRY_NO_TIME);
    expect_field(model, "ts 1, v 2047 x 2^53", 64'd1, 5, VERDICT_DENY, 16'hDBFF);
    expect_field(model, "ts 0, v 2047 x 2^53 + 1 worth 2^64", 64'd0, 5, VERDICT_DENY,
                 RETRY_NO_TIME);

    // Small wait of 2 ms worth 2,000,896 ns ending at 2^64 - 1, then one more at e 1
    jump = 64'hFFFF_FFFF_FFFF_FFFF - 64'd2_000_896;
    reach_jump(model, "sum 2^64 - 1 with 2 ms", jump);
    expect_field(model, "ts 2^64 - 2,000,897, sum 2^64 - 1", jump, 5, VERDICT_DENY, 16'h2FA2);
    expect_field(model, "ts 2^64 - 2,000,896, sum 2^64", jump + 1, 5, VERDICT_DENY, RETRY_NO_TIME);
    expect_field(model, "ts 0, v 2^64 - 897 worth 2^64", 64'd0, 5, VERDICT_DENY, RETRY_NO_TIME);

    // Window start 1.5 ms below 2^64: the wait of 2W ends 500,000 ns past it
    jump = 64'hFFFF_FFFF_FFFF_FFFF - 64'd1_499_999;
    reach_jump(model, "wait past 2^64", jump);
    expect_field(model, "ts 2^64 - 1,500,000 with 2 ms", jump, 5, VERDICT_DENY, RETRY_NO_TIME);
    expect_field(model, "ts 0, v 2^64 + 500,000", 64'd0, 5, VERDICT_DENY, RETRY_NO_TIME);
    if (!planting) $display("retry reach of ts plus the field: three jumps near 2^64 done");
  endtask

  // Reciprocal against 2^57 / dn at the ends of every octave and at random
  task automatic retry_reciprocal_sweep(input retry_fault_e fault, input int samples);
    logic [23:0] divisors[$];
    int unsigned misses;
    for (int k = 0; k < 24; k++) begin
      divisors.push_back(24'(1 << k));
      if (k > 0) divisors.push_back(24'((1 << k) - 1));
      if (k > 1) divisors.push_back(24'((1 << k) + 1));
    end
    for (int i = 0; i < samples; i++) divisors.push_back(24'($urandom_range(24'hFF_FFFF, 1)));
    misses = 0;
    foreach (divisors[i]) begin
      logic [127:0] recip;
      logic [127:0] product;
      int shift;
      recip   = retry_reciprocal(divisors[i], shift, fault);
      product = recip * (128'(divisors[i]) << shift);
      if (product > (128'd1 << 57) || product <= (128'd1 << 57) - (128'd1 << 25)) begin
        misses++;
        expect_retry(1'b0, $sformatf(
                     "reciprocal of %0d: Y %0d, Y x dn %0d, expected in (2^57 - 2^25, 2^57]",
                     divisors[i],
                     recip,
                     product
                     ));
      end
    end
    if (!planting)
      $display("reciprocal sweep: %0d divisors, %0d outside the bracket", divisors.size(), misses);
  endtask

  // Random calls on one key through every enabled tier, each denied one checked by the model
  task automatic retry_stream(ldn_ref_model model, input string name,
                              input policy_fields_t fields[$], input int calls, input int spacing,
                              input int cost_max, input int late_percent, input retry_fault_e fault,
                              input int curr_start = 0, input int prev_start = 0);
    logic [63:0] t;
    longint unsigned denied;
    longint unsigned checked;
    longint unsigned replays;
    model.retry_fault = fault;
    retry_profile(model, fields);
    checked = model.retry_checked;
    replays = model.retry_replays;
    denied = 0;
    t = 64'd1_500_000;
    if (curr_start != 0 || prev_start != 0) place_way(model, 0, 0, 1, t, curr_start, prev_start);
    for (int i = 0; i < calls; i++) begin
      logic [63:0] ts;
      logic [63:0] late;
      decision_t decision;
      t = t + 64'($urandom_range(2 * spacing));
      if ($urandom_range(499) == 0) t = t + 64'(fields[0].window);
      ts   = t;
      late = 64'($urandom_range(3 * spacing));
      if ($urandom_range(99) < late_percent && late < t) ts = t - late;
      decision = retry_call(model, ts, $urandom_range(cost_max), i);
      if (decision.verdict == VERDICT_DENY) denied++;
      if (ts > t) t = ts;
      if (model.now > t) t = model.now;
    end
    model.retry_fault = RETRY_FAULT_NONE;
    if (!planting) begin
      $display(
          "retry stream %s: %0d calls, %0d denied, %0d checked, %0d replays, largest wait %0d ns",
          name, calls, denied, model.retry_checked - checked, model.retry_replays - replays,
          model.retry_max_wait);
      check(denied != 0 && model.retry_checked != checked, {name, ": no denied call was checked"});
    end
  endtask

  // Streams over every lane type, W from 1 ms to 3,600 s, with late timestamps
  task automatic retry_streams(ldn_ref_model model, input retry_fault_e fault, input int calls);
    retry_stream(model, "sliding W 1 ms", '{sliding_policy(MS, 1000)}, calls, 700, 3, 10, fault);
    retry_stream(model, "sliding W 1 ms, count denied, from A4's counts",
                 '{sliding_policy(MS, 1_000_000, 1'b1)}, calls, 30, 3, 10, fault, 600_000, 999_999);
    retry_stream(model, "sliding W 3,600 s limit 3", '{sliding_policy(HOUR, 3)}, calls, 500_000_000,
                 2, 10, fault);
    retry_stream(model, "sliding W 3,600 s near the largest counts",
                 '{sliding_policy(HOUR, LIMIT_MAX - 3, 1'b1)}, calls, 200, 65535, 10, fault);
    retry_stream(model, "three tiers, sliding and buckets",
                 '{
                     sliding_policy(MS, 300, 1'b1),
                     bucket_policy(TYPE_GCRA, 64'd3_333_333, 777, 5),
                     bucket_policy(TYPE_TOKEN, 64'd2_000_000, 300, 20, 1'b1)
                 },
                 calls, 10_000, 4, 10, fault);
    retry_stream(model, "three tiers at W 3,600 s",
                 '{
                     bucket_policy(TYPE_GCRA, HOUR, LIMIT_MAX, 1000),
                     sliding_policy(HOUR, 5000),
                     sliding_policy(64'd7_000_000, 10, 1'b1)
                 },
                 calls, 1_000_000, 3, 10, fault);
  endtask

  // Every planted fault must fail at least one check
  task automatic retry_faults(ldn_ref_model model);
    retry_fault_e faults[4];
    faults = '{
        RETRY_FAULT_RECIP_HIGH,
        RETRY_FAULT_NO_LATE,
        RETRY_FAULT_NO_NEXT_OFFSET,
        RETRY_FAULT_NO_WINDOW_MIN
    };
    foreach (faults[i]) begin
      planting = 1'b1;
      catches  = 0;
      retry_hand_cases(model, faults[i]);
      retry_reciprocal_sweep(faults[i], 2000);
      retry_streams(model, faults[i], 500);
      planting = 1'b0;
      $display("planted retry fault %s: %0d checks failed", faults[i].name(), catches);
      check(catches != 0, $sformatf("planted retry fault %s was not caught", faults[i].name()));
    end
  endtask

  // Retry computation, its promises and its cover points
  task automatic retry_cases();
    ldn_ref_model model;
    cover_e points[$];
    model = new(3, 8192, 1'b0, 1'b0);
    retry_request = '0;
    retry_request.digest = 128'h1234;
    retry_hand_cases(model, RETRY_FAULT_NONE);
    $display("retry hand-worked cases done");
    retry_reciprocal_sweep(RETRY_FAULT_NONE, 100_000);
    retry_streams(model, RETRY_FAULT_NONE, STREAM_CALLS / 2);
    // Each case in some tier, then the join and field counts
    points = '{
        COVER_RETRY_TIER_OFF_TIER0,
        COVER_RETRY_FULL_PASS_TIER0,
        COVER_RETRY_NO_TIME_TIER0,
        COVER_RETRY_FULL_WAIT_TIER0,
        COVER_RETRY_CLEAR_TIER0,
        COVER_RETRY_WITHIN_TIER0,
        COVER_RETRY_NEXT_WINDOW_TIER0,
        COVER_RETRY_BUCKET_TIER0
    };
    foreach (points[i]) begin
      check(
          model.hits[points[i]] + model.hits[int'(points[i])+1] + model.hits[int'(points[i])+2] != 0,
          $sformatf("cover point %s not hit in any tier", points[i].name()));
    end
    points = '{
        COVER_RETRY_LATE,
        COVER_RETRY_JOIN_TIER0,
        COVER_RETRY_JOIN_TIER1,
        COVER_RETRY_JOIN_TIER2,
        COVER_RETRY_1023,
        COVER_RETRY_1024,
        COVER_RETRY_2047,
        COVER_RETRY_2048
    };
    foreach (points[i]) begin
      check(model.hits[points[i]] != 0, $sformatf("cover point %s not hit", points[i].name()));
    end
    retry_faults(model);
  endtask

  // Wildcard entry with its profile's tier 0 pointed at a policy, which names the entry
  function automatic cls_entry_t tcam_entry(input logic [CLS_KEY_W-1:0] value, input bit valid,
                                            input int policy);
    cls_entry_t entry;
    entry = '0;
    entry.valid = valid;
    {entry.method, entry.route, entry.tenant} = value;
    entry.profile.tier_enable = 3'b001;
    entry.profile.policy0 = 12'(policy);
    return entry;
  endfunction

  // Source and tier 0 policy of one key's lookup against hand-worked values
  task automatic expect_lookup(ldn_ref_model model, input string name,
                               input logic [CLS_KEY_W-1:0] key, input int source, input int policy);
    profile_t profile;
    int seen;
    profile = model.classify(key[19:0], key[35:20], key[39:36], seen);
    check(seen == source && int'(profile.policy0) == policy, $sformatf(
          "%s: key %h answered by source %0d policy %0d, expected source %0d policy %0d",
          name,
          key,
          seen,
          profile.policy0,
          source,
          policy
          ));
  endtask

  function automatic decision_t key_decision(ldn_ref_model model, input logic [19:0] tenant,
                                             input logic [63:0] t);
    request_t request;
    request = '0;
    request.tenant = tenant;
    request.route = 16'h0101;
    request.method = 4'd1;
    request.ts = t;
    request.tag = 32'h77;
    request.cost = 16'd1;
    return decision_t'(model.decide(320'(request), 0));
  endfunction

  // Decision of a key after writing one version of an entry, taken back afterwards
  function automatic decision_t trial_decision(ldn_ref_model model, input cls_entry_t entry,
                                               input logic [CLS_KEY_W-1:0] mask,
                                               input logic [19:0] tenant);
    decision_t decision;
    model.journal_begin();
    void'(model.cls_write(3'd4, 12'd7, entry, mask));
    decision = key_decision(model, tenant, 64'd5_000_000);
    model.journal_undo();
    return decision;
  endfunction

  // Lookup order, masks, commands and journal of the wildcard table
  task automatic tcam_cases();
    ldn_ref_model model;
    cls_entry_t entry;
    cls_entry_t old_entry;
    cls_entry_t new_entry;
    cls_entry_t mixed;
    logic [CLS_KEY_W-1:0] mask;
    logic [CLS_KEY_W-1:0] tenant_mask;
    logic [11:0] bucket0;
    logic [11:0] bucket1;
    decision_t old_a;
    decision_t new_a;
    decision_t mixed_a;
    decision_t old_b;
    decision_t new_b;
    decision_t mixed_b;
    bit all_zero;
    model = new(1, 8192, 1'b0, 1'b0);
    tenant_mask = 40'h0_0000_FFFFF;

    // Empty table
    entry = '0;
    entry.profile.policy0 = 12'd99;
    void'(model.cls_write(3'd3, 12'd0, entry));
    expect_lookup(model, "empty table", 40'h1_0101_00005, 3, 99);

    // Overlapping entries: index 3 is exact on every field, index 10 cares about the tenant only
    void'(model.cls_write(3'd4, 12'd10, tcam_entry(40'h0_0000_00005, 1'b1, 10), tenant_mask));
    void'(model.cls_write(3'd4, 12'd3, tcam_entry(40'h1_0101_00005, 1'b1, 3), '1));
    expect_lookup(model, "both match, index 3 wins", 40'h1_0101_00005, 4, 3);
    expect_lookup(model, "route differs, index 10", 40'h1_0202_00005, 4, 10);
    expect_lookup(model, "method differs, index 10", 40'h2_0101_00005, 4, 10);
    expect_lookup(model, "tenant differs, default", 40'h1_0101_00006, 3, 99);

    // Invalid catch-all below both
    void'(model.cls_write(3'd4, 12'd1, tcam_entry(40'h0, 1'b0, 1), '0));
    expect_lookup(model, "invalid catch-all at 1 ignored", 40'h1_0101_00005, 4, 3);
    expect_lookup(model, "invalid catch-all, no valid match", 40'h1_0101_00006, 3, 99);

    // Valid catch-all at 200 hides the default but not the lower indices
    void'(model.cls_write(3'd4, 12'd200, tcam_entry(40'hF_FFFF_FFFFF, 1'b1, 200), '0));
    expect_lookup(model, "catch-all answers a stranger", 40'h1_0101_00006, 4, 200);
    expect_lookup(model, "catch-all below index 10", 40'h1_0202_00005, 4, 10);

    // One care bit, method bit 3, with the value's other bits set where the mask is zero
    void'(model.cls_write(3'd4, 12'd50, tcam_entry(40'hF_1234_54321, 1'b1, 50), 40'h8_0000_00000));
    expect_lookup(model, "method 9 has bit 3", 40'h9_0707_00042, 4, 50);
    expect_lookup(model, "method 8 has bit 3", 40'h8_0000_00000, 4, 50);
    expect_lookup(model, "method 7 lacks bit 3", 40'h7_1234_54321, 4, 200);
    expect_lookup(model, "index 3 still first", 40'h9_0101_00005, 4, 10);

    // Exact match hides every wildcard entry
    model.cls_buckets(20'h00005, 16'h0101, 4'd1, bucket0, bucket1);
    entry = '0;
    entry.valid = 1'b1;
    entry.tenant = 20'h00005;
    entry.route = 16'h0101;
    entry.method = 4'd1;
    entry.profile.policy0 = 12'd77;
    void'(model.cls_write(3'd0, 12'(bucket0), entry));
    expect_lookup(model, "exact way 0 hides index 3", 40'h1_0101_00005, 0, 77);

    // Refused commands change nothing
    check(!model.cls_write(3'd4, 12'd256, tcam_entry(40'h1_0101_00005, 1'b1, 5), '1),
          "write of index 256 accepted");
    check(!model.cls_write(3'd4, 12'hFFF, tcam_entry(40'h1_0101_00005, 1'b1, 5), '1),
          "write of index 4095 accepted");
    for (int target = 5; target < 8; target++) begin
      check(!model.cls_write(3'(target), 12'd0, tcam_entry(40'h0, 1'b1, 5), '0), $sformatf(
            "write of target %0d accepted", target));
      check(!model.cls_read(3'(target), 12'd0, entry, mask), $sformatf(
            "read of target %0d accepted", target));
    end
    check(!model.cls_read(3'd4, 12'd256, entry, mask), "read of index 256 accepted");
    check(!model.cls_read(3'd2, 12'd8, entry, mask), "read of stash slot 8 accepted");
    expect_lookup(model, "refused writes left index 10", 40'h1_0202_00005, 4, 10);
    check(!model.cls_tcam[0].valid && model.cls_tcam_mask[0] == '0,
          "refused write of target 5 to 7 reached index 0");

    // Read back, with the value bits under zero mask bits as written
    check(model.cls_read(3'd4, 12'd50, entry, mask), "read of index 50 refused");
    check(
        {entry.method, entry.route, entry.tenant} == 40'hF_1234_54321 && mask == 40'h8_0000_00000
          && entry.valid && entry.profile.policy0 == 12'd50,
        $sformatf(
        "index 50 read value %h mask %h valid %0d policy %0d",
        {
          entry.method, entry.route, entry.tenant
        },
        mask,
        entry.valid,
        entry.profile.policy0
        ));

    // A rewrite taken back restores value, mask and profile
    model.journal_begin();
    void'(model.cls_write(3'd4, 12'd10, tcam_entry(40'h0_0000_00009, 1'b1, 11), '1));
    expect_lookup(model, "rewritten index 10", 40'h0_0000_00009, 4, 11);
    model.journal_undo();
    expect_lookup(model, "index 10 taken back", 40'h1_0202_00005, 4, 10);
    check(model.cls_tcam_mask[10] == tenant_mask, "mask of index 10 not taken back");

    // Cover points of the requests
    model.journal_begin();
    void'(key_decision(model, 20'h00005, 64'd1_000));
    void'(key_decision(model, 20'h00006, 64'd1_000));
    void'(model.cls_write(3'd4, 12'd200, tcam_entry(40'h0, 1'b0, 200), '0));
    void'(key_decision(model, 20'h00006, 64'd1_000));
    void'(model.cls_write(3'd0, 12'(bucket0), '0));
    void'(key_decision(model, 20'h00005, 64'd1_000));
    check(
        model.hits[COVER_TCAM_HIDDEN] == 1 && model.hits[COVER_TCAM_HIT] == 2
          && model.hits[COVER_TCAM_OVERLAP] == 1 && model.hits[COVER_TCAM_MISS] == 1
          && model.hits[COVER_TCAM_INVALID_SKIPPED] == 3 && model.tcam_hits[200] == 1
          && model.tcam_hits[3] == 1 && model.tcam_indices_answered() == 2,
        $sformatf(
        "wildcard cover points: hit %0d overlap %0d hidden %0d miss %0d invalid %0d, %0d indices",
        model.hits[COVER_TCAM_HIT],
        model.hits[COVER_TCAM_OVERLAP],
        model.hits[COVER_TCAM_HIDDEN],
        model.hits[COVER_TCAM_MISS],
        model.hits[COVER_TCAM_INVALID_SKIPPED],
        model.tcam_indices_answered()
        ));
    model.journal_undo();
    check(model.hits[COVER_TCAM_HIT] == 0 && model.tcam_indices_answered() == 0,
          "wildcard cover counts not taken back with the journal");

    // Tenant 5 to tenant 9 at index 7: a mix of the two gives a third decision for either key
    model.reset();
    void'(model.policy_write(1, sliding_policy(MS, 0)));
    void'(model.policy_write(2, sliding_policy(MS, 1000)));
    old_entry = tcam_entry(40'h0_0000_00005, 1'b1, 1);
    new_entry = tcam_entry(40'h0_0000_00009, 1'b1, 2);
    old_a = trial_decision(model, old_entry, tenant_mask, 20'h00005);
    new_a = trial_decision(model, new_entry, tenant_mask, 20'h00005);
    old_b = trial_decision(model, old_entry, tenant_mask, 20'h00009);
    new_b = trial_decision(model, new_entry, tenant_mask, 20'h00009);
    mixed = old_entry;
    mixed.profile = new_entry.profile;
    mixed_a = trial_decision(model, mixed, tenant_mask, 20'h00005);
    mixed = new_entry;
    mixed.profile = old_entry.profile;
    mixed_b = trial_decision(model, mixed, tenant_mask, 20'h00009);
    check(
        old_a.verdict == VERDICT_DENY && old_a.tier == 2'd0 && new_a.tier == 2'd3
          && old_b.tier == 2'd3 && new_b.verdict == VERDICT_ALLOW && new_b.tier == 2'd0
          && new_b.remaining == 24'd999,
        $sformatf(
        "tenant 5 to 9: old %0d/%0d new %0d/%0d for 5, old %0d/%0d new %0d/%0d for 9",
        old_a.verdict,
        old_a.tier,
        new_a.verdict,
        new_a.tier,
        old_b.verdict,
        old_b.tier,
        new_b.verdict,
        new_b.tier
        ));
    check(mixed_a != old_a && mixed_a != new_a && mixed_b != old_b && mixed_b != new_b,
          "a mix of old and new entry gives a decision that whole entries also give");

    // Reset leaves every entry zero
    model.reset();
    all_zero = 1'b1;
    for (int index = 0; index < TCAM_ENTRIES; index++) begin
      if (model.cls_tcam[index] != '0 || model.cls_tcam_mask[index] != '0) all_zero = 1'b0;
    end
    check(all_zero, "an entry survived reset");
    expect_lookup(model, "after reset", 40'h1_0101_00005, 3, 0);
    $display("wildcard table hand-worked cases done");
  endtask

  // Expired ways: a key and a row of the key tier under template 0 of all ones
  localparam logic [19:0] MATCH_TENANT = 20'h0_0010;
  localparam logic [15:0] MATCH_ROUTE_P = 16'h0100;
  localparam logic [15:0] MATCH_ROUTE_Q = 16'h0200;

  function automatic request_t match_request(input logic [127:0] digest, input logic [15:0] route,
                                             input logic [63:0] ts);
    request_t request;
    request = '0;
    request.digest = digest;
    request.tenant = MATCH_TENANT;
    request.route = route;
    request.method = 4'd1;
    request.cost = 16'd1;
    request.ts = ts;
    return request;
  endfunction

  function automatic int match_set(ldn_ref_model model, input request_t request,
                                   output logic [47:0] key_tag);
    logic [2:0] bank;
    logic [12:0] row;
    model.tier_address(0, tier_hash(model.tier_seed[0], model.templates[0], request), bank, row,
                       key_tag);
    return model.way_index(bank, row, 0);
  endfunction

  // Digests of one route whose keys share the row that starts at way base, drawn from a counter
  // so that every stream of the cases meets the same keys
  function automatic void match_keys(ldn_ref_model model, input logic [15:0] route,
                                     input int base, input int count, inout int draw,
                                     inout logic [127:0] digests[$]);
    logic [47:0] key_tag;
    while (count > 0) begin
      logic [127:0] digest;
      digest = {32'h5EED_0001, 32'(draw), 64'h0123_4567_89AB_CDEF};
      draw++;
      if (match_set(model, match_request(digest, route, 0), key_tag) != base) continue;
      digests.push_back(digest);
      count--;
    end
  endfunction

  // Policies P (1 ms, allow) and Q (3,600 s, deny) at now 0, routes P and Q exact
  task automatic match_setup(ldn_ref_model model, input int type_p);
    cls_entry_t entry;
    logic [11:0] bucket0;
    logic [11:0] bucket1;
    policy_fields_t fields;
    model.reset();
    model.templates[0] = '1;
    fields = sliding_policy(MS, 100, 1'b0, ACTION_ALLOW);
    if (type_p != TYPE_SLIDING) fields = bucket_policy(type_p, MS, 100, 100);
    void'(model.policy_write(1, fields));
    void'(model.policy_write(2, sliding_policy(HOUR, 100, 1'b0, ACTION_DENY)));
    entry = '0;
    entry.valid = 1'b1;
    entry.tenant = MATCH_TENANT;
    entry.method = 4'd1;
    entry.profile.tier_enable = 3'b001;
    entry.route = MATCH_ROUTE_P;
    entry.profile.policy0 = 12'd1;
    model.cls_buckets(entry.tenant, entry.route, entry.method, bucket0, bucket1);
    void'(model.cls_write(3'd0, bucket0, entry));
    entry.route = MATCH_ROUTE_Q;
    entry.profile.policy0 = 12'd2;
    model.cls_buckets(entry.tenant, entry.route, entry.method, bucket0, bucket1);
    void'(model.cls_write(3'd0, bucket0, entry));
  endtask

  function automatic decision_t match_call(ldn_ref_model model, input logic [127:0] digest,
                                           input logic [15:0] route, input logic [63:0] ts,
                                           inout longint cycle);
    cycle = cycle + 100;
    return decision_t'(model.decide(320'(match_request(digest, route, ts)), cycle));
  endfunction

  // Way of the key in its row at now, as a counter read returns it
  function automatic ctr_result_t match_read(ldn_ref_model model, input logic [127:0] digest,
                                             input logic [15:0] route, input bit clear = 1'b0);
    ctr_results_t results;
    model.ctr_request(match_request(digest, route, 0), clear, results);
    model.ideal_ops.delete();
    return results[0];
  endfunction

  function automatic bit way_holds(ldn_ref_model model, input int index, input logic [127:0] digest,
                                   input logic [15:0] route, input int policy);
    logic [47:0] key_tag;
    way_t entry;
    void'(match_set(model, match_request(digest, route, 0), key_tag));
    entry = model.ways[0][index];
    return entry.valid && entry.key_tag == key_tag && entry.policy == 12'(policy);
  endfunction

  // F, A and C of P, Q1, Q2 and D of Q on one row. A's way expires once X moves now to 3 ms,
  // and a clear of that way in the idle spell, as the scrubber makes, must change nothing.
  task automatic match_stream(ldn_ref_model model, input int type_p, input bit scrub,
                              output decision_t decisions[$]);
    logic [127:0] on_p[$];
    logic [127:0] on_q[$];
    logic [127:0] other[$];
    logic [47:0] key_tag;
    ctr_result_t read;
    longint cycle;
    way_t entry;
    int base;
    int draw;
    string where;
    where = $sformatf("expired stream type %0d scrub %0d", type_p, scrub);
    match_setup(model, type_p);
    draw = 1000 * type_p;
    on_p.push_back({32'h5EED_0000, 32'(type_p), 64'h0});
    other.push_back({32'h5EED_0002, 32'(type_p), 64'h0});
    base = match_set(model, match_request(on_p[0], MATCH_ROUTE_P, 0), key_tag);
    check(match_set(model, match_request(other[0], MATCH_ROUTE_Q, 0), key_tag) != base, {
          where, ": X shares the row"});
    match_keys(model, MATCH_ROUTE_P, base, 2, draw, on_p);
    match_keys(model, MATCH_ROUTE_Q, base, 3, draw, on_q);
    cycle = 0;
    decisions.delete();
    decisions.push_back(match_call(model, on_p[0], MATCH_ROUTE_P, 64'd100, cycle));
    decisions.push_back(match_call(model, on_p[1], MATCH_ROUTE_P, 64'd200, cycle));
    decisions.push_back(match_call(model, on_p[2], MATCH_ROUTE_P, 64'd2_000_100, cycle));
    decisions.push_back(match_call(model, on_q[0], MATCH_ROUTE_Q, 64'd2_000_200, cycle));
    decisions.push_back(match_call(model, on_q[1], MATCH_ROUTE_Q, 64'd2_000_300, cycle));
    check(way_holds(model, base + 0, on_p[2], MATCH_ROUTE_P, 1)
          && way_holds(model, base + 1, on_p[1], MATCH_ROUTE_P, 1)
          && way_holds(model, base + 2, on_q[0], MATCH_ROUTE_Q, 2)
          && way_holds(model, base + 3, on_q[1], MATCH_ROUTE_Q, 2),
          {where, ": C, A, Q1 and Q2 not in ways 0 to 3"});
    decisions.push_back(match_call(model, other[0], MATCH_ROUTE_Q, 64'd3_000_000, cycle));

    // A's way is valid and expired at now, so a read by key misses and a clear leaves it
    check(model.ways[0][base+1].valid && is_expired(model.ways[0][base+1].expiry, model.now),
          {where, ": A's way is not valid and expired at 3 ms"});
    read = match_read(model, on_p[1], MATCH_ROUTE_P);
    check(!read.hit, $sformatf("%s: read of A's expired way hit way %0d", where, read.way));
    entry = model.ways[0][base+1];
    read = match_read(model, on_p[1], MATCH_ROUTE_P, 1'b1);
    check(!read.hit && model.ways[0][base+1] == entry, {
          where, ": clear by key took A's expired way"});

    // Put the way back after a failed clear, so that the requests below are judged on their own
    model.ways[0][base+1] = entry;
    read = match_read(model, on_q[0], MATCH_ROUTE_Q);
    check(read.hit && read.way == 2'd2, {where, ": read of Q1 missed way 2"});
    if (scrub) begin
      entry.valid = 1'b0;
      model.ways[0][base+1] = entry;
    end

    // A takes the lowest free way, C's stale way 0, and D the expired way 1
    decisions.push_back(match_call(model, on_p[1], MATCH_ROUTE_P, 64'd4_100_000, cycle));
    decisions.push_back(match_call(model, on_q[2], MATCH_ROUTE_Q, 64'd4_100_010, cycle));
    check(way_holds(model, base + 0, on_p[1], MATCH_ROUTE_P, 1), {
          where, ": A did not take way 0"});
    check(way_holds(model, base + 1, on_q[2], MATCH_ROUTE_Q, 2), {
          where, ": D did not take way 1"});
    check(decisions[$].verdict == VERDICT_ALLOW && !decisions[$].table_full, $sformatf(
          "%s: D verdict %0d table_full %0d, expected allow on way 1",
          where,
          decisions[$].verdict,
          decisions[$].table_full
          ));
    read = match_read(model, on_p[1], MATCH_ROUTE_P);
    check(read.hit && read.way == 2'd0 && read.stored.curr != 0, {
          where, ": read of A missed way 0"});
    read = match_read(model, on_p[2], MATCH_ROUTE_P);
    check(!read.hit, {where, ": read of C hit after A took its way"});
    model.ideal_ops.delete();
  endtask

  // Expired ways never match, with and without a scrub in between, for each type of P
  task automatic expired_cases();
    ldn_ref_model model;
    model = new(1, 8192, 1'b0, 1'b0);
    for (int type_p = TYPE_SLIDING; type_p <= TYPE_GCRA; type_p++) begin
      decision_t kept[$];
      decision_t scrubbed[$];
      longint unsigned own;
      own = model.hits[COVER_EXPIRED_OWN];
      match_stream(model, type_p, 1'b0, kept);
      check(model.hits[COVER_EXPIRED_OWN] == own + 1, $sformatf(
            "type %0d: A's return did not meet its own expired way", type_p));
      match_stream(model, type_p, 1'b1, scrubbed);
      check(kept.size() == scrubbed.size(), "the two streams differ in length");
      foreach (kept[i]) begin
        decision_t first;
        decision_t second;
        first = kept[i];
        second = scrubbed[i];
        first.tag = '0;
        second.tag = '0;
        check(first == second, $sformatf(
              "type %0d request %0d: decision %h with A's way kept, %h with it scrubbed",
              type_p,
              i,
              first,
              second
              ));
      end
    end
    $display("expired way cases done");
  endtask

  initial begin
    ldn_ref_model model;
    model = new(1, 8192, 1'b0, 1'b0);
    $display(
        "ldn_ref_selftest: wildcard table, bucket and retry arithmetic of the reference model");
    tcam_cases();
    expired_cases();
    hand_cases(model);
    ideal_cases();
    sweep_drains();
    sweep_reset_times(model);
    stream(model, TYPE_GCRA, MS, 1000, 1, 1'b0, 700);
    stream(model, TYPE_GCRA, MS, 1000, 10, 1'b1, 400);
    stream(model, TYPE_GCRA, 64'd3_333_333, 777, 50, 1'b0, 3000);
    stream(model, TYPE_TOKEN, MS, 1000, 1, 1'b0, 700);
    stream(model, TYPE_TOKEN, 64'd1_500_000, 300, 20, 1'b1, 3000);
    stream(model, TYPE_TOKEN, MS, 7, 7, 1'b0, 60000);
    stream(model, TYPE_TOKEN, HOUR, LIMIT_MAX, 1000, 1'b1, 50_000);
    stream(model, TYPE_GCRA, HOUR, LIMIT_MAX, 1000, 1'b0, 50_000);

    // Near the end of an hour window the drain is largest
    stream(model, TYPE_TOKEN, HOUR, 3_600_000, 1, 1'b0, 500_000, HOUR - 64'd15_000_000_000);
    stream(model, TYPE_GCRA, HOUR, 3_600_000, 2, 1'b0, 500_000, HOUR - 64'd15_000_000_000);

    // Bursts at one instant, on a grid mark and between marks
    burst_at_once(model, TYPE_GCRA, MS, 1000, 10, 64'd3_000_333);
    burst_at_once(model, TYPE_TOKEN, MS, 1000, 10, 64'd3_000_333);
    burst_at_once(model, TYPE_GCRA, HOUR, 7, 7, HOUR - 1);
    burst_at_once(model, TYPE_TOKEN, 64'd3_333_333, 3, 3, 64'd12_000_000);
    burst_at_once(model, TYPE_GCRA, MS, LIMIT_MAX, 65535, 64'd3_000_001);

    token_grid(model, HOUR, 3_600_000, HOUR - 64'd15_000_000_000, STREAM_CALLS / 2);
    token_grid(model, MS, 1000, 64'd7_000_000, STREAM_CALLS / 2);
    token_grid(model, MS, 3, 64'd7_000_000, 3000);
    token_grid(model, HOUR, 7, 64'd1_000, 300);
    token_grid(model, 64'd3_333_333, 777, 64'd12_345_678, STREAM_CALLS / 2);
    retry_cases();
    $display(
        "ideal forms: %0d calls, GCRA level %.6f to %.6f calls from exact, %0d GCRA calls conforming less than 2^-10 above B",
        model.ideal.calls, model.ideal.excess_min[1], model.ideal.excess_max[1],
        model.ideal.gcra_differing);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ldn_ref_selftest failed");
    $finish;
  end

endmodule
