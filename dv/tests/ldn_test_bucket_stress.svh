// Bucket policy stress

class ldn_test_bucket_stress extends ldn_test_bucket_regs;

  localparam int STRESS_POLICIES = 8;
  localparam longint unsigned STRESS_SPAN = 64'd28_800_000_000_000;

  // Fields of a policy as last written with an OKAY response
  typedef struct {
    int              limit;
    int              soft_mark;
    longint unsigned window;
    int              action;
    bit              count_denied;
    int              policy_type;
    int              burst;
  } stress_fields_t;

  stress_fields_t stress_policy[int];
  logic [127:0] stress_keys[$];
  logic [19:0] stress_tenants[$];
  logic [15:0] stress_routes[$];
  bit pressing;
  int bucket_share;
  int pressure_changes;
  int rewrites_okay;
  int rewrites_refused;
  int rewrites_restarting;

  function new(ldn_env env);
    super.new(env);
    pressing = 1'b0;
    bucket_share = 80;
    pressure_changes = 0;
    rewrites_okay = 0;
    rewrites_refused = 0;
    rewrites_restarting = 0;
  endfunction

  // Vary decision back-pressure until released, with stretches where nothing is taken
  task press_decisions();
    pressing = 1'b1;
    fork
      forever begin
        env.wait_cycles($urandom_range(600, 40));
        if (!pressing) break;
        case ($urandom_range(
            5
        ))
          0: env.dec.ready_percent = 0;
          1: env.dec.ready_percent = 10;
          2: env.dec.ready_percent = 40;
          3: env.dec.ready_percent = 70;
          default: env.dec.ready_percent = 100;
        endcase
        pressure_changes++;
      end
    join_none
  endtask

  function void release_decisions();
    pressing = 1'b0;
    env.dec.ready_percent = 100;
  endfunction

  // Window lengths at the two ends of the range and a few between
  function longint unsigned stress_window();
    case ($urandom_range(
        7
    ))
      0, 1: return MS;
      2: return HOUR;
      3: return 64'd1_234_567;
      4: return 10 * MS;
      5: return 64'd333_333_333;
      default: return MS + 64'($urandom_range(20_000_000));
    endcase
  endfunction

  function int stress_limit();
    case ($urandom_range(
        5
    ))
      0: return $urandom_range(8, 1);
      1: return COUNT_MAX - $urandom_range(3);
      default: return $urandom_range(400, 1);
    endcase
  endfunction

  function int stress_burst(input int limit);
    case ($urandom_range(
        3
    ))
      0: return 1;
      1: return limit;
      default: return $urandom_range(limit, 1);
    endcase
  endfunction

  function stress_fields_t random_fields();
    stress_fields_t fields;
    fields.limit = stress_limit();
    fields.window = stress_window();
    fields.action = $urandom_range(3);
    fields.count_denied = 1'($urandom);
    fields.policy_type = POLICY_SLIDING;
    if ($urandom_range(99) < bucket_share) begin
      fields.policy_type = $urandom_range(1) ? POLICY_GCRA : POLICY_TOKEN;
    end
    fields.burst = stress_burst(fields.limit);
    fields.soft_mark =
        $urandom_range(fields.policy_type == POLICY_SLIDING ? fields.limit : fields.burst);
    return fields;
  endfunction

  // Response of a policy write, from the fields alone
  function logic [1:0] policy_response(input stress_fields_t fields);
    if (fields.window < MS || fields.window > HOUR) return RESP_SLVERR;
    if (fields.policy_type == POLICY_RESERVED) return RESP_SLVERR;
    if (fields.policy_type != POLICY_SLIDING && (fields.burst < 1 || fields.burst > fields.limit)) begin
      return RESP_SLVERR;
    end
    return RESP_OKAY;
  endfunction

  // A write restarts the windows when W or the type changes, or a bucket's limit or B
  function bit restarts(input stress_fields_t old, input stress_fields_t fields);
    if (fields.window != old.window || fields.policy_type != old.policy_type) return 1'b1;
    if (fields.policy_type == POLICY_SLIDING) return 1'b0;
    return fields.limit != old.limit || fields.burst != old.burst;
  endfunction

  // Write every field, B included, so that nothing staged before leaks in
  task write_fields(input int index, input stress_fields_t fields);
    logic [1:0] response;
    response = policy_response(fields);
    if (fields.burst == 0) env.write(REG_POL_BURST, 32'd0);
    env.program_policy(index, fields.limit, fields.soft_mark, fields.window, fields.action,
                       fields.count_denied, response, fields.policy_type, fields.burst);
    if (response != RESP_OKAY) begin
      rewrites_refused++;
      return;
    end
    if (stress_policy.exists(index) && restarts(stress_policy[index], fields)) begin
      rewrites_restarting++;
    end
    rewrites_okay++;
    stress_policy[index] = fields;
  endtask

  // Rewrite one policy: one field, the fields that keep its windows, or all of them
  task rewrite_policy(input int index);
    stress_fields_t fields;
    string what;
    fields = stress_policy[index];
    case ($urandom_range(
        7
    ))
      0: begin
        fields.policy_type = $urandom_range(2);
        what = "type";
      end
      1: begin
        fields.window = $urandom_range(1) ? (fields.window == MS ? HOUR : MS) : stress_window();
        what = "W";
      end
      2: begin
        fields.limit = stress_limit();
        what = "limit";
      end
      3: begin
        fields.burst = $urandom_range(9) == 0 ? 0 : stress_burst(fields.limit);
        what = "B";
      end
      4: begin
        fields.soft_mark = $urandom_range(fields.burst);
        fields.action = $urandom_range(3);
        fields.count_denied = !fields.count_denied;
        what = "soft mark, action and count_denied";
      end
      5: what = "nothing changed";
      6: begin
        fields.policy_type = POLICY_RESERVED;
        what = "reserved type";
      end
      default: begin
        fields = random_fields();
        what   = "every field";
      end
    endcase
    env.note($sformatf(
             "policy %0d: %s, type %0d W %0d limit %0d B %0d",
             index,
             what,
             fields.policy_type,
             fields.window,
             fields.limit,
             fields.burst
             ));
    write_fields(index, fields);
  endtask

  // Tenants and routes with free classification slots, and one profile for each pair
  task place_stress_profiles(input int tenant_count, input int route_count, input int policy_count);
    stress_tenants.delete();
    stress_routes.delete();
    for (int i = 0; i < route_count; i++) stress_routes.push_back(16'($urandom));
    for (int i = 0; i < tenant_count; i++) begin
      logic [19:0] tenant;
      bit room;
      do begin
        tenant = 20'($urandom);
        room   = 1'b1;
        foreach (stress_routes[j]) begin
          if (!env.cls_room(tenant, stress_routes[j], METHOD_GET)) room = 1'b0;
        end
      end while (!room);
      stress_tenants.push_back(tenant);
    end
    foreach (stress_tenants[i]) begin
      foreach (stress_routes[j]) begin
        profile_t profile;
        profile = env.make_profile(
            tiers_mask(
                3'($urandom_range(7, 1))
            ),
            $urandom_range(
                policy_count, 1
            ),
            TEMPLATE_DIGEST,
            $urandom_range(
                policy_count, 1
            ),
            TEMPLATE_TENANT,
            $urandom_range(
                policy_count, 1
            ),
            $urandom_range(
                1
            ) ? TEMPLATE_ROUTE : TEMPLATE_TENANT_ROUTE,
            1'($urandom)
        );
        profile.tier_enable[0] = 1'b1;
        env.place_profile(stress_tenants[i], stress_routes[j], METHOD_GET, profile);
      end
    end
  endtask

  function void send_stress(input logic [63:0] t, input int cost_max);
    int key;
    int tenant;
    int route;
    key = $urandom_range(stress_keys.size() - 1);
    tenant = $urandom_range(stress_tenants.size() - 1);
    route = $urandom_range(stress_routes.size() - 1);
    env.send(stress_keys[key], stress_tenants[tenant], stress_routes[route], METHOD_GET,
             16'($urandom_range(cost_max)), t);
  endfunction

  // Closing checks shared by every stress test
  task stress_finish(input int requests, input int policy_count);
    env.drain();
    release_decisions();
    foreach (stress_keys[i]) begin
      env.counter_request(stress_keys[i], stress_tenants[i%stress_tenants.size()],
                          stress_routes[i%stress_routes.size()], METHOD_GET, 1'b0);
    end
    for (int policy = 1; policy <= policy_count; policy++) env.policy_read(policy);
    if (model.stats_present) begin
      for (int policy = 1; policy <= policy_count; policy++) env.stats_request(policy, 1'b0);
    end
    env.check_events();
    env.check_time();
    env.note($sformatf(
             "%0d requests decided, %0d bucket calls judged, %0d of them admitted",
             env.sb.decisions,
             model.ideal.calls,
             model.ideal.admitted
             ));
    env.note($sformatf(
             "%0d policy writes taken (%0d restarting), %0d refused, %0d back-pressure changes",
             rewrites_okay,
             rewrites_restarting,
             rewrites_refused,
             pressure_changes
             ));
    env.sb.check(env.sb.decisions >= longint'(requests), $sformatf(
                 "%0d decisions compared, at least %0d expected", env.sb.decisions, requests));
    env.sb.check(model.ideal.calls >= longint'(requests / 4), $sformatf(
                 "%0d bucket calls judged, at least %0d expected", model.ideal.calls, requests / 4
                 ));
    expect_hits(COVER_TOKEN_CALL, "token-bucket tier with a way");
    expect_hits(COVER_GCRA_CALL, "GCRA tier with a way");
    expect_hits(COVER_BUCKET_DENY, "bucket tier denying on its own");
    expect_hits(COVER_BUCKET_DRAINED, "call on a drained bucket");
  endtask

  // Random traffic on bucket policies that software rewrites while it runs
  task test_bucket_stress_rewrite();
    int requests;
    logic [63:0] t;
    requests = 6000;
    void'($value$plusargs("requests=%d", requests));
    env.bring_up(1'b0);
    if (model.events_present) env.setup_ring(RING_BASE, 1024, 1'b1);

    env.note("eight random policies, most of them buckets, on random profiles");
    for (int policy = 1; policy <= STRESS_POLICIES; policy++) begin
      stress_fields_t fields;
      fields = random_fields();
      if (policy <= 2) begin
        fields.policy_type = policy == 1 ? POLICY_TOKEN : POLICY_GCRA;
        fields.window = MS;
        fields.limit = $urandom_range(400, 20);
        fields.burst = stress_burst(fields.limit);
        fields.soft_mark = $urandom_range(fields.burst);
      end
      write_fields(policy, fields);
    end
    place_stress_profiles(4, 2, STRESS_POLICIES);
    for (int i = 0; i < 40; i++) stress_keys.push_back(env.random_digest());
    env.enable(1'b1);
    env.req.gap_percent = 10;
    press_decisions();

    // Mostly small steps, some late beats and some jumps of a few windows of 1 ms
    t = START_TS;
    for (int i = 0; i < requests; i++) begin
      int choice;
      choice = $urandom_range(299);
      if (choice < 2) t = t + $urandom_range(5 * MS, MS / 3);
      else if (choice >= 10) t = t + $urandom_range(3000);
      send_stress(choice < 10 ? t - $urandom_range(200_000) : t, 12);
    end

    env.note($sformatf("%0d requests queued, policies rewritten while they run", requests));
    while (!env.req.idle()) begin
      env.wait_cycles($urandom_range(700, 60));
      rewrite_policy($urandom_range(STRESS_POLICIES, 1));
      if ($urandom_range(7) == 0) begin
        env.counter_request(stress_keys[$urandom_range(stress_keys.size()-1)], stress_tenants[0],
                            stress_routes[0], METHOD_GET, 1'b0);
      end
      env.note($sformatf("%0d beats left", env.req.beats.size()));
    end
    stress_finish(requests, STRESS_POLICIES);
    env.sb.check(rewrites_restarting >= 10 && rewrites_refused >= 1, $sformatf(
                 "%0d restarting and %0d refused policy writes in traffic, 10 and 1 expected",
                 rewrites_restarting,
                 rewrites_refused
                 ));
    expect_hits(COVER_BUCKET_RESTART, "bucket policy restarted by a write");
  endtask

  // A few hot keys with bucket policies on every tier, high costs and a set that overflows
  task test_bucket_stress_hot();
    logic [127:0] set_keys[$];
    logic [63:0] t;
    int requests;
    int cost_max;
    requests = 5000;
    void'($value$plusargs("requests=%d", requests));
    env.bring_up();
    find_set_keys(0, 6, TENANT_A, ROUTE_A, METHOD_GET, set_keys);

    // Tight buckets on the key and tenant tiers, a wider one that every call meets on the route
    env.note("buckets on all three tiers, costs up to twice B, denied calls counted");
    for (int policy = 1; policy <= 4; policy++) begin
      stress_fields_t fields;
      fields.policy_type = $urandom_range(1) ? POLICY_GCRA : POLICY_TOKEN;
      fields.window = $urandom_range(1) ? MS : 64'($urandom_range(10_000_000, 1_000_000));
      if (policy == 3) begin
        fields.limit = $urandom_range(3000, 500);
        fields.burst = $urandom_range(200, 40);
      end else begin
        fields.limit = $urandom_range(200, 10);
        fields.burst = $urandom_range(12, 1);
      end
      fields.soft_mark = $urandom_range(fields.burst);
      fields.action = policy == 1 ? ACTION_DENY : $urandom_range(3);
      fields.count_denied = policy == 1 ? 1'b1 : 1'($urandom);
      write_fields(policy, fields);
    end
    cost_max = 2 * stress_policy[1].burst + 1;

    // Give the second tenant the other bucket type on the key tier, so that one tier meets both
    begin
      stress_fields_t fields;
      fields = stress_policy[1];
      fields.policy_type = fields.policy_type == POLICY_GCRA ? POLICY_TOKEN : POLICY_GCRA;
      write_fields(5, fields);
    end

    stress_tenants = '{TENANT_A, TENANT_B};
    stress_routes  = '{ROUTE_A};
    env.place_profile(
        TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(
        tiers_mask(3'b111), 1, TEMPLATE_DIGEST, 2, TEMPLATE_TENANT, 3, TEMPLATE_ROUTE, 1'b0));
    env.place_profile(
        TENANT_B, ROUTE_A, METHOD_GET, env.make_profile(
        tiers_mask(3'b111), 5, TEMPLATE_DIGEST, 4, TEMPLATE_TENANT, 3, TEMPLATE_ROUTE, 1'b0));
    stress_keys = '{env.random_digest(), env.random_digest()};
    foreach (set_keys[i]) stress_keys.push_back(set_keys[i]);
    env.enable(1'b1);
    press_decisions();

    // Steps well below the refill interval, so the buckets stay near empty
    t = START_TS;
    for (int i = 0; i < requests; i++) begin
      if ($urandom_range(199) == 0) t = t + $urandom_range(3 * MS, MS / 2);
      else if ($urandom_range(49) == 0) t = t - $urandom_range(50_000);
      else t = t + $urandom_range(4000);
      send_stress(t, cost_max);
    end

    // Flip count_denied, action and soft mark now and then, which keeps the windows
    env.note($sformatf("%0d requests queued on %0d keys", requests, stress_keys.size()));
    while (!env.req.idle()) begin
      stress_fields_t fields;
      int policy;
      env.wait_cycles($urandom_range(1500, 300));
      policy = $urandom_range(5, 1);
      fields = stress_policy[policy];
      if ($urandom_range(4) == 0) begin
        fields.burst = $urandom_range(fields.limit < 12 ? fields.limit : 12, 1);
      end else begin
        fields.count_denied = policy == 1 || policy == 5 ? 1'b1 : !fields.count_denied;
        fields.action = $urandom_range(3);
        fields.soft_mark = $urandom_range(fields.burst);
      end
      write_fields(policy, fields);
      env.note($sformatf("%0d beats left", env.req.beats.size()));
    end
    stress_finish(requests, 5);
    expect_hits(COVER_COUNT_DENIED, "denied call counted");
    expect_hits(COVER_BUCKET_CAP, "denied bucket call capped at B");
    expect_hits(COVER_BUCKET_COST_ABOVE_BURST, "cost above B");
    expect_hits(COVER_TABLE_FULL, "full set");
    expect_hits(COVER_KEY_HAZARD, "same key in flight");
    expect_hits(COVER_BUCKET_PREV_FRAME, "bucket of the previous window");
  endtask

  // Jump to the next boundary of a policy, part of a window on, or several windows on
  function logic [63:0] stress_jump(input logic [63:0] t, input int policy, output string what);
    longint unsigned window;
    logic [63:0] start;
    window = stress_policy[policy].window;
    start  = window_start(policy, t);
    case ($urandom_range(
        5
    ))
      0: begin
        what = "to the next boundary";
        return start + window;
      end
      1: begin
        what = "to a later boundary";
        return start + 64'($urandom_range(3, 2)) * window;
      end
      2: begin
        longint unsigned parts;
        parts = 64'($urandom_range(64, 2));
        what  = "by a fraction of a window";
        return t + window * 64'($urandom_range(parts - 1, 1)) / parts;
      end
      3: begin
        what = "by one window and a fraction";
        return t + window + window / 64'($urandom_range(1024, 2));
      end
      4: begin
        what = "by a gap of two to six windows";
        return t + 64'($urandom_range(6, 2)) * window + window / 64'($urandom_range(1000, 1));
      end
      default: begin
        what = "one nanosecond before a boundary";
        return start + window - 1;
      end
    endcase
  endfunction

  // Whole and fractional windows of 1 ms to 3,600 s, with bursts of calls between the jumps
  task test_bucket_stress_time();
    logic [63:0] t;
    int episodes;
    int requests;
    int jumps;
    episodes = 60;
    void'($value$plusargs("episodes=%d", episodes));
    requests = 0;
    jumps = 0;
    env.bring_up(1'b0);
    if (model.events_present) env.setup_ring(RING_BASE, 1024, 1'b1);

    // Both ends of the W range on each bucket type, and a few lengths between
    env.note("bucket policies of 1 ms and 3,600 s, and a few between");
    for (int policy = 1; policy <= 6; policy++) begin
      stress_fields_t fields;
      fields = random_fields();
      case (policy)
        1: fields.window = MS;
        2: fields.window = HOUR;
        3: fields.window = MS;
        4: fields.window = HOUR;
        default: fields.window = stress_window();
      endcase
      if (policy <= 4) fields.policy_type = policy % 2 == 1 ? POLICY_TOKEN : POLICY_GCRA;
      if (policy <= 4) begin
        fields.limit = $urandom_range(1) ? $urandom_range(50, 1) : $urandom_range(5000, 1);
        fields.burst = stress_burst(fields.limit);
        fields.soft_mark = $urandom_range(fields.burst);
      end
      write_fields(policy, fields);
    end
    place_stress_profiles(4, 2, 6);
    for (int i = 0; i < 16; i++) stress_keys.push_back(env.random_digest());
    env.enable(1'b1);
    press_decisions();

    t = START_TS;
    for (int episode = 0; episode < episodes; episode++) begin
      int calls;
      int policy;
      string what;
      logic [63:0] next;

      // Keep the whole run within eight hours, well inside the coarse expiry range
      next = t;
      for (int attempt = 0; attempt < 4 && next == t; attempt++) begin
        policy = attempt < 3 ? $urandom_range(6, 1) : 1;
        next   = stress_jump(t, policy, what);
        if (next - START_TS > STRESS_SPAN) next = t;
      end
      if (next > t) jumps++;
      t = next;
      calls = $urandom_range(40, 4);
      env.note($sformatf(
               "episode %0d: %s of policy %0d (W %0d), to %0d, %0d calls",
               episode,
               what,
               policy,
               stress_policy[policy].window,
               t,
               calls
               ));
      for (int i = 0; i < calls; i++) begin
        if (i > 0 && $urandom_range(7) == 0) begin
          send_stress(t - $urandom_range(1000, 1), 6);
        end else begin
          if (i > 0) t = t + $urandom_range(2000);
          send_stress(t, 6);
        end
        requests++;
      end

      // Rewrite W between its two ends now and then, while the first call may wait at the gate
      if ($urandom_range(5) == 0) begin
        stress_fields_t fields;
        int index;
        index = $urandom_range(6, 1);
        fields = stress_policy[index];
        fields.window = fields.window == MS ? HOUR : MS;
        env.note($sformatf("policy %0d: W %0d", index, fields.window));
        write_fields(index, fields);
      end
      env.drain();
    end
    stress_finish(requests, 6);
    env.note($sformatf("%0d jumps of time", jumps));
    env.sb.check(jumps >= episodes / 2, $sformatf(
                 "%0d of %0d episodes moved time forward", jumps, episodes));
    expect_hits(COVER_RESTART, "policy restarted by a jump of time");
    expect_hits(COVER_BOUNDARY, "call on a window boundary");
    expect_hits(COVER_ROLL_STALE, "way two or more windows old");
  endtask

  // A call of cost B on an idle GCRA 1 ns before the end of a long window restarts U at the
  // drain plus B, close to its largest value. The test reads U back and checks it against the
  // exact drain and the bound limit + B.
  task test_bucket_stress_level_bound();
    longint unsigned window;
    logic [127:0] product;
    longint unsigned drain;
    longint unsigned expected;
    longint unsigned bound;
    logic [31:0] tag;
    int limit;
    int burst;
    window = 64'd2_143_592_804_556;
    limit  = COUNT_MAX;
    burst  = 65535;
    bucket_bring_up();
    env.program_policy(1, limit, limit, window, ACTION_ALLOW, 1'b0, RESP_OKAY, POLICY_GCRA, burst);
    place_single(TENANT_A, 1);
    add_key(TENANT_A, window);
    env.enable(1'b1);
    anchor();

    env.note("GCRA of 2^24 - 1 per 2,143.6 s with B 65,535, one call of cost B at W - 1 ns");
    tag = call(digests[0], TENANT_A, ANCHOR_TS + window - 1, burst);
    env.drain();
    expect_decision(tag, "call at W - 1 ns", ALLOW, 0, UNCHECKED, UNCHECKED);

    // Take the drain in units of 2^-10 of a call as the floor of (W - 1) x limit x 2^10 / W
    product = 128'(window - 1) * 128'(limit) * 128'd1024;
    drain = 64'(product / 128'(window));
    expected = drain + 64'(burst) * 1024;
    bound = (64'(limit) + 64'(burst)) * 1024;
    env.note($sformatf(
             "D is %0d, %0d units of 2^-10 below the limit, so U must be %0d",
             drain,
             64'(limit) * 1024 - drain,
             expected
             ));
    expect_bucket(0, 0, 35'(expected));
    env.sb.check(expected < bound, $sformatf(
                 "U of %0d reaches limit + B = %0d", expected, bound));
  endtask

endclass
