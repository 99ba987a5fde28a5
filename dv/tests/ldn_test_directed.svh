// Directed decision tests

class ldn_test_directed extends ldn_test_base;

  function new(ldn_env env);
    super.new(env);
  endfunction

  // One profile, one policy, a few requests
  task test_smoke();
    logic [127:0] key;
    key = env.random_digest();
    env.bring_up();
    env.program_policy(1, 5, 3, MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 1, TEMPLATE_DIGEST));
    env.enable(1'b1);

    env.note("eight calls of one key and one call on the default entry");
    send_burst(key, TENANT_A, ROUTE_A, METHOD_GET, 8, START_TS, 1000);
    env.send(env.random_digest(), TENANT_B, ROUTE_B, METHOD_POST, 16'd1, START_TS + 10000);
    env.drain();

    env.counter_request(key, TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    if (model.stats_present) env.stats_request(1, 1'b0);
    env.check_events();
    env.check_time();
    expect_hits(COVER_MARK, "soft mark");
    expect_hits(COVER_DENY, "denial");
    expect_hits(COVER_NO_TIER, "request with no tier");
    if (model.events_present) expect_hits(COVER_RECORD, "exhaustion record");
  endtask

  // Three policies of different W, common setup
  task setup_three_policies(input longint unsigned window1, input int limit1,
                            input longint unsigned window2, input int limit2,
                            input longint unsigned window3, input int limit3,
                            input bit cost_per_call = 1'b1);
    env.bring_up();
    env.program_policy(1, limit1, limit1, window1);
    env.program_policy(2, limit2, limit2, window2);
    env.program_policy(3, limit3, limit3, window3);
    env.place_profile(
        TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(
        tiers_mask(3'b111), 1, TEMPLATE_DIGEST, 2, TEMPLATE_TENANT, 3, TEMPLATE_ROUTE, cost_per_call
        ));
    env.enable(1'b1);
  endtask

  // Timestamps exactly on window boundaries, back to back
  task test_window_boundary();
    logic [127:0] key0;
    logic [127:0] key1;
    logic [63:0] t;
    longint unsigned windows[3];
    windows = '{MS, 64'd1_234_567, 64'd7_000_000};
    key0 = env.random_digest();
    key1 = env.random_digest();
    setup_three_policies(windows[0], 6, windows[1], 9, windows[2], 40);

    env.note("anchor every policy with a first request");
    env.send(key0, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, START_TS);
    env.drain();

    t = START_TS;
    for (int round = 0; round < 12; round++) begin
      int policy;
      logic [63:0] boundary;
      policy   = round % 3 + 1;
      boundary = window_start(policy, t + windows[policy-1] / 2) + windows[policy-1];
      env.note($sformatf("policy %0d boundary at %0d", policy, boundary));
      for (int i = 3; i > 0; i--)
      env.send(key0, TENANT_A, ROUTE_A, METHOD_GET, 16'd1,
               boundary - 64'(i) * windows[policy-1] / 4);
      env.send(key1, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, boundary - 1);
      env.send(key0, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, boundary - 1);
      env.send(key0, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, boundary);
      env.send(key1, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, boundary);
      env.send(key0, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, boundary);
      env.send(key0, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, boundary + 1);
      t = boundary + 1;
    end
    env.drain();
    env.counter_request(key0, TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.counter_request(key1, TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.check_events();
    expect_hits(COVER_BOUNDARY, "timestamp on a boundary");
    expect_hits(COVER_ROLL_ONE, "roll into the next window");
    expect_hits(COVER_STRADDLE, "boundary pair in flight");
  endtask

  // Gaps of two, three, four and more windows
  task test_window_gap();
    logic [127:0] key0;
    logic [127:0] key1;
    logic [63:0] t;
    longint unsigned gaps[$];
    key0 = env.random_digest();
    key1 = env.random_digest();
    watch_gate();
    setup_three_policies(MS, 5, 64'd2_500_000, 50, 64'd3_600_000_000_000, 1000);
    gaps = '{
        64'd500_000,
        64'd2_000_000,
        64'd2_000_001,
        64'd2_999_999,
        64'd4_000_000,
        64'd5_000_017,
        64'd5_000_000,
        64'd7_500_000,
        64'd10_000_000,
        64'd7_200_000_000_000,
        64'd1_000_000,
        64'd3_600_000_000_000,
        64'd3_000_000
    };
    t = START_TS;
    foreach (gaps[i]) begin
      env.note($sformatf("gap of %0d ns", gaps[i]));
      for (int call = 0; call < 3; call++)
      env.send(key0, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t + 64'(call));
      env.send(key1, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t + 3);
      for (int call = 0; call < 4; call++)
      env.send(key0, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t + 64'(call) * 200_000 + 5);
      t = t + gaps[i];
    end
    env.drain();
    env.counter_request(key0, TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.check_time();
    for (int policy = 1; policy <= 3; policy++) env.policy_read(policy);
    env.check_events();
    gate_summary();
    expect_exact_latency();
    expect_hits(COVER_ROLL_STALE, "roll over two or more windows");
    expect_hits(COVER_RESTART, "restart after four windows");
    expect_hits(COVER_GATE_RESTART, "gate beat that restarts");
  endtask

  // Restart after the current window moved on from the last swept one
  task test_restart_label();
    logic [127:0] key;
    logic [ 63:0] t;
    longint accepted;
    key = env.random_digest();
    env.bring_up();
    env.program_policy(1, 3, 3, MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 1, TEMPLATE_DIGEST));
    env.enable(1'b1);

    env.note("settle in window 0 of policy 1");
    t = START_TS;
    send_burst(key, TENANT_A, ROUTE_A, METHOD_GET, 3, t, 1000);
    env.drain();
    env.wait_cycles(10000);

    env.note("step into window 1, then at once five windows on");
    env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t + MS + 10);
    send_burst(key, TENANT_A, ROUTE_A, METHOD_GET, 6, t + 5 * MS + 500, 1);
    env.drain();
    env.counter_request(key, TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.policy_read(1);
    env.check_events();

    env.note("one window on from the restart");
    send_burst(key, TENANT_A, ROUTE_A, METHOD_GET, 6, t + 6 * MS + 600, 1);
    env.drain();
    env.counter_request(key, TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.check_events();

    env.note("counter read and policy read in the pass of a restarting gate beat");
    env.wait_cycles(10000);
    accepted = env.sb.total_accepts;
    env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t + 12 * MS);
    send_burst(key, TENANT_A, ROUTE_A, METHOD_GET, 3, t + 12 * MS, 1);
    env.wait_cycles(50);
    env.sb.check(env.sb.total_accepts == accepted + 1 && !env.req.idle(),
                 "the gate beat was not taken alone");
    env.counter_request(key, TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.policy_read(1);
    env.drain();
    env.counter_request(key, TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    expect_hits(COVER_RESTART, "restart");
  endtask

  // A step of 1 ms makes a gate beat, and its pass holds the beats behind it
  task test_time_gate();
    logic [127:0] key;
    logic [63:0] t;
    logic [63:0] done;
    logic [31:0] status;
    logic [31:0] tag;
    logic [31:0] behind;
    int waited;
    key = env.random_digest();
    watch_gate();
    env.bring_up();
    env.program_policy(1, 1000, 1000, MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 1, TEMPLATE_DIGEST));
    env.enable(1'b1);

    env.note("full-rate traffic, then a timestamp 1 ms ahead");
    send_burst(key, TENANT_A, ROUTE_A, METHOD_GET, 200, START_TS, 10);
    env.drain();
    wait_pass_end();
    send_burst(key, TENANT_A, ROUTE_A, METHOD_GET, 200, START_TS + 2000, 10);
    t   = START_TS + 2000 + 199 * 10 + MS;
    tag = env.next_tag;
    env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t);
    beat_wait(tag, waited);
    env.sb.check(waited == 0, $sformatf("gate beat waited %0d cycles at the port", waited));
    behind = env.next_tag;
    send_burst(key, TENANT_A, ROUTE_A, METHOD_GET, 200, t + 10, 10);
    env.wait_cycles(100);
    env.read(REG_STATUS, status);
    env.sb.check(status[STATUS_GATE_PASS_BIT], "STATUS shows no pass after the gate beat");
    env.drain();
    env.sb.check(accepted_at.exists(tag) && accepted_at.exists(behind)
                 && accepted_at[behind] - accepted_at[tag] == GATE_HOLD + 1, $sformatf(
                 "beat behind the gate beat after a 1 ms step accepted %0d cycles after it, expected %0d",
                 accepted_at[behind] - accepted_at[tag],
                 GATE_HOLD + 1
                 ));
    env.read64(REG_TDONE_LO, done);
    env.sb.check(done >= t, $sformatf("TDONE %0d below the gate beat's timestamp %0d", done, t));

    // T_done equals now once every pass begun before has ended
    env.note("a beat 1 ns short of T_done + 1 ms passes, one at it holds the beat behind");
    quiet_pass();
    env.read64(REG_TDONE_LO, done);
    env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, done + MS - 1);
    tag = env.next_tag;
    env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, done + MS - 1);
    beat_wait(tag, waited);
    env.sb.check(waited == 0, $sformatf(
                 "beat behind one below T_done + 1 ms held %0d cycles", waited));
    quiet_pass();
    env.read64(REG_TDONE_LO, done);
    env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, done + MS);
    tag = env.next_tag;
    env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, done + MS);
    beat_wait(tag, waited);
    env.sb.check(waited == GATE_HOLD, $sformatf(
                 "beat behind one at T_done + 1 ms held %0d cycles, expected %0d", waited, GATE_HOLD));
    env.drain();
    gate_summary(3);
    expect_exact_latency();
    env.check_time();
  endtask

  // Timestamps below now are counted at now and flagged
  task test_late_timestamp();
    logic [127:0] keys[4];
    logic [ 63:0] t;
    foreach (keys[i]) keys[i] = env.random_digest();
    env.bring_up();
    env.program_policy(1, 8, 6, MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 1, TEMPLATE_DIGEST));
    env.enable(1'b1);

    t = START_TS;
    env.send(keys[0], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t);
    env.send(keys[0], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t + 100);
    env.send(keys[0], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t + 50);
    env.send(keys[1], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t - 2 * MS);
    env.send(keys[1], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, 0);

    env.note("random timestamps, a third of them late");
    for (int i = 0; i < 600; i++) begin
      if ($urandom_range(2) == 0) t = t - $urandom_range(300_000);
      else t = t + $urandom_range(200_000);
      env.send(keys[$urandom_range(3)], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t);
    end
    env.drain();
    env.check_time();
    foreach (keys[i]) env.counter_request(keys[i], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.check_events();
    expect_hits(COVER_LATE, "late timestamp");
  endtask

  // A policy rewritten while its requests are in flight
  task test_policy_rewrite();
    logic [127:0] keys[4];
    foreach (keys[i]) keys[i] = env.random_digest();
    env.bring_up();
    env.program_policy(1, 40, 30, MS);
    env.program_policy(2, 200, 150, 2 * MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(
                      tiers_mask(3'b011), 1, TEMPLATE_DIGEST, 2, TEMPLATE_TENANT));
    env.enable(1'b1);
    env.req.gap_percent = 20;

    for (int i = 0; i < 4000; i++) begin
      env.send(keys[$urandom_range(3)], TENANT_A, ROUTE_A, METHOD_GET, 16'd1,
               START_TS + 64'(i) * 2000);
    end
    env.wait_cycles(300);
    env.note("same W, lower limit");
    env.program_policy(1, 20, 10, MS);
    env.wait_cycles(200);
    env.note("new W restarts the windows");
    env.program_policy(1, 40, 30, 64'd1_500_000);
    env.wait_cycles(200);
    env.note("tenant policy counts denied calls");
    env.program_policy(2, 50, 50, 2 * MS, ACTION_ALLOW, 1'b1);
    env.wait_cycles(200);
    env.note("profile gains the route tier");
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(
                      tiers_mask(3'b111), 1, TEMPLATE_DIGEST, 2, TEMPLATE_TENANT, 3, TEMPLATE_ROUTE
                      ));
    env.wait_cycles(100);
    env.program_policy(3, 5, 2, MS, ACTION_DENY);
    env.drain();
    env.sb.check(env.sb.in_flight_at_table_write_max > 0, "no table write met requests in flight");
    env.note(
        $sformatf(
        "up to %0d decisions were in flight at a table write", env.sb.in_flight_at_table_write_max
        ));
    foreach (keys[i]) env.counter_request(keys[i], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    for (int policy = 1; policy <= 3; policy++) env.policy_read(policy);
    if (model.stats_present) env.stats_request(1, 1'b0);
    env.check_events();
  endtask

  // A set full of live keys under every overflow action
  task test_set_full();
    logic [127:0] keys[$];
    logic [ 63:0] t;
    env.bring_up();
    find_set_keys(0, 5, TENANT_A, ROUTE_A, METHOD_GET, keys);
    env.program_policy(1, 100, 100, MS, ACTION_ALLOW);
    env.program_policy(2, 100, 100, MS, ACTION_DENY);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 1, TEMPLATE_DIGEST));
    env.place_profile(TENANT_B, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 2, TEMPLATE_DIGEST));
    env.enable(1'b1);

    for (int pass = 0; pass < 2; pass++) begin
      t = START_TS + 64'(pass) * MS;
      env.req.gap_percent = pass == 0 ? 0 : 50;
      env.note($sformatf("pass %0d: four keys fill the set, the fifth overflows", pass));
      for (int i = 0; i < 4; i++) env.send(keys[i], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t);
      for (int action = 0; action < 4; action++) begin
        t = t + 10;
        env.send(keys[4], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t + 1);
        env.send(keys[4], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t + 2);
        env.send(keys[0], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t + 3);
        env.send(keys[1], TENANT_B, ROUTE_A, METHOD_GET, 16'd1, t + 4);
        env.drain();
        env.program_policy(1, 100, 100, MS, (action + 1) % 4);
      end
    end

    env.note("two windows on, the stale ways are free again");
    t = START_TS + 3 * MS;
    env.req.gap_percent = 0;
    env.send(keys[4], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t);
    env.send(keys[0], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t);
    env.send(keys[1], TENANT_B, ROUTE_A, METHOD_GET, 16'd1, t + 1);
    env.send(keys[1], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t + 2);
    env.drain();
    for (int i = 0; i < 5; i++) env.counter_request(keys[i], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    if (model.stats_present) begin
      env.stats_request(1, 1'b0);
      env.stats_request(2, 1'b0);
    end
    env.check_events();
    expect_hits(COVER_FULL_ALLOW, "full set under allow");
    expect_hits(COVER_FULL_MARK, "full set under mark");
    expect_hits(COVER_FULL_DENY, "full set under deny");
    expect_hits(COVER_ALLOCATE_STALE, "allocation of a stale way");
  endtask

  // Costs above the limit, and a second key sharing the row
  task test_cost_above_limit();
    logic [127:0] keys[$];
    logic [ 63:0] t;
    env.bring_up();
    find_set_keys(0, 2, TENANT_A, ROUTE_A, METHOD_GET, keys);
    env.program_policy(1, 100, 100, MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(
                      3'b001, 1, TEMPLATE_DIGEST, 0, 0, 0, 0, 1'b0));
    env.enable(1'b1);

    t = START_TS;
    env.note("cost 101 alternating with a second key at cost 50");
    for (int i = 0; i < 6; i++) begin
      env.send(keys[0], TENANT_A, ROUTE_A, METHOD_GET, 16'd101, t + 64'(i));
      env.send(keys[1], TENANT_A, ROUTE_A, METHOD_GET, 16'd50, t + 64'(i));
    end
    env.send(keys[0], TENANT_A, ROUTE_A, METHOD_GET, 16'd100, t + 10);
    env.send(keys[0], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t + 11);
    env.send(keys[0], TENANT_A, ROUTE_A, METHOD_GET, 16'd0, t + 12);
    env.send(keys[0], TENANT_A, ROUTE_A, METHOD_GET, 16'hFFFF, t + 13);
    env.drain();
    for (int i = 0; i < 2; i++) env.counter_request(keys[i], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.check_events();
    expect_hits(COVER_COST_ABOVE_LIMIT, "cost above the limit");
    expect_hits(COVER_SHARED_ROW, "second key in the row");
  endtask

  // One hot key at full rate across many boundaries
  task test_hot_key_straddle();
    logic [127:0] key;
    longint unsigned step;
    key = env.random_digest();
    env.bring_up();
    env.program_policy(1, 3000, 2500, 64'd1_048_573);
    env.program_policy(2, 9000, 8000, 64'd1_000_003);
    env.program_policy(3, 20000, 20000, 64'd2_500_001);
    env.place_profile(
        TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(
        tiers_mask(3'b111), 1, TEMPLATE_DIGEST, 2, TEMPLATE_TENANT, 3, TEMPLATE_ROUTE, 1'b0));
    env.enable(1'b1);
    step = 1498;
    for (int pass = 0; pass < 2; pass++) begin
      env.note($sformatf("pass %0d, %s", pass, pass == 0 ? "back to back" : "with gaps"));
      env.req.gap_percent = pass == 0 ? 0 : 40;
      for (int i = 0; i < 3000; i++) begin
        env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'($urandom_range(1, 7)),
                 START_TS + 64'(pass * 3000 + i) * step);
      end
      env.drain();
    end
    env.counter_request(key, TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.check_events();
    expect_hits(COVER_STRADDLE, "same-key pair straddling a boundary in flight");
    expect_hits(COVER_KEY_HAZARD, "same key in flight");
  endtask

  // Keys that share a row, interleaved back to back
  task test_shared_row();
    logic [127:0] keys[$];
    env.bring_up();
    find_set_keys(0, 3, TENANT_A, ROUTE_A, METHOD_GET, keys);
    env.program_policy(1, 50, 40, MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 1, TEMPLATE_DIGEST));
    env.enable(1'b1);
    for (int pass = 0; pass < 2; pass++) begin
      env.req.gap_percent = pass == 0 ? 0 : 60;
      for (int i = 0; i < 800; i++) begin
        env.send(keys[$urandom_range(2)], TENANT_A, ROUTE_A, METHOD_GET, 16'd1,
                 START_TS + 64'(pass * 800 + i) * 5000);
      end
      env.drain();
    end
    for (int i = 0; i < 3; i++) env.counter_request(keys[i], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.check_events();
    expect_hits(COVER_ROW_HAZARD, "another key of the row in flight");
    expect_hits(COVER_SHARED_ROW, "allocation beside a live key");
  endtask

  // Denied calls counted, or not, per policy
  task test_count_denied();
    logic [127:0] keys[2];
    foreach (keys[i]) keys[i] = env.random_digest();
    env.bring_up();
    env.program_policy(1, 100, 100, MS, ACTION_ALLOW, 1'b1);
    env.program_policy(2, 10, 10, MS, ACTION_ALLOW, 1'b0);
    env.program_policy(3, 10, 10, MS, ACTION_ALLOW, 1'b1);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(
                      tiers_mask(3'b011), 1, TEMPLATE_DIGEST, 2, TEMPLATE_TENANT));
    env.place_profile(TENANT_B, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 3, TEMPLATE_DIGEST));
    env.enable(1'b1);
    for (int window = 0; window < 3; window++) begin
      for (int i = 0; i < 30; i++) begin
        env.send(keys[0], TENANT_A, ROUTE_A, METHOD_GET, 16'd1,
                 START_TS + 64'(window) * MS + 64'(i) * 10_000);
        env.send(keys[1], TENANT_B, ROUTE_A, METHOD_GET, 16'd1,
                 START_TS + 64'(window) * MS + 64'(i) * 10_000 + 1);
      end
      env.drain();
      env.counter_request(keys[0], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
      env.counter_request(keys[1], TENANT_B, ROUTE_A, METHOD_GET, 1'b0);
    end
    env.check_events();
    expect_hits(COVER_COUNT_DENIED, "denied call counted");
  endtask

  // Counts saturate at 2^24 - 1
  task test_saturation();
    logic [127:0] keys[2];
    foreach (keys[i]) keys[i] = env.random_digest();
    env.bring_up();
    env.program_policy(1, 24'hFF_FFFF, 24'hFF_FFFF, MS, ACTION_ALLOW, 1'b1);
    env.program_policy(2, 24'hFF_FFFF, 24'hFF_0000, MS, ACTION_ALLOW, 1'b0);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(
                      3'b001, 1, TEMPLATE_DIGEST, 0, 0, 0, 0, 1'b0));
    env.place_profile(TENANT_B, ROUTE_A, METHOD_GET, env.make_profile(
                      3'b001, 2, TEMPLATE_DIGEST, 0, 0, 0, 0, 1'b0));
    env.enable(1'b1);
    for (int window = 0; window < 3; window++) begin
      for (int i = 0; i < 300; i++) begin
        env.send(keys[0], TENANT_A, ROUTE_A, METHOD_GET, 16'hFFFF,
                 START_TS + 64'(window) * MS + 64'(i) * 100);
        env.send(keys[1], TENANT_B, ROUTE_A, METHOD_GET, 16'hFFFF,
                 START_TS + 64'(window) * MS + 64'(i) * 100 + 1);
      end
      env.drain();
      env.counter_request(keys[0], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
      env.counter_request(keys[1], TENANT_B, ROUTE_A, METHOD_GET, 1'b0);
    end
    env.check_events();
    expect_hits(COVER_SATURATE, "saturated count");
  endtask

  // Soft marking below the limit
  task test_soft_mark();
    logic [127:0] keys[3];
    foreach (keys[i]) keys[i] = env.random_digest();
    env.bring_up();
    env.program_policy(1, 10, 3, MS);
    env.program_policy(2, 100, 5, MS);
    env.program_policy(3, 100, 0, MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(
                      tiers_mask(3'b011), 1, TEMPLATE_DIGEST, 2, TEMPLATE_TENANT));
    env.place_profile(TENANT_B, ROUTE_A, METHOD_GET, env.make_profile(
                      3'b001, 3, TEMPLATE_DIGEST, 0, 0, 0, 0, 1'b0));
    env.enable(1'b1);
    for (int i = 0; i < 15; i++) begin
      env.send(keys[i%3], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, START_TS + 64'(i) * 1000);
    end
    env.send(keys[0], TENANT_B, ROUTE_A, METHOD_GET, 16'd0, START_TS + 20000);
    env.send(keys[0], TENANT_B, ROUTE_A, METHOD_GET, 16'd1, START_TS + 20001);
    env.send(keys[0], TENANT_B, ROUTE_A, METHOD_GET, 16'd0, START_TS + 20002);
    env.drain();
    if (model.stats_present) env.stats_request(2, 1'b0);
    env.check_events();
    expect_hits(COVER_SOFT_MARK, "soft mark");
  endtask

endclass
