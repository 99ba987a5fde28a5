// Retry-after corners

class ldn_test_retry_corners extends ldn_test_retry;

  // Largest wait whose decoded value a timestamp can still reach: 2047 x 2^53
  localparam longint unsigned LATE_TOP = 64'hFFE0_0000_0000_0000;
  localparam longint unsigned COARSE_WRAP = 64'h0000_4000_0000_0000;

  function new(ldn_env env);
    super.new(env);
  endfunction

  // Limit 5 filled at a jump, then calls of cost 5 at the given timestamps. Each waits 2W after
  // ts_eff (h -5, d 5, a 5, lane above W), so ts + v is ts_eff + 2 ms.
  task jump_calls(input longint unsigned jump, input longint unsigned stamps[$],
                  input int fields[$], input string what, output int key);
    retry_call_t calls[$];
    bucket_bring_up();
    env.program_policy(1, 5, 5, MS);
    place_single(retry_tenant(1), 1);
    key = retry_key(retry_tenant(1));
    env.enable(1'b1);
    anchor();

    env.note($sformatf("jump to %0d, then %0d calls of cost 5", jump, stamps.size()));
    calls.push_back('{key, jump, 5, ALLOW, 0});
    foreach (stamps[i]) calls.push_back('{key, stamps[i], 5, DENY, fields[i]});
    run_retry(calls, what, 64'd0);
  endtask

  // Late calls whose v is given, from ts = top - v after a jump to top - 2 ms
  task late_calls(input longint unsigned top, input longint unsigned values[$], input int fields[$],
                  input string what, output int key);
    longint unsigned stamps[$];
    foreach (values[i]) stamps.push_back(top - values[i]);
    jump_calls(top - 2 * MS, stamps, fields, what, key);
  endtask

  // Field steps far above 2^11 and the largest value that a replay can reach
  task test_retry_late_limits();
    longint unsigned values[$];
    int fields[$];
    retry_call_t calls[$];
    int key;

    // Expected fields worked by hand from the encoding: carries at 2^21 - 1, 2^32 - 1, rounding
    // up of 2^48 + 2^38 + 1 to 1026 x 2^38, 2^63, and 2047 x 2^53 exactly
    values = '{
        64'd2_097_151,
        64'd2_097_153,
        64'd4_294_967_295,
        64'd4_294_967_297,
        64'd281_749_854_617_601,
        64'h8000_0000_0000_0000,
        LATE_TOP
    };
    fields = '{16'h3000, 16'h3001, 16'h5C00, 16'h5C01, 16'h9C02, 16'hD800, 16'hDBFF};
    late_calls(LATE_TOP, values, fields, "late calls up to 2047 x 2^53", key);

    // One ns before ts 0 plus the largest wait the call is still in window A + 1 at e = W - 1
    // (h 0, d 5, a 5, wait W - e = 1), and at it window A + 2 starts
    env.note("the call of ts 0 presented again at its wait and one ns before");
    calls.push_back('{key, LATE_TOP - 1, 5, DENY, 16'h0001});
    calls.push_back('{key, LATE_TOP, 5, ALLOW, 0});
    run_retry(calls, "replay of the largest wait", 64'd0);
    env.check_events();
  endtask

  // A wait of 2047 x 2^53 + 1 from ts 0 rounds up to 2^64 (0xDC00), which passes 2^64 - 1
  task test_retry_late_overflow();
    longint unsigned values[$];
    int fields[$];
    int key;
    values = '{LATE_TOP + 1};
    fields = '{NO_TIME};
    late_calls(LATE_TOP + 1, values, fields, "late call beyond the reach of a timestamp", key);
    env.check_events();
  endtask

  // Calls whose ts plus decoded field is exactly 2^64 - 1, and one more
  task test_retry_late_sum();
    longint unsigned values[$];
    longint unsigned stamps[$];
    longint unsigned jump;
    int fields[$];
    int key;

    // ts + v = 2^64 - 2^53 + 1. v = 2^63 + 2 rounds up to 1025 x 2^53 (0xD801), which reaches
    // 2^64 - 1 from ts 2^63 - 2^53 - 1. From 1 ns later v = 2^63 + 1 has the same code and reaches
    // 2^64, so 2^64 - 1 - ts rounds down to 0xD800.
    values = '{64'h8000_0000_0000_0002, 64'h8000_0000_0000_0001};
    fields = '{16'hD801, NO_TIME};
    late_calls(LATE_TOP + 1, values, fields, "sums 2^64 - 1 and 2^64 with 0xD801", key);
    env.check_events();

    // Jump to 2^64 - 2,000,897. The call at e 0 waits 2 ms, worth 2,000,896 (0x2FA2), to 2^64 - 1.
    // At e 1 the wait is 1,999,999 with the same code, to 2^64. Late from ts 0, v = 2^64 - 897
    // rounds up to 2^64 (0xDC00).
    jump   = 64'hFFFF_FFFF_FFFF_FFFF - 64'd2_000_896;
    stamps = '{jump, jump + 1, 0};
    fields = '{16'h2FA2, NO_TIME, NO_TIME};
    jump_calls(jump, stamps, fields, "sums 2^64 - 1 and 2^64 with 0x2FA2", key);
    env.check_events();
  endtask

  // Waits worth 2^64 and above, and a small wait that ends past 2^64 - 1
  task test_retry_late_beyond();
    longint unsigned stamps[$];
    longint unsigned jump;
    int fields[$];
    int key;

    // Jump to 2^64 - 1,500,000, whose second window ends 500,000 ns past 2^64. On time the wait
    // is 2 ms (0x2FA2). From ts 0, v = 2^64 + 500,000 rounds up to 1025 x 2^54 (0xDC01), and
    // from ts 2^53 it rounds up to 2^64 (0xDC00). Every one passes 2^64 - 1.
    jump   = 64'hFFFF_FFFF_FFFF_FFFF - 64'd1_499_999;
    stamps = '{jump, 0, 64'h0020_0000_0000_0000};
    fields = '{NO_TIME, NO_TIME, NO_TIME};
    jump_calls(jump, stamps, fields, "waits past 2^64", key);
    env.check_events();
  endtask

  // Sliding windows: exact lanes, the widest product, limit 0, and h against prev
  task test_retry_sliding_edges();
    retry_call_t calls[$];
    longint unsigned window_exact;
    int p0, q0, r0, k0;
    env.sb.check(env.num_tiers == 3, $sformatf(
                 "retry_sliding_edges needs three tiers, the build has %0d", env.num_tiers));
    if (env.num_tiers != 3) return;
    window_exact = 64'd1 << 41;
    bucket_bring_up();
    env.program_policy(1, 4, 4, window_exact);
    env.program_policy(2, 2, 2, HOUR, ACTION_ALLOW, 1'b1);
    env.program_policy(3, 0, 0, MS, ACTION_ALLOW, 1'b1);
    env.program_policy(4, 11, 11, MS, ACTION_ALLOW, 1'b1);
    env.program_policy(5, 1000, 1000, MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN, 1);
    env.program_policy(6, 100, 100, MS);
    for (int policy = 1; policy <= 3; policy++) place_single(retry_tenant(policy), policy);
    place_tiers(retry_tenant(20), retry_route(20), 3'b111, 4, 5, 6);
    p0 = retry_key(retry_tenant(1));
    q0 = retry_key(retry_tenant(2));
    r0 = retry_key(retry_tenant(3));
    k0 = retry_key(retry_tenant(20), retry_route(20));
    env.enable(1'b1);
    anchor();

    // W = 2^41 and d = 4 give Y = 2^34 - 1 and lz = 21, so lane(W, 4, a) = (32a + 1)(2^34 - 1)
    // exactly with nothing to round: a 1 gives 566,935,683,039 and a 3 gives 1,666,447,310,751,
    // each after W - e = 2^41. Cost 4 = limit has a = d, where the lane is above W.
    env.note("W = 2^41: lanes that are whole numbers");
    calls.push_back('{p0, 0, 4, ALLOW, 0});
    calls.push_back('{p0, 0, 1, DENY, 16'h8108});
    calls.push_back('{p0, 0, 3, DENY, 16'h8308});
    calls.push_back('{p0, 0, 4, DENY, 16'h8400});

    // Limit 2 counting denied calls to curr' = 2^23 at W 3,600 s: d 2^23, a 2^23 - 1, lane
    // 3,599,999,584,049, wait W - 10 + lane = 7,199,999,584,039
    env.note("W 3,600 s with d = 2^23 and a = 2^23 - 1");
    for (int i = 0; i < 128; i++) calls.push_back('{q0, 10, 65535, DENY, NO_TIME});
    calls.push_back('{q0, 10, 127, DENY, NO_TIME});
    calls.push_back('{q0, 10, 1, DENY, 16'h868D});

    // Limit 0: cost 3 is counted with no time, then cost 0 = limit waits 2W - e = 1,999,980
    env.note("limit 0 with denied calls counted");
    calls.push_back('{r0, 20, 3, DENY, NO_TIME});
    calls.push_back('{r0, 20, 0, DENY, 16'h2FA2});

    // Tier 0 counts denied calls with prev 8 and limit 11, tier 1 is a token bucket of B 1 with
    // a token every 1,000 ns, tier 2 has room. At e 500 the second call finds tier 0 at h 8 =
    // prev (no wait) and tier 1 waits 500. The third finds h 7 (d 8, a 1, lane 128,907), so the
    // tier that allowed gives the wait 128,407, and the fourth h 6 (a 2, lane 253,907).
    env.note("three tiers, the one that allowed and counted giving the largest wait");
    calls.push_back('{k0, 30, 8, DENY, NO_TIME});
    calls.push_back('{k0, MS + 500, 1, ALLOW, 0});
    calls.push_back('{k0, MS + 500, 1, DENY, 16'h01F4});
    calls.push_back('{k0, MS + 500, 1, DENY, 16'h1FD7});
    calls.push_back('{k0, MS + 500, 1, DENY, 16'h23BC});

    // Limit 0 in window A + 1, late by 500: h 0, d 3, a 3, W - e = 999,500, v = 1,000,000
    calls.push_back('{r0, MS, 0, DENY, 16'h2BA2});
    calls.push_back('{r0, 2 * MS, 0, ALLOW, 0});

    // Window A + 1 of W = 2^41 at e 0: prev 4, h 3, a 1, wait = lane
    calls.push_back('{p0, window_exact, 1, DENY, 16'h7820});
    run_retry(calls, "sliding edges");
    env.check_events();
  endtask

  // Buckets: cost B, cost between B and the limit, and the extreme rates
  task test_retry_bucket_edges();
    retry_call_t calls[$];
    logic [31:0] first;
    int rolled[4];
    int rolled_fields[4];
    int t0, g0, th, gh, tm, gm;
    bucket_bring_up();
    env.program_policy(1, 10, 10, MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN, 5);
    env.program_policy(2, 10, 10, MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA, 5);
    env.program_policy(3, 1, 1, HOUR - 1, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN, 1);
    env.program_policy(4, 1, 1, HOUR - 1, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA, 1);
    env.program_policy(5, COUNT_MAX, COUNT_MAX, MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN,
                       65535);
    env.program_policy(6, COUNT_MAX, COUNT_MAX, MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA,
                       65535);
    env.program_policy(7, 10, 10, MS, ACTION_ALLOW, 1'b1, RESP_OKAY, POLICY_TOKEN, 5);
    env.program_policy(8, 10, 10, MS, ACTION_ALLOW, 1'b1, RESP_OKAY, POLICY_GCRA, 5);
    for (int policy = 1; policy <= 8; policy++) place_single(retry_tenant(policy), policy);
    t0 = retry_key(retry_tenant(1));
    g0 = retry_key(retry_tenant(2));
    th = retry_key(retry_tenant(3));
    gh = retry_key(retry_tenant(4));
    tm = retry_key(retry_tenant(5));
    gm = retry_key(retry_tenant(6));
    rolled = '{
        retry_key(retry_tenant(1)),
        retry_key(retry_tenant(2)),
        retry_key(retry_tenant(7)),
        retry_key(retry_tenant(8))
    };
    env.enable(1'b1);
    anchor();

    // Cost B waits until the bucket is empty, which is the reset time of the same decision:
    // token Uq' 4,096 gives e_b 400,000, GCRA Uq' 4,336 gives e_b 423,438. Cost 7 is above B 5
    // but within limit 10, so no time.
    env.note("10 per 1 ms with B 5: cost B and cost between B and the limit");
    for (int i = 0; i < 2; i++) begin
      int key;
      key = i == 0 ? t0 : g0;
      for (int k = 0; k < 3; k++) calls.push_back('{key, 123_457, 1, ALLOW, 0});
      calls.push_back('{key, 123_457, 5, DENY, i == 0 ? 16'h2439 : 16'h2494});
      calls.push_back('{key, 123_457, 7, DENY, NO_TIME});
    end

    // Limit 1 per W = 3,600 s - 1 ns: z = -10, T = ceil(W / 1024) = 3,515,625,000, so e_b =
    // 1024 T = W + 1 for Nq 1,024, a wait of W + 1 - 200,001
    env.note("1 per 3,600 s - 1 ns with B 1, z + 10 = 0");
    for (int i = 0; i < 2; i++) begin
      int key;
      key = i == 0 ? th : gh;
      calls.push_back('{key, 200_001, 1, ALLOW, 0});
      calls.push_back('{key, 200_001, 1, DENY, 16'h828D});
    end

    // Limit 2^24 - 1 per 1 ms with B 65,535: z + 10 = 45, T = 2,048,000,123, a full bucket
    // waits 3,907 ns for cost B, and 1 ns (token) or 2 ns (GCRA) for cost 17
    env.note("2^24 - 1 per 1 ms with B 65,535, z + 10 = 45");
    for (int i = 0; i < 2; i++) begin
      int key;
      key = i == 0 ? tm : gm;
      calls.push_back('{key, 300_003, 65535, ALLOW, 0});
      calls.push_back('{key, 300_003, 65535, DENY, 16'h0BA2});
      calls.push_back('{key, 300_003, 17, DENY, i == 0 ? 16'h0001 : 16'h0002});
    end

    // Five calls at e 999,000, then cost 2 at e 10 of the next window on the rolled way, in the
    // frame U_old - limit. Token: U 4, Nq 1,024, e_b 100,000. GCRA: Uq' 15,349 - 10,240 =
    // 5,109, Nq 2,037, e_b 198,926. With denied calls counted U' = D + B, Nq 2,048, e_b 200,000.
    env.note("cost 2 denied at the start of the next window on the way rolled from the last");
    rolled_fields = '{16'h1E1B, 16'h2213, 16'h221B, 16'h221B};
    foreach (rolled[i]) begin
      for (int k = 0; k < 5; k++) calls.push_back('{rolled[i], 999_000, 1, ALLOW, 0});
    end
    foreach (rolled[i]) calls.push_back('{rolled[i], MS + 10, 2, DENY, rolled_fields[i]});
    first = env.next_tag;
    run_retry(calls, "bucket edges");

    // Check the reset time of the two calls of cost B, which is the same e_b less e
    expect_decision(first + 32'd3, "token cost B", DENY, 0, UNCHECKED, 276_543);
    expect_decision(first + 32'd8, "GCRA cost B", DENY, 0, UNCHECKED, 299_981);
    env.check_events();
  endtask

  // Full sets: a bucket policy, a row of mixed policies, a full tier under mark, the coarse wrap
  task test_retry_full_edges();
    retry_call_t calls[$];
    logic [127:0] row_one[$];
    logic [127:0] row_two[$];
    logic [2:0] bank_one, bank_two;
    logic [12:0] index_one, index_two;
    int r[5];
    int w[5];
    int d1, d2, r5;
    env.sb.check(env.num_tiers >= 2, $sformatf(
                 "retry_full_edges needs two tiers, the build has %0d", env.num_tiers));
    if (env.num_tiers < 2) return;
    bucket_bring_up();
    find_set_keys(0, 5, TENANT_A, ROUTE_A, METHOD_GET, row_one);
    do begin
      find_set_keys(0, 5, TENANT_A, ROUTE_A, METHOD_GET, row_two);
      locate(0, TEMPLATE_DIGEST, row_one[0], TENANT_A, ROUTE_A, METHOD_GET, bank_one, index_one);
      locate(0, TEMPLATE_DIGEST, row_two[0], TENANT_A, ROUTE_A, METHOD_GET, bank_two, index_two);
    end while (bank_one == bank_two && index_one == index_two);

    env.program_policy(1, 10, 10, 5 * MS, ACTION_DENY, 1'b0, RESP_OKAY, POLICY_TOKEN, 5);
    env.program_policy(2, 10, 10, MS);
    env.program_policy(3, 10, 10, MS, ACTION_MARK);
    env.program_policy(4, 20, 20, MS);
    env.program_policy(5, 10, 10, MS, ACTION_DENY);
    place_single(retry_tenant(1), 1);
    place_single(retry_tenant(2), 2);
    place_single(retry_tenant(5), 5);
    place_tiers(retry_tenant(9), ROUTE_A, 3'b011, 3, 4);
    r[0] = retry_key(retry_tenant(1), ROUTE_A, row_one[0]);
    r[1] = retry_key(retry_tenant(1), ROUTE_A, row_one[1]);
    r[2] = retry_key(retry_tenant(2), ROUTE_A, row_one[2]);
    r[3] = retry_key(retry_tenant(2), ROUTE_A, row_one[3]);
    r[4] = retry_key(retry_tenant(1), ROUTE_A, row_one[4]);
    for (int i = 0; i < 4; i++) w[i] = retry_key(retry_tenant(2), ROUTE_A, row_two[i]);
    w[4] = retry_key(retry_tenant(5), ROUTE_A, row_two[4]);
    d1   = retry_key(retry_tenant(9));
    d2   = retry_key(retry_tenant(9));
    r5   = retry_key(retry_tenant(9), ROUTE_A, row_one[4]);
    env.enable(1'b1);
    anchor();

    // Row one holds two ways of the token policy (W 5 ms, free at 2W - e = 9,300,000) and two
    // of a 1 ms policy, which expire first, at coarse ceil((start + 2 ms) / 2^20), 1,574,816 ns
    // after +700,000. Cost 7 is above B 5 and within limit 10, so no time.
    env.note("full row of a token policy under deny, with ways of its own and of a 1 ms policy");
    for (int i = 0; i < 4; i++) calls.push_back('{r[i], 100, 1, ALLOW, 0});
    calls.push_back('{r[4], 700_000, 3, DENY, 16'h2E02});
    calls.push_back('{r[4], 700_001, 5, DENY, 16'h2E02});
    calls.push_back('{r[4], 700_002, 7, DENY, NO_TIME});

    // Tier 0 of policy 3 is full under mark, tier 1 (limit 20 on the tenant) holds 15. Cost 11
    // is above the full tier's limit, so no time. Cost 10 takes the tier 1 wait, h -5, d 15,
    // a 5, lane 335,417 after W - e = 299,994.
    env.note("full tier under mark beside a tier that denies");
    calls.push_back('{d1, 700_003, 10, ALLOW, 0});
    calls.push_back('{d2, 700_004, 5, ALLOW, 0});
    calls.push_back('{r5, 700_005, 11, DENY, NO_TIME});
    calls.push_back('{r5, 700_006, 10, DENY, 16'h28DA});
    run_retry(calls, "full rows at the anchor");

    // Ways written 1.5 ms before 2^46 get expiry ceil((2^46 + 500,000) / 2^20) mod 2^26 = 1
    // while c(t) = 2^26 - 2, so dc = 3 and the wait is 3 x 2^20 - (t mod 2^20) = 2,548,476
    // at +100 and 1,548,577 at e = W - 1. The replay at the decoded wait finds them expired.
    env.note("full row whose expiry wraps the coarse time");
    calls.delete();
    for (int i = 0; i < 4; i++) calls.push_back('{w[i], COARSE_WRAP - 1_500_000, 1, ALLOW, 0});
    calls.push_back('{w[4], COARSE_WRAP - 1_499_900, 1, DENY, 16'h30DD});
    calls.push_back('{w[4], COARSE_WRAP - 500_001, 1, DENY, 16'h2DE9});

    // Late by 1,000 behind the call at e = W - 1, which adds exactly 1,000 to its wait
    calls.push_back('{w[4], COARSE_WRAP - 501_001, 1, DENY, 16'h2DEA});
    calls.push_back('{w[4], COARSE_WRAP - 1_499_900 + 2_549_760, 1, ALLOW, 0});
    run_retry(calls, "full row across the coarse wrap", 64'd0);
    expect_hits(COVER_FULL_DENY, "full set under deny");
    expect_hits(COVER_FULL_MARK, "full set under mark");
    env.check_events();
  endtask

  // Disabled tiers, and enables of tiers that the build leaves out
  task test_retry_tier_enables();
    retry_call_t calls[$];
    int x0, y0;
    bit all_tiers;
    all_tiers = env.num_tiers == 3;
    bucket_bring_up();
    env.program_policy(7, 5, 5, MS);
    env.program_policy(8, 0, 0, MS);
    env.program_policy(9, 100, 100, MS);

    // Profiles written with the enables as given, not masked to the build
    env.place_profile(retry_tenant(30), retry_route(30), METHOD_GET, env.make_profile(
                      3'b101, 7, TEMPLATE_DIGEST, 8, TEMPLATE_TENANT, 9, TEMPLATE_ROUTE, 1'b0));
    env.place_profile(retry_tenant(31), retry_route(31), METHOD_GET, env.make_profile(
                      3'b111, 7, TEMPLATE_DIGEST, 8, TEMPLATE_TENANT, 8, TEMPLATE_ROUTE, 1'b0));
    x0 = retry_key(retry_tenant(30), retry_route(30));
    y0 = retry_key(retry_tenant(31), retry_route(31));
    env.enable(1'b1);
    anchor();

    // Tier 0 of limit 5 waits 2W - e = 1,960,000 for a second call of 5. Tier 1 of limit 0
    // would give no time, but it is disabled for x and absent for y in a one-tier build.
    env.note($sformatf(
             "tier 1 disabled, and tiers 1 and 2 enabled in a build of %0d tiers", env.num_tiers));
    calls.push_back('{x0, 40_000, 5, ALLOW, 0});
    calls.push_back('{x0, 40_000, 5, DENY, 16'h2F7B});
    calls.push_back('{y0, 40_000, 5, all_tiers ? DENY : ALLOW, all_tiers ? NO_TIME : 0});
    calls.push_back('{y0, 40_000, 5, DENY, all_tiers ? NO_TIME : 16'h2F7B});
    run_retry(calls, "tier enables");
    env.check_events();
  endtask

endclass
