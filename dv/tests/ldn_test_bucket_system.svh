// Bucket policies in records, statistics, time and tables

class ldn_test_bucket_system extends ldn_test_bucket;

  localparam logic [19:0] TENANT_D = 20'h0_0044;
  localparam longint unsigned TEN_MS = 64'd10_000_000;

  // One call whose timestamp may lie below now, with its expected decision on tier 0
  typedef struct {
    int     key;
    longint offset;
    int     verdict;
    longint remaining;
    longint reset_ns;
    bit     late;
  } timed_call_t;

  // Verdicts tallied per policy from the decisions seen
  typedef struct {
    longint unsigned allowed;
    longint unsigned marked;
    longint unsigned denied;
    longint unsigned table_full;
  } tally_t;

  tally_t tallies[int];
  int unsigned checked_records;

  function new(ldn_env env);
    super.new(env);
    checked_records = 0;
  endfunction

  // Key tag of a request in one tier, from the tier hash
  function logic [47:0] key_tag_of(input int tier, input int template_index,
                                   input logic [127:0] digest, input logic [19:0] tenant);
    logic [ 2:0] bank;
    logic [12:0] row;
    logic [47:0] key_tag;
    locate_key(tier, template_index, digest, tenant, ROUTE_A, METHOD_GET, bank, row, key_tag);
    return key_tag;
  endfunction

  function record_t make_record(input logic [63:0] ts_eff, input logic [63:0] start,
                                input logic [31:0] tag, input logic [19:0] label, input int policy,
                                input int tier, input logic [47:0] key_tag);
    record_t record;
    record = '0;
    record.ts_eff = ts_eff;
    record.start = start;
    record.tag = tag;
    record.label = label;
    record.policy = 12'(policy);
    record.tier = 2'(tier);
    record.key_tag = key_tag;
    return record;
  endfunction

  // Whole records in the ring since the given count, field by field
  task expect_ring(input int unsigned first, input record_t expected[$], input string what);
    int unsigned last;
    if (!model.events_present) return;
    produced(last);
    env.sb.check(last - first == expected.size(), $sformatf(
                 "%s: %0d records written, test expected %0d", what, last - first, expected.size()
                 ));
    if (last - first != expected.size()) return;
    foreach (expected[i]) begin
      longint unsigned address;
      record_t seen;
      address = 64'(RING_BASE) + 64'(32 * ((first + i) % RING_SLOTS));
      seen = record_t'({env.mem.memory[address+16], env.mem.memory[address]});
      checked_records++;
      env.sb.check(seen == expected[i], $sformatf(
                   "%s: record %0d is %s, test expected %s",
                   what,
                   i,
                   env.sb.record_text(
                       256'(seen)
                   ),
                   env.sb.record_text(
                       256'(expected[i])
                   )
                   ));
    end
  endtask

  // Decision of a tag with its late flag
  function void expect_timed(input logic [31:0] tag, input string what, input int verdict,
                             input longint remaining, input longint reset_ns, input bit late);
    expect_decision(tag, what, verdict, 0, remaining, reset_ns);
    if (decided.exists(tag)) begin
      env.sb.check(decided[tag].late == late, $sformatf(
                   "%s: late flag %0d, test expected %0d", what, decided[tag].late, late));
    end
  endfunction

  // Add a decided request to the per-policy tallies of its enabled tiers
  function void tally(input logic [31:0] tag, input int policies[$], input bit full[$]);
    decision_t seen;
    if (!decided.exists(tag)) return;
    seen = decided[tag];
    foreach (policies[i]) begin
      if (!tallies.exists(policies[i])) tallies[policies[i]] = '{0, 0, 0, 0};
      case (int'(seen.verdict))
        DENY: tallies[policies[i]].denied++;
        MARK: tallies[policies[i]].marked++;
        default: tallies[policies[i]].allowed++;
      endcase
      if (full[i]) tallies[policies[i]].table_full++;
    end
  endfunction

  // Statistics of a policy, checked by the model and against the tally of the decisions
  task expect_tally(input int policy, input bit clear, input string what);
    tally_t expected;
    if (!model.stats_present) return;
    env.stats_request(policy, clear);
    expected = tallies.exists(policy) ? tallies[policy] : '{0, 0, 0, 0};
    env.sb.check(
        env.stat_seen.allowed == expected.allowed && env.stat_seen.marked == expected.marked
            && env.stat_seen.denied == expected.denied
            && env.stat_seen.table_full == expected.table_full,
        $sformatf(
        "%s: policy %0d statistics %s, decisions seen add up to %0d/%0d/%0d/%0d",
        what,
        policy,
        env.stats_text(
            env.stat_seen
        ),
        expected.allowed,
        expected.marked,
        expected.denied,
        expected.table_full
        ));
    if (clear) tallies[policy] = '{0, 0, 0, 0};
  endtask

  // Records of bucket tiers: one per key and window, every field, several tiers of one call
  task test_bucket_records();
    logic [31:0] tags[$];
    int call_keys[$];
    record_t expected[$];
    logic [19:0] labels[4];
    logic [63:0] starts[4];
    logic [31:0] value;
    int unsigned first;
    int denials;
    bucket_bring_up();
    env.program_policy(1, 10, 10, TEN_MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN, 3);
    env.program_policy(2, 100, 100, TEN_MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA, 4);
    env.program_policy(3, 1000, 1000, TEN_MS);
    env.program_policy(4, 50, 50, TEN_MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA, 4);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(
                      tiers_mask(3'b111), 1, TEMPLATE_DIGEST, 2, TEMPLATE_TENANT, 3, TEMPLATE_ROUTE
                      ));
    place_single(TENANT_B, 1);
    place_single(TENANT_C, 4);
    for (int key = 0; key < 8; key++) add_key(key < 4 ? TENANT_B : TENANT_C, TEN_MS);
    env.enable(1'b1);
    anchor();
    for (int policy = 1; policy <= 4; policy++) begin
      read_label(policy, labels[policy-1], starts[policy-1]);
      env.sb.check(starts[policy-1] == ANCHOR_TS, $sformatf(
                   "policy %0d starts at %0d after the anchor", policy, starts[policy-1]));
    end
    produced(first);

    // Four token and four GCRA keys call every 100 us for 2.5 windows
    env.note("eight keys on one bucket tier each, 2,000 calls over 2.5 windows");
    for (int step = 0; step < 2000; step++) begin
      int key;
      key = step % 8;
      tags.push_back(call(digests[key], tenants[key], ANCHOR_TS + 64'(12_500 * step)));
      call_keys.push_back(key);
    end
    env.drain();

    // The first denial of a key in each window writes the record
    denials = 0;
    begin
      bit seen_window[int];
      foreach (tags[i]) begin
        longint unsigned ts;
        int key;
        int policy;
        int window_number;
        key = call_keys[i];
        policy = key < 4 ? 1 : 4;
        ts = ANCHOR_TS + 64'(12_500 * i);
        window_number = int'((ts - ANCHOR_TS) / TEN_MS);
        if (!decided.exists(tags[i]) || int'(decided[tags[i]].verdict) != DENY) continue;
        denials++;
        if (seen_window.exists(key * 16 + window_number)) continue;
        seen_window[key*16+window_number] = 1'b1;
        expected.push_back(make_record(
                           ts,
                           ANCHOR_TS + 64'(window_number) * TEN_MS,
                           tags[i],
                           20'(labels[policy-1] + 20'(window_number)),
                           policy,
                           0,
                           key_tag_of(
                               0, TEMPLATE_DIGEST, digests[key], tenants[key])
                           ));
      end
    end
    env.note($sformatf("%0d denials give %0d records", denials, expected.size()));
    env.sb.check(expected.size() == 24, $sformatf(
                 "%0d first denials of a key in a window, test expected 24 (8 keys, 3 windows)",
                 expected.size()
                 ));
    expect_ring(first, expected, "one bucket tier");
    for (int key = 0; key < 8; key++) begin
      env.counter_request(digests[key], tenants[key], ROUTE_A, METHOD_GET, 1'b0);
    end

    // Token and GCRA tiers of one call, hand-worked, across a boundary
    if (env.num_tiers > 1) begin
      call_t calls[$];
      int record_calls[$];
      int record_tiers[$];
      logic [31:0] multi_tags[$];
      logic [47:0] tenant_tag;
      add_key(TENANT_A, TEN_MS);
      add_key(TENANT_A, TEN_MS);
      produced(first);
      env.note("token bucket on tier 0 and GCRA on tier 1 of one tenant, two keys");
      calls = '{
          '{8, 64'd30_000_100, 1, 0, 0, 2, 64'd999_900},
          '{8, 64'd30_000_100, 1, 0, 0, 1, 64'd1_999_900},
          '{8, 64'd30_000_100, 1, 0, 0, 0, 64'd2_999_900},
          '{8, 64'd30_000_100, 1, 2, 0, 0, 64'd2_999_900},
          '{8, 64'd30_000_101, 1, 2, 0, 0, 64'd2_999_899},
          '{9, 64'd30_000_200, 1, 0, 1, 0, 64'd399_898},
          '{9, 64'd30_000_201, 1, 2, 1, 0, 64'd399_897},
          '{8, 64'd39_999_999, 1, 0, 0, 2, 64'd1},
          '{8, 64'd40_000_000, 1, 0, 0, 2, 64'd1_000_000},
          '{8, 64'd40_000_000, 1, 0, 0, 1, 64'd2_000_000},
          '{9, 64'd40_000_001, 1, 0, 1, 0, 64'd399_902},
          '{8, 64'd40_000_002, 1, 2, 1, 0, 64'd399_901},
          '{8, 64'd45_000_500, 1, 0, 0, 2, 64'd999_500},
          '{8, 64'd45_000_500, 1, 0, 0, 1, 64'd1_999_500},
          '{8, 64'd45_000_500, 1, 0, 0, 0, 64'd2_999_500},
          '{8, 64'd45_000_500, 1, 2, 0, 0, 64'd2_999_500},
          '{9, 64'd45_000_501, 1, 0, 1, 0, 64'd399_988}
      };
      foreach (calls[i]) begin
        multi_tags.push_back(call(digests[calls[i].key], TENANT_A, ANCHOR_TS + calls[i].offset));
      end
      env.drain();
      foreach (calls[i]) begin
        expect_decision(multi_tags[i], $sformatf("two bucket tiers, call %0d", i), calls[i].verdict,
                        calls[i].tier, calls[i].remaining, calls[i].reset_ns);
      end

      // Tier 0 alone denies call 3, tier 1 alone calls 6 and 11, and tier 0 alone call 15
      expected.delete();
      tenant_tag   = key_tag_of(1, TEMPLATE_TENANT, digests[8], TENANT_A);
      record_calls = '{3, 6, 11, 15};
      record_tiers = '{0, 1, 1, 0};
      foreach (record_calls[i]) begin
        int index;
        int window_number;
        int tier;
        index = record_calls[i];
        tier = record_tiers[i];
        window_number = int'(calls[index].offset / TEN_MS);
        expected.push_back(make_record(
                           ANCHOR_TS + calls[index].offset,
                           ANCHOR_TS + 64'(window_number) * TEN_MS,
                           multi_tags[index],
                           20'(labels[tier] + 20'(window_number)),
                           tier + 1,
                           tier,
                           tier == 0 ? key_tag_of(
                               0, TEMPLATE_DIGEST, digests[8], TENANT_A) : tenant_tag
                           ));
      end
      expect_ring(first, expected, "two bucket tiers");
      env.counter_request(digests[8], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
      env.counter_request(digests[9], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    end

    // Without the event engine no record leaves and its window answers DECERR
    if (!model.events_present) begin
      env.read(REG_CONFIG, value);
      env.sb.check(!value[CONFIG_EVENTS_BIT], $sformatf("CONFIG %h shows events", value));
      env.read(REG_EVT_CTRL, value, RESP_DECERR);
      env.read(REG_PROD_INDEX, value, RESP_DECERR);
      env.sb.check(env.sb.bursts_seen == 0 && env.mem.bursts_accepted == 0, $sformatf(
                   "%0d bursts on the host port of a build without events", env.sb.bursts_seen));
    end else begin
      env.check_events();
      expect_hits(COVER_RECORD, "record");
    end
    env.note($sformatf("%0d records compared field by field", checked_records));
    expect_hits(COVER_BUCKET_DENY, "bucket denial");
  endtask

  // Statistics of bucket tiers summed over tiers, with marks, counted denials and clears
  task test_bucket_statistics();
    logic [31:0] tags[$];
    int call_profile[$];
    int profile_policies[3][$];
    bit profile_full[3][$];
    logic [19:0] profile_tenants[3];
    logic [127:0] keys[8];
    logic [31:0] value;
    bucket_bring_up();
    foreach (keys[i]) keys[i] = env.random_digest();
    env.program_policy(1, 10, 2, TEN_MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN, 3);
    env.program_policy(2, 100, 2, TEN_MS, ACTION_ALLOW, 1'b1, RESP_OKAY, POLICY_GCRA, 4);
    env.program_policy(3, 50, 40, TEN_MS);
    profile_tenants = '{TENANT_A, TENANT_B, TENANT_C};

    // Policy 1 on two tiers of one profile counts twice per request
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(
                      tiers_mask(3'b111), 1, TEMPLATE_DIGEST, 2, TEMPLATE_TENANT, 1, TEMPLATE_ROUTE
                      ));
    env.place_profile(TENANT_B, ROUTE_A, METHOD_GET, env.make_profile(
                      3'b001, 2, TEMPLATE_TENANT, 0, 0, 0, 0));
    env.place_profile(TENANT_C, ROUTE_A, METHOD_GET, env.make_profile(
                      tiers_mask(3'b011), 3, TEMPLATE_DIGEST, 1, TEMPLATE_DIGEST));
    profile_policies[0] = '{1};
    if (env.num_tiers > 1) profile_policies[0].push_back(2);
    if (env.num_tiers > 2) profile_policies[0].push_back(1);
    profile_policies[1] = '{2};
    profile_policies[2] = '{3};
    if (env.num_tiers > 1) profile_policies[2].push_back(1);
    foreach (profile_policies[p]) begin
      foreach (profile_policies[p][i]) profile_full[p].push_back(1'b0);
    end
    env.enable(1'b1);
    anchor();

    env.note("1,500 calls on three profiles over three windows");
    for (int i = 0; i < 1500; i++) begin
      int profile;
      profile = $urandom_range(2);
      tags.push_back(
          call(keys[$urandom_range(7)], profile_tenants[profile], ANCHOR_TS + 100 + 64'(20_000 * i)
          ));
      call_profile.push_back(profile);
    end
    env.drain();
    foreach (tags[i]) begin
      tally(tags[i], profile_policies[call_profile[i]], profile_full[call_profile[i]]);
      env.sb.check(decided.exists(tags[i]) && !decided[tags[i]].table_full, $sformatf(
                   "call %0d: no decision or a full set", i));
    end
    for (int policy = 1; policy <= 3; policy++) begin
      env.note($sformatf(
               "policy %0d: %0d allowed, %0d marked, %0d denied",
               policy,
               tallies.exists(
                   policy
               ) ? tallies[policy].allowed : 0,
               tallies.exists(
                   policy
               ) ? tallies[policy].marked : 0,
               tallies.exists(
                   policy
               ) ? tallies[policy].denied : 0
               ));
    end
    if (!model.stats_present) begin
      env.read(REG_CONFIG, value);
      env.sb.check(!value[CONFIG_STATS_BIT], $sformatf("CONFIG %h shows statistics", value));
      env.write(REG_STAT_POLICY, 32'd1, RESP_DECERR);
      env.write(REG_STAT_CMD, 32'd0, RESP_DECERR);
      env.read(REG_STAT_ALLOWED, value, RESP_DECERR);
      expect_hits(COVER_BUCKET_MARK, "bucket mark");
      return;
    end
    for (int policy = 0; policy <= 3; policy++) expect_tally(policy, 1'b0, "after the traffic");
    env.sb.check(tallies.exists(1
                 ) && tallies[1].marked != 0 && tallies[1].denied != 0 && tallies[2].marked != 0 &&
                     tallies[2].denied != 0,
                 "bucket policies saw no marked or no denied call");

    env.note("read and clear policies 1 and 2, then traffic in flight with reads");
    expect_tally(1, 1'b1, "read and clear");
    expect_tally(2, 1'b1, "read and clear");
    expect_tally(1, 1'b0, "after the clear");
    tags.delete();
    call_profile.delete();
    env.req.gap_percent = 30;
    for (int i = 0; i < 1000; i++) begin
      int profile;
      profile = $urandom_range(2);
      tags.push_back(
          call(
          keys[$urandom_range(7)], profile_tenants[profile], ANCHOR_TS + 40 * MS + 64'(5_000 * i)));
      call_profile.push_back(profile);
    end
    for (int i = 0; i < 3; i++) begin
      env.wait_cycles(200);
      env.stats_request(1 + i % 2, 1'b0);
    end
    env.drain();
    foreach (tags[i])
      tally(tags[i], profile_policies[call_profile[i]], profile_full[call_profile[i]]);
    for (int policy = 1; policy <= 3; policy++) expect_tally(policy, 1'b0, "after the second run");
    for (int policy = 1; policy <= 3; policy++) env.stats_balance(policy);
    expect_hits(COVER_BUCKET_MARK, "bucket mark");
    expect_hits(COVER_COUNT_DENIED, "denied call counted");
  endtask

  // A gate beat is taken at once and the beat behind it waits out the pass
  task expect_gate_wait(input logic [31:0] gate_tag, input logic [31:0] behind, input string what);
    int gate_waited;
    int behind_waited;
    fork
      beat_wait(gate_tag, gate_waited);
      beat_wait(behind, behind_waited);
    join
    env.note($sformatf("beat behind the gate beat %s held %0d cycles", what, behind_waited));
    env.sb.check(gate_waited == 0, $sformatf("gate beat %s waited %0d cycles", what, gate_waited));
    env.sb.check(behind_waited == GATE_HOLD, $sformatf(
                 "beat behind the gate beat %s held %0d cycles, expected %0d",
                 what,
                 behind_waited,
                 GATE_HOLD
                 ));
  endtask

  // Late timestamps counted at now, the time gate, and a restart through it on both types
  task test_bucket_late_gate();
    timed_call_t calls[$];
    logic [31:0] tags[$];
    record_t expected[$];
    logic [19:0] labels[2];
    logic [63:0] starts[2];
    logic [19:0] labels_after[2];
    logic [63:0] starts_after[2];
    logic [63:0] restart_ts;
    int unsigned first;
    int lates;
    bucket_bring_up();
    env.program_policy(1, 10, 10, TEN_MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN, 5);
    env.program_policy(2, 100, 100, TEN_MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA, 4);
    place_single(TENANT_A, 1);
    place_single(TENANT_B, 2);
    add_key(TENANT_A, TEN_MS);
    add_key(TENANT_B, TEN_MS);
    env.enable(1'b1);
    anchor();
    read_label(1, labels[0], starts[0]);
    read_label(2, labels[1], starts[1]);
    produced(first);

    // Offset -1 stands for a timestamp of zero
    env.note("late calls on a token bucket and a GCRA, within a window and across a boundary");
    calls = '{
        '{0, 64'sd100, 0, 4, 64'd999_900, 0},
        '{0, 64'sd100, 0, 3, 64'd1_999_900, 0},
        '{0, 64'sd100, 0, 2, 64'd2_999_900, 0},
        '{0, 64'sd100, 0, 1, 64'd3_999_900, 0},
        '{0, 64'sd100, 0, 0, 64'd4_999_900, 0},
        '{1, 64'sd2_000_300, 0, 3, 64'd99_993, 0},
        '{0, 64'sd150, 0, 1, 64'd3_999_700, 1},
        '{0, -64'sd1, 0, 0, 64'd4_999_700, 1},
        '{0, 64'sd1_000, 2, 0, 64'd4_999_700, 1},
        '{0, 64'sd2_000_300, 2, 0, 64'd4_999_700, 0},
        '{1, 64'sd10_000_500, 0, 3, 64'd99_989, 0},
        '{0, 64'sd9_999_999, 0, 4, 64'd999_500, 1},
        '{0, 64'sd10_000_500, 0, 3, 64'd1_999_500, 0},
        '{0, 64'sd5_000_000, 0, 2, 64'd2_999_500, 1},
        '{0, 64'sd10_000_400, 0, 1, 64'd3_999_500, 1},
        '{1, 64'sd10_000_000, 0, 2, 64'd199_989, 1},
        '{1, 64'sd10_000_499, 0, 1, 64'd299_989, 1},
        '{1, 64'sd10_000_499, 0, 0, 64'd399_989, 1},
        '{1, 64'sd10_000_499, 2, 0, 64'd399_989, 1},
        '{1, 64'sd10_000_499, 2, 0, 64'd399_989, 1}
    };
    foreach (calls[i]) begin
      logic [63:0] ts;
      ts = calls[i].offset < 0 ? 64'd0 : ANCHOR_TS + 64'(calls[i].offset);
      tags.push_back(call(digests[calls[i].key], tenants[calls[i].key], ts));
    end
    env.drain();
    foreach (calls[i]) begin
      expect_timed(tags[i], $sformatf("late phase call %0d (key %0d)", i, calls[i].key),
                   calls[i].verdict, calls[i].remaining, calls[i].reset_ns, calls[i].late);
    end

    // Late denials carry now as their time and the window of now
    expected.push_back(make_record(
                       ANCHOR_TS + 2_000_300,
                       ANCHOR_TS,
                       tags[8],
                       labels[0],
                       1,
                       0,
                       key_tag_of(
                           0, TEMPLATE_DIGEST, digests[0], TENANT_A)
                       ));
    expected.push_back(make_record(
                       ANCHOR_TS + 10_000_500,
                       ANCHOR_TS + TEN_MS,
                       tags[18],
                       20'(labels[1] + 20'd1),
                       2,
                       0,
                       key_tag_of(
                           0, TEMPLATE_DIGEST, digests[1], TENANT_B)
                       ));
    expect_ring(first, expected, "late calls");
    env.check_time();

    // A step of 2.5 ms makes a gate beat without a restart, and the beats behind it wait
    env.note("a gate beat 2.5 ms ahead, and beats behind it for one sweeper pass");
    produced(first);
    tags.delete();
    tags.push_back(call(digests[0], TENANT_A, ANCHOR_TS + 12_500_000));
    tags.push_back(call(digests[1], TENANT_B, ANCHOR_TS + 12_500_000));
    tags.push_back(call(digests[0], TENANT_A, ANCHOR_TS + 12_500_000));
    tags.push_back(call(digests[0], TENANT_A, ANCHOR_TS + 12_500_000));
    expect_gate_wait(tags[0], tags[1], "2.5 ms ahead");
    env.drain();
    expect_timed(tags[0], "gated token call", ALLOW, 2, 2_500_000, 1'b0);
    expect_timed(tags[1], "GCRA call behind the gate", ALLOW, 3, 100_000, 1'b0);
    expect_timed(tags[2], "token call behind the gate", ALLOW, 1, 3_500_000, 1'b0);
    expect_timed(tags[3], "token call behind the gate", ALLOW, 0, 4_500_000, 1'b0);
    read_label(1, labels_after[0], starts_after[0]);
    env.sb.check(labels_after[0] == 20'(labels[0] + 20'd1) && starts_after[0] == ANCHOR_TS + TEN_MS,
                 $sformatf(
                 "token policy label %0d start %0d after the gate, test expected %0d at %0d",
                 labels_after[0],
                 starts_after[0],
                 20'(labels[0] + 20'd1),
                 ANCHOR_TS + TEN_MS
                 ));

    // A step past four windows restarts both policies at the gate beat, with elapsed zero
    env.note("a gate beat 50.5 ms ahead restarts both bucket policies");
    restart_ts = ANCHOR_TS + 63_000_000;
    tags.delete();
    for (int i = 0; i < 6; i++) tags.push_back(call(digests[0], TENANT_A, restart_ts));
    for (int i = 0; i < 5; i++) tags.push_back(call(digests[1], TENANT_B, restart_ts));
    tags.push_back(call(digests[0], TENANT_A, restart_ts + 1));
    tags.push_back(call(digests[1], TENANT_B, restart_ts + 1));
    expect_gate_wait(tags[0], tags[1], "50.5 ms ahead");
    env.drain();
    for (int i = 0; i < 5; i++) begin
      expect_timed(tags[i], $sformatf("token call %0d at the restart", i), ALLOW, 4 - i,
                   1_000_000 * (i + 1), 1'b0);
      expect_timed(tags[6+i], $sformatf("GCRA call %0d at the restart", i), i < 4 ? ALLOW : DENY,
                   i < 4 ? 3 - i : 0, i < 4 ? 100_000 * (i + 1) : 400_000, 1'b0);
    end
    expect_timed(tags[5], "token call past B at the restart", DENY, 0, 5_000_000, 1'b0);
    expect_timed(tags[11], "token call 1 ns after the restart", DENY, 0, 4_999_999, 1'b0);
    expect_timed(tags[12], "GCRA call 1 ns after the restart", DENY, 0, 399_999, 1'b0);
    read_label(1, labels_after[0], starts_after[0]);
    read_label(2, labels_after[1], starts_after[1]);
    foreach (labels_after[i]) begin
      env.sb.check(labels_after[i] == 20'(labels[i] + 20'd4) && starts_after[i] == restart_ts,
                   $sformatf(
                   "policy %0d label %0d start %0d after the restart, test expected %0d at %0d",
                   i + 1,
                   labels_after[i],
                   starts_after[i],
                   20'(labels[i] + 20'd4),
                   restart_ts
                   ));
    end
    expected.delete();
    expected.push_back(make_record(
                       restart_ts,
                       restart_ts,
                       tags[5],
                       20'(labels[0] + 20'd4),
                       1,
                       0,
                       key_tag_of(
                           0, TEMPLATE_DIGEST, digests[0], TENANT_A)
                       ));
    expected.push_back(make_record(
                       restart_ts,
                       restart_ts,
                       tags[10],
                       20'(labels[1] + 20'd4),
                       2,
                       0,
                       key_tag_of(
                           0, TEMPLATE_DIGEST, digests[1], TENANT_B)
                       ));
    expect_ring(first, expected, "restart");

    // Random late calls and steps, each late flag worked out from the stream
    env.note("800 calls with late timestamps, gated steps and restarts");
    begin
      logic [63:0] t;
      logic [63:0] stream_now;
      bit late_expected[$];
      tags.delete();
      t = restart_ts + 100;
      stream_now = restart_ts + 1;
      for (int i = 0; i < 800; i++) begin
        int choice;
        int key;
        choice = $urandom_range(199);
        if (choice < 2) t = t + 64'($urandom_range(60_000_000, 40_000_000));
        else if (choice < 6) t = t + 64'($urandom_range(3_000_000, 1_000_000));
        else if (choice < 70) t = t - 64'($urandom_range(100_000));
        else t = t + 64'($urandom_range(100_000));
        key = $urandom_range(1);
        late_expected.push_back(t < stream_now);
        if (t > stream_now) stream_now = t;
        tags.push_back(call(digests[key], tenants[key], t));
      end
      env.drain();
      lates = 0;
      foreach (tags[i]) begin
        if (!decided.exists(tags[i])) continue;
        if (late_expected[i]) lates++;
        if (decided[tags[i]].late != late_expected[i]) begin
          env.sb.check(1'b0, $sformatf(
                       "random call %0d: late flag %0d, test expected %0d",
                       i,
                       decided[tags[i]].late,
                       late_expected[i]
                       ));
        end
      end
      env.sb.check(lates > 100, $sformatf("only %0d late calls in the random run", lates));
      env.note($sformatf("%0d of 800 random calls late", lates));
    end
    env.check_time();

    // One nanosecond short of four windows continues the windows, four windows restart them
    env.wait_cycles(5000);
    read_label(1, labels[0], starts[0]);
    read_label(2, labels[1], starts[1]);
    env.sb.check(starts[1] == starts[0], $sformatf(
                 "the policies left the random run at starts %0d and %0d", starts[0], starts[1]));
    env.note("steps to 4 W - 1 ns and then to 4 W past the window of now");
    tags.delete();
    for (int i = 0; i < 2; i++)
      tags.push_back(call(digests[0], TENANT_A, starts[0] + 4 * TEN_MS - 1));
    for (int i = 0; i < 2; i++)
      tags.push_back(call(digests[1], TENANT_B, starts[0] + 4 * TEN_MS - 1));
    env.drain();
    expect_timed(tags[0], "token call at 4 W - 1 ns", ALLOW, 4, 1, 1'b0);
    expect_timed(tags[1], "second token call at 4 W - 1 ns", ALLOW, 3, 1_000_001, 1'b0);
    expect_timed(tags[2], "GCRA call at 4 W - 1 ns", ALLOW, 3, 99_904, 1'b0);
    expect_timed(tags[3], "second GCRA call at 4 W - 1 ns", ALLOW, 2, 199_904, 1'b0);
    for (int i = 0; i < 2; i++) begin
      read_label(i + 1, labels_after[i], starts_after[i]);
      env.sb.check(
          labels_after[i] == 20'(labels[i] + 20'd3) && starts_after[i] == starts[0] + 3 * TEN_MS,
          $sformatf(
          "policy %0d label %0d start %0d at 4 W - 1 ns, test expected %0d at %0d",
          i + 1,
          labels_after[i],
          starts_after[i],
          20'(labels[i] + 20'd3),
          starts[0] + 3 * TEN_MS
          ));
    end
    restart_ts = starts[0] + 7 * TEN_MS;
    tags.delete();
    for (int i = 0; i < 2; i++) tags.push_back(call(digests[0], TENANT_A, restart_ts));
    for (int i = 0; i < 2; i++) tags.push_back(call(digests[1], TENANT_B, restart_ts));
    env.drain();
    expect_timed(tags[0], "token call at 4 W", ALLOW, 4, 1_000_000, 1'b0);
    expect_timed(tags[1], "second token call at 4 W", ALLOW, 3, 2_000_000, 1'b0);
    expect_timed(tags[2], "GCRA call at 4 W", ALLOW, 3, 100_000, 1'b0);
    expect_timed(tags[3], "second GCRA call at 4 W", ALLOW, 2, 200_000, 1'b0);
    for (int i = 0; i < 2; i++) begin
      logic [19:0] label_edge;
      logic [63:0] start_edge;
      read_label(i + 1, label_edge, start_edge);
      env.sb.check(label_edge == 20'(labels_after[i] + 20'd3) && start_edge == restart_ts,
                   $sformatf(
                   "policy %0d label %0d start %0d at 4 W, test expected %0d at %0d",
                   i + 1,
                   label_edge,
                   start_edge,
                   20'(labels_after[i] + 20'd3),
                   restart_ts
                   ));
    end

    env.check_events();
    env.counter_request(digests[0], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.counter_request(digests[1], TENANT_B, ROUTE_A, METHOD_GET, 1'b0);
    if (model.stats_present) begin
      env.stats_request(1, 1'b0);
      env.stats_request(2, 1'b0);
    end
    expect_hits(COVER_LATE, "late timestamp");
    expect_hits(COVER_RESTART, "restart");
    expect_hits(COVER_BUCKET_PREV_FRAME, "bucket taken over from the previous window");
  endtask

  // Overflow actions 0 to 3 of a full set on each bucket type, alone and beside a GCRA tier
  task test_bucket_overflow();
    logic [127:0] keys[$];
    logic [31:0] tags[$];
    int unsigned first;
    int single_policy[2][$];
    bit single_full[$];
    int types[2];
    bucket_bring_up();
    find_set_keys(0, 5, TENANT_A, ROUTE_A, METHOD_GET, keys);
    env.program_policy(1, 10, 10, TEN_MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN, 5);
    env.program_policy(2, 100, 100, TEN_MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA, 4);
    env.program_policy(5, 100, 100, TEN_MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA, 2);
    place_single(TENANT_A, 1);
    place_single(TENANT_B, 2);
    single_policy[0] = '{1};
    single_policy[1] = '{2};
    single_full = '{1'b1};
    types = '{POLICY_TOKEN, POLICY_GCRA};
    env.enable(1'b1);
    anchor();
    produced(first);

    env.note("four token-bucket keys take the set");
    for (int i = 0; i < 4; i++) tags.push_back(call(keys[i], TENANT_A, ANCHOR_TS + 100));
    env.drain();
    foreach (tags[i]) begin
      expect_decision(tags[i], $sformatf("key %0d takes a way", i), ALLOW, 0, 4, 999_900);
      tally(tags[i], single_policy[0], '{1'b0});
    end

    // Each action on each type, the fifth key on the token policy and key 0 on the GCRA one
    for (int action = 0; action < 4; action++) begin
      logic [31:0] fifth;
      logic [31:0] other;
      logic [31:0] own;
      longint unsigned offset;
      offset = 200 + 64'(10 * action);
      env.program_policy(1, 10, 10, TEN_MS, action, 1'b0, RESP_OKAY, POLICY_TOKEN, 5);
      env.program_policy(2, 100, 100, TEN_MS, action, 1'b0, RESP_OKAY, POLICY_GCRA, 4);
      env.note($sformatf("overflow under action %0d", action));
      fifth = call(keys[4], TENANT_A, ANCHOR_TS + offset);
      other = call(keys[0], TENANT_B, ANCHOR_TS + offset);
      own   = call(keys[1], TENANT_A, ANCHOR_TS + offset);
      env.drain();
      foreach (types[i]) begin
        logic [31:0] tag;
        string what;
        tag  = i == 0 ? fifth : other;
        what = $sformatf("type %0d on a full set under action %0d", types[i], action);
        if (action >= ACTION_DENY) begin
          expect_decision(tag, what, DENY, 0, COUNT_NONE, TEN_MS - offset, 1'b1);
        end else begin
          expect_decision(tag, what, action == ACTION_MARK ? MARK : ALLOW, REPORTED_NONE,
                          COUNT_NONE, 0, 1'b1);
        end
        tally(tag, single_policy[i], single_full);
      end
      expect_decision(own, $sformatf("key 1 beside the overflow under action %0d", action), ALLOW,
                      0, 3 - action, 1_000_000 * (action + 2) - offset);
      tally(own, single_policy[0], '{1'b0});
    end
    for (int i = 0; i < 5; i++) env.counter_request(keys[i], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.counter_request(keys[0], TENANT_B, ROUTE_A, METHOD_GET, 1'b0);
    expect_ring(first, '{}, "full set alone");
    expect_tally(1, 1'b0, "token policy on a full set");
    expect_tally(2, 1'b0, "GCRA policy on a full set");

    // A full tier 0 beside a GCRA tier 1 with a way
    if (env.num_tiers > 1) begin
      record_t expected[$];
      int actions[5];
      int verdicts[5];
      int reported[5];
      longint remaining[5];
      longint resets[5];
      longint unsigned offsets[5];
      logic [19:0] label;
      logic [63:0] start;
      env.place_profile(TENANT_C, ROUTE_A, METHOD_GET, env.make_profile(
                        3'b011, 1, TEMPLATE_DIGEST, 5, TEMPLATE_TENANT));
      env.note("the fifth key on a full tier 0 beside a GCRA of B 2 on tier 1");
      produced(first);
      actions = '{ACTION_ALLOW, ACTION_ALLOW, ACTION_DENY, 3, ACTION_MARK};
      offsets = '{300, 301, 400, 500, 600};
      verdicts = '{ALLOW, ALLOW, DENY, DENY, DENY};
      reported = '{1, 1, 0, 0, 1};
      remaining = '{1, 0, 0, 0, 0};
      resets = '{99_993, 199_992, TEN_MS - 400, TEN_MS - 500, 199_693};
      tags.delete();
      foreach (actions[i]) begin
        if (i == 0 || actions[i] != actions[i-1]) begin
          env.program_policy(1, 10, 10, TEN_MS, actions[i], 1'b0, RESP_OKAY, POLICY_TOKEN, 5);
        end
        tags.push_back(call(keys[4], TENANT_C, ANCHOR_TS + offsets[i]));
        env.drain();
        expect_decision(tags[i], $sformatf("full tier 0 under action %0d", actions[i]), verdicts[i],
                        reported[i], remaining[i], resets[i], 1'b1);
        tally(tags[i], '{1, 5}, '{1'b1, 1'b0});
      end

      // Only tier 1 writes a record, at its own first denial
      read_label(5, label, start);
      env.sb.check(start == ANCHOR_TS, $sformatf("policy 5 starts at %0d", start));
      expected.push_back(make_record(
                         ANCHOR_TS + 400,
                         ANCHOR_TS,
                         tags[2],
                         label,
                         5,
                         1,
                         key_tag_of(
                             1, TEMPLATE_TENANT, keys[4], TENANT_C)
                         ));
      expect_ring(first, expected, "full tier beside a GCRA");
      expect_tally(1, 1'b0, "token policy after the two-tier calls");
      expect_tally(5, 1'b0, "GCRA policy beside the full tier");
      env.counter_request(keys[4], TENANT_C, ROUTE_A, METHOD_GET, 1'b0);
    end

    // Random calls of the five keys on both policies, the actions rewritten as they run
    env.note("400 calls of the five keys over two windows, actions rewritten");
    tags.delete();
    begin
      int call_policy[$];
      int policies[$];
      bit full[$];
      int full_seen;
      full_seen = 0;
      for (int i = 0; i < 400; i++) begin
        int policy;
        if (i % 100 == 0) begin
          env.program_policy(1, 10, 10, TEN_MS, $urandom_range(3), 1'b0, RESP_OKAY, POLICY_TOKEN,
                             5);
          env.program_policy(2, 100, 100, TEN_MS, $urandom_range(3), 1'b0, RESP_OKAY, POLICY_GCRA,
                             4);
        end
        policy = $urandom_range(3) == 0 ? 2 : 1;
        tags.push_back(call(
                       keys[$urandom_range(
                           4
                       )],
                       policy == 1 ? TENANT_A : TENANT_B,
                       ANCHOR_TS + MS + 64'(50_000 * i)
                       ));
        call_policy.push_back(policy);
      end
      env.drain();
      // Fill the queues with push_back, because Verilator miscounted a queue set from the
      // assignment pattern '{decided[tag].table_full}
      foreach (tags[i]) begin
        if (!decided.exists(tags[i])) continue;
        full.delete();
        policies.delete();
        full.push_back(decided[tags[i]].table_full);
        policies.push_back(call_policy[i]);
        if (decided[tags[i]].table_full) full_seen++;
        tally(tags[i], policies, full);
      end
      env.note($sformatf("%0d of 400 calls met a full set", full_seen));
      env.sb.check(full_seen > 0, "no call met a full set in the random phase");
    end
    expect_tally(1, 1'b0, "token policy after the random phase");
    expect_tally(2, 1'b0, "GCRA policy after the random phase");
    env.check_events();
    expect_hits(COVER_FULL_ALLOW, "full set under allow");
    expect_hits(COVER_FULL_MARK, "full set under mark");
    expect_hits(COVER_FULL_DENY, "full set under deny");
  endtask

  // Marking threshold at and around the level on each bucket type
  task test_bucket_soft_mark();
    call_t calls[$];
    int soft_marks[8];
    int policy_types[8];
    soft_marks = '{0, 1, 5, 6, 0, 1, 3, 4};
    policy_types = '{
        POLICY_TOKEN,
        POLICY_TOKEN,
        POLICY_TOKEN,
        POLICY_TOKEN,
        POLICY_GCRA,
        POLICY_GCRA,
        POLICY_GCRA,
        POLICY_GCRA
    };
    bucket_bring_up();
    foreach (soft_marks[i]) begin
      logic [19:0] tenant;
      tenant = 20'h0_0100 + 20'(i);
      if (policy_types[i] == POLICY_TOKEN) begin
        env.program_policy(10 + i, 10, soft_marks[i], TEN_MS, ACTION_ALLOW, 1'b0, RESP_OKAY,
                           POLICY_TOKEN, 6);
      end else begin
        env.program_policy(10 + i, 100, soft_marks[i], TEN_MS, ACTION_ALLOW, 1'b0, RESP_OKAY,
                           POLICY_GCRA, 4);
      end
      place_single(tenant, 10 + i);
      add_key(tenant, TEN_MS);
      add_key(tenant, TEN_MS);
    end
    env.enable(1'b1);
    anchor();

    // Even keys call at the window start, where the drain is zero, odd keys 100 ns later
    env.note("token buckets of B 6 with soft marks 0, 1, 5, 6, GCRA of B 4 with 0, 1, 3, 4");
    calls = '{
        '{0, 64'd0, 1, 1, 0, 5, 64'd1_000_000},
        '{0, 64'd0, 1, 1, 0, 4, 64'd2_000_000},
        '{0, 64'd0, 1, 1, 0, 3, 64'd3_000_000},
        '{0, 64'd0, 1, 1, 0, 2, 64'd4_000_000},
        '{0, 64'd0, 1, 1, 0, 1, 64'd5_000_000},
        '{0, 64'd0, 1, 1, 0, 0, 64'd6_000_000},
        '{0, 64'd0, 1, 2, 0, 0, 64'd6_000_000},
        '{2, 64'd0, 1, 0, 0, 5, 64'd1_000_000},
        '{2, 64'd0, 1, 1, 0, 4, 64'd2_000_000},
        '{2, 64'd0, 1, 1, 0, 3, 64'd3_000_000},
        '{2, 64'd0, 1, 1, 0, 2, 64'd4_000_000},
        '{2, 64'd0, 1, 1, 0, 1, 64'd5_000_000},
        '{2, 64'd0, 1, 1, 0, 0, 64'd6_000_000},
        '{2, 64'd0, 1, 2, 0, 0, 64'd6_000_000},
        '{4, 64'd0, 1, 0, 0, 5, 64'd1_000_000},
        '{4, 64'd0, 1, 0, 0, 4, 64'd2_000_000},
        '{4, 64'd0, 1, 0, 0, 3, 64'd3_000_000},
        '{4, 64'd0, 1, 0, 0, 2, 64'd4_000_000},
        '{4, 64'd0, 1, 0, 0, 1, 64'd5_000_000},
        '{4, 64'd0, 1, 1, 0, 0, 64'd6_000_000},
        '{4, 64'd0, 1, 2, 0, 0, 64'd6_000_000},
        '{6, 64'd0, 1, 0, 0, 5, 64'd1_000_000},
        '{6, 64'd0, 1, 0, 0, 4, 64'd2_000_000},
        '{6, 64'd0, 1, 0, 0, 3, 64'd3_000_000},
        '{6, 64'd0, 1, 0, 0, 2, 64'd4_000_000},
        '{6, 64'd0, 1, 0, 0, 1, 64'd5_000_000},
        '{6, 64'd0, 1, 0, 0, 0, 64'd6_000_000},
        '{6, 64'd0, 1, 2, 0, 0, 64'd6_000_000},
        '{8, 64'd0, 1, 1, 0, 3, 64'd100_000},
        '{8, 64'd0, 1, 1, 0, 2, 64'd200_000},
        '{8, 64'd0, 1, 1, 0, 1, 64'd300_000},
        '{8, 64'd0, 1, 1, 0, 0, 64'd400_000},
        '{8, 64'd0, 1, 2, 0, 0, 64'd400_000},
        '{10, 64'd0, 1, 0, 0, 3, 64'd100_000},
        '{10, 64'd0, 1, 1, 0, 2, 64'd200_000},
        '{10, 64'd0, 1, 1, 0, 1, 64'd300_000},
        '{10, 64'd0, 1, 1, 0, 0, 64'd400_000},
        '{10, 64'd0, 1, 2, 0, 0, 64'd400_000},
        '{12, 64'd0, 1, 0, 0, 3, 64'd100_000},
        '{12, 64'd0, 1, 0, 0, 2, 64'd200_000},
        '{12, 64'd0, 1, 0, 0, 1, 64'd300_000},
        '{12, 64'd0, 1, 1, 0, 0, 64'd400_000},
        '{12, 64'd0, 1, 2, 0, 0, 64'd400_000},
        '{14, 64'd0, 1, 0, 0, 3, 64'd100_000},
        '{14, 64'd0, 1, 0, 0, 2, 64'd200_000},
        '{14, 64'd0, 1, 0, 0, 1, 64'd300_000},
        '{14, 64'd0, 1, 0, 0, 0, 64'd400_000},
        '{14, 64'd0, 1, 2, 0, 0, 64'd400_000},
        '{1, 64'd100, 1, 1, 0, 5, 64'd999_900},
        '{1, 64'd100, 1, 1, 0, 4, 64'd1_999_900},
        '{1, 64'd100, 1, 1, 0, 3, 64'd2_999_900},
        '{1, 64'd100, 1, 1, 0, 2, 64'd3_999_900},
        '{1, 64'd100, 1, 1, 0, 1, 64'd4_999_900},
        '{1, 64'd100, 1, 1, 0, 0, 64'd5_999_900},
        '{1, 64'd100, 1, 2, 0, 0, 64'd5_999_900},
        '{3, 64'd100, 1, 0, 0, 5, 64'd999_900},
        '{3, 64'd100, 1, 1, 0, 4, 64'd1_999_900},
        '{3, 64'd100, 1, 1, 0, 3, 64'd2_999_900},
        '{3, 64'd100, 1, 1, 0, 2, 64'd3_999_900},
        '{3, 64'd100, 1, 1, 0, 1, 64'd4_999_900},
        '{3, 64'd100, 1, 1, 0, 0, 64'd5_999_900},
        '{3, 64'd100, 1, 2, 0, 0, 64'd5_999_900},
        '{5, 64'd100, 1, 0, 0, 5, 64'd999_900},
        '{5, 64'd100, 1, 0, 0, 4, 64'd1_999_900},
        '{5, 64'd100, 1, 0, 0, 3, 64'd2_999_900},
        '{5, 64'd100, 1, 0, 0, 2, 64'd3_999_900},
        '{5, 64'd100, 1, 0, 0, 1, 64'd4_999_900},
        '{5, 64'd100, 1, 1, 0, 0, 64'd5_999_900},
        '{5, 64'd100, 1, 2, 0, 0, 64'd5_999_900},
        '{7, 64'd100, 1, 0, 0, 5, 64'd999_900},
        '{7, 64'd100, 1, 0, 0, 4, 64'd1_999_900},
        '{7, 64'd100, 1, 0, 0, 3, 64'd2_999_900},
        '{7, 64'd100, 1, 0, 0, 2, 64'd3_999_900},
        '{7, 64'd100, 1, 0, 0, 1, 64'd4_999_900},
        '{7, 64'd100, 1, 0, 0, 0, 64'd5_999_900},
        '{7, 64'd100, 1, 2, 0, 0, 64'd5_999_900},
        '{9, 64'd100, 1, 1, 0, 3, 64'd99_998},
        '{9, 64'd100, 1, 1, 0, 2, 64'd199_998},
        '{9, 64'd100, 1, 1, 0, 1, 64'd299_998},
        '{9, 64'd100, 1, 1, 0, 0, 64'd399_998},
        '{9, 64'd100, 1, 2, 0, 0, 64'd399_998},
        '{11, 64'd100, 1, 0, 0, 3, 64'd99_998},
        '{11, 64'd100, 1, 1, 0, 2, 64'd199_998},
        '{11, 64'd100, 1, 1, 0, 1, 64'd299_998},
        '{11, 64'd100, 1, 1, 0, 0, 64'd399_998},
        '{11, 64'd100, 1, 2, 0, 0, 64'd399_998},
        '{13, 64'd100, 1, 0, 0, 3, 64'd99_998},
        '{13, 64'd100, 1, 0, 0, 2, 64'd199_998},
        '{13, 64'd100, 1, 0, 0, 1, 64'd299_998},
        '{13, 64'd100, 1, 1, 0, 0, 64'd399_998},
        '{13, 64'd100, 1, 2, 0, 0, 64'd399_998},
        '{15, 64'd100, 1, 0, 0, 3, 64'd99_998},
        '{15, 64'd100, 1, 0, 0, 2, 64'd199_998},
        '{15, 64'd100, 1, 0, 0, 1, 64'd299_998},
        '{15, 64'd100, 1, 0, 0, 0, 64'd399_998},
        '{15, 64'd100, 1, 2, 0, 0, 64'd399_998}
    };
    run_calls(calls, "soft mark");

    // A bucket mark beside a sliding tier, and a bucket mark under another tier's denial
    if (env.num_tiers > 1) begin
      logic [ 31:0] tags[$];
      logic [127:0] key;
      key = env.random_digest();
      env.program_policy(30, 3, 3, TEN_MS);
      env.place_profile(TENANT_D, ROUTE_A, METHOD_GET, env.make_profile(
                        3'b011, 10, TEMPLATE_DIGEST, 30, TEMPLATE_DIGEST));
      // The write of policy 30 starts its window at now, 100 ns into the bucket window
      env.note("a marking token bucket on tier 0 beside a sliding window of 3 on tier 1");
      for (int i = 0; i < 5; i++) tags.push_back(call(key, TENANT_D, ANCHOR_TS + 200));
      env.drain();
      expect_decision(tags[0], "tier 1 has 2 left", MARK, 1, 2, TEN_MS - 100);
      expect_decision(tags[1], "tier 1 has 1 left", MARK, 1, 1, TEN_MS - 100);
      expect_decision(tags[2], "tier 1 has none left", MARK, 1, 0, TEN_MS - 100);
      expect_decision(tags[3], "tier 1 denies", DENY, 1, 0, TEN_MS - 100);
      expect_decision(tags[4], "tier 1 denies again", DENY, 1, 0, TEN_MS - 100);
      env.counter_request(key, TENANT_D, ROUTE_A, METHOD_GET, 1'b0);
    end

    // Random calls on every marking policy against the model
    env.note("600 random calls on the sixteen keys");
    for (int i = 0; i < 600; i++) begin
      int key;
      key = $urandom_range(15);
      void'(call(digests[key], tenants[key], ANCHOR_TS + 20 * MS + 64'(2_000 * i)));
    end
    env.drain();

    // Hot keys at full rate across a boundary mark in the previous window's frame
    env.note("four hot keys 10 ns apart across a window boundary");
    for (int i = 0; i < 1000; i++) begin
      int hot [4];
      int key;
      hot = '{3, 5, 11, 13};
      key = hot[i%4];
      void'(call(digests[key], tenants[key], ANCHOR_TS + 30 * MS - 1_250 + 64'(10 * (i / 4))));
    end
    env.drain();
    if (model.stats_present) begin
      for (int policy = 10; policy < 18; policy++) env.stats_request(policy, 1'b0);
    end
    expect_hits(COVER_BUCKET_PREV_FRAME, "bucket taken over from the previous window");
    env.check_events();
    expect_hits(COVER_BUCKET_MARK, "bucket mark");
  endtask

  // One write of policy 1 while another key's calls are in flight, then check key 1
  task type_step(input int policy_type, input int limit, input int soft_mark, input int burst,
                 input int action, input bit count_denied, input bit restarts, input int allowed,
                 input longint resets[$], input string what);
    logic [19:0] label_before;
    logic [63:0] start_before;
    logic [19:0] label_after;
    logic [63:0] start_after;
    logic [31:0] tags[$];
    logic [63:0] ts;
    longint unsigned sent_before;
    int unsigned first;
    int unsigned last;
    int queued;
    int tiers_on;
    ts = ANCHOR_TS + 500_000;
    tiers_on = env.num_tiers > 1 ? 2 : 1;
    read_label(1, label_before, start_before);
    produced(first);

    env.note($sformatf("%s with 600 calls of another key in flight", what));
    for (int i = 0; i < 600; i++) void'(call(digests[1], TENANT_B, ts));
    sent_before = env.req.sent;
    env.program_policy(1, limit, soft_mark, TEN_MS, action, count_denied, RESP_OKAY, policy_type,
                       burst);
    queued = env.req.beats.size();
    env.sb.check(env.req.sent > sent_before && queued > 0, $sformatf(
                 "%s: %0d calls accepted during the write and %0d still queued at its response",
                 what,
                 env.req.sent - sent_before,
                 queued
                 ));
    for (int i = 0; i <= allowed; i++) tags.push_back(call(digests[0], TENANT_A, ts));
    env.drain();

    // Key 1 takes the quota again only after a restart, and is then denied once
    for (int i = 0; i <= allowed; i++) begin
      expect_decision(tags[i], $sformatf("%s, key 1 call %0d", what, i), i < allowed ? ALLOW : DENY,
                      0, i < allowed ? allowed - 1 - i : 0, i < allowed ? resets[i] : resets[$]);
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

    // A restart clears the event-sent bits, so key 1 writes one record per tier again
    if (model.events_present) begin
      int own;
      produced(last);
      own = 0;
      for (int unsigned i = first; i < last; i++) begin
        longint unsigned address;
        record_t record;
        address = 64'(RING_BASE) + 64'(32 * (i % RING_SLOTS));
        record  = record_t'({env.mem.memory[address+16], env.mem.memory[address]});
        if (record.tag != tags[allowed]) continue;
        own++;
        checked_records++;
        env.sb.check(
            record.label == label_after && record.start == ts
                         && int'(record.tier) == own - 1 && record.policy == 12'd1,
            $sformatf("%s: record of key 1 is %s", what, env.sb.record_text(256'(record))));
      end
      env.sb.check(own == (restarts ? tiers_on : 0), $sformatf(
                   "%s: %0d records of key 1, test expected %0d", what, own, restarts ? tiers_on : 0
                   ));
    end
  endtask

  // A type change while the drained key's own calls stream, 3 ms into the window
  task self_step(input int policy_type, input int allowed, input string what);
    logic [19:0] label_before;
    logic [63:0] start_before;
    logic [19:0] label_after;
    logic [63:0] start_after;
    logic [31:0] tags[$];
    logic [63:0] ts;
    int queued;
    int admitted;
    ts = ANCHOR_TS + 3_500_000;
    read_label(1, label_before, start_before);
    env.note($sformatf("%s with 600 calls of the drained key in flight", what));
    for (int i = 0; i < 600; i++) tags.push_back(call(digests[0], TENANT_A, ts));
    env.program_policy(1, 6, 6, TEN_MS, ACTION_ALLOW, 1'b0, RESP_OKAY, policy_type, 5);
    queued = env.req.beats.size();
    env.sb.check(queued > 0 && queued < 600, $sformatf(
                 "%s: %0d of 600 calls still queued at the write response", what, queued));
    for (int i = 0; i < 20; i++) tags.push_back(call(digests[0], TENANT_A, ts));
    env.drain();
    admitted = 0;
    foreach (tags[i]) begin
      if (decided.exists(tags[i]) && int'(decided[tags[i]].verdict) != DENY) admitted++;
    end
    env.sb.check(
        admitted == allowed, $sformatf(
        "%s: %0d calls of the drained key admitted, test expected %0d", what, admitted, allowed));
    read_label(1, label_after, start_after);
    env.sb.check(label_after == 20'(label_before + 20'd3) && start_after == ts, $sformatf(
                 "%s: label %0d start %0d after the write, test expected %0d at %0d",
                 what,
                 label_after,
                 start_after,
                 20'(label_before + 20'd3),
                 ts
                 ));
  endtask

  // Sliding window to token bucket to GCRA and back, with calls in flight and idle writes
  task test_bucket_type_change();
    logic [31:0] tags[$];
    longint sliding[$];
    longint bucket[$];
    longint never[$];
    bucket_bring_up();
    env.program_policy(1, 6, 6, TEN_MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_SLIDING, 5);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(
                      tiers_mask(3'b011), 1, TEMPLATE_DIGEST, 1, TEMPLATE_TENANT));
    place_single(TENANT_B, 1);
    add_key(TENANT_A, TEN_MS);
    add_key(TENANT_B, TEN_MS);
    env.enable(1'b1);
    anchor();

    env.note("key 1 uses up a sliding window of 6");
    for (int i = 0; i < 7; i++) tags.push_back(call(digests[0], TENANT_A, ANCHOR_TS + 500_000));
    env.drain();
    expect_decision(tags[5], "key 1 call 6", ALLOW, 0, 0, 9_500_000);
    expect_decision(tags[6], "key 1 call 7", DENY, 0, 0, 9_500_000);

    sliding = '{10_000_000, 10_000_000, 10_000_000, 10_000_000, 10_000_000, 10_000_000};
    bucket  = '{1_666_667, 3_333_334, 5_000_001, 6_666_667, 8_333_334};
    never   = '{9_500_000};
    type_step(POLICY_SLIDING, 6, 6, 7, ACTION_ALLOW, 1'b0, 1'b0, 0, never,
              "sliding window, B alone changed");
    type_step(POLICY_TOKEN, 6, 6, 5, ACTION_ALLOW, 1'b0, 1'b1, 5, bucket,
              "sliding window to token bucket");
    never = '{8_333_334};
    type_step(POLICY_TOKEN, 6, 6, 5, ACTION_ALLOW, 1'b0, 1'b0, 0, never,
              "token bucket written unchanged");
    type_step(POLICY_TOKEN, 6, 2, 5, ACTION_MARK, 1'b1, 1'b0, 0, never,
              "token bucket with soft mark, action and count_denied changed");
    type_step(POLICY_GCRA, 6, 6, 5, ACTION_ALLOW, 1'b0, 1'b1, 5, bucket, "token bucket to GCRA");
    type_step(POLICY_GCRA, 6, 6, 5, ACTION_ALLOW, 1'b0, 1'b0, 0, never, "GCRA written unchanged");
    type_step(POLICY_SLIDING, 6, 6, 5, ACTION_ALLOW, 1'b0, 1'b1, 6, sliding,
              "GCRA to sliding window");
    type_step(POLICY_GCRA, 6, 6, 5, ACTION_ALLOW, 1'b0, 1'b1, 5, bucket, "sliding window to GCRA");
    type_step(POLICY_TOKEN, 6, 6, 5, ACTION_ALLOW, 1'b0, 1'b1, 5, bucket, "GCRA to token bucket");
    type_step(POLICY_SLIDING, 6, 6, 5, ACTION_ALLOW, 1'b0, 1'b1, 6, sliding,
              "token bucket to sliding window");
    self_step(POLICY_TOKEN, 5, "sliding window to token bucket");
    self_step(POLICY_GCRA, 5, "token bucket to GCRA");
    self_step(POLICY_SLIDING, 6, "GCRA to sliding window");
    env.counter_request(digests[0], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.counter_request(digests[1], TENANT_B, ROUTE_A, METHOD_GET, 1'b0);
    if (model.stats_present) env.stats_balance(1);
    env.check_events();
    expect_hits(COVER_BUCKET_RESTART, "bucket policy restart");
  endtask

  // Costs of 0, B and limit on each bucket type, counted by the request's cost
  task test_bucket_costs();
    call_t calls[$];
    int bursts[4];
    int policy_types[4];
    bursts = '{10, 4, 10, 4};
    policy_types = '{POLICY_TOKEN, POLICY_TOKEN, POLICY_GCRA, POLICY_GCRA};
    bucket_bring_up();
    foreach (bursts[i]) begin
      logic [19:0] tenant;
      tenant = 20'h0_0200 + 20'(i);
      env.program_policy(1 + i, 10, 10, TEN_MS, ACTION_ALLOW, 1'b0, RESP_OKAY, policy_types[i],
                         bursts[i]);
      env.place_profile(tenant, ROUTE_A, METHOD_GET, env.make_profile(
                        3'b001, 1 + i, TEMPLATE_DIGEST, 0, 0, 0, 0, 1'b0));
      add_key(tenant, TEN_MS);
    end
    env.enable(1'b1);
    anchor();

    // Cost 0 then B at one instant conforms on an idle key of either type
    env.note("limit 10 per 10 ms: token bucket and GCRA with B 10 and B 4");
    calls = '{
        '{0, 64'd100, 0, 0, 0, 10, 64'd0},
        '{0, 64'd100, 10, 0, 0, 0, 64'd9_999_900},
        '{1, 64'd100, 0, 0, 0, 4, 64'd0},
        '{1, 64'd100, 4, 0, 0, 0, 64'd3_999_900},
        '{2, 64'd100, 0, 0, 0, 10, 64'd0},
        '{2, 64'd100, 10, 0, 0, 0, 64'd9_999_900},
        '{3, 64'd100, 0, 0, 0, 4, 64'd0},
        '{3, 64'd100, 4, 0, 0, 0, 64'd3_999_900},
        '{0, 64'd200, 0, 0, 0, 0, 64'd9_999_800},
        '{1, 64'd200, 0, 0, 0, 0, 64'd3_999_800},
        '{2, 64'd200, 0, 0, 0, 0, 64'd9_999_800},
        '{3, 64'd200, 0, 0, 0, 0, 64'd3_999_800},
        '{0, 64'd300, 10, 2, 0, 0, 64'd9_999_700},
        '{1, 64'd300, 10, 2, 0, 0, 64'd3_999_700},
        '{2, 64'd300, 10, 2, 0, 0, 64'd9_999_700},
        '{3, 64'd300, 10, 2, 0, 0, 64'd3_999_700},
        '{0, 64'd2_000_500, 0, 0, 0, 2, 64'd7_999_500},
        '{1, 64'd2_000_500, 0, 0, 0, 2, 64'd1_999_500},
        '{2, 64'd2_000_500, 0, 0, 0, 2, 64'd7_999_500},
        '{3, 64'd2_000_500, 0, 0, 0, 2, 64'd1_999_500},
        '{0, 64'd2_000_600, 10, 2, 0, 2, 64'd7_999_400},
        '{1, 64'd2_000_600, 10, 2, 0, 2, 64'd1_999_400},
        '{2, 64'd2_000_600, 10, 2, 0, 2, 64'd7_999_400},
        '{3, 64'd2_000_600, 10, 2, 0, 2, 64'd1_999_400},
        '{0, 64'd10_000_000, 10, 0, 0, 0, 64'd10_000_000},
        '{0, 64'd10_000_000, 0, 0, 0, 0, 64'd10_000_000},
        '{1, 64'd10_000_000, 10, 2, 0, 4, 64'd0},
        '{1, 64'd10_000_000, 0, 0, 0, 4, 64'd0},
        '{2, 64'd10_000_000, 10, 0, 0, 0, 64'd10_000_000},
        '{2, 64'd10_000_000, 0, 0, 0, 0, 64'd10_000_000},
        '{3, 64'd10_000_000, 10, 2, 0, 4, 64'd0},
        '{3, 64'd10_000_000, 0, 0, 0, 4, 64'd0},
        '{0, 64'd10_000_001, 0, 0, 0, 0, 64'd9_999_999},
        '{1, 64'd10_000_001, 0, 0, 0, 4, 64'd0},
        '{2, 64'd10_000_001, 0, 0, 0, 0, 64'd9_999_999},
        '{3, 64'd10_000_001, 0, 0, 0, 4, 64'd0},
        '{0, 64'd15_000_000, 10, 2, 0, 5, 64'd5_000_000},
        '{1, 64'd15_000_000, 4, 0, 0, 0, 64'd4_000_000},
        '{2, 64'd15_000_000, 10, 2, 0, 5, 64'd5_000_000},
        '{3, 64'd15_000_000, 4, 0, 0, 0, 64'd4_000_000},
        '{0, 64'd15_000_001, 1, 0, 0, 4, 64'd5_999_999},
        '{1, 64'd15_000_001, 1, 2, 0, 0, 64'd3_999_999},
        '{2, 64'd15_000_001, 1, 0, 0, 4, 64'd5_999_999},
        '{3, 64'd15_000_001, 1, 2, 0, 0, 64'd3_999_999},
        '{0, 64'd15_000_002, 0, 0, 0, 4, 64'd5_999_998},
        '{1, 64'd15_000_002, 0, 0, 0, 0, 64'd3_999_998},
        '{2, 64'd15_000_002, 0, 0, 0, 4, 64'd5_999_998},
        '{3, 64'd15_000_002, 0, 0, 0, 0, 64'd3_999_998}
    };
    run_calls(calls, "costs");
    expect_bucket(0, 0, 35'd11_264);
    expect_bucket(1, 0, 35'd9_216);
    expect_bucket(2, 0, 35'd11_264);
    expect_bucket(3, 0, 35'd9_216);

    // Random costs drawn from the edges on every key
    env.note("800 calls of cost 0, 1, B - 1, B, B + 1 or limit");
    for (int i = 0; i < 800; i++) begin
      int key;
      int cost;
      key = $urandom_range(3);
      case ($urandom_range(
          5
      ))
        0: cost = 0;
        1: cost = 1;
        2: cost = bursts[key] - 1;
        3: cost = bursts[key];
        4: cost = bursts[key] + 1;
        default: cost = 10;
      endcase
      void'(call(digests[key], tenants[key], ANCHOR_TS + 20 * MS + 64'(25_000 * i), cost));
    end
    env.drain();
    for (int key = 0; key < 4; key++) begin
      env.counter_request(digests[key], tenants[key], ROUTE_A, METHOD_GET, 1'b0);
    end
    if (model.stats_present) begin
      for (int policy = 1; policy <= 4; policy++) env.stats_request(policy, 1'b0);
    end
    env.check_events();
    expect_hits(COVER_BUCKET_COST_ABOVE_BURST, "cost above B");
    expect_hits(COVER_BUCKET_DRAINED, "call on a drained bucket");
  endtask

  // A bucket policy of random fields
  task random_bucket_policy(input int index, input bit any_type);
    int policy_type;
    int limit;
    int burst;
    longint unsigned window;
    longint unsigned choices[4];
    choices = '{MS, 64'd2_500_000, TEN_MS, 64'd100_000_000};
    policy_type = $urandom_range(2, any_type ? 0 : 1);
    limit = $urandom_range(60, 2);
    burst = $urandom_range(limit, 1);
    window = choices[$urandom_range(3)];
    env.program_policy(index, limit, $urandom_range(limit, 0), window, $urandom_range(3),
                       1'($urandom_range(1)), RESP_OKAY, policy_type, burst);
  endtask

  // Random traffic on bucket tiers of every tier, with records, statistics and software
  task test_bucket_system_random();
    logic [127:0] keys[$];
    logic [127:0] set_keys[$];
    logic [19:0] tenants_used[6];
    logic [63:0] t;
    int templates[4];
    int requests;
    templates = '{TEMPLATE_DIGEST, TEMPLATE_TENANT, TEMPLATE_ROUTE, TEMPLATE_ALL};
    requests  = 3000;
    void'($value$plusargs("requests=%d", requests));
    bucket_bring_up();
    foreach (tenants_used[i]) begin
      do tenants_used[i] = 20'($urandom);
          while (!env.cls_room(tenants_used[i], ROUTE_A, METHOD_GET));
    end
    find_set_keys(0, 6, tenants_used[0], ROUTE_A, METHOD_GET, set_keys);
    for (int i = 0; i < 40; i++) keys.push_back(env.random_digest());
    foreach (set_keys[i]) keys.push_back(set_keys[i]);

    env.note("twelve policies, ten of them buckets, on six profiles of up to three tiers");
    for (int policy = 1; policy <= 12; policy++) random_bucket_policy(policy, policy > 10);
    foreach (tenants_used[i]) begin
      profile_t profile;
      logic [2:0] enable;
      enable = 3'($urandom_range(7, 1));
      if (i == 0) enable[0] = 1'b1;
      profile = env.make_profile(
          tiers_mask(
              enable
          ),
          $urandom_range(
              12, 1
          ),
          i == 0 ? TEMPLATE_DIGEST : templates[$urandom_range(
              3
          )],
          $urandom_range(
              12, 1
          ),
          templates[$urandom_range(
              3
          )],
          $urandom_range(
              12, 1
          ),
          templates[$urandom_range(
              3
          )],
          1'($urandom_range(
              1))
      );
      if (!profile.tier_enable) profile.tier_enable[0] = 1'b1;
      env.place_profile(tenants_used[i], ROUTE_A, METHOD_GET, profile);
    end
    env.enable(1'b1);
    env.req.gap_percent = 20;
    env.dec.ready_percent = 70;
    env.mem.aw_ready_percent = 70;
    env.mem.w_ready_percent = 70;
    env.mem.response_delay_max = 10;

    t = START_TS;
    for (int i = 0; i < requests; i++) begin
      int choice;
      choice = $urandom_range(499);
      if (choice < 2) t = t + 64'($urandom_range(6_000_000, 1_000_000));
      else if (choice < 30) t = t - 64'($urandom_range(200_000));
      else t = t + 64'($urandom_range(3000));
      env.send(keys[$urandom_range(keys.size()-1)], tenants_used[$urandom_range(5)], ROUTE_A,
               METHOD_GET, 16'($urandom_range(6)), t);
    end

    env.note($sformatf("%0d requests queued, software works alongside", requests));
    while (!env.req.idle()) begin
      int action;
      env.wait_cycles($urandom_range(1500, 400));
      action = $urandom_range(3);
      if (action == 0) begin
        random_bucket_policy($urandom_range(12, 1), 1'b1);
      end else if (action == 1) begin
        env.counter_request(keys[$urandom_range(keys.size()-1)], tenants_used[0], ROUTE_A,
                            METHOD_GET, 1'b0);
      end else if (model.stats_present) begin
        env.stats_request($urandom_range(12, 1), 1'($urandom_range(1)));
      end
      env.note($sformatf("%0d beats left", env.req.beats.size()));
    end
    env.drain();
    foreach (set_keys[i]) begin
      env.counter_request(set_keys[i], tenants_used[0], ROUTE_A, METHOD_GET, 1'b0);
    end
    if (model.stats_present) begin
      for (int policy = 0; policy <= 12; policy++) env.stats_balance(policy);
    end
    env.check_events();
    env.check_time();
    expect_hits(COVER_TOKEN_CALL, "token-bucket tier with a way");
    expect_hits(COVER_GCRA_CALL, "GCRA tier with a way");
    expect_hits(COVER_BUCKET_DENY, "bucket denial");
    expect_hits(COVER_BUCKET_MARK, "bucket mark");
    if (model.events_present) expect_hits(COVER_RECORD, "record");
  endtask

endclass
