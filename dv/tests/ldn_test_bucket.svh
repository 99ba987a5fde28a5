// Token-bucket and GCRA policy tests

class ldn_test_bucket extends ldn_test_corners;

  localparam longint unsigned HOUR = 64'd3_600_000_000_000;

  // A first request at 4 W or more past a policy's window start restarts the policy there, so a
  // first request at this time anchors every policy of every W at it
  localparam longint unsigned ANCHOR_TS = 64'd14_401_000_000_000;

  localparam logic [19:0] TENANT_C = 20'h0_0033;
  localparam logic [19:0] TENANT_IDLE = 20'h0_0999;
  localparam logic [47:0] RING_BASE = 48'h0000_1234_5000;
  localparam int RING_SLOTS = 256;
  localparam int UNCHECKED = -1;
  localparam int ALLOW = 0;
  localparam int MARK = 1;
  localparam int DENY = 2;
  localparam int COUNT_NONE = 24'hFF_FFFF;

  // One call of a directed sequence with its expected decision
  typedef struct {
    int              key;
    longint unsigned offset;
    int              cost;
    int              verdict;
    int              tier;
    longint          remaining;
    longint          reset_ns;
  } call_t;

  // One checked decision of a long sequence, by position
  typedef struct {
    int     index;
    int     verdict;
    longint remaining;
    longint reset_ns;
  } point_t;

  decision_t decided[logic [31:0]];
  bit watching;
  logic [127:0] digests[$];
  logic [19:0] tenants[$];
  longint unsigned windows[$];

  function new(ldn_env env);
    super.new(env);
    watching = 1'b0;
  endfunction

  // Collect every decision by its tag
  task watch_decisions();
    if (watching) return;
    watching = 1'b1;
    fork
      forever begin
        decision_t decision;
        @(posedge env.vif.clk);
        if (env.vif.rst_n && env.vif.m_dec_tvalid && env.vif.m_dec_tready) begin
          decision = decision_t'(env.vif.m_dec_tdata);
          decided[decision.tag] = decision;
        end
      end
    join_none
  endtask

  task bucket_bring_up();
    env.bring_up();
    watch_decisions();
  endtask

  // Key of one tier-0 policy, counted by the request's cost
  task add_key(input logic [19:0] tenant, input longint unsigned window);
    digests.push_back(env.random_digest());
    tenants.push_back(tenant);
    windows.push_back(window);
  endtask

  task place_single(input logic [19:0] tenant, input int policy);
    env.place_profile(tenant, ROUTE_A, METHOD_GET, env.make_profile(
                      3'b001, policy, TEMPLATE_DIGEST, 0, 0, 0, 0, 1'b0));
  endtask

  function logic [31:0] call(input logic [127:0] digest, input logic [19:0] tenant,
                             input logic [63:0] ts, input int cost = 1);
    logic [31:0] tag;
    tag = env.next_tag;
    env.send(digest, tenant, ROUTE_A, METHOD_GET, 16'(cost), ts);
    return tag;
  endfunction

  function void expect_decision(input logic [31:0] tag, input string what, input int verdict,
                                input int tier, input longint remaining, input longint reset_ns,
                                input bit table_full = 1'b0);
    decision_t seen;
    if (!decided.exists(tag)) begin
      env.sb.check(1'b0, $sformatf("%s: no decision for tag %h", what, tag));
      return;
    end
    seen = decided[tag];
    env.sb.check(
        int'(seen.verdict) == verdict && (tier < 0 || int'(seen.tier) == tier)
            && (remaining < 0 || longint'(seen.remaining) == remaining)
            && (reset_ns < 0 || longint'(seen.reset_ns) == reset_ns)
            && seen.table_full == table_full,
        $sformatf(
        "%s: verdict %0d tier %0d remaining %0d reset %0d full %0d, test expected %0d %0d %0d %0d %0d",
        what,
        seen.verdict,
        seen.tier,
        seen.remaining,
        seen.reset_ns,
        seen.table_full,
        verdict,
        tier,
        remaining,
        reset_ns,
        table_full
        ));
  endfunction

  // Anchor every policy with one request that no tier takes part in
  task anchor();
    logic [31:0] tag;
    env.note($sformatf("anchor every policy at %0d", ANCHOR_TS));
    tag = call(env.random_digest(), TENANT_IDLE, ANCHOR_TS);
    env.drain();
    expect_decision(tag, "anchor request", ALLOW, REPORTED_NONE, COUNT_NONE, 0);
  endtask

  task read_label(input int policy, output logic [19:0] label, output logic [63:0] start);
    logic [31:0] value;
    env.policy_read(policy);
    env.read(REG_POL_LABEL, value);
    label = value[19:0];
    env.read64(REG_POL_START_LO, start);
  endtask

  // Stored bucket value of a key's way in one tier
  task read_bucket(input int key, input int tier, output logic [34:0] stored);
    logic [31:0] status;
    logic [31:0] curr;
    logic [31:0] prev;
    logic [15:0] base;
    env.counter_request(digests[key], tenants[key], ROUTE_A, METHOD_GET, 1'b0);
    base = REG_CTR_RESULT + CTR_RESULT_STRIDE * 16'(tier);
    env.read(base + CTR_STATUS_OFFSET, status);
    env.read(base + CTR_CURR_OFFSET, curr);
    env.read(base + CTR_PREV_OFFSET, prev);
    env.sb.check(status[CTR_STATUS_HIT_BIT], $sformatf("key %0d has no way in tier %0d", key, tier
                 ));
    env.sb.check(prev[23:11] == 0, $sformatf(
                 "key %0d: previous count %h has bits 23:11 set", key, prev));
    stored = {prev[10:0], curr[23:0]};
  endtask

  task expect_bucket(input int key, input int tier, input logic [34:0] expected);
    logic [34:0] stored;
    read_bucket(key, tier, stored);
    env.sb.check(
        stored == expected, $sformatf(
        "key %0d tier %0d holds U x 2^10 = %0d, test expected %0d", key, tier, stored, expected));
  endtask

  task produced(output int unsigned count);
    logic [31:0] value;
    count = 0;
    if (!model.events_present) return;
    env.check_events();
    env.read(REG_PROD_INDEX, value);
    count = value;
  endtask

  // Records written since the given count, compared by tag and tier
  task expect_records(input int unsigned first, input logic [31:0] tags[$], input int tiers[$],
                      input string what);
    int unsigned last;
    if (!model.events_present) return;
    produced(last);
    env.sb.check(last - first == tags.size(), $sformatf(
                 "%s: %0d records written, test expected %0d", what, last - first, tags.size()));
    if (last - first != tags.size()) return;
    foreach (tags[i]) begin
      longint unsigned address;
      record_t record;
      address = 64'(RING_BASE) + 64'(32 * ((first + i) % RING_SLOTS));
      record  = record_t'({env.mem.memory[address+16], env.mem.memory[address]});
      env.sb.check(record.tag == tags[i] && int'(record.tier) == tiers[i], $sformatf(
                   "%s: record %0d has tag %h tier %0d, test expected tag %h tier %0d",
                   what,
                   i,
                   record.tag,
                   record.tier,
                   tags[i],
                   tiers[i]
                   ));
    end
  endtask

  // Send a directed sequence from the anchor, then check every decision and, for one tier, the
  // records: one at the first denial of each key in each window
  task run_calls(input call_t calls[$], input string what, input bit single_tier = 1'b1,
                 input int record_calls[$] = '{}, input int record_tiers[$] = '{});
    logic [31:0] tags[$];
    logic [31:0] record_tags[$];
    int record_tier_list[$];
    longint unsigned denied_window[int];
    int unsigned first;
    produced(first);
    foreach (calls[i]) begin
      tags.push_back(
          call(
          digests[calls[i].key], tenants[calls[i].key], ANCHOR_TS + calls[i].offset, calls[i].cost
          ));
    end
    env.drain();
    foreach (calls[i]) begin
      expect_decision(tags[i], $sformatf(
                      "%s call %0d (key %0d at +%0d ns)", what, i, calls[i].key, calls[i].offset),
                      calls[i].verdict, calls[i].tier, calls[i].remaining, calls[i].reset_ns);
    end

    // Find the denials that write records
    if (single_tier) begin
      foreach (calls[i]) begin
        int key;
        longint unsigned window_number;
        key = calls[i].key;
        window_number = calls[i].offset / windows[key];
        if (calls[i].verdict != DENY) continue;
        if (denied_window.exists(key) && denied_window[key] == window_number + 1) continue;
        denied_window[key] = window_number + 1;
        record_tags.push_back(tags[i]);
        record_tier_list.push_back(0);
      end
    end else begin
      foreach (record_calls[i]) begin
        record_tags.push_back(tags[record_calls[i]]);
        record_tier_list.push_back(record_tiers[i]);
      end
    end
    expect_records(first, record_tags, record_tier_list, what);
  endtask

  // Token bucket alone: burst, marks, refill ticks, cost above B, boundary and a gap
  task test_bucket_token();
    call_t calls[$];
    bucket_bring_up();
    env.program_policy(1, 10, 3, 10 * MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN, 5);
    place_single(TENANT_A, 1);
    add_key(TENANT_A, 10 * MS);
    env.enable(1'b1);
    anchor();

    env.note("token bucket of 10 per 10 ms, B 5, soft mark 3");
    calls = '{
        '{0, 64'd100, 1, 0, 0, 4, 64'd999_900},
        '{0, 64'd101, 1, 0, 0, 3, 64'd1_999_899},
        '{0, 64'd102, 1, 0, 0, 2, 64'd2_999_898},
        '{0, 64'd103, 1, 1, 0, 1, 64'd3_999_897},
        '{0, 64'd104, 1, 1, 0, 0, 64'd4_999_896},
        '{0, 64'd105, 1, 2, 0, 0, 64'd4_999_895},
        '{0, 64'd999_999, 1, 2, 0, 0, 64'd4_000_001},
        '{0, 64'd1_000_000, 1, 1, 0, 0, 64'd5_000_000},
        '{0, 64'd1_000_001, 1, 2, 0, 0, 64'd4_999_999},
        '{0, 64'd2_500_000, 6, 2, 0, 1, 64'd3_500_000},
        '{0, 64'd2_500_001, 2, 2, 0, 1, 64'd3_499_999},
        '{0, 64'd9_999_999, 1, 0, 0, 4, 64'd1},
        '{0, 64'd10_000_000, 1, 0, 0, 4, 64'd1_000_000},
        '{0, 64'd10_000_000, 1, 0, 0, 3, 64'd2_000_000},
        '{0, 64'd35_000_000, 5, 1, 0, 0, 64'd5_000_000},
        '{0, 64'd35_000_001, 1, 2, 0, 0, 64'd4_999_999}
    };
    run_calls(calls, "token");
    expect_bucket(0, 0, 35'd10_240);
    env.policy_read(1);
    if (model.stats_present) env.stats_request(1, 1'b0);
  endtask

  // GCRA alone: burst, continuous drain, marks, boundary and a gap
  task test_bucket_gcra();
    call_t calls[$];
    bucket_bring_up();
    env.program_policy(2, 100, 2, 10 * MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA, 4);
    place_single(TENANT_A, 2);
    add_key(TENANT_A, 10 * MS);
    env.enable(1'b1);
    anchor();

    // D stays at 2^-10 of a call from 100 to 104 ns, so the idle key meets the burst as at one
    // instant and admits exactly B calls
    env.note("GCRA of 100 per 10 ms, B 4, soft mark 2");
    calls = '{
        '{0, 64'd100, 1, 0, 0, 3, 64'd99_998},
        '{0, 64'd101, 1, 0, 0, 2, 64'd199_997},
        '{0, 64'd102, 1, 1, 0, 1, 64'd299_996},
        '{0, 64'd103, 1, 1, 0, 0, 64'd399_995},
        '{0, 64'd104, 1, 2, 0, 0, 64'd399_994},
        '{0, 64'd100_103, 1, 1, 0, 0, 64'd399_995},
        '{0, 64'd100_104, 1, 2, 0, 0, 64'd399_994},
        '{0, 64'd200_103, 1, 1, 0, 0, 64'd399_995},
        '{0, 64'd200_104, 1, 2, 0, 0, 64'd399_994},
        '{0, 64'd450_000, 2, 1, 0, 0, 64'd350_098},
        '{0, 64'd450_001, 1, 2, 0, 0, 64'd350_097},
        '{0, 64'd9_999_999, 1, 0, 0, 3, 64'd99_904},
        '{0, 64'd10_000_000, 1, 0, 0, 2, 64'd199_903},
        '{0, 64'd35_000_000, 4, 1, 0, 0, 64'd400_000},
        '{0, 64'd35_000_001, 1, 2, 0, 0, 64'd399_999}
    };
    run_calls(calls, "GCRA");
    expect_bucket(0, 0, 35'd55_296);
    env.policy_read(2);
    if (model.stats_present) env.stats_request(2, 1'b0);
  endtask

  // Sliding window, token bucket and GCRA on the three tiers of one request
  task test_bucket_mixed();
    call_t calls[$];
    int record_calls[$];
    int record_tiers[$];
    bucket_bring_up();
    env.program_policy(3, 5, 5, 10 * MS);
    env.program_policy(4, 10, 3, 10 * MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN, 3);
    env.program_policy(5, 100, 4, 10 * MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA, 4);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(
                      3'b111, 3, TEMPLATE_DIGEST, 4, TEMPLATE_TENANT, 5, TEMPLATE_ROUTE, 1'b1));
    add_key(TENANT_A, 10 * MS);
    add_key(TENANT_A, 10 * MS);
    env.enable(1'b1);
    anchor();

    env.note("two keys of one tenant and route: sliding 5, token 10 B 3, GCRA 100 B 4 per 10 ms");
    calls = '{
        '{0, 64'd100, 1, 0, 1, 2, 64'd999_900},
        '{0, 64'd101, 1, 0, 1, 1, 64'd1_999_899},
        '{0, 64'd102, 1, 0, 1, 0, 64'd2_999_898},
        '{0, 64'd103, 1, 2, 1, 0, 64'd2_999_897},
        '{1, 64'd104, 1, 2, 1, 0, 64'd2_999_896},
        '{1, 64'd1_000_001, 1, 0, 1, 0, 64'd2_999_999},
        '{0, 64'd2_000_001, 1, 0, 1, 0, 64'd2_999_999},
        '{0, 64'd2_000_002, 1, 2, 1, 0, 64'd2_999_998},
        '{1, 64'd3_000_001, 1, 0, 1, 0, 64'd2_999_999},
        '{0, 64'd5_000_001, 1, 0, 0, 0, 64'd4_999_999},
        '{1, 64'd5_000_002, 1, 0, 1, 0, 64'd2_999_998},
        '{1, 64'd5_000_003, 1, 2, 1, 0, 64'd2_999_997},
        '{0, 64'd9_000_001, 1, 2, 0, 0, 64'd999_999}
    };
    record_calls = '{3, 12};
    record_tiers = '{1, 0};
    run_calls(calls, "mixed", 1'b0, record_calls, record_tiers);
    for (int key = 0; key < 2; key++) begin
      env.counter_request(digests[key], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    end
    for (int policy = 3; policy <= 5; policy++) env.policy_read(policy);
  endtask

  // One stream of B1: a call early in a window, a restart 10 us before its end, then calls
  // 10 ns apart back to back across the boundary
  task boundary_stream(input int key, input longint unsigned base, input int cost,
                       input int admitted_calls, input int admitted_cost, input point_t points[$],
                       input int record_calls[$], input string what,
                       inout logic [31:0] record_tags[$], inout int record_tiers[$]);
    logic [31:0] tags[$];
    int calls_in;
    int cost_in;
    tags.push_back(call(digests[key], tenants[key], ANCHOR_TS + base + 500_000));
    for (int i = 0; i < 2000; i++) begin
      tags.push_back(
          call(digests[key], tenants[key], ANCHOR_TS + base + 99_990_000 + 64'(10 * i), cost));
    end
    env.drain();

    expect_decision(tags[0], $sformatf("%s early call", what), ALLOW, 0, UNCHECKED, UNCHECKED);
    calls_in = 0;
    cost_in  = 0;
    for (int i = 1; i < tags.size(); i++) begin
      if (decided.exists(tags[i]) && int'(decided[tags[i]].verdict) != DENY) begin
        calls_in++;
        cost_in += cost;
      end
    end
    env.note($sformatf(
             "%s: %0d calls and cost %0d admitted from the restart on", what, calls_in, cost_in));
    env.sb.check(
        cost_in <= 101, $sformatf(
        "%s: cost %0d admitted across the boundary, B plus one refill allows 101", what, cost_in));
    env.sb.check(calls_in == admitted_calls && cost_in == admitted_cost, $sformatf(
                 "%s: %0d calls of cost %0d admitted, test expected %0d of %0d",
                 what,
                 calls_in,
                 cost_in,
                 admitted_calls,
                 admitted_cost
                 ));
    foreach (points[i]) begin
      expect_decision(tags[points[i].index], $sformatf("%s call %0d", what, points[i].index),
                      points[i].verdict, 0, points[i].remaining, points[i].reset_ns);
    end
    foreach (record_calls[i]) begin
      record_tags.push_back(tags[record_calls[i]]);
      record_tiers.push_back(0);
    end
  endtask

  // B1: a hot key on each bucket type across a boundary right after a restart
  task test_bucket_boundary();
    point_t points[$];
    logic [31:0] record_tags[$];
    int record_tiers[$];
    int unsigned first;
    longint unsigned window;
    window = 100 * MS;
    bucket_bring_up();
    env.program_policy(1, 100, 100, window, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN, 100);
    env.program_policy(2, 100, 100, window, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA, 100);
    place_single(TENANT_A, 1);
    place_single(TENANT_B, 2);
    add_key(TENANT_A, window);
    add_key(TENANT_A, window);
    add_key(TENANT_B, window);
    add_key(TENANT_B, window);
    env.enable(1'b1);
    anchor();
    produced(first);

    env.note("token bucket of 100 per 100 ms, B 100, calls of cost 100");
    points = '{
        '{1, 0, 0, 64'd99_010_000},
        '{2, 2, 0, 64'd99_009_990},
        '{1001, 2, 1, 64'd99_000_000}
    };
    boundary_stream(0, 0, 100, 1, 100, points, '{2, 1001}, "token cost 100", record_tags,
                    record_tiers);

    env.note("token bucket, calls of cost 1");
    points = '{
        '{1, 0, 99, 64'd10_000},
        '{2, 0, 98, 64'd1_009_990},
        '{101, 2, 0, 64'd99_009_000},
        '{1001, 0, 0, 64'd100_000_000},
        '{1002, 2, 0, 64'd99_999_990}
    };
    boundary_stream(1, 3 * window, 1, 101, 101, points, '{101, 1002}, "token cost 1", record_tags,
                    record_tiers);

    env.note("GCRA of 100 per 100 ms, B 100, calls of cost 100");
    points = '{
        '{1, 0, 0, 64'd99_999_258},
        '{2, 2, 0, 64'd99_999_248},
        '{1001, 2, 0, 64'd99_989_258}
    };
    boundary_stream(2, 6 * window, 100, 1, 100, points, '{2, 1001}, "GCRA cost 100", record_tags,
                    record_tiers);

    env.note("GCRA, calls of cost 1");
    points = '{
        '{1, 0, 99, 64'd999_258},
        '{2, 0, 98, 64'd1_999_248},
        '{100, 0, 0, 64'd99_998_268},
        '{101, 2, 0, 64'd99_998_258},
        '{1001, 2, 0, 64'd99_989_258}
    };
    boundary_stream(3, 9 * window, 1, 100, 100, points, '{101, 1001}, "GCRA cost 1", record_tags,
                    record_tiers);

    expect_records(first, record_tags, record_tiers, "boundary");
    for (int key = 0; key < 4; key++) begin
      env.counter_request(digests[key], tenants[key], ROUTE_A, METHOD_GET, 1'b0);
    end
    expect_hits(COVER_STRADDLE, "same-key pair straddling a boundary in flight");
  endtask

  // B2: limit 2^24 - 1 and B 1,000,000, a restart near the end of a window, then a hot key of
  // cost 65,535 through the next window
  task test_bucket_large();
    logic [34:0] middle[2];
    middle = '{35'd18_148_901_888, 35'd18_148_902_758};
    bucket_bring_up();
    env.program_policy(1, COUNT_MAX, COUNT_MAX, MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN,
                       1_000_000);
    env.program_policy(2, COUNT_MAX, COUNT_MAX, MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA,
                       1_000_000);
    place_single(TENANT_A, 1);
    place_single(TENANT_B, 2);
    add_key(TENANT_A, MS);
    add_key(TENANT_B, MS);
    env.enable(1'b1);
    anchor();

    for (int key = 0; key < 2; key++) begin
      logic [31:0] tags[$];
      logic [63:0] base;
      longint unsigned cost_in;
      longint unsigned bound;
      int calls_in;
      int window_calls;
      string what;
      tags.delete();
      what = key == 0 ? string'("token bucket") : string'("GCRA");
      base = ANCHOR_TS + 64'(3 * key) * MS;

      env.note($sformatf("%s: restart 10 us before the end of a window, 50 calls", what));
      for (int i = 0; i < 50; i++) begin
        tags.push_back(call(digests[key], tenants[key], base + 990_000 + 64'(200 * i), 65535));
      end
      env.drain();
      window_calls = 0;
      foreach (tags[i]) begin
        if (decided.exists(tags[i]) && int'(decided[tags[i]].verdict) != DENY) window_calls++;
      end
      env.sb.check(
          window_calls == 17, $sformatf(
          "%s: %0d calls admitted before the boundary, test expected 17", what, window_calls));

      // U is past 2^24 here and must not saturate
      expect_bucket(key, 0, middle[key]);

      env.note($sformatf("%s: 5,001 calls 200 ns apart through the next window", what));
      for (int i = 0; i < 5001; i++) begin
        tags.push_back(call(digests[key], tenants[key], base + MS + 64'(200 * i), 65535));
      end
      env.drain();
      calls_in = 0;
      foreach (tags[i]) begin
        if (decided.exists(tags[i]) && int'(decided[tags[i]].verdict) != DENY) calls_in++;
      end
      cost_in = 64'(calls_in) * 65535;
      bound   = 1_000_000 + (64'(COUNT_MAX) * (1_010_000) + MS - 1) / MS;
      env.note(
          $sformatf(
          "%s: %0d calls, cost %0d admitted, the rule allows %0d", what, calls_in, cost_in, bound));
      env.sb.check(cost_in <= bound, $sformatf(
                   "%s: cost %0d admitted, more than B plus refill %0d", what, cost_in, bound));
      env.sb.check(calls_in == 273, $sformatf(
                   "%s: %0d calls admitted, test expected 273", what, calls_in));
    end
  endtask

  // Drain K1 of a rewritten policy, rewrite it while K2 calls are in flight, then check K1
  task rewrite_step(input int limit, input int soft_mark, input longint unsigned window,
                    input int policy_type, input int burst, input bit restarts,
                    input longint remaining[$], input longint resets[$], input string what);
    logic [19:0] label_before;
    logic [63:0] start_before;
    logic [19:0] label_after;
    logic [63:0] start_after;
    logic [31:0] tags[$];
    logic [63:0] ts;
    longint unsigned sent_before;
    int queued;
    ts = ANCHOR_TS + 500_000;
    read_label(1, label_before, start_before);

    env.note($sformatf("rewrite with %s while another key of the policy is in flight", what));
    for (int i = 0; i < 600; i++) void'(call(digests[1], TENANT_A, ts));
    sent_before = env.req.sent;
    env.program_policy(1, limit, soft_mark, window, ACTION_ALLOW, 1'b0, RESP_OKAY, policy_type,
                       burst);
    queued = env.req.beats.size();
    env.sb.check(env.req.sent > sent_before && queued > 0, $sformatf(
                 "%s: %0d calls accepted during the write and %0d still queued at its response",
                 what,
                 env.req.sent - sent_before,
                 queued
                 ));
    foreach (remaining[i]) tags.push_back(call(digests[0], TENANT_A, ts));
    env.drain();

    foreach (remaining[i]) begin
      int verdict;
      verdict = remaining[i] < 0 ? DENY : ALLOW;
      expect_decision(tags[i], $sformatf("%s, K1 call %0d", what, i), verdict, 0,
                      remaining[i] < 0 ? 0 : remaining[i], resets[i]);
    end
    read_label(1, label_after, start_after);
    if (restarts) begin
      env.sb.check(label_after == 20'(label_before + 20'd3) && start_after == ts, $sformatf(
                   "%s: label %0d start %0d after the write, test expected %0d at %0d",
                   what,
                   label_after,
                   start_after,
                   20'(label_before + 20'd3),
                   ts
                   ));
    end else begin
      env.sb.check(label_after == label_before && start_after == start_before, $sformatf(
                   "%s: label %0d start %0d after the write, test expected %0d at %0d",
                   what,
                   label_after,
                   start_after,
                   label_before,
                   start_before
                   ));
    end
  endtask

  // B3: every field whose change restarts a bucket policy, rewritten with requests in flight
  task test_bucket_rewrite();
    logic [31:0] tags[$];
    logic [63:0] ts;
    bucket_bring_up();
    env.program_policy(1, 10, 100, 10 * MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN, 5);
    place_single(TENANT_A, 1);
    add_key(TENANT_A, 10 * MS);
    add_key(TENANT_A, 10 * MS);
    env.enable(1'b1);
    anchor();

    env.note("K1 takes the burst of 5 and is denied");
    ts = ANCHOR_TS + 500_000;
    for (int i = 0; i < 6; i++) tags.push_back(call(digests[0], TENANT_A, ts));
    env.drain();
    for (int i = 0; i < 5; i++) begin
      expect_decision(tags[i], $sformatf("K1 burst call %0d", i), ALLOW, 0, 4 - i,
                      1_000_000 * (i + 1) - 500_000);
    end
    expect_decision(tags[5], "K1 after its burst", DENY, 0, 0, 4_500_000);

    rewrite_step(10, 90, 10 * MS, POLICY_TOKEN, 5, 1'b0, '{-1}, '{4_500_000}, "soft mark only");
    rewrite_step(10, 90, 20 * MS, POLICY_TOKEN, 5, 1'b1, '{4, 3, 2, 1, 0, -1},
                 '{2_000_000, 4_000_000, 6_000_000, 8_000_000, 10_000_000, 10_000_000}, "W 20 ms");
    rewrite_step(20, 90, 20 * MS, POLICY_TOKEN, 5, 1'b1, '{4, 3, 2, 1, 0, -1},
                 '{1_000_000, 2_000_000, 3_000_000, 4_000_000, 5_000_000, 5_000_000}, "limit 20");
    rewrite_step(20, 90, 20 * MS, POLICY_TOKEN, 8, 1'b1, '{7, 6, 5, 4, 3, 2, 1, 0, -1},
                 '{
                     1_000_000,
                     2_000_000,
                     3_000_000,
                     4_000_000,
                     5_000_000,
                     6_000_000,
                     7_000_000,
                     8_000_000,
                     8_000_000
                 },
                 "B 8");
    rewrite_step(20, 90, 20 * MS, POLICY_GCRA, 8, 1'b1, '{7, 6, 5, 4, 3, 2, 1, 0, -1},
                 '{
                     1_000_000,
                     2_000_000,
                     3_000_000,
                     4_000_000,
                     5_000_000,
                     6_000_000,
                     7_000_000,
                     8_000_000,
                     8_000_000
                 },
                 "type GCRA");
    rewrite_step(20, 90, 20 * MS, POLICY_SLIDING, 8, 1'b1, '{19, 18, 17},
                 '{20_000_000, 20_000_000, 20_000_000}, "type sliding window");
    env.counter_request(digests[0], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    if (model.stats_present) env.stats_request(1, 1'b0);
  endtask

  // B4: GCRA restart where the drain is 10 + 1/128 calls
  task test_bucket_gcra_fraction();
    call_t calls[$];
    bucket_bring_up();
    env.program_policy(1, 1000, 1000, 64'd1_024_000_000, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA,
                       1);
    place_single(TENANT_A, 1);
    add_key(TENANT_A, 64'd1_024_000_000);
    env.enable(1'b1);
    anchor();

    // One call per 1.024 ms. The call at 10.248 ms restarts at D = 10 + 1/128, so a call at
    // D = 11 is denied and one at its reset time, where D = 11 + 1/128, conforms.
    env.note("GCRA of 1000 per 1.024 s, B 1, restart at a fractional drain");
    calls = '{
        '{0, 64'd0, 1, 0, 0, 0, 64'd1_024_000},
        '{0, 64'd10_248_000, 1, 0, 0, 0, 64'd1_024_000},
        '{0, 64'd11_264_000, 1, 2, 0, 0, 64'd8_000},
        '{0, 64'd11_272_000, 1, 0, 0, 0, 64'd1_024_000},
        '{0, 64'd11_273_000, 1, 2, 0, 0, 64'd1_023_000},
        '{0, 64'd11_273_001, 1, 2, 0, 0, 64'd1_022_999}
    };
    run_calls(calls, "GCRA fraction");
    expect_bucket(0, 0, 35'd12_296);
  endtask

  // B5: reset times just before a refill tick and just before a boundary
  task test_bucket_reset_time();
    call_t calls[$];
    bucket_bring_up();
    env.program_policy(1, 10, 2, 10 * MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN, 2);
    env.program_policy(2, 1, 1, HOUR, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN, 1);
    env.program_policy(3, 1, 1, HOUR, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA, 1);
    place_single(TENANT_A, 1);
    place_single(TENANT_B, 2);
    place_single(TENANT_C, 3);
    add_key(TENANT_A, 10 * MS);
    add_key(TENANT_B, HOUR);
    add_key(TENANT_C, HOUR);
    env.enable(1'b1);
    anchor();

    // The last call of each key has cost B and comes at the time plus reset_ns of the key's call
    // before it, so it must conform
    env.note("token bucket ticks of 1 ms, then one call an hour on each bucket type");
    calls = '{
        '{0, 64'd0, 1, 0, 0, 1, 64'd1_000_000},
        '{0, 64'd0, 1, 0, 0, 0, 64'd2_000_000},
        '{0, 64'd999_999, 1, 2, 0, 0, 64'd1_000_001},
        '{0, 64'd1_000_000, 1, 0, 0, 0, 64'd2_000_000},
        '{0, 64'd1_000_001, 1, 2, 0, 0, 64'd1_999_999},
        '{0, 64'd1_000_001, 1, 2, 0, 0, 64'd1_999_999},
        '{0, 64'd9_999_999, 1, 0, 0, 1, 64'd1},
        '{0, 64'd9_999_999, 1, 0, 0, 0, 64'd1_000_001},
        '{0, 64'd11_000_000, 2, 0, 0, 0, 64'd2_000_000},
        '{1, 64'd3_599_000_000_000, 1, 0, 0, 0, 64'd1_000_000_000},
        '{2, 64'd3_599_000_000_001, 1, 0, 0, 0, 64'd3_597_484_374_999},
        '{1, 64'd3_600_000_000_000, 1, 0, 0, 0, 64'd3_600_000_000_000},
        '{1, 64'd3_600_000_000_001, 1, 2, 0, 0, 64'd3_599_999_999_999},
        '{2, 64'd3_600_000_000_001, 1, 2, 0, 0, 64'd3_596_484_374_999},
        '{2, 64'd3_600_000_000_002, 1, 2, 0, 0, 64'd3_596_484_374_998},
        '{2, 64'd7_199_000_000_000, 1, 0, 0, 0, 64'd3_597_484_375_000},
        '{1, 64'd7_200_000_000_000, 1, 0, 0, 0, 64'd3_600_000_000_000},
        '{2, 64'd10_796_484_375_000, 1, 0, 0, 0, 64'd3_600_000_000_000}
    };
    run_calls(calls, "reset time");
    expect_bucket(1, 0, 35'd1024);
    expect_bucket(2, 0, 35'd2047);
  endtask

  // B6: a cost above B is denied on each bucket type and changes nothing
  task test_bucket_cost_above_burst();
    call_t calls[$];
    bucket_bring_up();
    env.program_policy(1, 100, 100, 10 * MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN, 10);
    env.program_policy(2, 100, 100, 10 * MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA, 10);
    place_single(TENANT_A, 1);
    place_single(TENANT_B, 2);
    add_key(TENANT_A, 10 * MS);
    add_key(TENANT_B, 10 * MS);
    env.enable(1'b1);
    anchor();

    // A bucket filled to exactly B still takes a call of cost 0
    env.note("B 10: costs 11 and 20 on an idle and on a drained bucket, then costs 10, 0 and 1");
    calls = '{
        '{0, 64'd100, 11, 2, 0, 10, 64'd0},
        '{1, 64'd100, 11, 2, 0, 10, 64'd0},
        '{0, 64'd101, 10, 0, 0, 0, 64'd999_899},
        '{1, 64'd101, 10, 0, 0, 0, 64'd999_997},
        '{0, 64'd5_000_000, 20, 2, 0, 10, 64'd0},
        '{1, 64'd5_000_000, 20, 2, 0, 10, 64'd0},
        '{0, 64'd5_000_001, 10, 0, 0, 0, 64'd999_999},
        '{1, 64'd5_000_001, 10, 0, 0, 0, 64'd999_999},
        '{0, 64'd5_000_002, 0, 0, 0, 0, 64'd999_998},
        '{1, 64'd5_000_002, 0, 0, 0, 0, 64'd999_998},
        '{0, 64'd5_000_003, 1, 2, 0, 0, 64'd999_997},
        '{1, 64'd5_000_003, 1, 2, 0, 0, 64'd999_997}
    };
    run_calls(calls, "cost above B");
    expect_bucket(0, 0, 35'd61_440);
    expect_bucket(1, 0, 35'd61_440);
  endtask

  // Denied calls counted on each bucket type move the level, capped at B
  task test_bucket_count_denied();
    call_t calls[$];
    bucket_bring_up();
    env.program_policy(1, 10, 5, 10 * MS, ACTION_ALLOW, 1'b1, RESP_OKAY, POLICY_TOKEN, 5);
    env.program_policy(2, 10, 5, 10 * MS, ACTION_ALLOW, 1'b1, RESP_OKAY, POLICY_GCRA, 5);
    place_single(TENANT_A, 1);
    place_single(TENANT_B, 2);
    add_key(TENANT_A, 10 * MS);
    add_key(TENANT_B, 10 * MS);
    env.enable(1'b1);
    anchor();

    env.note("10 per 10 ms, B 5, denied calls counted");
    calls = '{
        '{0, 64'd100, 1, 0, 0, 4, 64'd999_900},
        '{1, 64'd100, 1, 0, 0, 4, 64'd999_900},
        '{0, 64'd101, 1, 0, 0, 3, 64'd1_999_899},
        '{1, 64'd101, 1, 0, 0, 3, 64'd1_999_899},
        '{0, 64'd102, 1, 0, 0, 2, 64'd2_999_898},
        '{1, 64'd102, 1, 0, 0, 2, 64'd2_999_898},
        '{0, 64'd103, 1, 0, 0, 1, 64'd3_999_897},
        '{1, 64'd103, 1, 0, 0, 1, 64'd3_999_897},
        '{0, 64'd104, 1, 0, 0, 0, 64'd4_999_896},
        '{1, 64'd104, 1, 0, 0, 0, 64'd4_999_896},
        '{0, 64'd1_500_000, 3, 2, 0, 0, 64'd4_500_000},
        '{1, 64'd1_500_000, 3, 2, 0, 0, 64'd5_000_000},
        '{0, 64'd1_500_001, 1, 2, 0, 0, 64'd4_499_999},
        '{1, 64'd1_500_001, 1, 2, 0, 0, 64'd4_999_999},
        '{0, 64'd8_000_000, 7, 2, 0, 0, 64'd5_000_000},
        '{1, 64'd8_000_000, 7, 2, 0, 0, 64'd5_000_000},
        '{0, 64'd8_000_001, 1, 2, 0, 0, 64'd4_999_999},
        '{1, 64'd8_000_001, 1, 2, 0, 0, 64'd4_999_999},
        '{0, 64'd10_000_001, 1, 0, 0, 1, 64'd3_999_999},
        '{1, 64'd10_000_001, 1, 0, 0, 1, 64'd3_999_999},
        '{0, 64'd19_999_999, 2, 0, 0, 3, 64'd1_000_001},
        '{1, 64'd19_999_999, 2, 0, 0, 3, 64'd1_999_025}
    };
    run_calls(calls, "count denied");
    expect_bucket(0, 0, 35'd11_264);
    expect_bucket(1, 0, 35'd12_287);
    expect_hits(COVER_COUNT_DENIED, "denied call counted");
  endtask

  // Report the first few wrong decisions of a long sequence and count the rest
  function void grid_check(input logic [31:0] tag, input string what, input int verdict,
                           input longint reset_ns, inout int wrong);
    decision_t seen;
    bit agrees;
    agrees = decided.exists(tag);
    if (agrees) begin
      seen = decided[tag];
      agrees = int'(seen.verdict) == verdict && seen.tier == 0 && seen.remaining == 0
          && longint'(seen.reset_ns) == reset_ns && !seen.table_full;
    end
    if (!agrees && wrong < 3) expect_decision(tag, what, verdict, 0, 0, reset_ns);
    if (!agrees) wrong++;
  endfunction

  // B7: token-bucket calls at, just before and just after the refill instants of 1 per us
  task test_bucket_grid();
    logic [31:0] tags[4][$];
    logic [31:0] record_tags[$];
    int record_tiers[$];
    int unsigned first;
    int admitted[4];
    int wrong[4];
    wrong = '{0, 0, 0, 0};
    bucket_bring_up();
    env.program_policy(1, 1000, 1000, MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN, 1);
    place_single(TENANT_A, 1);
    for (int key = 0; key < 4; key++) add_key(TENANT_A, MS);
    env.enable(1'b1);
    anchor();
    produced(first);

    // Key 0 calls at each instant k us, key 1 at k us + 1 ns, key 2 at 0 and at k us - 1 ns,
    // key 3 at k us - 1 ns and at k us
    env.note("four keys around the refill instants of one window");
    for (int k = 0; k < 1000; k++) begin
      logic [63:0] instant;
      instant = ANCHOR_TS + 64'(1000 * k);
      if (k > 0) tags[2].push_back(call(digests[2], TENANT_A, instant - 1));
      if (k > 0) tags[3].push_back(call(digests[3], TENANT_A, instant - 1));
      tags[0].push_back(call(digests[0], TENANT_A, instant));
      if (k == 0) tags[2].push_back(call(digests[2], TENANT_A, instant));
      if (k > 0) tags[3].push_back(call(digests[3], TENANT_A, instant));
      tags[1].push_back(call(digests[1], TENANT_A, instant + 1));
    end
    env.drain();

    // Token k is credited at k us exactly, so key 0 conforms at every instant, and key 3, which
    // took token k - 1, is denied 1 ns before instant k and conforms at it
    for (int k = 0; k < 1000; k++) begin
      grid_check(tags[0][k], $sformatf("key 0 at %0d us", k), ALLOW, 1000, wrong[0]);
      grid_check(tags[1][k], $sformatf("key 1 at %0d us + 1 ns", k), ALLOW, 999, wrong[1]);
    end
    for (int k = 2; k < 1000; k++) begin
      grid_check(tags[2][k], $sformatf("key 2 at %0d us - 1 ns", k), ALLOW, 1, wrong[2]);
      grid_check(tags[3][2*k-2], $sformatf("key 3 at %0d us - 1 ns", k), DENY, 1, wrong[3]);
    end
    for (int k = 1; k < 1000; k++) begin
      grid_check(tags[3][2*k-1], $sformatf("key 3 at %0d us", k), ALLOW, 1000, wrong[3]);
    end
    foreach (wrong[key]) begin
      env.sb.check(wrong[key] == 0, $sformatf(
                   "key %0d: %0d decisions differ from the refill grid", key, wrong[key]));
    end
    expect_decision(tags[2][0], "key 2 at 0", ALLOW, 0, 0, 1000);
    expect_decision(tags[2][1], "key 2 at 1 us - 1 ns", DENY, 0, 0, 1);
    expect_decision(tags[3][0], "key 3 at 1 us - 1 ns", ALLOW, 0, 0, 1);
    foreach (admitted[key]) begin
      admitted[key] = 0;
      foreach (tags[key][i]) begin
        if (decided.exists(tags[key][i]) && int'(decided[tags[key][i]].verdict) != DENY) begin
          admitted[key]++;
        end
      end
    end
    env.note($sformatf(
             "admitted at, after and before the instants, and around them: %0d, %0d, %0d, %0d",
             admitted[0],
             admitted[1],
             admitted[2],
             admitted[3]
             ));
    record_tags  = '{tags[2][1], tags[3][2]};
    record_tiers = '{0, 0};
    expect_records(first, record_tags, record_tiers, "grid");
    for (int key = 0; key < 4; key++) begin
      env.counter_request(digests[key], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    end
  endtask

  // B of 1 and of limit, W of 1 ms and of one hour, and gaps of two windows
  task test_bucket_shapes();
    call_t calls[$];
    bucket_bring_up();
    env.program_policy(1, 1000, 1000, MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN, 1000);
    env.program_policy(2, 10, 10, HOUR, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA, 1);
    place_single(TENANT_A, 1);
    place_single(TENANT_B, 2);
    add_key(TENANT_A, MS);
    add_key(TENANT_B, HOUR);
    env.enable(1'b1);
    anchor();

    // The last call of each key has cost B and comes at the time plus reset_ns of the key's call
    // before it, so it must conform
    env.note("token bucket of 1000 per 1 ms with B 1000, GCRA of 10 per hour with B 1");
    calls = '{
        '{0, 64'd0, 1000, 0, 0, 0, 64'd1_000_000},
        '{0, 64'd1, 1, 2, 0, 0, 64'd999_999},
        '{1, 64'd2, 1, 0, 0, 0, 64'd359_999_999_998},
        '{1, 64'd3, 1, 2, 0, 0, 64'd359_999_999_997},
        '{0, 64'd500_001, 500, 0, 0, 0, 64'd999_999},
        '{0, 64'd500_002, 1, 2, 0, 0, 64'd999_998},
        '{0, 64'd1_000_000, 500, 0, 0, 0, 64'd1_000_000},
        '{0, 64'd1_000_001, 1, 2, 0, 0, 64'd999_999},
        '{0, 64'd3_000_010, 1000, 0, 0, 0, 64'd999_990},
        '{0, 64'd3_000_011, 1, 2, 0, 0, 64'd999_989},
        '{0, 64'd4_000_000, 1000, 0, 0, 0, 64'd1_000_000}
    };
    run_calls(calls, "shapes");
    expect_bucket(0, 0, 35'd1_024_000);

    // Key 0's way expires while key 1 moves now on by hours, so a read of it then misses
    calls = '{
        '{1, 64'd360_000_000_000, 1, 0, 0, 0, 64'd360_000_000_000},
        '{1, 64'd360_000_001_000, 1, 2, 0, 0, 64'd359_999_999_000},
        '{1, 64'd360_000_352_000, 1, 2, 0, 0, 64'd359_999_648_000},
        '{1, 64'd7_205_000_000_000, 1, 0, 0, 0, 64'd359_921_875_000},
        '{1, 64'd7_205_000_000_001, 1, 2, 0, 0, 64'd359_921_874_999},
        '{1, 64'd7_564_921_875_000, 1, 0, 0, 0, 64'd360_000_000_000}
    };
    // Key 1 was denied in its first window in the calls above, so only call 4 writes a record
    run_calls(calls, "shapes, hours", 1'b0, '{4}, '{0});
    env.counter_request(digests[0], tenants[0], ROUTE_A, METHOD_GET, 1'b0);
    expect_bucket(1, 0, 35'd2062);
    env.policy_read(1);
    env.policy_read(2);
  endtask

  // A set full of live keys of a token bucket, then a GCRA key meeting the same set
  task test_bucket_set_full();
    logic [127:0] keys[$];
    logic [31:0] tags[$];
    int unsigned first;
    int actions[3];
    bucket_bring_up();
    find_set_keys(0, 5, TENANT_A, ROUTE_A, METHOD_GET, keys);
    env.program_policy(1, 10, 10, 10 * MS, ACTION_DENY, 1'b0, RESP_OKAY, POLICY_TOKEN, 5);
    env.program_policy(2, 10, 10, 10 * MS, ACTION_DENY, 1'b0, RESP_OKAY, POLICY_GCRA, 5);
    place_single(TENANT_A, 1);
    place_single(TENANT_B, 2);
    env.enable(1'b1);
    anchor();
    produced(first);

    env.note("four keys take the set, a fifth overflows under deny, mark and allow");
    for (int i = 0; i < 4; i++) tags.push_back(call(keys[i], TENANT_A, ANCHOR_TS + 100));
    env.drain();
    foreach (tags[i]) begin
      expect_decision(tags[i], $sformatf("key %0d takes a way", i), ALLOW, 0, 4, 999_900);
    end
    actions = '{ACTION_DENY, ACTION_MARK, ACTION_ALLOW};
    foreach (actions[i]) begin
      logic [31:0] tag;
      logic [31:0] own;
      if (i > 0) begin
        env.program_policy(1, 10, 10, 10 * MS, actions[i], 1'b0, RESP_OKAY, POLICY_TOKEN, 5);
      end
      tag = call(keys[4], TENANT_A, ANCHOR_TS + 200 + 64'(i));
      own = call(keys[0], TENANT_A, ANCHOR_TS + 200 + 64'(i));
      env.drain();
      if (actions[i] == ACTION_DENY) begin
        expect_decision(tag, "fifth key under deny", DENY, 0, COUNT_NONE, 10 * MS - 200, 1'b1);
      end else begin
        expect_decision(tag, $sformatf("fifth key under action %0d", actions[i]),
                        actions[i] == ACTION_MARK ? MARK : ALLOW, UNCHECKED, COUNT_NONE, UNCHECKED,
                        1'b1);
      end
      expect_decision(own, $sformatf("key 0 beside the overflow, call %0d", i + 2), ALLOW, 0, 3 - i,
                      1_000_000 * (i + 2) - 200 - i);
    end

    env.note("a GCRA key meets the set full of the token bucket's ways");
    tags.delete();
    tags.push_back(call(keys[1], TENANT_B, ANCHOR_TS + 300));
    env.drain();
    expect_decision(tags[0], "GCRA key on a full set", DENY, 0, COUNT_NONE, 10 * MS - 300, 1'b1);
    expect_records(first, '{}, '{}, "set full");
    for (int i = 0; i < 5; i++) env.counter_request(keys[i], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    if (model.stats_present) begin
      env.stats_request(1, 1'b0);
      env.stats_request(2, 1'b0);
    end
    expect_hits(COVER_FULL_DENY, "full set under deny");
  endtask

  // Policy fields as a read loads them
  task expect_policy_fields(input int policy, input int limit, input int soft_mark,
                            input longint unsigned window, input int policy_type, input int burst,
                            input string what);
    logic [31:0] value[6];
    env.write(REG_POL_CMD, 32'h8000_0000 | 32'(policy));
    env.read(REG_POL_LIMIT, value[0]);
    env.read(REG_POL_SOFT, value[1]);
    env.read(REG_POL_WINDOW_LO, value[2]);
    env.read(REG_POL_WINDOW_HI, value[3]);
    env.read(REG_POL_FLAGS, value[4]);
    env.read(REG_POL_BURST, value[5]);
    env.sb.check(
        value[0][23:0] == 24'(limit) && value[1][23:0] == 24'(soft_mark)
            && {value[3][9:0], value[2]} == 42'(window)
            && int'(value[4][POL_FLAGS_TYPE_LSB+:2]) == policy_type
            && value[5][23:0] == 24'(burst),
        $sformatf(
        "%s: policy %0d reads limit %0d soft %0d W %0d flags %h B %0d, test expected %0d %0d %0d type %0d B %0d",
        what,
        policy,
        value[0],
        value[1],
        {
          value[3][9:0], value[2]
        },
        value[4],
        value[5],
        limit,
        soft_mark,
        window,
        policy_type,
        burst
        ));
  endtask

  // Reserved type and B out of range answer SLVERR and write nothing
  task test_bucket_bad_write();
    logic [19:0] label_before;
    logic [63:0] start_before;
    logic [19:0] label_after;
    logic [63:0] start_after;
    logic [31:0] tags[$];
    logic [63:0] ts;
    int bad_type[5];
    int bad_burst[5];
    bucket_bring_up();
    env.program_policy(1, 10, 10, 10 * MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN, 5);
    place_single(TENANT_A, 1);
    add_key(TENANT_A, 10 * MS);
    env.enable(1'b1);
    anchor();

    env.note("K1 takes the burst of 5");
    ts = ANCHOR_TS + 500_000;
    for (int i = 0; i < 6; i++) tags.push_back(call(digests[0], TENANT_A, ts));
    env.drain();
    expect_decision(tags[5], "K1 after its burst", DENY, 0, 0, 4_500_000);
    read_label(1, label_before, start_before);

    bad_type  = '{POLICY_RESERVED, POLICY_TOKEN, POLICY_TOKEN, POLICY_GCRA, POLICY_GCRA};
    bad_burst = '{5, 0, 11, 0, 11};
    foreach (bad_type[i]) begin
      string what;
      what = $sformatf("write of type %0d with B %0d", bad_type[i], bad_burst[i]);
      env.note(what);
      env.program_policy(1, 10, 7, 20 * MS, ACTION_MARK, 1'b1, RESP_SLVERR, bad_type[i],
                         bad_burst[i]);
      expect_policy_fields(1, 10, 10, 10 * MS, POLICY_TOKEN, 5, what);
    end
    read_label(1, label_after, start_after);
    env.sb.check(label_after == label_before && start_after == start_before, $sformatf(
                 "label %0d start %0d after the refused writes, before %0d at %0d",
                 label_after,
                 start_after,
                 label_before,
                 start_before
                 ));

    env.note("K1 is still drained");
    tags.delete();
    tags.push_back(call(digests[0], TENANT_A, ts + 1));
    env.drain();
    expect_decision(tags[0], "K1 after the refused writes", DENY, 0, 0, 4_499_999);

    env.note("B of 1 and of limit are taken, and a sliding window keeps any B");
    env.program_policy(2, 10, 10, 10 * MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA, 1);
    expect_policy_fields(2, 10, 10, 10 * MS, POLICY_GCRA, 1, "GCRA with B 1");
    env.program_policy(2, 10, 10, 10 * MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN, 10);
    expect_policy_fields(2, 10, 10, 10 * MS, POLICY_TOKEN, 10, "token bucket with B of limit");
    env.program_policy(3, 10, 10, 10 * MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_SLIDING, 11);
    expect_policy_fields(3, 10, 10, 10 * MS, POLICY_SLIDING, 11, "sliding window with B 11");
  endtask

  // Stage a bucket policy but not its command
  task stage_bucket(input int limit, input longint unsigned window, input int policy_type,
                    input int burst);
    env.write(REG_POL_LIMIT, 32'(limit));
    env.write(REG_POL_SOFT, 32'(limit));
    env.write(REG_POL_WINDOW_LO, window[31:0]);
    env.write(REG_POL_WINDOW_HI, window[63:32]);
    env.write(REG_POL_BURST, 32'(burst));
    env.write(REG_POL_FLAGS, 32'(policy_type) << POL_FLAGS_TYPE_LSB);
  endtask

  // Write response time of bucket policy commands, idle and in traffic
  task test_bucket_write_time();
    logic [127:0] keys[16];
    command_time_t timing;
    int low;
    int high;
    foreach (keys[i]) keys[i] = env.random_digest();
    bucket_bring_up();
    env.program_policy(1, 1_000_000, 1_000_000, MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA,
                       1000);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(
                      tiers_mask(3'b111), 1, TEMPLATE_DIGEST, 1, TEMPLATE_TENANT, 1, TEMPLATE_ROUTE
                      ));
    env.enable(1'b1);

    for (int phase = 0; phase < 2; phase++) begin
      if (phase == 1) begin
        env.note("one gate beat and its pass, then traffic at up to one request a cycle");
        env.send(keys[0], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, START_TS);
        env.drain();
        wait_pass_end();
        for (int i = 0; i < 6000; i++) begin
          env.send(keys[$urandom_range(15)], TENANT_A, ROUTE_A, METHOD_GET, 16'd1,
                   START_TS + 1000 + 64'(i) * 20);
        end
        env.wait_cycles(100);
      end
      low  = 1 << 30;
      high = 0;
      for (int i = 0; i < 8; i++) begin
        int policy_type;
        int limit;
        policy_type = i % 2 == 0 ? POLICY_TOKEN : POLICY_GCRA;
        limit = 100 + 10 * phase + i;
        stage_bucket(limit, pick_window(i + 3 * phase), policy_type, limit - i);
        time_policy_command(8 + i, 1'b0, '0, timing);
        if (phase == 1) begin
          env.sb.check(timing.requests > 0, $sformatf(
                       "no request accepted while bucket policy write %0d waited", i));
        end
        env.sb.check(timing.latency >= POLICY_ANSWER_MIN && timing.latency <= POLICY_ANSWER_MAX,
                     $sformatf(
                     "%s bucket policy write %0d of type %0d answered after %0d cycles, expected %0d or %0d",
                     phase == 0 ? string'("idle") : string'("in traffic"),
                     i,
                     policy_type,
                     timing.latency,
                     POLICY_ANSWER_MIN,
                     POLICY_ANSWER_MAX
                     ));
        if (timing.latency < low) low = timing.latency;
        if (timing.latency > high) high = timing.latency;
      end
      env.figure($sformatf(
                 "bucket policy write %s: BVALID %0d to %0d cycles after AW and W",
                 phase == 0 ? string'("on an idle block") : string'("in traffic"),
                 low,
                 high
                 ));
    end
    env.drain();
    for (int i = 8; i < 16; i++) env.policy_read(i);
  endtask

endclass
