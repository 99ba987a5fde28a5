// Random traffic and measured targets

class ldn_tests extends ldn_test_expired_scrub;

  localparam int THROUGHPUT_REQUESTS = 100000;
  localparam int WARM_UP_REQUESTS = 2000;
  localparam longint unsigned REPLAY_STEP = 64'd1_000;

  // A beat every cycle at 575 MHz, in picoseconds
  localparam longint unsigned CYCLE_PS = 64'd1_739;
  localparam logic [15:0] ROUTE_C = 16'h0303;

  // Share of bucket policies in random traffic, and bucket policies in the throughput tests
  int bucket_percent;
  bit bucket_mix;

  function new(ldn_env env);
    super.new(env);
    bucket_percent = 33;
    void'($value$plusargs("bucket_percent=%d", bucket_percent));
    bucket_mix = $test$plusargs("bucket_policies");
  endfunction

  // Random policies and profiles, back-pressure everywhere
  task test_random();
    logic [127:0] keys[$];
    logic [127:0] set_keys[$];
    logic [19:0] tenants[6];
    logic [15:0] routes[2];
    logic [63:0] t;
    longint unsigned windows[6];
    int requests;
    windows  = '{MS, 64'd1_500_000, 2 * MS, 64'd3_333_333, 10 * MS, 64'd1_000_000_000};
    requests = 8000;
    void'($value$plusargs("requests=%d", requests));
    foreach (routes[i]) routes[i] = 16'($urandom);
    env.bring_up(1'b0);
    foreach (tenants[i]) begin
      do tenants[i] = 20'($urandom); while (!env.cls_room(tenants[i], routes[0], METHOD_GET) ||
                                            !env.cls_room(tenants[i], routes[1], METHOD_GET));
    end
    if (model.events_present) env.setup_ring(48'h0000_4000_0000, 1024, 1'b1);
    find_set_keys(0, 6, tenants[0], routes[0], METHOD_GET, set_keys);
    for (int i = 0; i < 300; i++) keys.push_back(env.random_digest());
    foreach (set_keys[i]) keys.push_back(set_keys[i]);

    env.note(
        $sformatf(
        "sixteen random policies, %0d%% of them buckets, and twelve random profiles", bucket_percent
        ));
    for (int policy = 1; policy <= 16; policy++) random_policy(policy, windows);

    // Give two busy profiles a token bucket and a GCRA on tier 0, so that every seed meets both
    if (bucket_percent > 0) begin
      random_policy(15, windows, POLICY_TOKEN);
      random_policy(16, windows, POLICY_GCRA);
    end

    // Keep one tight policy on the busiest profile, so that every build and seed sees denials
    env.program_policy(17, 2, 1, 64'd1_000_000_000, ACTION_DENY);
    foreach (tenants[i]) begin
      foreach (routes[j]) begin
        profile_t profile;
        profile = random_profile(i == 0 && j == 0);
        if (i == 0 && j == 0) begin
          profile.tier_enable[0] = 1'b1;
          profile.policy0 = 12'd17;
        end else if (bucket_percent > 0 && j == 0 && (i == 1 || i == 2)) begin
          profile.tier_enable[0] = 1'b1;
          profile.policy0 = 12'(14 + i);
        end
        env.place_profile(tenants[i], routes[j], METHOD_GET, profile);
      end
    end
    env.set_default_profile(random_profile(1'b0));
    env.enable(1'b1);
    env.req.gap_percent = 20;
    env.dec.ready_percent = 60;
    env.mem.aw_ready_percent = 70;
    env.mem.w_ready_percent = 70;
    env.mem.response_delay_max = 10;

    t = START_TS;
    for (int i = 0; i < requests; i++) begin
      int choice;
      logic [19:0] tenant;
      logic [15:0] route;
      choice = $urandom_range(399);
      if (choice < 1) t = t + $urandom_range(5 * MS, MS);
      else if (choice < 12) t = t - $urandom_range(100_000);
      else t = t + $urandom_range(4000);
      tenant = tenants[$urandom_range(5)];
      route  = routes[$urandom_range(1)];
      if ($urandom_range(9) == 0) tenant = 20'($urandom);
      env.send(keys[$urandom_range(keys.size()-1)], tenant, route, METHOD_GET, 16'($urandom_range(8
               )), t);
    end

    env.note($sformatf("%0d requests queued, software works alongside", requests));
    while (!env.req.idle()) begin
      int action;
      env.wait_cycles($urandom_range(2000, 500));
      action = $urandom_range(2);
      if (action == 0 && bucket_percent > 0 && $urandom_range(9) == 0) begin
        refused_policy($urandom_range(16, 1));
      end else if (action == 0) begin
        random_policy($urandom_range(16, 1), windows);
      end else if (action == 1) begin
        env.counter_request(keys[$urandom_range(keys.size()-1)], tenants[0], routes[0], METHOD_GET,
                            1'b0);
      end else if (model.stats_present) begin
        env.stats_request($urandom_range(16, 1), 1'b0);
      end
      env.note($sformatf("%0d beats left", env.req.beats.size()));
    end
    env.drain();
    for (int i = 0; i < 20; i++) begin
      env.counter_request(keys[$urandom_range(keys.size()-1)], tenants[0], routes[0], METHOD_GET,
                          1'b0);
    end
    foreach (set_keys[i]) env.counter_request(set_keys[i], tenants[0], routes[0], METHOD_GET, 1'b0);
    if (model.stats_present)
      for (int policy = 0; policy <= 16; policy++) env.stats_request(policy, 1'b0);
    env.check_events();
    env.check_time();
    expect_hits(COVER_DENY, "denial");
    expect_hits(COVER_MARK, "mark");
    expect_hits(COVER_ROLL_ONE, "roll into the next window");
    if (bucket_percent > 0) expect_bucket_hits(env.num_tiers > 1);
  endtask

  // Sliding draws come first and in their old order, so seeds keep their sliding traffic
  task random_policy(input int index, input longint unsigned windows[6],
                     input int forced_type = POLICY_SLIDING);
    int limit;
    int soft_mark;
    longint unsigned window;
    int action;
    bit count_denied;
    int policy_type;
    int burst;
    limit = $urandom_range(400, 1);
    soft_mark = $urandom_range(limit);
    window = windows[$urandom_range(5)];
    action = $urandom_range(3);
    count_denied = 1'($urandom);
    policy_type = POLICY_SLIDING;
    burst = 0;
    if (forced_type != POLICY_SLIDING) begin
      policy_type = forced_type;
      burst = random_burst(limit);
      soft_mark = $urandom_range(burst);
    end else if (bucket_percent > 0 && $urandom_range(99) < bucket_percent) begin
      policy_type = $urandom_range(1) ? POLICY_GCRA : POLICY_TOKEN;
      burst = random_burst(limit);
      soft_mark = $urandom_range(burst);
    end
    env.program_policy(index, limit, soft_mark, window, action, count_denied, RESP_OKAY,
                       policy_type, burst);
  endtask

  // B of one, of the whole limit, or anything between
  function int random_burst(input int limit);
    case ($urandom_range(
        3
    ))
      0: return 1;
      1: return limit;
      default: return $urandom_range(limit, 1);
    endcase
  endfunction

  // Each write that answers SLVERR and must leave the policy as it was
  task refused_policy(input int index);
    int limit;
    limit = $urandom_range(400, 1);
    case ($urandom_range(
        2
    ))
      0: begin
        env.note($sformatf("policy %0d: reserved type refused", index));
        env.program_policy(index, limit, 0, MS, ACTION_ALLOW, 1'b0, RESP_SLVERR, POLICY_RESERVED,
                           1);
      end
      1: begin
        env.note($sformatf("policy %0d: bucket with B of zero refused", index));
        env.program_policy(index, limit, 0, MS, ACTION_ALLOW, 1'b0, RESP_SLVERR, POLICY_GCRA, 0);
      end
      default: begin
        env.note($sformatf("policy %0d: bucket with B above the limit refused", index));
        env.program_policy(index, limit, 0, MS, ACTION_ALLOW, 1'b0, RESP_SLVERR, POLICY_TOKEN,
                           limit + 1);
      end
    endcase
  endtask

  // Both bucket types took part and the ideal forms judged them
  function void expect_bucket_hits(input bit mixed);
    expect_hits(COVER_TOKEN_CALL, "token-bucket tier with a way");
    expect_hits(COVER_GCRA_CALL, "GCRA tier with a way");
    expect_hits(COVER_BUCKET_DRAINED, "call on a drained bucket");
    if (mixed) expect_hits(COVER_MIXED_TYPES, "sliding and bucket tiers in one request");
    env.sb.check(model.ideal.calls != 0, "no bucket call reached the ideal forms");
  endfunction

  function profile_t random_profile(input bit digest_first);
    profile_t profile;
    profile = env.make_profile(
        tiers_mask(
            3'($urandom_range(7, 1))
        ),
        $urandom_range(
            16, 1
        ),
        digest_first ? TEMPLATE_DIGEST : $urandom_range(
            5
        ),
        $urandom_range(
            16, 1
        ),
        $urandom_range(
            5
        ),
        $urandom_range(
            16, 1
        ),
        $urandom_range(
            5
        ),
        1'($urandom)
    );
    if (digest_first) profile.tier_enable[0] = 1'b1;
    return profile;
  endfunction

  // Queue the requests, then measure from the end of the warm-up
  task measure_rate(input string what, input int total, output real rate, output longint holds);
    int warm_up;
    warm_up = total > 10 * WARM_UP_REQUESTS ? WARM_UP_REQUESTS : total / 10;
    while (env.sb.total_accepts < warm_up) env.wait_cycles(1);
    env.sb.start_measure();
    while (!env.req.idle()) env.wait_cycles(1);
    env.sb.stop_measure();
    rate  = real'(env.sb.measure_accepts) / real'(env.sb.measure_cycles);
    holds = env.sb.measure_holds;
    env.figure($sformatf(
               "%s: %0d requests in %0d cycles, %.4f decisions per cycle, %0d holds",
               what,
               env.sb.measure_accepts,
               env.sb.measure_cycles,
               rate,
               holds
               ));
  endtask

  // Sliding policies 1 to 3, and with +bucket_policies a token bucket and a GCRA beside each
  task setup_throughput();
    env.bring_up();
    env.program_policy(1, 60, 50, MS);
    env.program_policy(2, 100000, 90000, MS);
    env.program_policy(3, 200000, 200000, 2 * MS);
    if (!bucket_mix) return;
    env.note("bucket policies 4 to 10 beside the sliding ones");
    env.program_policy(4, 60, 15, MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN, 20);
    env.program_policy(5, 60, 15, MS, ACTION_ALLOW, 1'b1, RESP_OKAY, POLICY_GCRA, 20);
    env.program_policy(6, 100000, 4000, MS, ACTION_ALLOW, 1'b1, RESP_OKAY, POLICY_TOKEN, 5000);
    env.program_policy(7, 100000, 4000, MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA, 5000);
    env.program_policy(8, 200000, 150000, 2 * MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_TOKEN,
                       200000);
    env.program_policy(9, 10000, 90, 2 * MS, ACTION_ALLOW, 1'b1, RESP_OKAY, POLICY_GCRA, 100);
    env.program_policy(10, 1000, 80, MS, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA, 100);
  endtask

  // Policy of a throughput tier: sliding, or any of the three types with +bucket_policies
  function int throughput_policy(input int tier);
    if (!bucket_mix) return tier + 1;
    case ($urandom_range(
        2
    ))
      0: return tier + 1;
      1: return 4 + 2 * tier;
      default: return 5 + 2 * tier;
    endcase
  endfunction

  // Timestamps of a full-rate stream that run no faster than real time: up to 3 ns a beat, and
  // never ahead of one clock period per beat since the first
  function logic [63:0] real_time_ts(input logic [63:0] t, input logic [63:0] first, input int i);
    logic [63:0] limit;
    limit = first + 64'(i) * CYCLE_PS / 1000;
    t = t + 64'($urandom_range(3));
    return t > limit ? limit : t;
  endfunction

  // Start every policy's windows with one beat, then begin the stream 50 us before the next
  // 1 ms boundary, so that the stream crosses it
  function logic [63:0] throughput_start(input logic [127:0] key, input logic [19:0] tenant,
                                         input logic [15:0] route);
    env.send(key, tenant, route, METHOD_GET, 16'd1, START_TS);
    return START_TS + MS - 64'd50_000;
  endfunction

  function int requests_wanted();
    int total;
    total = THROUGHPUT_REQUESTS;
    void'($value$plusargs("requests=%d", total));
    return total;
  endfunction

  // One decision per cycle with random keys
  task test_throughput_random();
    logic [127:0] keys[$];
    logic [19:0] tenants[32];
    logic [15:0] routes[2];
    logic [63:0] t;
    logic [63:0] first;
    real rate;
    longint holds;
    int total;
    total = requests_wanted();
    setup_throughput();
    foreach (routes[i]) routes[i] = 16'($urandom);
    foreach (tenants[i]) begin
      do
      tenants[i] = 20'($urandom);
      while (!env.cls_room(
          tenants[i], routes[0], METHOD_GET
      ) || !env.cls_room(
          tenants[i], routes[1], METHOD_GET
      ));
      foreach (routes[j]) begin
        env.place_profile(tenants[i], routes[j], METHOD_GET, env.make_profile(
                          tiers_mask(
                              3'b111
                          ),
                          throughput_policy(
                              0
                          ),
                          TEMPLATE_DIGEST,
                          throughput_policy(
                              1
                          ),
                          TEMPLATE_TENANT,
                          throughput_policy(
                              2
                          ),
                          TEMPLATE_ROUTE
                          ));
      end
    end
    for (int i = 0; i < 20000; i++) keys.push_back(env.random_digest());
    env.enable(1'b1);
    first = throughput_start(keys[0], tenants[0], routes[0]);
    t = first;
    for (int i = 0; i < total; i++) begin
      t = real_time_ts(t, first, i);
      env.send(keys[$urandom_range(keys.size()-1)], tenants[$urandom_range(31)],
               routes[$urandom_range(1)], METHOD_GET, 16'd1, t);
    end
    measure_rate("random keys", total, rate, holds);
    env.drain();
    env.sb.check(holds == 0, $sformatf("random keys: %0d TREADY holds after warm-up", holds));
    env.check_events();
    if (bucket_mix) expect_bucket_hits(env.num_tiers > 1);
  endtask

  // One decision per cycle with a single hot key
  task test_throughput_hot();
    logic [127:0] key;
    logic [63:0] t;
    logic [63:0] first;
    real rate;
    longint holds;
    int total;
    total = requests_wanted();
    key   = env.random_digest();
    setup_throughput();
    env.program_policy(1, 1000, 900, MS);
    if (bucket_mix) begin
      env.place_profile(
          TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(
          tiers_mask(3'b111), 10, TEMPLATE_DIGEST, 6, TEMPLATE_TENANT, 3, TEMPLATE_ROUTE));
    end else begin
      env.place_profile(
          TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(
          tiers_mask(3'b111), 1, TEMPLATE_DIGEST, 2, TEMPLATE_TENANT, 3, TEMPLATE_ROUTE));
    end
    env.enable(1'b1);
    first = throughput_start(key, TENANT_A, ROUTE_A);
    t = first;
    for (int i = 0; i < total; i++) begin
      t = real_time_ts(t, first, i);
      env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t);
    end
    measure_rate("single hot key", total, rate, holds);
    env.drain();
    env.sb.check(holds == 0, $sformatf("hot key: %0d TREADY holds after warm-up", holds));
    env.counter_request(key, TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.check_events();
    if (bucket_mix) begin
      expect_hits(COVER_GCRA_CALL, "GCRA tier with a way");
      if (env.num_tiers > 1) expect_hits(COVER_TOKEN_CALL, "token-bucket tier with a way");
      expect_hits(COVER_BUCKET_PREV_FRAME, "bucket taken over from the previous window");
    end
  endtask

  // Distinct keys aimed at one bank run at half rate or better. Each request brings a new key
  // to the key tier alone, unless +returning_keys=N cycles N keys through all three tiers, each
  // keyed by the digest. +aim_all_tiers then puts every tier's key in bank 0, not only tier 0's.
  task test_one_bank();
    logic [127:0] keys[$];
    logic [63:0] t;
    logic [63:0] first;
    logic [2:0] tiers;
    logic [2:0] aimed;
    logic [15:0] routes[3];
    string condition;
    real rate;
    longint holds;
    int total;
    int returning;
    total = 20000;
    returning = 0;
    void'($value$plusargs("requests=%d", total));
    void'($value$plusargs("returning_keys=%d", returning));
    tiers = returning > 0 ? tiers_mask(3'b111) : 3'b001;
    aimed = $test$plusargs("aim_all_tiers") ? tiers : 3'b001;
    routes = '{ROUTE_A, ROUTE_B, ROUTE_C};
    setup_throughput();

    // The digest alone picks the bank, so the route can pick the policy type
    for (int type_index = 0; type_index < (bucket_mix ? 3 : 1); type_index++) begin
      int policies[3];
      foreach (policies[tier]) begin
        policies[tier] = type_index == 0 ? tier + 1 : 3 + 2 * tier + type_index;
      end
      env.place_profile(TENANT_A, routes[type_index], METHOD_GET, env.make_profile(
                        tiers, policies[0], TEMPLATE_DIGEST, policies[1], TEMPLATE_DIGEST,
                        policies[2], TEMPLATE_DIGEST));
    end

    // Find the keys
    find_bank_keys(aimed, 0, returning > 0 ? returning : total, TENANT_A, ROUTE_A, METHOD_GET,
                   keys);
    if (returning > 0) begin
      string aimed_text;
      aimed_text = "every tier's key";
      if (aimed == 3'b001) aimed_text = "the key tier's key";
      condition = $sformatf(
          "%0d keys cycled over %0d requests on %0d tiers, %s in bank 0",
          returning,
          total,
          $countones(tiers),
          aimed_text
      );
    end else begin
      condition = $sformatf("%0d new keys in bank 0 of the key tier alone", total);
    end
    env.note(condition);

    // Send the stream
    env.enable(1'b1);
    first = throughput_start(env.random_digest(), TENANT_A, ROUTE_A);
    t = first;
    for (int i = 0; i < total; i++) begin
      logic [15:0] route;
      t = real_time_ts(t, first, i);
      route = ROUTE_A;
      if (bucket_mix)
        route = $urandom_range(2) == 0 ? ROUTE_A : $urandom_range(1) ? ROUTE_B : ROUTE_C;
      env.send(keys[i%keys.size()], TENANT_A, route, METHOD_GET, 16'd1, t);
    end
    measure_rate(condition, total, rate, holds);
    env.drain();
    env.sb.check(rate >= 0.5, $sformatf(
                 "one bank, %s: %.4f decisions per cycle, target 0.5", condition, rate));
    env.check_events();
    if (bucket_mix) begin
      expect_hits(COVER_TOKEN_CALL, "token-bucket tier with a way");
      expect_hits(COVER_GCRA_CALL, "GCRA tier with a way");
    end
  endtask

  // Timestamps 1 us apart run 575 times faster than real time and fire the gate about every
  // 1,000 beats
  task test_gate_replay();
    logic [127:0] keys[$];
    logic [63:0] t;
    real rate;
    longint holds;
    int total;
    int gates;
    int runs_before;
    total = 20000;
    void'($value$plusargs("requests=%d", total));
    gate_setup();
    gate_anchor();
    for (int i = 0; i < 64; i++) keys.push_back(env.random_digest());

    env.note($sformatf("%0d beats with timestamps %0d ns apart", total, REPLAY_STEP));
    runs_before = hold_runs.size();
    t = model.now;
    for (int i = 0; i < total; i++) begin
      int route;
      t = t + REPLAY_STEP;
      route = $urandom_range(2);
      env.send(i % 4 == 0 ? gate_keys[route] : keys[$urandom_range(63)], TENANT_A,
               gate_routes[route], METHOD_GET, 16'd1, t);
    end
    measure_rate($sformatf("timestamps %0d ns apart", REPLAY_STEP), total, rate, holds);
    env.drain();

    // Every hold is one gate hold, and a gate beat comes once every 1 ms / step beats
    gates = 0;
    for (int i = runs_before; i < hold_runs.size(); i++) begin
      gates++;
      env.sb.check(hold_runs[i] == GATE_HOLD, $sformatf(
                   "TREADY held %0d cycles in the replay, a gate hold is %0d", hold_runs[i], GATE_HOLD));
    end
    env.figure($sformatf(
               "replay at %0d ns a beat: %0d gate holds in %0d beats, %.4f requests per cycle",
               REPLAY_STEP,
               gates,
               total,
               rate
               ));
    env.sb.check(gates >= total / 1001 - 1 && gates <= total / 1000 + 1, $sformatf(
                 "%0d gate holds in %0d beats %0d ns apart, expected one every %0d beats",
                 gates,
                 total,
                 REPLAY_STEP,
                 GATE_NS / REPLAY_STEP
                 ));
    expect_exact_latency();
    foreach (gate_keys[route]) begin
      env.counter_request(gate_keys[route], TENANT_A, gate_routes[route], METHOD_GET, 1'b0);
    end
    env.check_events();
    env.check_time();
  endtask

  task run(input string name);
    case (name)
      "smoke": test_smoke();
      "window_boundary": test_window_boundary();
      "window_gap": test_window_gap();
      "time_gate": test_time_gate();
      "scrub_gate": test_scrub_gate();
      "restart_label": test_restart_label();
      "late_timestamp": test_late_timestamp();
      "policy_rewrite": test_policy_rewrite();
      "set_full": test_set_full();
      "cost_above_limit": test_cost_above_limit();
      "hot_key_straddle": test_hot_key_straddle();
      "shared_row": test_shared_row();
      "count_denied": test_count_denied();
      "saturation": test_saturation();
      "soft_mark": test_soft_mark();
      "exhaustion_records": test_exhaustion_records();
      "ring_full": test_ring_full();
      "event_error": test_event_error();
      "reset_dma": test_reset_dma();
      "reset_traffic": test_reset_traffic();
      "counter_access": test_counter_access();
      "statistics": test_statistics();
      "disabled_control": test_disabled_control();
      "csr_map": test_csr_map();
      "classification": test_classification();
      "random": test_random();
      "throughput_random": test_throughput_random();
      "throughput_hot": test_throughput_hot();
      "one_bank": test_one_bank();
      "gate_replay": test_gate_replay();
      "gate_kinds": test_gate_kinds();
      "gate_edge": test_gate_edge();
      "gate_pending": test_gate_pending();
      "gate_enable": test_gate_enable();
      "tready_registered": test_tready_registered();
      "burst_lengths": test_burst_lengths();
      "burst_page_cut": test_burst_page_cut();
      "burst_ring_wrap": test_burst_ring_wrap();
      "burst_ring_fill": test_burst_ring_fill();
      "burst_error": test_burst_error();
      "burst_soft_reset": test_burst_soft_reset();
      "burst_reset": test_burst_reset();
      "burst_storm": test_burst_storm();
      "stall": test_stall();
      "host_errors": test_host_errors();
      "gate_commands": test_gate_commands();
      "disable_in_pass": test_disable_in_pass();
      "stats_hold": test_stats_hold();
      "stats_clear_race": test_stats_clear_race();
      "expired_key": test_expired_key();
      "policy_write_time": test_policy_write_time();
      "bucket_token": test_bucket_token();
      "bucket_gcra": test_bucket_gcra();
      "bucket_mixed": test_bucket_mixed();
      "bucket_boundary": test_bucket_boundary();
      "bucket_large": test_bucket_large();
      "bucket_rewrite": test_bucket_rewrite();
      "bucket_gcra_fraction": test_bucket_gcra_fraction();
      "bucket_reset_time": test_bucket_reset_time();
      "bucket_cost_above_burst": test_bucket_cost_above_burst();
      "bucket_count_denied": test_bucket_count_denied();
      "bucket_grid": test_bucket_grid();
      "bucket_shapes": test_bucket_shapes();
      "bucket_set_full": test_bucket_set_full();
      "bucket_bad_write": test_bucket_bad_write();
      "bucket_write_time": test_bucket_write_time();
      "bucket_reg_fields": test_bucket_reg_fields();
      "bucket_reg_refused": test_bucket_reg_refused();
      "bucket_reg_restart": test_bucket_reg_restart();
      "bucket_reg_labels": test_bucket_reg_labels();
      "bucket_reg_write_time": test_bucket_reg_write_time();
      "bucket_records": test_bucket_records();
      "bucket_statistics": test_bucket_statistics();
      "bucket_late_gate": test_bucket_late_gate();
      "bucket_overflow": test_bucket_overflow();
      "bucket_soft_mark": test_bucket_soft_mark();
      "bucket_type_change": test_bucket_type_change();
      "bucket_costs": test_bucket_costs();
      "bucket_system_random": test_bucket_system_random();
      "bucket_stress_rewrite": test_bucket_stress_rewrite();
      "bucket_stress_hot": test_bucket_stress_hot();
      "bucket_stress_time": test_bucket_stress_time();
      "bucket_stress_level_bound": test_bucket_stress_level_bound();
      "bucket_burst": test_bucket_burst();
      "bucket_reset_replay": test_bucket_reset_replay();
      "bucket_gcra_a2": test_bucket_gcra_a2();
      "bucket_gcra_a3": test_bucket_gcra_a3();
      "bucket_token_grid": test_bucket_token_grid();
      "retry_sliding": test_retry_sliding();
      "retry_bucket": test_retry_bucket();
      "retry_full_set": test_retry_full_set();
      "retry_tiers": test_retry_tiers();
      "retry_field": test_retry_field();
      "retry_replay": test_retry_replay();
      "retry_late_limits": test_retry_late_limits();
      "retry_late_overflow": test_retry_late_overflow();
      "retry_late_sum": test_retry_late_sum();
      "retry_late_beyond": test_retry_late_beyond();
      "retry_sliding_edges": test_retry_sliding_edges();
      "retry_bucket_edges": test_retry_bucket_edges();
      "retry_full_edges": test_retry_full_edges();
      "retry_tier_enables": test_retry_tier_enables();
      "tcam_lookup": test_tcam_lookup();
      "tcam_every_index": test_tcam_every_index();
      "tcam_traffic": test_tcam_traffic();
      "tcam_write_order": test_tcam_write_order();
      "tcam_write_traffic": test_tcam_write_traffic();
      "tcam_registers": test_tcam_registers();
      "tcam_reset": test_tcam_reset();
      "tready_idle_tdata": test_tready_idle_tdata();
      "reset_register_write": test_reset_register_write();
      "reset_register_read": test_reset_register_read();
      "reset_request_stream": test_reset_request_stream();
      "reset_host_burst": test_reset_host_burst();
      "reset_decision_held": test_reset_decision_held();
      "expired_scrub": test_expired_scrub();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask

endclass
