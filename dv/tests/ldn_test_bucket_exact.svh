// Exact drain of bucket policies

class ldn_test_bucket_exact extends ldn_test_bucket_stress;

  localparam int LIMIT_MAX = 24'hFF_FFFF;

  // Calls of one key at one instant: B of cost one, one more, then one of cost 0
  typedef struct {
    int              key;
    longint unsigned offset;
    int              burst;
    longint          first_reset;
    longint          full_reset;
    longint unsigned stored;
  } burst_row_t;

  // Window number plus one of the last record of each key, kept across the phases of a test
  longint unsigned recorded[int];

  function new(ldn_env env);
    super.new(env);
  endfunction

  function logic [19:0] exact_tenant(input int policy);
    return 20'h0_0100 + 20'(policy);
  endfunction

  // Bucket policy on tier 0 of its own tenant, with the soft mark at the limit so no call is marked
  task exact_policy(input int policy, input int policy_type, input int limit,
                    input longint unsigned window, input int burst);
    env.program_policy(policy, limit, limit, window, ACTION_ALLOW, 1'b0, RESP_OKAY, policy_type,
                       burst);
    place_single(exact_tenant(policy), policy);
  endtask

  task expect_stored(input int keys[$], input longint unsigned values[$]);
    foreach (keys[i]) expect_bucket(keys[i], 0, 35'(values[i]));
  endtask

  // Send one phase of a test, where a key records only its first denial in each window of the
  // whole test, not of the phase
  task run_phase(input call_t calls[$], input string what);
    int record_calls[$];
    int record_tiers[$];
    foreach (calls[i]) begin
      int key;
      longint unsigned window_number;
      key = calls[i].key;
      window_number = calls[i].offset / windows[key];
      if (calls[i].verdict != DENY) continue;
      if (recorded.exists(key) && recorded[key] == window_number + 1) continue;
      recorded[key] = window_number + 1;
      record_calls.push_back(i);
      record_tiers.push_back(0);
    end
    run_calls(calls, what, 1'b0, record_calls, record_tiers);
  endtask

  // Drain of a GCRA in real arithmetic, in calls
  function real real_drain(input longint unsigned elapsed, input int limit,
                           input longint unsigned window);
    return real'(elapsed) * real'(limit) / real'(window);
  endfunction

  // Stored U, once exactly and once against the real-valued U of the same calls, which it may
  // lie below by less than 2^-10 of a call
  task expect_near_real(input int key, input longint unsigned expected, input real exact_calls,
                        input string what);
    logic [34:0] stored;
    real held;
    read_bucket(key, 0, stored);
    held = real'(stored) / 1024.0;
    env.sb.check(stored == 35'(expected), $sformatf(
                 "%s: key %0d holds U x 2^10 = %0d, test expected %0d", what, key, stored, expected
                 ));
    env.sb.check(
        held <= exact_calls && held > exact_calls - 1.0 / 1024.0, $sformatf(
        "%s: key %0d holds U = %.7f calls, the real-valued U is %.7f", what, key, held, exact_calls
        ));
    env.note($sformatf(
             "%s: U %.7f calls, real-valued %.7f, %.4f x 2^-10 below",
             what,
             held,
             exact_calls,
             (exact_calls - held) * 1024.0
             ));
  endtask

  // An idle key of each type takes exactly B calls of cost one at one instant
  task test_bucket_burst();
    burst_row_t rows[$];
    logic [31:0] first_tags[$];
    logic [31:0] record_tags[$];
    int record_tiers[$];
    int bursts[4];
    int unsigned first;
    bursts = '{1, 2, 10, 1000};
    bucket_bring_up();
    for (int policy = 1; policy <= 8; policy++) begin
      exact_policy(policy, policy <= 4 ? POLICY_TOKEN : POLICY_GCRA, 1000, 3 * MS,
                   bursts[(policy-1)%4]);
    end
    for (int key = 0; key < 24; key++) add_key(exact_tenant(key % 8 + 1), 3 * MS);
    env.enable(1'b1);
    anchor();
    produced(first);

    // Keys 0 to 7 at elapsed 0, 8 to 15 at 1,000,001 ns and 16 to 23 at 2,999,999 ns, where
    // neither drain is whole. Policies 1 to 4 are token buckets of 1000 per 3 ms with B 1, 2,
    // 10 and 1000, and policies 5 to 8 GCRAs of the same fields.
    env.note("token buckets and GCRAs of 1000 per 3 ms, B of 1, 2, 10 and 1000, at three instants");
    rows = '{
        '{0, 64'd0, 1, 3_000, 3_000, 64'd1_024},
        '{1, 64'd0, 2, 3_000, 6_000, 64'd2_048},
        '{2, 64'd0, 10, 3_000, 30_000, 64'd10_240},
        '{3, 64'd0, 1000, 3_000, 3_000_000, 64'd1_024_000},
        '{4, 64'd0, 1, 3_000, 3_000, 64'd1_024},
        '{5, 64'd0, 2, 3_000, 6_000, 64'd2_048},
        '{6, 64'd0, 10, 3_000, 30_000, 64'd10_240},
        '{7, 64'd0, 1000, 3_000, 3_000_000, 64'd1_024_000},
        '{8, 64'd1_000_001, 1, 1_999, 1_999, 64'd342_016},
        '{9, 64'd1_000_001, 2, 1_999, 4_999, 64'd343_040},
        '{10, 64'd1_000_001, 10, 1_999, 28_999, 64'd351_232},
        '{11, 64'd1_000_001, 1000, 1_999, 2_998_999, 64'd1_364_992},
        '{12, 64'd1_000_001, 1, 2_999, 2_999, 64'd342_357},
        '{13, 64'd1_000_001, 2, 2_999, 5_999, 64'd343_381},
        '{14, 64'd1_000_001, 10, 2_999, 29_999, 64'd351_573},
        '{15, 64'd1_000_001, 1000, 2_999, 2_999_999, 64'd1_365_333},
        '{16, 64'd2_999_999, 1, 1, 1, 64'd1_024_000},
        '{17, 64'd2_999_999, 2, 1, 3_001, 64'd1_025_024},
        '{18, 64'd2_999_999, 10, 1, 27_001, 64'd1_033_216},
        '{19, 64'd2_999_999, 1000, 1, 2_997_001, 64'd2_046_976},
        '{20, 64'd2_999_999, 1, 2_999, 2_999, 64'd1_025_023},
        '{21, 64'd2_999_999, 2, 2_999, 5_999, 64'd1_026_047},
        '{22, 64'd2_999_999, 10, 2_999, 29_999, 64'd1_034_239},
        '{23, 64'd2_999_999, 1000, 2_999, 2_999_999, 64'd2_047_999}
    };
    foreach (rows[i]) begin
      first_tags.push_back(call(
                           digests[rows[i].key], tenants[rows[i].key], ANCHOR_TS + rows[i].offset));
      for (int k = 1; k <= rows[i].burst; k++) begin
        void'(call(digests[rows[i].key], tenants[rows[i].key], ANCHOR_TS + rows[i].offset));
      end
      void'(call(digests[rows[i].key], tenants[rows[i].key], ANCHOR_TS + rows[i].offset, 0));
    end
    env.drain();

    // Check B calls allowed, the next denied and a call of cost 0 allowed on the full bucket
    foreach (rows[i]) begin
      string what;
      int burst;
      burst = rows[i].burst;
      what  = $sformatf("key %0d with B %0d at +%0d ns", rows[i].key, burst, rows[i].offset);
      for (int k = 0; k < burst; k++) begin
        expect_decision(
            first_tags[i] + 32'(k), $sformatf("%s, call %0d", what, k + 1), ALLOW, 0, burst - 1 - k,
            k == 0 ? rows[i].first_reset : k == burst - 1 ? rows[i].full_reset : UNCHECKED);
      end
      expect_decision(first_tags[i] + 32'(burst), $sformatf("%s, call %0d", what, burst + 1), DENY,
                      0, 0, rows[i].full_reset);
      expect_decision(first_tags[i] + 32'(burst + 1), $sformatf(
                      "%s, cost 0 on the full bucket", what), ALLOW, 0, 0, rows[i].full_reset);
      record_tags.push_back(first_tags[i] + 32'(burst));
      record_tiers.push_back(0);
    end
    expect_records(first, record_tags, record_tiers, "burst");
    foreach (rows[i]) expect_bucket(rows[i].key, 0, 35'(rows[i].stored));
    expect_hits(COVER_TOKEN_CALL, "token-bucket tier with a way");
    expect_hits(COVER_GCRA_CALL, "GCRA tier with a way");
    expect_hits(COVER_BOUNDARY, "call on a window boundary");
    expect_hits(COVER_BUCKET_DENY, "bucket tier denying on its own");
    expect_hits(COVER_BUCKET_FILLED, "bucket filled to B by an allowed call");
    expect_hits(COVER_BUCKET_ZERO_COST_FULL, "call of cost 0 on a full bucket");
  endtask

  // A call of cost B at the reported reset time conforms, and before the real-valued time not
  task test_bucket_reset_replay();
    call_t calls[$];
    longint unsigned policy_windows[6];
    int limits[6];
    int bursts[6];
    policy_windows = '{MS, MS, HOUR, HOUR, HOUR, HOUR};
    limits = '{7, 7, 1_000_003, 1_000_003, LIMIT_MAX, LIMIT_MAX};
    bursts = '{5, 5, 10, 10, 65535, 65535};
    bucket_bring_up();
    for (int policy = 1; policy <= 6; policy++) begin
      exact_policy(policy, policy % 2 == 1 ? POLICY_TOKEN : POLICY_GCRA, limits[policy-1],
                   policy_windows[policy-1], bursts[policy-1]);
    end
    for (int key = 0; key < 30; key++) add_key(exact_tenant(key / 5 + 1), policy_windows[key/5]);
    env.enable(1'b1);
    anchor();

    // Each policy has five keys. Key 5p uses 2 of B, 5p + 1 all of B and 5p + 2 uses 3 of B and
    // then 1 more, all early in the window. Key 5p + 3 uses all of B and key 5p + 4 uses 2 of B
    // late enough that the bucket is full again only in the next window. Each key then calls
    // with cost B in the last nanosecond before the real-valued time at which the bucket is full
    // and again at the time of its last call plus the reset time that call reported.
    env.note("token bucket and GCRA of 7 per 1 ms with B 5");
    calls = '{
        '{0, 64'd123_457, 1, 0, 0, 4, 64'd19_401},
        '{0, 64'd123_457, 1, 0, 0, 3, 64'd162_258},
        '{1, 64'd123_457, 5, 0, 0, 0, 64'd590_829},
        '{2, 64'd123_457, 3, 0, 0, 2, 64'd305_115},
        '{5, 64'd123_457, 1, 0, 0, 4, 64'd142_727},
        '{5, 64'd123_457, 1, 0, 0, 3, 64'd285_584},
        '{6, 64'd123_457, 5, 0, 0, 0, 64'd714_155},
        '{7, 64'd123_457, 3, 0, 0, 2, 64'd428_441},
        '{2, 64'd223_458, 1, 0, 0, 2, 64'd347_971},
        '{7, 64'd223_458, 1, 0, 0, 1, 64'd471_297},
        '{0, 64'd285_714, 5, 2, 0, 4, 64'd1},
        '{0, 64'd285_715, 5, 0, 0, 0, 64'd714_286},
        '{5, 64'd409_040, 5, 2, 0, 4, 64'd1},
        '{5, 64'd409_041, 5, 0, 0, 0, 64'd714_285},
        '{2, 64'd571_428, 5, 2, 0, 4, 64'd1},
        '{2, 64'd571_429, 5, 0, 0, 0, 64'd714_286},
        '{3, 64'd642_857, 5, 0, 0, 0, 64'd642_858},
        '{8, 64'd642_857, 5, 0, 0, 0, 64'd714_147},
        '{7, 64'd694_754, 5, 2, 0, 4, 64'd1},
        '{7, 64'd694_755, 5, 0, 0, 0, 64'd714_286},
        '{1, 64'd714_285, 5, 2, 0, 4, 64'd1},
        '{1, 64'd714_286, 5, 0, 0, 0, 64'd714_286},
        '{6, 64'd837_611, 5, 2, 0, 4, 64'd1},
        '{6, 64'd837_612, 5, 0, 0, 0, 64'd714_286},
        '{4, 64'd857_144, 1, 0, 0, 4, 64'd142_857},
        '{4, 64'd857_144, 1, 0, 0, 3, 64'd285_714},
        '{9, 64'd857_144, 1, 0, 0, 4, 64'd142_857},
        '{9, 64'd857_144, 1, 0, 0, 3, 64'd285_714},
        '{4, 64'd1_142_857, 5, 2, 0, 4, 64'd1},
        '{9, 64'd1_142_857, 5, 2, 0, 4, 64'd1},
        '{4, 64'd1_142_858, 5, 0, 0, 0, 64'd714_285},
        '{9, 64'd1_142_858, 5, 0, 0, 0, 64'd714_285},
        '{3, 64'd1_285_714, 5, 2, 0, 4, 64'd1},
        '{3, 64'd1_285_715, 5, 0, 0, 0, 64'd714_286},
        '{8, 64'd1_357_003, 5, 2, 0, 4, 64'd1},
        '{8, 64'd1_357_004, 5, 0, 0, 0, 64'd714_286}
    };
    run_phase(calls, "1 ms replay");
    expect_stored('{0, 1, 2, 3, 4, 5, 6, 7, 8, 9},
                  '{
                      64'd7_168,
                      64'd10_240,
                      64'd9_216,
                      64'd7_168,
                      64'd6_144,
                      64'd8_052,
                      64'd11_124,
                      64'd10_100,
                      64'd7_679,
                      64'd6_144
                  });

    env.note("token bucket and GCRA of 1,000,003 and of 2^24 - 1 per hour with B 10 and 65,535");
    calls = '{
        '{10, 64'd1_234_567_891, 1, 0, 0, 9, 64'd228_406},
        '{10, 64'd1_234_567_891, 1, 0, 0, 8, 64'd3_828_395},
        '{11, 64'd1_234_567_891, 10, 0, 0, 0, 64'd32_628_308},
        '{12, 64'd1_234_567_891, 3, 0, 0, 7, 64'd7_428_384},
        '{15, 64'd1_234_567_891, 1, 0, 0, 9, 64'd3_599_880},
        '{15, 64'd1_234_567_891, 1, 0, 0, 8, 64'd7_199_869},
        '{16, 64'd1_234_567_891, 10, 0, 0, 0, 64'd35_999_783},
        '{17, 64'd1_234_567_891, 3, 0, 0, 7, 64'd10_799_858},
        '{20, 64'd1_234_567_891, 1, 0, 0, 65534, 64'd106_637},
        '{20, 64'd1_234_567_891, 1, 0, 0, 65533, 64'd321_214},
        '{21, 64'd1_234_567_891, 65535, 0, 0, 0, 64'd14_062_178_324},
        '{22, 64'd1_234_567_891, 3, 0, 0, 65532, 64'd535_790},
        '{25, 64'd1_234_567_891, 1, 0, 0, 65534, 64'd214_554},
        '{25, 64'd1_234_567_891, 1, 0, 0, 65533, 64'd429_131},
        '{26, 64'd1_234_567_891, 65535, 0, 0, 0, 64'd14_062_286_241},
        '{27, 64'd1_234_567_891, 3, 0, 0, 65532, 64'd643_707},
        '{12, 64'd1_234_667_892, 1, 0, 0, 6, 64'd10_928_372},
        '{17, 64'd1_234_667_892, 1, 0, 0, 6, 64'd14_299_846},
        '{22, 64'd1_234_667_892, 1, 0, 0, 65531, 64'd650_366},
        '{27, 64'd1_234_667_892, 1, 0, 0, 65531, 64'd758_283},
        '{20, 64'd1_234_889_104, 65535, 2, 0, 65534, 64'd1},
        '{20, 64'd1_234_889_105, 65535, 0, 0, 0, 64'd14_062_286_263},
        '{25, 64'd1_234_997_021, 65535, 2, 0, 65534, 64'd1},
        '{25, 64'd1_234_997_022, 65535, 0, 0, 0, 64'd14_062_286_263},
        '{22, 64'd1_235_318_257, 65535, 2, 0, 65534, 64'd1},
        '{22, 64'd1_235_318_258, 65535, 0, 0, 0, 64'd14_062_286_263},
        '{27, 64'd1_235_426_174, 65535, 2, 0, 65534, 64'd1},
        '{27, 64'd1_235_426_175, 65535, 0, 0, 0, 64'd14_062_286_263},
        '{10, 64'd1_238_396_284, 10, 2, 0, 9, 64'd2},
        '{10, 64'd1_238_396_286, 10, 0, 0, 0, 64'd35_999_892},
        '{15, 64'd1_241_767_759, 10, 2, 0, 9, 64'd1},
        '{15, 64'd1_241_767_760, 10, 0, 0, 0, 64'd35_999_892},
        '{12, 64'd1_245_596_263, 10, 2, 0, 9, 64'd1},
        '{12, 64'd1_245_596_264, 10, 0, 0, 0, 64'd35_999_892},
        '{17, 64'd1_248_967_737, 10, 2, 0, 9, 64'd1},
        '{17, 64'd1_248_967_738, 10, 0, 0, 0, 64'd35_999_892},
        '{11, 64'd1_267_196_198, 10, 2, 0, 9, 64'd1},
        '{11, 64'd1_267_196_199, 10, 0, 0, 0, 64'd35_999_892},
        '{16, 64'd1_270_567_672, 10, 2, 0, 9, 64'd2},
        '{16, 64'd1_270_567_674, 10, 0, 0, 0, 64'd35_999_892},
        '{21, 64'd15_296_746_212, 65535, 2, 0, 65534, 64'd3},
        '{21, 64'd15_296_746_215, 65535, 0, 0, 0, 64'd14_062_286_263},
        '{26, 64'd15_296_854_129, 65535, 2, 0, 65534, 64'd3},
        '{26, 64'd15_296_854_132, 65535, 0, 0, 0, 64'd14_062_286_263},
        '{23, 64'd3_592_968_856_869, 65535, 0, 0, 0, 64'd14_062_179_438},
        '{28, 64'd3_592_968_856_869, 65535, 0, 0, 0, 64'd14_062_286_517},
        '{13, 64'd3_599_982_000_053, 10, 0, 0, 0, 64'd32_401_044},
        '{18, 64'd3_599_982_000_053, 10, 0, 0, 0, 64'd35_997_517},
        '{14, 64'd3_599_996_400_012, 1, 0, 0, 9, 64'd3_601_128},
        '{14, 64'd3_599_996_400_012, 1, 0, 0, 8, 64'd7_201_117},
        '{19, 64'd3_599_996_400_012, 1, 0, 0, 9, 64'd3_601_128},
        '{19, 64'd3_599_996_400_012, 1, 0, 0, 8, 64'd7_201_117},
        '{24, 64'd3_599_999_785_425, 1, 0, 0, 65534, 64'd215_039},
        '{24, 64'd3_599_999_785_425, 1, 0, 0, 65533, 64'd429_615},
        '{29, 64'd3_599_999_785_425, 1, 0, 0, 65534, 64'd215_039},
        '{29, 64'd3_599_999_785_425, 1, 0, 0, 65533, 64'd429_615},
        '{24, 64'd3_600_000_214_576, 65535, 2, 0, 65534, 64'd1},
        '{29, 64'd3_600_000_214_576, 65535, 2, 0, 65534, 64'd1},
        '{24, 64'd3_600_000_215_040, 65535, 0, 0, 0, 64'd14_062_285_800},
        '{29, 64'd3_600_000_215_040, 65535, 0, 0, 0, 64'd14_062_286_220},
        '{14, 64'd3_600_003_599_989, 10, 2, 0, 9, 64'd1},
        '{19, 64'd3_600_003_599_989, 10, 2, 0, 9, 64'd1},
        '{14, 64'd3_600_003_601_129, 10, 0, 0, 0, 64'd35_998_753},
        '{19, 64'd3_600_003_601_129, 10, 0, 0, 0, 64'd35_998_753},
        '{13, 64'd3_600_014_399_956, 10, 2, 0, 9, 64'd1},
        '{13, 64'd3_600_014_401_097, 10, 0, 0, 0, 64'd35_998_752},
        '{18, 64'd3_600_017_996_430, 10, 2, 0, 9, 64'd1},
        '{18, 64'd3_600_017_997_570, 10, 0, 0, 0, 64'd35_998_753},
        '{23, 64'd3_607_031_035_842, 65535, 2, 0, 65534, 64'd2},
        '{23, 64'd3_607_031_036_307, 65535, 0, 0, 0, 64'd14_062_285_800},
        '{28, 64'd3_607_031_142_921, 65535, 2, 0, 65534, 64'd2},
        '{28, 64'd3_607_031_143_386, 65535, 0, 0, 0, 64'd14_062_286_219}
    };
    run_phase(calls, "1 hour replay");
    expect_stored('{10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29},
                  '{
                      64'd362_496,
                      64'd370_688,
                      64'd364_544,
                      64'd14_336,
                      64'd11_264,
                      64'd363_455,
                      64'd371_647,
                      64'd365_503,
                      64'd15_359,
                      64'd11_264,
                      64'd73_000_960,
                      64'd140_106_752,
                      64'd73_003_008,
                      64'd100_661_248,
                      64'd67_108_864,
                      64'd73_001_475,
                      64'd140_107_267,
                      64'd73_003_523,
                      64'd100_661_761,
                      64'd67_108_866
                  });
    expect_hits(COVER_BUCKET_DRAINED, "call on a drained bucket");
    expect_hits(COVER_BUCKET_PREV_FRAME, "bucket taken over from the previous window");
    expect_hits(COVER_BUCKET_DENY, "bucket tier denying on its own");
    expect_hits(COVER_BUCKET_RESET_NEXT_WINDOW, "reset time ending in the next window");
  endtask

  // Design review case A2: a GCRA drained at one instant frees its calls on time
  task test_bucket_gcra_a2();
    call_t calls[$];
    bucket_bring_up();
    exact_policy(1, POLICY_GCRA, 3600, HOUR, 10);
    exact_policy(2, POLICY_GCRA, 3600, MS, 10);
    exact_policy(3, POLICY_GCRA, LIMIT_MAX, HOUR, 10);
    add_key(exact_tenant(1), HOUR);
    add_key(exact_tenant(1), HOUR);
    add_key(exact_tenant(2), MS);
    add_key(exact_tenant(2), MS);
    add_key(exact_tenant(3), HOUR);
    add_key(exact_tenant(3), HOUR);
    env.enable(1'b1);
    anchor();

    // Two keys per policy take ten calls at the window start and are denied the eleventh. The
    // first key then calls with cost 10 at the reported reset time, and the second key in the
    // nanosecond before and at the first nanosecond where the real GCRA frees one call.
    env.note("GCRA of 3600 per hour, 3600 per 1 ms and 2^24 - 1 per hour, B 10: the 1 ms keys");
    calls = '{
        '{0, 64'd0, 1, 0, 0, 9, 64'd1_000_000_000},
        '{0, 64'd0, 1, 0, 0, 8, 64'd2_000_000_000},
        '{0, 64'd0, 1, 0, 0, 7, 64'd3_000_000_000},
        '{0, 64'd0, 1, 0, 0, 6, 64'd4_000_000_000},
        '{0, 64'd0, 1, 0, 0, 5, 64'd5_000_000_000},
        '{0, 64'd0, 1, 0, 0, 4, 64'd6_000_000_000},
        '{0, 64'd0, 1, 0, 0, 3, 64'd7_000_000_000},
        '{0, 64'd0, 1, 0, 0, 2, 64'd8_000_000_000},
        '{0, 64'd0, 1, 0, 0, 1, 64'd9_000_000_000},
        '{0, 64'd0, 1, 0, 0, 0, 64'd10_000_000_000},
        '{0, 64'd0, 1, 2, 0, 0, 64'd10_000_000_000},
        '{1, 64'd0, 1, 0, 0, 9, 64'd1_000_000_000},
        '{1, 64'd0, 1, 0, 0, 8, 64'd2_000_000_000},
        '{1, 64'd0, 1, 0, 0, 7, 64'd3_000_000_000},
        '{1, 64'd0, 1, 0, 0, 6, 64'd4_000_000_000},
        '{1, 64'd0, 1, 0, 0, 5, 64'd5_000_000_000},
        '{1, 64'd0, 1, 0, 0, 4, 64'd6_000_000_000},
        '{1, 64'd0, 1, 0, 0, 3, 64'd7_000_000_000},
        '{1, 64'd0, 1, 0, 0, 2, 64'd8_000_000_000},
        '{1, 64'd0, 1, 0, 0, 1, 64'd9_000_000_000},
        '{1, 64'd0, 1, 0, 0, 0, 64'd10_000_000_000},
        '{1, 64'd0, 1, 2, 0, 0, 64'd10_000_000_000},
        '{2, 64'd0, 1, 0, 0, 9, 64'd278},
        '{2, 64'd0, 1, 0, 0, 8, 64'd556},
        '{2, 64'd0, 1, 0, 0, 7, 64'd834},
        '{2, 64'd0, 1, 0, 0, 6, 64'd1_112},
        '{2, 64'd0, 1, 0, 0, 5, 64'd1_389},
        '{2, 64'd0, 1, 0, 0, 4, 64'd1_667},
        '{2, 64'd0, 1, 0, 0, 3, 64'd1_945},
        '{2, 64'd0, 1, 0, 0, 2, 64'd2_223},
        '{2, 64'd0, 1, 0, 0, 1, 64'd2_501},
        '{2, 64'd0, 1, 0, 0, 0, 64'd2_778},
        '{2, 64'd0, 1, 2, 0, 0, 64'd2_778},
        '{3, 64'd0, 1, 0, 0, 9, 64'd278},
        '{3, 64'd0, 1, 0, 0, 8, 64'd556},
        '{3, 64'd0, 1, 0, 0, 7, 64'd834},
        '{3, 64'd0, 1, 0, 0, 6, 64'd1_112},
        '{3, 64'd0, 1, 0, 0, 5, 64'd1_389},
        '{3, 64'd0, 1, 0, 0, 4, 64'd1_667},
        '{3, 64'd0, 1, 0, 0, 3, 64'd1_945},
        '{3, 64'd0, 1, 0, 0, 2, 64'd2_223},
        '{3, 64'd0, 1, 0, 0, 1, 64'd2_501},
        '{3, 64'd0, 1, 0, 0, 0, 64'd2_778},
        '{3, 64'd0, 1, 2, 0, 0, 64'd2_778},
        '{4, 64'd0, 1, 0, 0, 9, 64'd214_577},
        '{4, 64'd0, 1, 0, 0, 8, 64'd429_154},
        '{4, 64'd0, 1, 0, 0, 7, 64'd643_731},
        '{4, 64'd0, 1, 0, 0, 6, 64'd858_307},
        '{4, 64'd0, 1, 0, 0, 5, 64'd1_072_884},
        '{4, 64'd0, 1, 0, 0, 4, 64'd1_287_461},
        '{4, 64'd0, 1, 0, 0, 3, 64'd1_502_038},
        '{4, 64'd0, 1, 0, 0, 2, 64'd1_716_614},
        '{4, 64'd0, 1, 0, 0, 1, 64'd1_931_191},
        '{4, 64'd0, 1, 0, 0, 0, 64'd2_145_768},
        '{4, 64'd0, 1, 2, 0, 0, 64'd2_145_768},
        '{5, 64'd0, 1, 0, 0, 9, 64'd214_577},
        '{5, 64'd0, 1, 0, 0, 8, 64'd429_154},
        '{5, 64'd0, 1, 0, 0, 7, 64'd643_731},
        '{5, 64'd0, 1, 0, 0, 6, 64'd858_307},
        '{5, 64'd0, 1, 0, 0, 5, 64'd1_072_884},
        '{5, 64'd0, 1, 0, 0, 4, 64'd1_287_461},
        '{5, 64'd0, 1, 0, 0, 3, 64'd1_502_038},
        '{5, 64'd0, 1, 0, 0, 2, 64'd1_716_614},
        '{5, 64'd0, 1, 0, 0, 1, 64'd1_931_191},
        '{5, 64'd0, 1, 0, 0, 0, 64'd2_145_768},
        '{5, 64'd0, 1, 2, 0, 0, 64'd2_145_768},
        '{3, 64'd277, 1, 2, 0, 0, 64'd2_501},
        '{3, 64'd278, 1, 0, 0, 0, 64'd2_778},
        '{2, 64'd2_778, 10, 0, 0, 0, 64'd2_778}
    };
    run_phase(calls, "A2 at 1 ms");
    expect_stored('{2, 3}, '{64'd20_480, 64'd11_264});

    env.note("the keys of 2^24 - 1 per hour, one emission interval of 214,576.7 ns");
    calls = '{
        '{5, 64'd214_576, 1, 2, 0, 0, 64'd1_931_192},
        '{5, 64'd214_577, 1, 0, 0, 0, 64'd2_145_768},
        '{4, 64'd2_145_768, 10, 0, 0, 0, 64'd2_145_767},
        '{1, 64'd999_999_999, 1, 2, 0, 0, 64'd9_000_000_001}
    };
    run_phase(calls, "A2 of 2^24 - 1 per hour");
    expect_stored('{4, 5}, '{64'd20_480, 64'd11_264});

    env.note("the keys of 3600 per hour, one emission interval of 1 s");
    calls = '{
        '{1, 64'd1_000_000_000, 1, 0, 0, 0, 64'd10_000_000_000},
        '{0, 64'd10_000_000_000, 10, 0, 0, 0, 64'd10_000_000_000}
    };
    run_phase(calls, "A2 of 3600 per hour");
    expect_stored('{0, 1}, '{64'd20_480, 64'd11_264});
    expect_hits(COVER_GCRA_CALL, "GCRA tier with a way");
    expect_hits(COVER_BUCKET_DENY, "bucket tier denying on its own");
    expect_hits(COVER_BUCKET_DRAINED, "call on a drained bucket");
    expect_hits(COVER_BUCKET_FILLED, "bucket filled to B by an allowed call");
  endtask

  // Design review case A3: one GCRA call late in a window, and its level in the next window
  task test_bucket_gcra_a3();
    call_t calls[$];
    longint unsigned late_hour;
    late_hour = HOUR - 2080;
    bucket_bring_up();
    exact_policy(1, POLICY_GCRA, LIMIT_MAX, HOUR, 1);
    exact_policy(2, POLICY_GCRA, LIMIT_MAX, HOUR, 2);
    exact_policy(3, POLICY_GCRA, 3600, MS, 1);
    exact_policy(4, POLICY_GCRA, LIMIT_MAX, MS, 17);
    add_key(exact_tenant(1), HOUR);
    add_key(exact_tenant(2), HOUR);
    add_key(exact_tenant(3), MS);
    add_key(exact_tenant(4), MS);
    env.enable(1'b1);
    anchor();

    // The 1 ms keys call 2 ns and 1 ns before the first window ends, then at the boundary, where
    // both are still short of drained, then at the first nanosecond at which they conform
    env.note("GCRA of 3600 per 1 ms with B 1 and of 2^24 - 1 per 1 ms with B 17");
    calls = '{'{2, 64'd999_998, 1, 0, 0, 0, 64'd278}, '{3, 64'd999_999, 17, 0, 0, 0, 64'd2}};
    run_phase(calls, "A3 at 1 ms, late call");
    expect_near_real(2, 64'd3_687_416, real_drain(MS - 2, 3600, MS) + 1.0,
                     "3600 per 1 ms after the call");
    expect_near_real(3, 64'd17_179_868_388, real_drain(MS - 1, LIMIT_MAX, MS) + 17.0,
                     "2^24 - 1 per 1 ms after the call");
    calls = '{'{2, 64'd1_000_000, 1, 2, 0, 0, 64'd276}, '{3, 64'd1_000_000, 17, 2, 0, 16, 64'd1}};
    run_phase(calls, "A3 at 1 ms, boundary");
    expect_near_real(2, 64'd1_016, real_drain(MS - 2, 3600, MS) + 1.0 - 3600.0,
                     "3600 per 1 ms at the boundary");
    expect_near_real(3, 64'd228, real_drain(MS - 1, LIMIT_MAX, MS) + 17.0 - real'(LIMIT_MAX),
                     "2^24 - 1 per 1 ms at the boundary");
    calls = '{
        '{3, 64'd1_000_001, 17, 0, 0, 0, 64'd2},
        '{2, 64'd1_000_275, 1, 2, 0, 0, 64'd1},
        '{2, 64'd1_000_276, 1, 0, 0, 0, 64'd278}
    };
    run_phase(calls, "A3 at 1 ms, next window");
    expect_near_real(2, 64'd2_041, real_drain(276, 3600, MS) + 1.0, "3600 per 1 ms restarted");
    expect_near_real(3, 64'd34_587, real_drain(1, LIMIT_MAX, MS) + 17.0,
                     "2^24 - 1 per 1 ms restarted");

    // Keys 0 (B 1) and 1 (B 2) call once 2,080 ns before the hour ends. At the boundary key 0 is
    // denied and key 1 takes its second call. Both conform again from 212,482 ns on, 15 ns before
    // the real GCRA, because the restart stored the drain rounded down.
    env.note("GCRA of 2^24 - 1 per hour, one call 2,080 ns before the window ends");
    calls = '{
        '{0, 64'd3_599_999_997_920, 1, 0, 0, 0, 64'd215_025},
        '{1, 64'd3_599_999_997_920, 1, 0, 0, 1, 64'd215_025}
    };
    run_phase(calls, "A3, late call");
    expect_near_real(0, 64'd17_179_869_174, real_drain(late_hour, LIMIT_MAX, HOUR) + 1.0,
                     "B 1 after the call");
    expect_near_real(1, 64'd17_179_869_174, real_drain(late_hour, LIMIT_MAX, HOUR) + 1.0,
                     "B 2 after the call");
    calls = '{
        '{0, 64'd3_600_000_000_000, 1, 2, 0, 0, 64'd212_482},
        '{1, 64'd3_600_000_000_000, 1, 0, 0, 0, 64'd427_058}
    };
    run_phase(calls, "A3, boundary");
    expect_near_real(0, 64'd1_014, real_drain(late_hour, LIMIT_MAX, HOUR) + 1.0 - real'(LIMIT_MAX),
                     "B 1 at the boundary");
    expect_near_real(1, 64'd2_038, real_drain(late_hour, LIMIT_MAX, HOUR) + 2.0 - real'(LIMIT_MAX),
                     "B 2 at the boundary");
    calls = '{
        '{0, 64'd3_600_000_212_481, 1, 2, 0, 0, 64'd1},
        '{1, 64'd3_600_000_212_481, 1, 2, 0, 0, 64'd214_577},
        '{0, 64'd3_600_000_212_482, 1, 0, 0, 0, 64'd214_576},
        '{1, 64'd3_600_000_212_482, 1, 0, 0, 0, 64'd429_153}
    };
    run_phase(calls, "A3, next window");
    expect_near_real(0, 64'd2_038, real_drain(212_482, LIMIT_MAX, HOUR) + 1.0, "B 1 restarted");
    expect_near_real(1, 64'd3_062, real_drain(late_hour, LIMIT_MAX, HOUR) + 3.0 - real'(LIMIT_MAX),
                     "B 2 after its third call");
    expect_hits(COVER_BUCKET_PREV_FRAME, "bucket taken over from the previous window");
    expect_hits(COVER_BOUNDARY, "call on a window boundary");
    expect_hits(COVER_BUCKET_DRAINED, "call on a drained bucket");
    expect_hits(COVER_BUCKET_RESET_NEXT_WINDOW, "reset time ending in the next window");
  endtask

  // Token buckets at their refill instants and in the nanosecond before each
  task test_bucket_token_grid();
    call_t calls[$];
    longint unsigned policy_windows[4];
    int limits[4];
    policy_windows = '{MS, MS, HOUR, HOUR};
    limits = '{1000, 48, 3600, 7_000_000};
    bucket_bring_up();
    for (int policy = 1; policy <= 4; policy++) begin
      exact_policy(policy, POLICY_TOKEN, limits[policy-1], policy_windows[policy-1], 1);
    end
    for (int key = 0; key < 8; key++) add_key(exact_tenant(key / 2 + 1), policy_windows[key/2]);
    env.enable(1'b1);
    anchor();

    // Policies of 1000 and 48 per 1 ms and of 3600 and 7,000,000 per hour, B 1. Token k arrives
    // at ceil(k x W / limit), exactly at k x W / limit for every k of the first and third and for
    // k a multiple of 3 and 7 of the others. Key 2p takes tokens 0 to 8 and key 2p + 1 takes
    // tokens limit - 8 to limit, the last at the next window start. Each key also calls in the
    // nanosecond before every token after its first.
    env.note("the 1 ms policies, and the first tokens of 7,000,000 per hour");
    calls = '{
        '{0, 64'd0, 1, 0, 0, 0, 64'd1_000},
        '{2, 64'd0, 1, 0, 0, 0, 64'd20_834},
        '{4, 64'd0, 1, 0, 0, 0, 64'd1_000_000_000},
        '{6, 64'd0, 1, 0, 0, 0, 64'd514_286},
        '{0, 64'd999, 1, 2, 0, 0, 64'd1},
        '{0, 64'd1_000, 1, 0, 0, 0, 64'd1_000},
        '{0, 64'd1_999, 1, 2, 0, 0, 64'd1},
        '{0, 64'd2_000, 1, 0, 0, 0, 64'd1_000},
        '{0, 64'd2_999, 1, 2, 0, 0, 64'd1},
        '{0, 64'd3_000, 1, 0, 0, 0, 64'd1_000},
        '{0, 64'd3_999, 1, 2, 0, 0, 64'd1},
        '{0, 64'd4_000, 1, 0, 0, 0, 64'd1_000},
        '{0, 64'd4_999, 1, 2, 0, 0, 64'd1},
        '{0, 64'd5_000, 1, 0, 0, 0, 64'd1_000},
        '{0, 64'd5_999, 1, 2, 0, 0, 64'd1},
        '{0, 64'd6_000, 1, 0, 0, 0, 64'd1_000},
        '{0, 64'd6_999, 1, 2, 0, 0, 64'd1},
        '{0, 64'd7_000, 1, 0, 0, 0, 64'd1_000},
        '{0, 64'd7_999, 1, 2, 0, 0, 64'd1},
        '{0, 64'd8_000, 1, 0, 0, 0, 64'd1_000},
        '{2, 64'd20_833, 1, 2, 0, 0, 64'd1},
        '{2, 64'd20_834, 1, 0, 0, 0, 64'd20_833},
        '{2, 64'd41_666, 1, 2, 0, 0, 64'd1},
        '{2, 64'd41_667, 1, 0, 0, 0, 64'd20_834},
        '{2, 64'd62_499, 1, 2, 0, 0, 64'd2},
        '{2, 64'd62_500, 1, 0, 0, 0, 64'd20_834},
        '{2, 64'd83_333, 1, 2, 0, 0, 64'd1},
        '{2, 64'd83_334, 1, 0, 0, 0, 64'd20_833},
        '{2, 64'd104_166, 1, 2, 0, 0, 64'd1},
        '{2, 64'd104_167, 1, 0, 0, 0, 64'd20_834},
        '{2, 64'd124_999, 1, 2, 0, 0, 64'd2},
        '{2, 64'd125_000, 1, 0, 0, 0, 64'd20_834},
        '{2, 64'd145_833, 1, 2, 0, 0, 64'd1},
        '{2, 64'd145_834, 1, 0, 0, 0, 64'd20_833},
        '{2, 64'd166_666, 1, 2, 0, 0, 64'd1},
        '{2, 64'd166_667, 1, 0, 0, 0, 64'd20_834},
        '{6, 64'd514_285, 1, 2, 0, 0, 64'd1},
        '{6, 64'd514_286, 1, 0, 0, 0, 64'd514_286},
        '{3, 64'd833_334, 1, 0, 0, 0, 64'd20_833},
        '{3, 64'd854_166, 1, 2, 0, 0, 64'd1},
        '{3, 64'd854_167, 1, 0, 0, 0, 64'd20_834},
        '{3, 64'd874_999, 1, 2, 0, 0, 64'd2},
        '{3, 64'd875_000, 1, 0, 0, 0, 64'd20_834},
        '{3, 64'd895_833, 1, 2, 0, 0, 64'd1},
        '{3, 64'd895_834, 1, 0, 0, 0, 64'd20_833},
        '{3, 64'd916_666, 1, 2, 0, 0, 64'd1},
        '{3, 64'd916_667, 1, 0, 0, 0, 64'd20_834},
        '{3, 64'd937_499, 1, 2, 0, 0, 64'd2},
        '{3, 64'd937_500, 1, 0, 0, 0, 64'd20_834},
        '{3, 64'd958_333, 1, 2, 0, 0, 64'd1},
        '{3, 64'd958_334, 1, 0, 0, 0, 64'd20_833},
        '{3, 64'd979_166, 1, 2, 0, 0, 64'd1},
        '{3, 64'd979_167, 1, 0, 0, 0, 64'd20_834},
        '{1, 64'd992_000, 1, 0, 0, 0, 64'd1_000},
        '{1, 64'd992_999, 1, 2, 0, 0, 64'd1},
        '{1, 64'd993_000, 1, 0, 0, 0, 64'd1_000},
        '{1, 64'd993_999, 1, 2, 0, 0, 64'd1},
        '{1, 64'd994_000, 1, 0, 0, 0, 64'd1_000},
        '{1, 64'd994_999, 1, 2, 0, 0, 64'd1},
        '{1, 64'd995_000, 1, 0, 0, 0, 64'd1_000},
        '{1, 64'd995_999, 1, 2, 0, 0, 64'd1},
        '{1, 64'd996_000, 1, 0, 0, 0, 64'd1_000},
        '{1, 64'd996_999, 1, 2, 0, 0, 64'd1},
        '{1, 64'd997_000, 1, 0, 0, 0, 64'd1_000},
        '{1, 64'd997_999, 1, 2, 0, 0, 64'd1},
        '{1, 64'd998_000, 1, 0, 0, 0, 64'd1_000},
        '{1, 64'd998_999, 1, 2, 0, 0, 64'd1},
        '{1, 64'd999_000, 1, 0, 0, 0, 64'd1_000},
        '{1, 64'd999_999, 1, 2, 0, 0, 64'd1},
        '{3, 64'd999_999, 1, 2, 0, 0, 64'd2},
        '{1, 64'd1_000_000, 1, 0, 0, 0, 64'd1_000},
        '{3, 64'd1_000_000, 1, 0, 0, 0, 64'd20_834}
    };
    run_phase(calls, "grid at 1 ms");
    expect_stored('{0, 1, 2, 3}, '{64'd9_216, 64'd1_024, 64'd9_216, 64'd1_024});
    calls = '{
        '{6, 64'd1_028_571, 1, 2, 0, 0, 64'd1},
        '{6, 64'd1_028_572, 1, 0, 0, 0, 64'd514_286},
        '{6, 64'd1_542_857, 1, 2, 0, 0, 64'd1},
        '{6, 64'd1_542_858, 1, 0, 0, 0, 64'd514_285},
        '{6, 64'd2_057_142, 1, 2, 0, 0, 64'd1},
        '{6, 64'd2_057_143, 1, 0, 0, 0, 64'd514_286},
        '{6, 64'd2_571_428, 1, 2, 0, 0, 64'd1},
        '{6, 64'd2_571_429, 1, 0, 0, 0, 64'd514_286},
        '{6, 64'd3_085_714, 1, 2, 0, 0, 64'd1},
        '{6, 64'd3_085_715, 1, 0, 0, 0, 64'd514_286},
        '{6, 64'd3_599_999, 1, 2, 0, 0, 64'd2},
        '{6, 64'd3_600_000, 1, 0, 0, 0, 64'd514_286},
        '{6, 64'd4_114_285, 1, 2, 0, 0, 64'd1},
        '{6, 64'd4_114_286, 1, 0, 0, 0, 64'd514_286},
        '{4, 64'd999_999_999, 1, 2, 0, 0, 64'd1}
    };
    run_phase(calls, "grid of 7,000,000 per hour");
    expect_stored('{6}, '{64'd9_216});

    env.note("the hour policies");
    calls = '{
        '{4, 64'd1_000_000_000, 1, 0, 0, 0, 64'd1_000_000_000},
        '{4, 64'd1_999_999_999, 1, 2, 0, 0, 64'd1},
        '{4, 64'd2_000_000_000, 1, 0, 0, 0, 64'd1_000_000_000},
        '{4, 64'd2_999_999_999, 1, 2, 0, 0, 64'd1},
        '{4, 64'd3_000_000_000, 1, 0, 0, 0, 64'd1_000_000_000},
        '{4, 64'd3_999_999_999, 1, 2, 0, 0, 64'd1},
        '{4, 64'd4_000_000_000, 1, 0, 0, 0, 64'd1_000_000_000},
        '{4, 64'd4_999_999_999, 1, 2, 0, 0, 64'd1},
        '{4, 64'd5_000_000_000, 1, 0, 0, 0, 64'd1_000_000_000},
        '{4, 64'd5_999_999_999, 1, 2, 0, 0, 64'd1},
        '{4, 64'd6_000_000_000, 1, 0, 0, 0, 64'd1_000_000_000},
        '{4, 64'd6_999_999_999, 1, 2, 0, 0, 64'd1},
        '{4, 64'd7_000_000_000, 1, 0, 0, 0, 64'd1_000_000_000},
        '{4, 64'd7_999_999_999, 1, 2, 0, 0, 64'd1},
        '{4, 64'd8_000_000_000, 1, 0, 0, 0, 64'd1_000_000_000},
        '{5, 64'd3_592_000_000_000, 1, 0, 0, 0, 64'd1_000_000_000},
        '{5, 64'd3_592_999_999_999, 1, 2, 0, 0, 64'd1},
        '{5, 64'd3_593_000_000_000, 1, 0, 0, 0, 64'd1_000_000_000},
        '{5, 64'd3_593_999_999_999, 1, 2, 0, 0, 64'd1},
        '{5, 64'd3_594_000_000_000, 1, 0, 0, 0, 64'd1_000_000_000},
        '{5, 64'd3_594_999_999_999, 1, 2, 0, 0, 64'd1},
        '{5, 64'd3_595_000_000_000, 1, 0, 0, 0, 64'd1_000_000_000},
        '{5, 64'd3_595_999_999_999, 1, 2, 0, 0, 64'd1},
        '{5, 64'd3_596_000_000_000, 1, 0, 0, 0, 64'd1_000_000_000},
        '{5, 64'd3_596_999_999_999, 1, 2, 0, 0, 64'd1},
        '{5, 64'd3_597_000_000_000, 1, 0, 0, 0, 64'd1_000_000_000},
        '{5, 64'd3_597_999_999_999, 1, 2, 0, 0, 64'd1},
        '{5, 64'd3_598_000_000_000, 1, 0, 0, 0, 64'd1_000_000_000},
        '{5, 64'd3_598_999_999_999, 1, 2, 0, 0, 64'd1},
        '{5, 64'd3_599_000_000_000, 1, 0, 0, 0, 64'd1_000_000_000},
        '{7, 64'd3_599_995_885_715, 1, 0, 0, 0, 64'd514_774},
        '{7, 64'd3_599_996_399_999, 1, 2, 0, 0, 64'd490},
        '{7, 64'd3_599_996_400_000, 1, 0, 0, 0, 64'd514_774},
        '{7, 64'd3_599_996_914_285, 1, 2, 0, 0, 64'd489},
        '{7, 64'd3_599_996_914_286, 1, 0, 0, 0, 64'd514_774},
        '{7, 64'd3_599_997_428_571, 1, 2, 0, 0, 64'd489},
        '{7, 64'd3_599_997_428_572, 1, 0, 0, 0, 64'd514_774},
        '{7, 64'd3_599_997_942_857, 1, 2, 0, 0, 64'd489},
        '{7, 64'd3_599_997_942_858, 1, 0, 0, 0, 64'd514_774},
        '{7, 64'd3_599_998_457_142, 1, 2, 0, 0, 64'd490},
        '{7, 64'd3_599_998_457_143, 1, 0, 0, 0, 64'd514_774},
        '{7, 64'd3_599_998_971_428, 1, 2, 0, 0, 64'd489},
        '{7, 64'd3_599_998_971_429, 1, 0, 0, 0, 64'd514_774},
        '{7, 64'd3_599_999_485_714, 1, 2, 0, 0, 64'd489},
        '{7, 64'd3_599_999_485_715, 1, 0, 0, 0, 64'd514_774},
        '{5, 64'd3_599_999_999_999, 1, 2, 0, 0, 64'd1},
        '{7, 64'd3_599_999_999_999, 1, 2, 0, 0, 64'd490},
        '{5, 64'd3_600_000_000_000, 1, 0, 0, 0, 64'd1_000_000_000},
        '{7, 64'd3_600_000_000_000, 1, 0, 0, 0, 64'd514_286}
    };
    run_phase(calls, "grid of one hour");
    expect_stored('{4, 5, 7}, '{64'd9_216, 64'd1_024, 64'd1_024});
    expect_hits(COVER_TOKEN_CALL, "token-bucket tier with a way");
    expect_hits(COVER_BOUNDARY, "call on a window boundary");
    expect_hits(COVER_BUCKET_PREV_FRAME, "bucket taken over from the previous window");
    expect_hits(COVER_BUCKET_TOKEN_INSTANT, "token call at its refill instant");
  endtask

endclass
