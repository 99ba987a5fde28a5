// Retry-after field

class ldn_test_retry extends ldn_test_bucket_exact;

  localparam int NO_TIME = 16'hFFFF;
  localparam int REPLAY_MIN = 150;

  // One call of a directed sequence with its expected verdict and retry field
  typedef struct {
    int              key;
    longint unsigned offset;
    int              cost;
    int              verdict;
    int              field;
  } retry_call_t;

  logic [15:0] routes[$];

  // Retry fields of the ten counted calls that take a hot key to curr 600,000
  int counted_fields[10];

  function new(ldn_env env);
    super.new(env);
  endfunction

  function logic [19:0] retry_tenant(input int index);
    return 20'h0_0200 + 20'(index);
  endfunction

  function logic [15:0] retry_route(input int index);
    return 16'h0400 + 16'(index);
  endfunction

  // Key of one tenant and route, with a new digest unless one is given
  function int retry_key(input logic [19:0] tenant, input logic [15:0] route = ROUTE_A,
                         input logic [127:0] digest = '0);
    digests.push_back(digest != '0 ? digest : env.random_digest());
    tenants.push_back(tenant);
    windows.push_back(0);
    routes.push_back(route);
    return digests.size() - 1;
  endfunction

  // Profile of up to three tiers on digest, tenant and route, counted by cost
  task place_tiers(input logic [19:0] tenant, input logic [15:0] route, input logic [2:0] enable,
                   input int policy0, input int policy1 = 0, input int policy2 = 0);
    env.place_profile(tenant, route, METHOD_GET, env.make_profile(
                      tiers_mask(enable), policy0, TEMPLATE_DIGEST, policy1, TEMPLATE_TENANT,
                      policy2, TEMPLATE_ROUTE, 1'b0));
  endtask

  function logic [31:0] send_key(input int key, input logic [63:0] ts, input int cost);
    logic [31:0] tag;
    tag = env.next_tag;
    env.send(digests[key], tenants[key], routes[key], METHOD_GET, 16'(cost), ts);
    return tag;
  endfunction

  function logic [15:0] retry_of(input logic [31:0] tag);
    logic [127:0] raw;
    raw = decided[tag];
    return raw[127:112];
  endfunction

  // Wait that a field stands for, in ns
  function longint unsigned retry_decode(input logic [15:0] field);
    if (field[15:10] == 0) return longint'(field[9:0]);
    return longint'(1024 + int'(field[9:0])) << (field[15:10] - 1);
  endfunction

  function void expect_retry(input logic [31:0] tag, input string what, input int verdict,
                             input int field);
    decision_t seen;
    logic [15:0] retry;
    if (!decided.exists(tag)) begin
      env.sb.check(1'b0, $sformatf("%s: no decision for tag %h", what, tag));
      return;
    end
    seen  = decided[tag];
    retry = retry_of(tag);
    env.sb.check(int'(seen.verdict) == verdict && int'(retry) == field, $sformatf(
                 "%s: verdict %0d retry %h, test expected %0d %h",
                 what,
                 seen.verdict,
                 retry,
                 verdict,
                 16'(field)
                 ));
  endfunction

  // Send a directed sequence from a base time, then check each verdict and retry field
  task run_retry(input retry_call_t calls[$], input string what,
                 input logic [63:0] base = ANCHOR_TS);
    logic [31:0] tags[$];
    foreach (calls[i]) tags.push_back(send_key(calls[i].key, base + calls[i].offset, calls[i].cost));
    env.drain();
    foreach (calls[i]) begin
      expect_retry(tags[i], $sformatf(
                   "%s call %0d (key %0d at +%0d ns, cost %0d)",
                   what,
                   i,
                   calls[i].key,
                   calls[i].offset,
                   calls[i].cost
                   ), calls[i].verdict, calls[i].field);
    end
    env.note($sformatf("%s: %0d decisions checked", what, calls.size()));
  endtask

  // Sliding windows: within the window, into the next, saturation and both ends of W
  task test_retry_sliding();
    retry_call_t calls[$];
    int k0, k1, k2, k3, k4, k5, k6;
    bucket_bring_up();
    counted_fields = '{
        16'h2000, 16'h2200, 16'h2400, 16'h2500, 16'h2600, 16'h2700, 16'h2800, 16'h2880, 16'h2900,
        16'h28A8
    };
    env.program_policy(1, 1_000_000, 1_000_000, MS, ACTION_ALLOW, 1'b1);
    env.program_policy(2, 10, 10, MS);
    env.program_policy(3, 10, 10, MS, ACTION_ALLOW, 1'b1);
    env.program_policy(4, COUNT_MAX, COUNT_MAX, MS, ACTION_ALLOW, 1'b1);
    env.program_policy(5, 1000, 1000, HOUR);
    for (int policy = 1; policy <= 5; policy++) place_single(retry_tenant(policy), policy);
    k0 = retry_key(retry_tenant(1));
    k1 = retry_key(retry_tenant(2));
    k2 = retry_key(retry_tenant(2));
    k3 = retry_key(retry_tenant(3));
    k4 = retry_key(retry_tenant(4));
    k5 = retry_key(retry_tenant(5));
    k6 = retry_key(retry_tenant(5));
    env.enable(1'b1);
    anchor();

    env.note("window A: previous counts, prev 0, cost above the limit, saturation, e = W - 1");

    // Fill k0 to 999,999 for the next window
    for (int i = 0; i < 16; i++) calls.push_back('{k0, 0, i < 15 ? 65535 : 16_974, ALLOW, 0});

    // Limit 10, prev 0, e 0: h = 10 - 5 - 8 = -3, d 8, a 3, lane 378,907, wait 1e6 + 378,907
    calls.push_back('{k1, 0, 8, ALLOW, 0});
    calls.push_back('{k1, 0, 5, DENY, 16'h2D43});
    calls.push_back('{k1, 0, 11, DENY, NO_TIME});
    calls.push_back('{k3, 0, 10, ALLOW, 0});

    // 256 calls of 65,535 fit 2^24 - 1 and the next ones saturate curr at 2^24 - 1, so
    // h = -65,535, d 2^24 - 1, a 65,535, lane 3,907 and wait 1e6 + 3,907 = 1,003,907
    for (int i = 0; i < 256; i++) calls.push_back('{k4, 0, 65535, ALLOW, 0});
    calls.push_back('{k4, 0, 65535, DENY, 16'h2BA9});
    calls.push_back('{k4, 0, 65535, DENY, 16'h2BA9});

    // e = W - 1: h = -3, lane 378,907, wait 1 + 378,907 = 378,908
    calls.push_back('{k2, 999_999, 8, ALLOW, 0});
    calls.push_back('{k2, 999_999, 5, DENY, 16'h25C9});

    // Window A + 1 at e = 0, counted: call n of 65,535 has curr' 65,535 (n + 1), h = 1e6 -
    // 65,535 (n + 2), d 999,999, a = 999,999 - h, wait = lane, from 131,070 (n 0) to 655,350
    // (n 8), and the last of 10,185 has curr' 600,000, h 389,815, a 610,184, wait 610,185
    for (int i = 0; i < 10; i++) calls.push_back('{k0, MS, i < 9 ? 65535 : 10_185, DENY, 0});
    foreach (counted_fields[i]) calls[calls.size()-10+i].field = counted_fields[i];

    // Cost 5 on prev 10 counted to curr' 5: h 0, d 10, a 10, lane 1,003,125 above W, wait W
    calls.push_back('{k3, MS, 5, DENY, 16'h2BA2});

    // Cost 0 at e 1: h 5, d 10, a 5, lane 503,125, wait 503,124
    calls.push_back('{k3, MS + 1, 0, DENY, 16'h27AE});

    // Prev 8 at e 100,000: h 5, d 8, a 3, lane 378,907, wait 278,907
    calls.push_back('{k1, MS + 100_000, 5, DENY, 16'h2442});
    run_retry(calls, "sliding, windows A and A + 1");

    env.note("A4: prev 999,999, curr 600,000, cost 1 at e = 500,000 with denied calls not counted");
    env.program_policy(1, 1_000_000, 1_000_000, MS);
    calls.delete();

    // h 399,999, d 999,999, a 600,000, lane 600,001, wait 100,001, decoding 100,032
    calls.push_back('{k0, MS + 500_000, 1, DENY, 16'h1E1B});
    calls.push_back('{k0, MS + 600_032, 1, ALLOW, 0});
    run_retry(calls, "A4 and its replay");

    env.note("W 3,600 s within the window, into the next, at e = W - 1 and at e = 0");
    calls.delete();
    calls.push_back('{k5, 3 * MS, 900, ALLOW, 0});

    // Prev 900 at e = W / 2: h 400, d 900, a 500, lane 2,000,124,999,726, wait 200,124,999,726
    calls.push_back('{k5, HOUR + HOUR / 2, 600, DENY, 16'h71D4});

    // Prev 0: h -100, d 700, a 100, lane 514,446,428,507, wait W / 2 + lane = 2,314,446,428,507
    calls.push_back('{k6, HOUR + HOUR / 2, 700, ALLOW, 0});
    calls.push_back('{k6, HOUR + HOUR / 2, 400, DENY, 16'h8036});

    // e = W - 1: wait 1 + 514,446,428,507
    calls.push_back('{k6, 2 * HOUR - 1, 400, DENY, 16'h777D});

    // e = 0 of the next window with prev 700: h 600, a 100, wait 514,446,428,507
    calls.push_back('{k6, 2 * HOUR, 400, DENY, 16'h777D});
    run_retry(calls, "sliding, W 3,600 s");
    env.check_events();
  endtask

  // Token bucket and GCRA: the level reaching B - c in the window and across its end
  task test_retry_bucket();
    retry_call_t calls[$];
    int h0, h1, t0, g0, t1, g1, h2, h3;
    bucket_bring_up();
    env.program_policy(1, 10, 10, MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN, 5);
    env.program_policy(2, 10, 10, MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA, 5);
    env.program_policy(3, 1000, 1000, HOUR, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN, 10);
    env.program_policy(4, 1000, 1000, HOUR, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA, 10);
    for (int policy = 1; policy <= 4; policy++) place_single(retry_tenant(policy), policy);
    h0 = retry_key(retry_tenant(3));
    h1 = retry_key(retry_tenant(4));
    t0 = retry_key(retry_tenant(1));
    g0 = retry_key(retry_tenant(2));
    t1 = retry_key(retry_tenant(1));
    g1 = retry_key(retry_tenant(2));
    h2 = retry_key(retry_tenant(3));
    h3 = retry_key(retry_tenant(4));
    env.enable(1'b1);
    anchor();

    env.note("1000 per hour with B 10 at e = 0, 10 per 1 ms with B 5 within the window");

    // Hour buckets: T 1,800,000,000 and z -1, Uq' 10,240, Nq 1,024, e_b 3,600,000,000 for both
    for (int i = 0; i < 10; i++) calls.push_back('{h0, 0, 1, ALLOW, 0});
    calls.push_back('{h0, 0, 1, DENY, 16'h5AB5});
    for (int i = 0; i < 10; i++) calls.push_back('{h1, 0, 1, ALLOW, 0});
    calls.push_back('{h1, 0, 1, DENY, 16'h5AB5});

    // Token at e 100,000: T 3,276,800,000, z 15, Uq' 6,144, Nq 2,048, e_b 200,000, wait 100,000
    for (int i = 0; i < 5; i++) calls.push_back('{t0, 100_000, 1, ALLOW, 0});
    calls.push_back('{t0, 100_000, 0, ALLOW, 0});
    calls.push_back('{t0, 100_000, 1, DENY, 16'h1E1B});
    calls.push_back('{t0, 100_000, 6, DENY, NO_TIME});

    // GCRA at e 150,000: Uq' 6,656, Nq 2,560, e_b 250,000, wait 100,000
    for (int i = 0; i < 5; i++) calls.push_back('{g0, 150_000, 1, ALLOW, 0});
    calls.push_back('{g0, 150_000, 0, ALLOW, 0});
    calls.push_back('{g0, 150_000, 1, DENY, 16'h1E1B});
    calls.push_back('{g0, 150_000, 6, DENY, NO_TIME});

    // Token at e 999,000: D 9, Uq' 14,336, Nq 12,288, e_b 1,200,000, wait 201,000
    for (int i = 0; i < 5; i++) calls.push_back('{t1, 999_000, 1, ALLOW, 0});
    calls.push_back('{t1, 999_000, 3, DENY, 16'h2223});

    // GCRA at e 999,000: D 10,229, Uq' 15,349, Nq 13,301, e_b 1,298,926, wait 299,926
    for (int i = 0; i < 5; i++) calls.push_back('{g1, 999_000, 1, ALLOW, 0});
    calls.push_back('{g1, 999_000, 3, DENY, 16'h2494});

    // Replays at the decoded waits of 201,088 and 300,032 ns, in the next window
    calls.push_back('{t1, 999_000 + 201_088, 3, ALLOW, 0});
    calls.push_back('{g1, 999_000 + 300_032, 3, ALLOW, 0});
    run_retry(calls, "buckets of 1 ms and 1 hour");

    env.note("1000 per hour with B 10, 1 ms before the end of the window");
    calls.delete();

    // Token: D 999, Uq' 1,033,216, Nq 1,028,096, e_b 3,614,400,000,000, wait 14,401,000,000
    for (int i = 0; i < 10; i++) calls.push_back('{h2, HOUR - MS, 1, ALLOW, 0});
    calls.push_back('{h2, HOUR - MS, 5, DENY, 16'h62B5});
    calls.push_back('{h2, HOUR - MS, 11, DENY, NO_TIME});

    // GCRA: D 1,023,999, Uq' 1,034,239, Nq 1,029,119, e_b 3,617,996,484,375, wait 17,997,484,375
    for (int i = 0; i < 10; i++) calls.push_back('{h3, HOUR - MS, 1, ALLOW, 0});
    calls.push_back('{h3, HOUR - MS, 5, DENY, 16'h6431});
    calls.push_back('{h3, HOUR - MS, 11, DENY, NO_TIME});

    // Replays at the decoded waits of 14,403,239,936 and 18,001,952,768 ns
    calls.push_back('{h2, HOUR - MS + 14_403_239_936, 5, ALLOW, 0});
    calls.push_back('{h3, HOUR - MS + 18_001_952_768, 5, ALLOW, 0});
    run_retry(calls, "buckets across the end of an hour");
    env.check_events();
  endtask

  // A5: full rows of the request's own policy and of other policies, and each action
  task test_retry_full_set();
    retry_call_t calls[$];
    logic [127:0] row_a[$];
    logic [127:0] row_b[$];
    logic [2:0] bank_a, bank_b;
    logic [12:0] row_index_a, row_index_b;
    int a[5];
    int b[5];
    int a4_allow, a4_mark, a4_beside_allow, a4_beside_mark, a4_beside_cost, x9, x10, x11;
    int b_policies[4];
    bucket_bring_up();
    find_set_keys(0, 5, TENANT_A, ROUTE_A, METHOD_GET, row_a);
    do begin
      find_set_keys(0, 5, TENANT_A, ROUTE_A, METHOD_GET, row_b);
      locate(0, TEMPLATE_DIGEST, row_a[0], TENANT_A, ROUTE_A, METHOD_GET, bank_a, row_index_a);
      locate(0, TEMPLATE_DIGEST, row_b[0], TENANT_A, ROUTE_A, METHOD_GET, bank_b, row_index_b);
    end while (bank_a == bank_b && row_index_a == row_index_b);

    env.program_policy(1, 10, 10, MS, ACTION_DENY);
    env.program_policy(2, 10, 10, MS, ACTION_DENY);
    env.program_policy(3, 10, 10, 2 * MS, ACTION_DENY);
    env.program_policy(4, 10, 10, 3 * MS, ACTION_DENY);
    env.program_policy(5, 10, 10, 5 * MS, ACTION_DENY);
    env.program_policy(6, 10, 10, MS, ACTION_DENY);
    env.program_policy(7, 10, 10, MS, ACTION_ALLOW);
    env.program_policy(8, 10, 10, MS, ACTION_MARK);
    env.program_policy(9, 5, 5, MS);
    env.program_policy(10, 12, 12, MS);
    for (int policy = 1; policy <= 8; policy++) place_single(retry_tenant(policy), policy);
    foreach (a[i]) a[i] = retry_key(retry_tenant(1), ROUTE_A, row_a[i]);

    // Row B holds W of 3, 1, 5 and 2 ms, so the earliest expiry is in its second way
    b_policies = '{4, 2, 5, 3};
    foreach (b_policies[i]) b[i] = retry_key(retry_tenant(b_policies[i]), ROUTE_A, row_b[i]);
    b[4] = retry_key(retry_tenant(6), ROUTE_A, row_b[4]);
    a4_allow = retry_key(retry_tenant(7), ROUTE_A, row_a[4]);
    a4_mark = retry_key(retry_tenant(8), ROUTE_A, row_a[4]);
    if (env.num_tiers >= 2) begin
      place_tiers(retry_tenant(9), ROUTE_A, 3'b011, 7, 9);
      place_tiers(retry_tenant(10), ROUTE_A, 3'b011, 8, 9);
      place_tiers(retry_tenant(11), ROUTE_A, 3'b011, 7, 10);
      x9 = retry_key(retry_tenant(9));
      x10 = retry_key(retry_tenant(10));
      x11 = retry_key(retry_tenant(11));
      a4_beside_allow = retry_key(retry_tenant(9), ROUTE_A, row_a[4]);
      a4_beside_mark = retry_key(retry_tenant(10), ROUTE_A, row_a[4]);
      a4_beside_cost = retry_key(retry_tenant(11), ROUTE_A, row_a[4]);
    end
    env.enable(1'b1);
    anchor();

    env.note("row A: four keys of the request's policy, row B: four keys of other policies");
    for (int i = 0; i < 4; i++) calls.push_back('{a[i], 100, 1, ALLOW, 0});
    for (int i = 0; i < 4; i++) calls.push_back('{b[i], 100, 1, ALLOW, 0});

    // Row B: no way of policy 6, so the way of W 1 ms frees first, at its coarse expiry
    // ceil((start + 2 ms) / 2^20) x 2^20, which is 1,774,816 ns after +500,000
    calls.push_back('{b[4], 500_000, 1, DENY, 16'h2EC6});

    // Row A at e 0.9 ms: the own ways free at the start of window A + 2, 2W - e = 1,100,000
    calls.push_back('{a[4], 900_000, 1, DENY, 16'h2C33});
    calls.push_back('{a[4], 900_001, 11, DENY, NO_TIME});
    calls.push_back('{a4_allow, 900_002, 1, ALLOW, 0});
    calls.push_back('{a4_mark, 900_003, 1, MARK, 0});

    // Tier 1 of limit 5 holds 5, so cost 1 waits (W - e) + lane(W, 5, 1) = 99,995 + 206,250,
    // and the full tier 0 adds nothing under allow or mark
    if (env.num_tiers >= 2) begin
      calls.push_back('{x9, 900_004, 5, ALLOW, 0});
      calls.push_back('{a4_beside_allow, 900_005, 1, DENY, 16'h24AD});
      calls.push_back('{x10, 900_006, 5, ALLOW, 0});

      // Same with e 900,007: 99,993 + 206,250 = 306,243, on the same field step
      calls.push_back('{a4_beside_mark, 900_007, 1, DENY, 16'h24AD});

      // Cost 11 is above limit 10 of the full tier 0, which lets it through by action allow
      // but gives no time, while tier 1 of limit 12 at 10 denies it with a wait of 1,003,116
      calls.push_back('{x11, 900_008, 10, ALLOW, 0});
      calls.push_back('{a4_beside_cost, 900_009, 11, DENY, NO_TIME});
    end

    // Window A + 1 at e 300,000: own ways of label difference 1, W - e = 700,000
    calls.push_back('{a[4], 1_300_000, 1, DENY, 16'h2958});

    // One ns before window A + 2, then exactly at its start
    calls.push_back('{a[4], 2 * MS - 1, 1, DENY, 16'h0001});
    calls.push_back('{a[4], 2 * MS, 1, ALLOW, 0});

    // Replay of b[4] at its decoded wait of 1,775,616 ns
    calls.push_back('{b[4], 500_000 + 1_775_616, 1, ALLOW, 0});
    run_retry(calls, "full sets");
    for (int i = 0; i < 5; i++) begin
      env.counter_request(row_a[i], retry_tenant(1), ROUTE_A, METHOD_GET, 1'b0);
    end
    expect_hits(COVER_FULL_DENY, "full set under deny");
    env.check_events();
  endtask

  // A1 and joins over mixed tiers
  task test_retry_tiers();
    retry_call_t calls[$];
    int j0, j1, j2, j3, k1, k2, k3, k4;
    longint unsigned second;
    second = 64'd1_000_000_000;
    env.sb.check(env.num_tiers >= 2, $sformatf("retry_tiers needs two tiers, the build has %0d",
                                               env.num_tiers));
    if (env.num_tiers < 2) return;
    bucket_bring_up();
    env.program_policy(1, 10, 10, second, ACTION_ALLOW, 1'b1);
    env.program_policy(2, 10, 10, second);
    env.program_policy(3, 10, 10, MS, ACTION_ALLOW, 1'b1, RESP_OKAY, POLICY_TOKEN, 5);
    env.program_policy(4, 100, 100, MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN, 4);
    env.program_policy(5, 10, 10, MS, ACTION_ALLOW, 1'b1, RESP_OKAY, POLICY_GCRA, 5);
    env.program_policy(6, 100, 100, MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA, 4);
    env.program_policy(7, 6, 6, MS);
    env.program_policy(8, 10, 10, MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN, 5);
    env.program_policy(9, 10, 10, 2 * MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA, 5);
    env.program_policy(10, 10, 10, 4 * MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN, 5);
    env.program_policy(11, 10, 10, MS);
    place_tiers(retry_tenant(1), retry_route(1), 3'b011, 1, 2);
    place_tiers(retry_tenant(2), retry_route(2), 3'b011, 3, 4);
    place_tiers(retry_tenant(3), retry_route(3), 3'b011, 5, 6);
    place_tiers(retry_tenant(4), retry_route(4), 3'b111, 7, 8, 9);
    place_tiers(retry_tenant(5), retry_route(5), 3'b111, 7, 10, 9);
    place_tiers(retry_tenant(6), retry_route(6), 3'b111, 11, 8, 9);
    place_tiers(retry_tenant(7), retry_route(7), 3'b111, 11, 8, 9);
    k1 = retry_key(retry_tenant(1), retry_route(1));
    k2 = retry_key(retry_tenant(1), retry_route(1));
    k3 = retry_key(retry_tenant(2), retry_route(2));
    k4 = retry_key(retry_tenant(3), retry_route(3));
    j0 = retry_key(retry_tenant(4), retry_route(4));
    j1 = retry_key(retry_tenant(5), retry_route(5));
    j2 = retry_key(retry_tenant(6), retry_route(6));
    j3 = retry_key(retry_tenant(7), retry_route(7));
    env.enable(1'b1);
    anchor();

    if (env.num_tiers >= 3) begin
      env.note("sliding window, token bucket and GCRA, the join taking each tier in turn");

      // j1: sliding 0, token of 10 per 4 ms at Nq 1,024 waits 300,000, GCRA of 10 per 2 ms
      // at Nq 1,536 waits 200,000, so tier 1
      calls.push_back('{j1, 100_000, 5, ALLOW, 0});
      calls.push_back('{j1, 100_000, 1, DENY, 16'h2494});

      // j2: sliding 0, token at Nq 6,144 waits 499,999, GCRA at Nq 5,632 waits 999,999, so
      // tier 2
      calls.push_back('{j2, 100_001, 5, ALLOW, 0});
      calls.push_back('{j2, 100_001, 5, DENY, 16'h2BA2});

      // j0 at e 150,000: sliding h -1, d 5, a 1, lane 206,250, waits 850,000 + 206,250 =
      // 1,056,250, token 150,000, GCRA 350,000, so tier 0
      calls.push_back('{j0, 100_002, 5, ALLOW, 0});
      calls.push_back('{j0, 150_000, 2, DENY, 16'h2C08});

      // j3: cost 6 above B 5 of both buckets, no time whatever the sliding window gives
      calls.push_back('{j3, 150_001, 6, DENY, NO_TIME});
    end

    env.note("A1 with buckets: tier 0 counts denied calls and allows, tier 1 denies");

    // Token: tier 0 D 3, U' 8 after the counted call, Nq 5 x 1,024, e_b 500,000, wait 200,000,
    // tier 1 of 100 per 1 ms waits 10,000
    calls.push_back('{k3, 300_000, 3, ALLOW, 0});
    calls.push_back('{k3, 300_000, 2, DENY, 16'h221B});

    // GCRA: tier 0 Uq' 8,704, Nq 5,632, e_b 550,000, wait 200,000, tier 1 waits 10,000
    calls.push_back('{k4, 350_000, 3, ALLOW, 0});
    calls.push_back('{k4, 350_000, 2, DENY, 16'h221B});

    // Replays at the decoded wait of 200,064 ns
    calls.push_back('{k3, 500_064, 2, ALLOW, 0});
    calls.push_back('{k4, 550_064, 2, ALLOW, 0});

    // Sliding, W 1 s: tier 0 counts to 10, h -5, d 10, a 5, lane 503,125,000, so 0.1 s +
    // lane = 603,125,000, while tier 1 (h -3, d 8, a 3) gives only 478,906,250
    calls.push_back('{k1, second / 10, 5, ALLOW, 0});
    calls.push_back('{k2, second / 10, 3, ALLOW, 0});
    calls.push_back('{k1, 9 * second / 10, 5, DENY, 16'h507F});

    // Replay at the decoded wait of 603,455,488 ns
    calls.push_back('{k1, 9 * second / 10 + 603_455_488, 5, ALLOW, 0});
    run_retry(calls, "tiers");
    env.check_events();
  endtask

  // Field steps, late requests, the largest wait, and zero on allowed and marked calls
  task test_retry_field();
    retry_call_t calls[$];
    logic [31:0] tags[2];
    longint unsigned edge_offset;
    longint unsigned waits[7];
    int fields[7];
    int k0, m0, m1, z0;
    logic [63:0] big;
    bucket_bring_up();
    counted_fields = '{
        16'h2000, 16'h2200, 16'h2400, 16'h2500, 16'h2600, 16'h2700, 16'h2800, 16'h2880, 16'h2900,
        16'h28A8
    };
    env.program_policy(1, 1_000_000, 1_000_000, MS, ACTION_ALLOW, 1'b1);
    env.program_policy(2, 5, 5, HOUR);
    env.program_policy(3, 10, 3, MS);
    env.program_policy(4, 10, 2, MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA, 5);
    for (int policy = 1; policy <= 4; policy++) place_single(retry_tenant(policy), policy);
    k0 = retry_key(retry_tenant(1));
    z0 = retry_key(retry_tenant(2));
    m0 = retry_key(retry_tenant(3));
    m1 = retry_key(retry_tenant(4));
    env.enable(1'b1);
    anchor();

    env.note("allowed and marked calls report 0");
    for (int i = 0; i < 5; i++) calls.push_back('{m0, 10, 1, i < 3 ? ALLOW : MARK, 0});
    for (int i = 0; i < 5; i++) calls.push_back('{m1, 10, 1, i < 2 ? ALLOW : MARK, 0});

    // Hot key: 999,999 in window A, then 600,000 counted at the start of window A + 1, with
    // the waits of the counted calls as in retry_sliding
    for (int i = 0; i < 16; i++) calls.push_back('{k0, 20, i < 15 ? 65535 : 16_974, ALLOW, 0});
    for (int i = 0; i < 10; i++) calls.push_back('{k0, MS, i < 9 ? 65535 : 10_185, DENY, 0});
    foreach (counted_fields[i]) calls[calls.size()-10+i].field = counted_fields[i];
    run_retry(calls, "allowed, marked and the hot key");

    // With prev 999,999 and curr 600,000 cost 1 is allowed from e = 600,001 (h 399,999, d
    // 999,999, a 600,000, lane 600,001), so a call at 600,001 - w waits w
    env.note("waits on the steps of the field");
    env.program_policy(1, 1_000_000, 1_000_000, MS);
    calls.delete();
    edge_offset = MS + 600_001;
    waits = '{4095, 2049, 2048, 2047, 1024, 1023, 1};
    fields = '{16'h0C00, 16'h0801, 16'h0800, 16'h07FF, 16'h0400, 16'h03FF, 16'h0001};
    foreach (waits[i]) calls.push_back('{k0, edge_offset - waits[i], 1, DENY, fields[i]});

    // Late by 500 and by 5,000 behind now = e 600,000, where the wait is 1
    calls.push_back('{k0, edge_offset - 501, 1, DENY, 16'h01F5});
    calls.push_back('{k0, edge_offset - 5001, 1, DENY, 16'h0CE3});
    calls.push_back('{k0, edge_offset, 1, ALLOW, 0});
    run_retry(calls, "field steps and late requests");

    // After a jump to 9e18 a call of cost 5 fills limit 5 at e = 0, and the same call with
    // timestamp 0 is late by 9e18 and waits 2W (h -5, d 5, a 5, lane above W): 9e18 + 7.2e12
    env.note("the largest wait: timestamp 0 after a jump to 9e18 ns");
    big = 64'd9_000_000_000_000_000_000;
    tags[0] = send_key(z0, big, 5);
    tags[1] = send_key(z0, 64'd0, 5);
    env.drain();
    expect_retry(tags[0], "call at 9e18", ALLOW, 0);
    expect_retry(tags[1], "call with timestamp 0", DENY, 16'hD7CF);
    env.check_events();
  endtask

  // Random traffic, each denied call presented again at its timestamp plus the decoded wait
  task test_retry_replay();
    logic [127:0] set_digests[$];
    int pairs[$];
    int requests;
    int denials;
    int no_time;
    int replays;
    int replay_marked;
    logic [63:0] t;
    requests = 2000;
    void'($value$plusargs("requests=%d", requests));
    env.sb.max_cycles = 8_000_000;
    bucket_bring_up();
    find_set_keys(0, 5, TENANT_A, ROUTE_A, METHOD_GET, set_digests);

    env.program_policy(1, 20, 15, MS);
    env.program_policy(2, 40, 40, 2 * MS, ACTION_ALLOW, 1'b1);
    env.program_policy(3, 20, 20, MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN, 6);
    env.program_policy(4, 30, 4, 64'd1_500_000, ACTION_ALLOW, 1'b1, RESP_OKAY, POLICY_GCRA, 5);
    env.program_policy(5, 8, 8, MS, ACTION_DENY);
    env.program_policy(6, 12, 12, MS, ACTION_DENY, 1'b0, RESP_OKAY, POLICY_GCRA, 4);
    place_tiers(retry_tenant(1), ROUTE_A, 3'b001, 1);
    place_tiers(retry_tenant(2), ROUTE_A, 3'b001, 3);
    place_tiers(retry_tenant(3), ROUTE_A, 3'b001, 4);
    place_tiers(retry_tenant(4), ROUTE_A, 3'b001, 5);
    place_tiers(retry_tenant(5), ROUTE_B, 3'b111, 2, 3, 6);
    place_tiers(retry_tenant(6), ROUTE_B, 3'b011, 4, 1);

    // Keys on their own rows, and five that share one row of tier 0
    for (int key = 0; key < 4; key++) begin
      logic [127:0] digest;
      digest = env.random_digest();
      pairs.push_back(retry_key(retry_tenant(1), ROUTE_A, digest));
      pairs.push_back(retry_key(retry_tenant(2 + key % 2), ROUTE_A, digest));
      pairs.push_back(retry_key(retry_tenant(5 + key % 2), ROUTE_B, digest));
    end
    foreach (set_digests[i]) begin
      pairs.push_back(retry_key(retry_tenant(4), ROUTE_A, set_digests[i]));
      if (i < 2) pairs.push_back(retry_key(retry_tenant(3), ROUTE_A, set_digests[i]));
    end
    env.enable(1'b1);
    anchor();

    env.note($sformatf("%0d requests on %0d key and profile pairs, each one alone", requests,
                       pairs.size()));
    denials = 0;
    no_time = 0;
    replays = 0;
    replay_marked = 0;
    t = ANCHOR_TS + 1000;
    for (int i = 0; i < requests; i++) begin
      logic [31:0] tag;
      logic [63:0] ts;
      logic [15:0] field;
      int key;
      int cost;
      int pick;
      key  = pairs[$urandom_range(pairs.size() - 1)];
      pick = $urandom_range(99);
      cost = pick < 70 ? 1 : pick < 90 ? $urandom_range(4, 2) : pick < 97 ? 0 : $urandom_range(9, 5);
      t = t + $urandom_range(6000);
      ts = $urandom_range(9) == 0 ? t - $urandom_range(20_000, 1) : t;
      tag = send_key(key, ts, cost);
      env.drain();
      if (!decided.exists(tag) || int'(decided[tag].verdict) != DENY) continue;

      // Present the denied call again alone at its timestamp plus the decoded wait
      denials++;
      field = retry_of(tag);
      env.sb.check(field != 0, $sformatf("denied call %h (key %0d, cost %0d) has retry 0", tag, key,
                                         cost));
      if (field == NO_TIME) begin
        no_time++;
        continue;
      end
      ts  = ts + retry_decode(field);
      tag = send_key(key, ts, cost);
      env.drain();
      replays++;
      if (ts > t) t = ts;
      if (!decided.exists(tag)) continue;
      if (int'(decided[tag].verdict) == MARK) replay_marked++;
      env.sb.check(int'(decided[tag].verdict) != DENY, $sformatf(
                   "replay %h of key %0d, cost %0d at %0d after retry %h: denied",
                   tag,
                   key,
                   cost,
                   ts,
                   field
                   ));
      if (replays % 50 == 0) env.note($sformatf("%0d requests, %0d replays", i + 1, replays));
    end
    env.figure($sformatf(
               "%0d requests, %0d denied, %0d with no time, %0d replayed (%0d marked), at least %0d needed",
               requests,
               denials,
               no_time,
               replays,
               replay_marked,
               REPLAY_MIN
               ));
    env.sb.check(replays >= REPLAY_MIN, $sformatf(
                 "only %0d replays, at least %0d needed", replays, REPLAY_MIN));
    env.check_events();
  endtask

endclass
