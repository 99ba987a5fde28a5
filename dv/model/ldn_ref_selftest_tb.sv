// Bucket arithmetic of the reference model

module ldn_ref_selftest_tb;
  import ldn_ref_pkg::*;
  import ldn_tb_check_pkg::*;

  localparam longint unsigned MS = 64'd1_000_000;
  localparam longint unsigned HOUR = 64'd3_600_000_000_000;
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

  task automatic expect_drain(input string name, input int policy_type, input longint window,
                              input int limit, input longint elapsed, input longint low,
                              input longint high);
    longint drain_low;
    longint drain_high;
    bucket_drain(2'(policy_type), 42'(window), 24'(limit), 42'(elapsed), drain_low, drain_high);
    check(drain_low == low && drain_high == high, $sformatf(
          "%s: Dd %0d Du %0d, expected %0d and %0d", name, drain_low, drain_high, low, high));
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

  // Fixed-point drains bracket the real drain e x limit / W
  task automatic sweep_drains();
    int worst_gcra;
    worst_gcra = 0;
    for (int i = 0; i < 20000; i++) begin
      longint window;
      longint elapsed;
      int limit;
      int policy_type;
      longint drain_low;
      longint drain_high;
      logic [127:0] exact;
      logic [127:0] token_exact;
      window = longint'($urandom_range(3600, 1)) * MS;
      if (i % 4 == 0) window = MS + longint'($urandom_range(999_999));
      if (i % 4 == 1) window = HOUR - longint'($urandom_range(1000));
      limit = (i % 3 == 0) ? 24'hFF_FFFF : $urandom_range(24'hFF_FFFF, 1);
      if (i % 5 == 0) limit = $urandom_range(1000, 1);
      elapsed = longint'(64'({$urandom, $urandom}) % 64'(window));
      if (i % 7 == 0) elapsed = window - 1;
      policy_type = (i % 2 == 0) ? TYPE_TOKEN : TYPE_GCRA;
      bucket_drain(2'(policy_type), 42'(window), 24'(limit), 42'(elapsed), drain_low, drain_high);

      // Scale both sides by W to compare with e x limit exactly
      exact = 128'(elapsed) * 128'(limit) * 128'(BUCKET_ONE);
      token_exact = (128'(elapsed) * 128'(limit) / 128'(window)) * 128'(BUCKET_ONE);
      if (policy_type == TYPE_TOKEN) begin
        check(
            drain_low[9:0] == 0 && drain_high[9:0] == 0 && 128'(drain_low) <= token_exact
                  && 128'(drain_high) >= token_exact && drain_high - drain_low <= BUCKET_ONE,
            $sformatf(
            "token bucket W %0d limit %0d e %0d: Dd %0d Du %0d around %0d",
            window,
            limit,
            elapsed,
            drain_low,
            drain_high,
            token_exact
            ));
      end else begin
        check(128'(drain_low) * 128'(window) <= exact && 128'(drain_high) * 128'(window) >= exact,
              $sformatf(
              "GCRA W %0d limit %0d e %0d: Dd %0d Du %0d do not bracket the drain",
              window,
              limit,
              elapsed,
              drain_low,
              drain_high
              ));
        if (drain_high - drain_low > worst_gcra) worst_gcra = int'(drain_high - drain_low);
      end
    end
    $display("drain sweep: largest GCRA Du - Dd %0d units of 2^-10", worst_gcra);
    check(worst_gcra < 16, $sformatf("GCRA Du - Dd reached %0d units, 1/64 is 16", worst_gcra));
  endtask

  // Rate, shift and reset time against the exact U x W / limit
  task automatic sweep_reset_times();
    for (int i = 0; i < 20000; i++) begin
      longint window;
      longint elapsed;
      longint value;
      int limit;
      logic [32:0] rate;
      int shift;
      logic [47:0] reset_time;
      logic [127:0] exact_scaled;
      logic [127:0] seen_scaled;
      window = longint'($urandom_range(3600, 1)) * MS + longint'($urandom_range(999_999));
      if (window > HOUR) window = HOUR;
      limit = (i % 3 == 0) ? 24'hFF_FFFF : $urandom_range(24'hFF_FFFF, 1);
      if (i % 5 == 0) limit = $urandom_range(100, 1);
      elapsed = longint'(64'({$urandom, $urandom}) % 64'(window));
      value   = longint'(64'({$urandom, $urandom}) % 64'(2 * longint'(limit) * BUCKET_ONE));
      bucket_rate(42'(window), 24'(limit), rate, shift);
      check(rate > 33'(1 << 30) && rate <= 33'(64'd1 << 32) && shift + 10 >= 0 && shift + 10 <= 45,
            $sformatf("W %0d limit %0d: T %0d z %0d out of range", window, limit, rate, shift));
      reset_time   = bucket_reset_time(value, rate, shift, 42'(elapsed));

      // The full instant U x W / limit, scaled by limit x 2^10 to stay exact
      exact_scaled = 128'(value) * 128'(window);
      seen_scaled  = (128'(reset_time) + 128'(elapsed)) * 128'(limit) * 128'(BUCKET_ONE);
      if (reset_time != 0) begin
        check(
            seen_scaled >= exact_scaled && seen_scaled - exact_scaled
                  <= exact_scaled / (128'd1 << 30) + 128'(limit) * 128'(BUCKET_ONE),
            $sformatf(
            "W %0d limit %0d U %0d e %0d: reset time %0d off the exact instant",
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
    end
    $display("reset time sweep done");
  endtask

  // Cases worked by hand from the rules
  task automatic hand_cases(ldn_ref_model model);
    policy_fields_t fields;
    longint value;
    longint drain_low;
    longint drain_high;
    longint next;
    bit drained;
    bit denies;

    // A token every microsecond arrives no earlier than its instant
    expect_drain("token bucket W 1 ms limit 1000 e 999", TYPE_TOKEN, MS, 1000, 999, 0, 0);
    expect_drain("token bucket W 1 ms limit 1000 e 1000", TYPE_TOKEN, MS, 1000, 1000, 0, 1024);
    expect_drain("token bucket W 1 ms limit 1000 e 1001", TYPE_TOKEN, MS, 1000, 1001, 1024, 1024);
    expect_drain("GCRA W 1 ms limit 1000 e 500", TYPE_GCRA, MS, 1000, 500, 511, 513);
    expect_drain("GCRA W 1 ms limit 1000 e 1000", TYPE_GCRA, MS, 1000, 1000, 1023, 1025);
    expect_drain("GCRA W 1 ms limit 1000 e 10007", TYPE_GCRA, MS, 1000, 10007, 10247, 10248);
    expect_drain("token bucket W 3600 s limit 1 e 3599 s", TYPE_TOKEN, HOUR, 1,
                 HOUR - 1_000_000_000, 0, 0);

    // Rates at both ends of the ranges
    expect_rate("W 1 ms limit 1000", MS, 1000, 64'd2_097_152_000, 21);
    expect_rate("W 3600 s limit 1", HOUR, 1, 64'd3_515_625_000, -10);
    expect_rate("W 3600 s limit 2^24 - 1", HOUR, 24'hFF_FFFF, 64'd1_757_812_605, 13);
    expect_rate("W 1 ms limit 2^24 - 1", MS, 24'hFF_FFFF, 64'd2_048_000_123, 35);

    // Limit 1 per hour and B 1: a call at 3,599 s is full again 1 s later
    fields = bucket_policy(TYPE_TOKEN, HOUR, 1, 1);
    model.policies[1] = fields;
    model.bucket_compare(fields, 42'(HOUR - 1_000_000_000), 2, '0, 1, value, drain_low, drain_high,
                         drained, denies);
    check(!denies && drained, "limit 1 per hour: first call at 3,599 s denied or not drained");
    next = model.bucket_update(fields, 1'b1, drained, 1'b0, 1, value, drain_low, drain_high);
    check(next == 1024, $sformatf("limit 1 per hour: U %0d after the call, expected 1024", next));
    check(bucket_reset_time(
          next, model.rate_of(1), model.rate_shift_of(1), 42'(HOUR - 1_000_000_000)
          ) == 48'd1_000_000_000, "limit 1 per hour: reset time is not 1 s");
    check(bucket_remaining(fields.burst, next - drain_low) == 0,
          "limit 1 per hour: remaining after the call is not 0");

    // The same key at 3,600 s takes the refilled token in the next window
    model.bucket_compare(fields, 42'd0, 1, 35'(next), 1, value, drain_low, drain_high, drained,
                         denies);
    check(!denies && drained && value == 0, $sformatf(
          "limit 1 per hour: call at 3,600 s gave U %0d drained %0d denied %0d",
          value,
          drained,
          denies
          ));

    // Every row of the update table, GCRA W 1 ms limit 1000 B 10 at e 500 (Dd 511, Du 513)
    fields = bucket_policy(TYPE_GCRA, MS, 1000, 10, 1'b1);
    check(model.bucket_update(fields, 1'b1, 1'b1, 1'b0, 2, 0, 511, 513) == 513 + 2048,
          "allowed and drained: U is not Du + c");
    check(model.bucket_update(fields, 1'b1, 1'b0, 1'b0, 2, 3072, 511, 513) == 3072 + 2048,
          "allowed and not drained: U is not U + c");
    check(model.bucket_update(fields, 1'b0, 1'b1, 1'b0, 20, 0, 511, 513) == 513 + 10240,
          "denied, counted and drained: U is not Du + min(c, B)");
    check(model.bucket_update(fields, 1'b0, 1'b0, 1'b0, 3, 9728, 511, 513) == 513 + 10240,
          "denied, counted, not drained: U is not capped at Du + B");
    check(model.bucket_update(fields, 1'b0, 1'b0, 1'b0, 1, 2048, 511, 513) == 3072,
          "denied, counted, below the cap: U is not U + c");
    fields.count_denied = 1'b0;
    check(model.bucket_update(fields, 1'b0, 1'b1, 1'b1, 20, -1000, 511, 513) == 511,
          "denied in the previous frame, drained: U is not Dd");
    check(model.bucket_update(fields, 1'b0, 1'b1, 1'b0, 20, 300, 511, 513) == 300,
          "denied and drained in its own frame: U changed");
    check(model.bucket_update(fields, 1'b0, 1'b0, 1'b1, 1, 9000, 511, 513) == 9000,
          "denied, not drained, previous frame: U changed");

    // A way of the previous window is read less one window of drain
    model.bucket_compare(fields, 42'd500, 1, 35'(1000 * 1024 + 100), 1, value, drain_low,
                         drain_high, drained, denies);
    check(value == 100 && drained && !denies, $sformatf(
          "previous frame: U %0d drained %0d denied %0d, expected 100, 1 and 0",
          value,
          drained,
          denies
          ));

    // Cost above B is denied whatever the level
    model.bucket_compare(fields, 42'd500, 2, '0, 11, value, drain_low, drain_high, drained, denies);
    check(denies && drained, "cost 11 above B 10 on a drained bucket was not denied");

    // Whole calls left, and the full-again time of five calls at e 0
    check(bucket_remaining(24'd10, 3584) == 6, "remaining at level 3.5 of B 10 is not 6");
    check(bucket_remaining(24'd10, -100) == 10, "remaining below a drained level is not B");
    check(bucket_remaining(24'd10, 10241) == 0, "remaining above B is not 0");
    check(bucket_reset_time(5 * 1024, 33'd2_097_152_000, 21, 42'd0) == 48'd5000,
          "five GCRA calls at 1 per microsecond are not full after 5,000 ns");

    // Writes that answer SLVERR
    check(!policy_fields_valid(bucket_policy(TYPE_RESERVED, MS, 10, 5)), "type 3 accepted");
    check(!policy_fields_valid(bucket_policy(TYPE_GCRA, MS, 10, 0)), "B of 0 accepted");
    check(!policy_fields_valid(bucket_policy(TYPE_TOKEN, MS, 10, 11)), "B above limit accepted");
    check(policy_fields_valid(bucket_policy(TYPE_TOKEN, MS, 10, 10)), "B equal to limit refused");
    check(policy_fields_valid(bucket_policy(TYPE_SLIDING, MS, 10, 0)), "sliding with B 0 refused");
    check(!policy_fields_valid(bucket_policy(TYPE_GCRA, MS - 1, 10, 5)), "W below 1 ms accepted");
    $display("hand-worked cases done");
  endtask

  // The ideal forms reject what they must
  task automatic ideal_cases();
    ldn_bucket_ideal ideal;
    ldn_bucket_call call;
    string failure;
    ideal = new();
    call = new();
    call.key = "gcra";
    call.policy_type = TYPE_GCRA;
    call.window = 42'(MS);
    call.limit = 24'd1000;
    call.burst = 24'd1;
    call.cost = 1;
    call.generation = 0;

    // GCRA with B 1 admits one call per microsecond
    call.since_anchor = 64'd10_000;
    call.level = 0;
    failure = ideal.judge(call, 1'b1, 32'd1);
    check(failure == "", $sformatf("first GCRA call rejected: %s", failure));
    call.since_anchor = 64'd10_500;
    call.level = 512;
    failure = ideal.judge(call, 1'b1, 32'd2);
    check(failure != "", "GCRA call 500 ns after the last one admitted without a failure");
    $display("expected ideal failure: %s", failure);

    // The fixed-point level may not fall below the ideal level or exceed it by 1/64
    call.key = "gcra level";
    call.since_anchor = 64'd20_000;
    call.level = 0;
    void'(ideal.judge(call, 1'b1, 32'd3));
    call.since_anchor = 64'd20_250;
    call.level = 760;
    failure = ideal.judge(call, 1'b0, 32'd4);
    check(failure != "", "fixed level 760 below the ideal 768 passed");
    call.key = "gcra level 2";
    call.since_anchor = 64'd30_000;
    call.level = 0;
    void'(ideal.judge(call, 1'b1, 32'd6));
    call.since_anchor = 64'd30_250;
    call.level = 768 + 16;
    failure = ideal.judge(call, 1'b0, 32'd7);
    check(failure != "", "fixed level 1/64 above the ideal passed");
    call.key = "gcra level 3";
    call.since_anchor = 64'd40_000;
    call.level = 0;
    void'(ideal.judge(call, 1'b1, 32'd8));
    call.since_anchor = 64'd40_250;
    call.level = 768 + 15;
    failure = ideal.judge(call, 1'b0, 32'd9);
    check(failure == "", $sformatf("fixed level 15/1024 above the ideal failed: %s", failure));

    // A token bucket token taken before its grid instant
    call = new();
    call.key = "token";
    call.policy_type = TYPE_TOKEN;
    call.window = 42'(MS);
    call.limit = 24'd1000;
    call.burst = 24'd1;
    call.cost = 1;
    call.generation = 0;
    call.since_anchor = 64'd5_000;
    call.level = 0;
    void'(ideal.judge(call, 1'b1, 32'd10));
    call.since_anchor = 64'd5_999;
    call.level = 0;
    failure = ideal.judge(call, 1'b1, 32'd11);
    check(failure != "", "token taken 1 ns before its instant passed");
    call.key = "token 2";
    call.since_anchor = 64'd7_000;
    void'(ideal.judge(call, 1'b1, 32'd12));
    call.since_anchor = 64'd8_000;
    call.level = 0;
    failure = ideal.judge(call, 1'b1, 32'd13);
    check(failure == "", $sformatf("token taken at its instant failed: %s", failure));

    // A restart of the policy empties the ideal bucket
    call.generation = 1;
    call.since_anchor = 64'd10;
    failure = ideal.judge(call, 1'b1, 32'd14);
    check(failure == "", $sformatf("call after a restart failed: %s", failure));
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
    void'(model.cls_write(2'd3, 12'd0, entry));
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
    string kind;
    one_policy(model, bucket_policy(policy_type, window, limit, burst, count_denied));
    t = start;
    admitted = 0;
    failures = 0;
    for (int i = 0; i < STREAM_CALLS; i++) begin
      t = t + 64'($urandom_range(2 * spacing));
      if ($urandom_range(999) == 0 && window < 100 * MS) t = t + 64'(window);
      if (hot_call(model, t, $urandom_range(3, 1), i, failures)) admitted++;
    end
    kind = "token bucket";
    if (policy_type == TYPE_GCRA) kind = "GCRA";
    $display(
        "stream %s W %0d limit %0d B %0d count_denied %0d: %0d of %0d admitted, %0d ideal failures",
        kind, window, limit, burst, count_denied, admitted, STREAM_CALLS, failures);
    check(failures == 0 && admitted != 0 && admitted != STREAM_CALLS && model.bucket_overflows == 0,
          "stream judged by the ideal forms failed");
  endtask

  // With B 1, take each token just after its instant and try again just before the next one.
  // The first call also restarts the windows when it is four windows past the anchor, so the
  // grid starts there. A token may come up to lateness ns after its instant.
  task automatic token_grid(ldn_ref_model model, input longint window, input int limit,
                            input logic [63:0] first, input int lateness);
    longint unsigned taken;
    longint unsigned early;
    longint unsigned failures;
    logic [63:0] interval;
    one_policy(model, bucket_policy(TYPE_TOKEN, window, limit, 1));
    interval = 64'(window) / 64'(limit);
    failures = 0;
    void'(hot_call(model, first, 1, 0, failures));
    taken = 0;
    early = 0;
    for (int i = 1; i <= STREAM_CALLS / 2; i++) begin
      logic [63:0] slot;
      slot = first + 64'(i) * interval;
      if (hot_call(model, slot + 64'(lateness + $urandom_range(100)), 1, 2 * i, failures)) taken++;
      if (hot_call(model, slot + interval - 64'($urandom_range(100, 1)), 1, 2 * i + 1, failures))
        early++;
    end
    $display(
        "token grid W %0d limit %0d: %0d tokens taken after their instant, %0d before, %0d ideal failures",
        window, limit, taken, early, failures);
    check(failures == 0 && early == 0 && taken == STREAM_CALLS / 2,
          "token grid judged by the ideal forms failed");
  endtask

  initial begin
    ldn_ref_model model;
    model = new(1, 8192, 1'b0, 1'b0);
    $display("ldn_ref_selftest: bucket arithmetic of the reference model");
    hand_cases(model);
    ideal_cases();
    sweep_drains();
    sweep_reset_times();
    stream(model, TYPE_GCRA, MS, 1000, 1, 1'b0, 700);
    stream(model, TYPE_GCRA, MS, 1000, 10, 1'b1, 400);
    stream(model, TYPE_GCRA, 64'd3_333_333, 777, 50, 1'b0, 3000);
    stream(model, TYPE_TOKEN, MS, 1000, 1, 1'b0, 700);
    stream(model, TYPE_TOKEN, 64'd1_500_000, 300, 20, 1'b1, 3000);
    stream(model, TYPE_TOKEN, MS, 7, 7, 1'b0, 60000);

    // Late in an hour window the reciprocal's error is largest, so an early token would show
    stream(model, TYPE_TOKEN, HOUR, 3_600_000, 1, 1'b0, 500_000, HOUR - 15_000_000_000);
    stream(model, TYPE_GCRA, HOUR, 3_600_000, 2, 1'b0, 500_000, HOUR - 15_000_000_000);
    token_grid(model, HOUR, 3_600_000, HOUR - 15_000_000_000, 1500);
    token_grid(model, MS, 1000, 64'd7_000_000, 10);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ldn_ref_selftest failed");
    $finish;
  end

endmodule
