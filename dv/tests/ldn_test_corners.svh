// Statistics corners and expired keys

class ldn_test_corners extends ldn_test_cover;

  localparam int STAT_BANKS = 16;
  localparam int POOL_POLICIES = 96;
  localparam int POOL_REQUESTS = 3000;
  localparam int RACE_REQUESTS = 12000;
  localparam int RACE_POLICIES = 7;

  function new(ldn_env env);
    super.new(env);
  endfunction

  // Every request a new policy of one statistics bank, one request per cycle
  task test_stats_hold();
    logic [19:0] tenants[POOL_POLICIES];
    logic [63:0] t;
    longint holds;
    env.bring_up();

    env.note($sformatf("%0d policies in statistics bank 0, one profile each", POOL_POLICIES));
    for (int k = 0; k < POOL_POLICIES; k++) begin
      int policy;
      policy = STAT_BANKS * (k + 1);
      env.program_policy(policy, 1_000_000, 1_000_000, MS);
      do tenants[k] = 20'($urandom); while (!env.cls_room(tenants[k], ROUTE_A, METHOD_GET));
      env.place_profile(
          tenants[k], ROUTE_A, METHOD_GET, env.make_profile(
          tiers_mask(3'b111), policy, TEMPLATE_DIGEST, policy, TEMPLATE_TENANT, policy, TEMPLATE_ALL
          ));
    end
    env.enable(1'b1);

    env.note($sformatf("%0d requests back to back, policies in turn", POOL_REQUESTS));
    t = START_TS;
    for (int i = 0; i < POOL_REQUESTS; i++) begin
      t = t + $urandom_range(8);
      env.send(env.random_digest(), tenants[i%POOL_POLICIES], ROUTE_A, METHOD_GET, 16'd1, t);
    end
    env.sb.start_measure();
    while (!env.req.idle()) env.wait_cycles(1);
    env.sb.stop_measure();
    holds = env.sb.measure_holds;
    env.figure($sformatf(
               "new policy every request: %0d requests in %0d cycles, %0d holds",
               env.sb.measure_accepts,
               env.sb.measure_cycles,
               holds
               ));
    env.drain();
    env.sb.check(holds > 0, "requests of a new policy every cycle were never held");

    // Read half of the policies and clear the other half, then read them all again
    env.note("statistics read and cleared for every policy");
    for (int k = 0; k < POOL_POLICIES; k++) env.stats_request(STAT_BANKS * (k + 1), 1'(k % 2));
    for (int k = 0; k < POOL_POLICIES; k++) env.stats_request(STAT_BANKS * (k + 1), 1'b0);

    // Read bank 0 alongside the traffic
    env.note("reads of bank 0 while the policies run again");
    fork
      for (int i = 0; i < POOL_REQUESTS; i++) begin
        t = t + $urandom_range(8);
        env.send(env.random_digest(), tenants[i%POOL_POLICIES], ROUTE_A, METHOD_GET, 16'd1, t);
      end
      for (int k = 0; k < 24; k++) env.stats_request(STAT_BANKS * (k + 1), 1'b0);
    join
    env.drain();
    for (int k = 0; k < POOL_POLICIES; k++) env.stats_request(STAT_BANKS * (k + 1), 1'b0);
    env.check_events();
  endtask

  // Statistics reads and clears of three hot policies while random traffic runs
  task test_stats_clear_race();
    logic [127:0] keys[$];
    logic [127:0] set_keys[$];
    logic [19:0] tenants[6];
    logic [63:0] t;
    int hot[3];
    int requests;
    int issued_busy;
    int commands;
    hot = '{1, 2, 3};
    requests = RACE_REQUESTS;
    void'($value$plusargs("requests=%d", requests));
    env.bring_up(1'b0);
    if (!model.stats_present) $fatal(1, "stats_clear_race needs the statistics");

    // Pick tenants with room, keys and a full set of tier 0
    foreach (tenants[i]) begin
      do tenants[i] = 20'($urandom); while (!env.cls_room(tenants[i], ROUTE_A, METHOD_GET));
    end
    find_set_keys(0, 6, tenants[0], ROUTE_A, METHOD_GET, set_keys);
    for (int i = 0; i < 300; i++) keys.push_back(env.random_digest());

    // Program tight key quotas, looser tenant and route quotas
    env.note("hot policies 1 to 3 share tiers with four background policies");
    env.program_policy(1, 8, 4, MS, ACTION_DENY, 1'b1);
    env.program_policy(2, 12, 6, 2 * MS, ACTION_MARK);
    env.program_policy(3, 1_000_000, 600, MS, ACTION_ALLOW, 1'b1);
    env.program_policy(4, 1_000_000, 1_000_000, MS);
    env.program_policy(5, 400, 300, 64'd3_333_333);
    env.program_policy(6, 10, 5, MS, ACTION_DENY);
    env.program_policy(7, 20, 10, MS, ACTION_MARK);
    env.place_profile(tenants[0], ROUTE_A, METHOD_GET, env.make_profile(
                      tiers_mask(3'b111), 1, TEMPLATE_DIGEST, 3, TEMPLATE_TENANT, 4, TEMPLATE_ROUTE
                      ));
    env.place_profile(tenants[1], ROUTE_A, METHOD_GET, env.make_profile(
                      tiers_mask(3'b011), 1, TEMPLATE_DIGEST, 5, TEMPLATE_TENANT));
    env.place_profile(tenants[2], ROUTE_A, METHOD_GET, env.make_profile(
                      tiers_mask(3'b111), 2, TEMPLATE_DIGEST, 3, TEMPLATE_TENANT, 4, TEMPLATE_ROUTE
                      ));
    env.place_profile(tenants[3], ROUTE_A, METHOD_GET, env.make_profile(
                      tiers_mask(3'b101), 2, TEMPLATE_DIGEST, 0, TEMPLATE_NONE, 1, TEMPLATE_ROUTE));
    env.place_profile(tenants[4], ROUTE_A, METHOD_GET, env.make_profile(
                      tiers_mask(3'b111), 3, TEMPLATE_DIGEST, 5, TEMPLATE_TENANT, 2, TEMPLATE_ROUTE
                      ));
    env.place_profile(tenants[5], ROUTE_A, METHOD_GET, env.make_profile(
                      tiers_mask(3'b011), 6, TEMPLATE_DIGEST, 2, TEMPLATE_TENANT));
    env.set_default_profile(env.make_profile(3'b001, 7, TEMPLATE_DIGEST));
    env.enable(1'b1);
    env.req.gap_percent = 10;
    env.dec.ready_percent = 80;

    // Queue the traffic, set keys often enough to keep their set full
    t = START_TS;
    for (int i = 0; i < requests; i++) begin
      logic [127:0] digest;
      logic [ 19:0] tenant;
      logic [ 15:0] cost;
      t = t + $urandom_range(200);
      digest = $urandom_range(99) < 15 ? set_keys[$urandom_range(5)] :
          keys[$urandom_range(keys.size()-1)];
      tenant = $urandom_range(49) == 0 ? 20'($urandom) : tenants[$urandom_range(5)];
      cost = $urandom_range(3) == 0 ? 16'($urandom_range(4, 2)) : 16'd1;
      env.send(digest, tenant, ROUTE_A, METHOD_GET, cost, t);
    end
    env.note($sformatf("%0d requests queued, statistics commands race them", requests));

    // Issue reads and clears back to back or spaced, each with requests in flight
    commands = 0;
    issued_busy = 0;
    while (!env.req.idle()) begin
      int spacing;
      bit clear;
      spacing = $urandom_range(2);
      if (spacing == 1) env.wait_cycles($urandom_range(20, 1));
      else if (spacing == 2) env.wait_cycles($urandom_range(300, 50));
      clear = $urandom_range(9) < 7;
      if (env.sb.total_accepts != env.sb.decisions_taken) issued_busy++;
      env.stats_request(hot[$urandom_range(2)], clear);
      commands++;
      if (commands % 50 == 0)
        env.note($sformatf("%0d commands, %0d beats left", commands, env.req.beats.size()));
    end
    env.drain();

    // Read every policy with the block quiet and balance it against the clears
    env.note("final reads of every policy");
    for (int policy = 0; policy <= RACE_POLICIES; policy++) env.stats_balance(policy);
    foreach (hot[i]) begin
      env.note($sformatf(
               "policy %0d counted %s in all", hot[i], env.stats_text(model.stats_total[hot[i]])));
    end
    env.note($sformatf("%0d statistics commands, %0d with requests in flight", commands, issued_busy
             ));
    env.note($sformatf(
             "%0d clears checked, %0d raced by requests of their policy, %0d strictly inside the race window",
             env.stat_clears,
             env.stat_clears_raced,
             env.stat_clears_inside
             ));
    env.note($sformatf(
             "%0d reads checked, %0d raced by requests of their policy",
             env.stat_reads,
             env.stat_reads_raced
             ));
    env.sb.check(env.stat_clears_inside != 0, "no clear landed strictly inside its race window");
    env.check_events();
  endtask

  // A key returns after its way has expired
  task test_expired_key();
    logic [127:0] key;
    logic [127:0] other;
    logic [19:0] label;
    logic [63:0] start;
    logic [63:0] t;
    logic [31:0] tag;
    logic [25:0] expiry;
    decision_t decision;
    localparam int LIMIT = 5;
    key   = env.random_digest();
    other = env.random_digest();
    env.bring_up();
    env.program_policy(1, LIMIT, LIMIT, MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 1, TEMPLATE_DIGEST));
    env.enable(1'b1);

    env.note("use up the quota of one window");
    t = START_TS + 64'd123_456;
    send_burst(key, TENANT_A, ROUTE_A, METHOD_GET, LIMIT + 1, t, 1000);
    env.drain();
    env.counter_request(key, TENANT_A, ROUTE_A, METHOD_GET, 1'b0);

    // Return in the coarse unit of the way's expiry, which is still short of a restart
    model.window_at(1, t, label, start);
    expiry = expiry_of(start, 42'(MS));
    t = {18'd0, expiry, 20'd0} + 64'd777;
    env.note($sformatf(
             "way of window %0d expires at coarse %0d, key returns at %0d", label, expiry, t));
    env.sb.check(t < start + 4 * MS, "the return would restart the policy");
    tag = env.next_tag;
    env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t);
    decision_wait(tag, decision);
    env.drain();
    env.sb.check(decision.verdict == VERDICT_ALLOW && decision.remaining == 24'(LIMIT - 1),
                 $sformatf(
                 "expired key: verdict %0d remaining %0d, expected allow with %0d",
                 decision.verdict,
                 decision.remaining,
                 LIMIT - 1
                 ));
    env.counter_request(key, TENANT_A, ROUTE_A, METHOD_GET, 1'b0);

    env.note("the key fills the fresh window, then a second key shares the row");
    send_burst(key, TENANT_A, ROUTE_A, METHOD_GET, LIMIT, t + 10, 100);
    env.send(other, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t + 1000);
    env.drain();
    env.counter_request(key, TENANT_A, ROUTE_A, METHOD_GET, 1'b0);

    env.check_events();
    env.check_time();
    expect_hits(COVER_EXPIRED_OWN, "key met its own expired way");
  endtask

  // Response time of a policy write command
  localparam int POLICY_ANSWER_MIN = 96;
  localparam int POLICY_ANSWER_MAX = 97;

  typedef struct {
    int latency;
    int held_accept;
    int requests;
  } command_time_t;

  // Stage every field of a policy but its command
  task stage_policy(input int limit, input longint unsigned window);
    env.write(REG_POL_LIMIT, 32'(limit));
    env.write(REG_POL_SOFT, 32'(limit));
    env.write(REG_POL_WINDOW_LO, window[31:0]);
    env.write(REG_POL_WINDOW_HI, window[63:32]);
    env.write(REG_POL_FLAGS, 32'd0);
  endtask

  // Write a policy command and count the edges from the later of its AW and W handshakes to the
  // first edge with BVALID high. A beat with the given tag is watched as well.
  task time_policy_command(input int index, input bit watch_tag, input logic [31:0] tag,
                           output command_time_t timing);
    int aw_at;
    int w_at;
    int b_at;
    int held_at;
    int later;
    aw_at = -1;
    w_at = -1;
    b_at = -1;
    held_at = -1;
    timing.requests = 0;
    fork
      env.write(REG_POL_CMD, 32'(index));
      begin
        int count;
        count = 0;
        while (b_at < 0) begin
          request_t request;
          @(posedge env.vif.clk);
          count++;
          request = request_t'(env.vif.s_req_tdata);
          if (aw_at < 0 && env.vif.s_axil_awvalid && env.vif.s_axil_awready) aw_at = count;
          if (w_at < 0 && env.vif.s_axil_wvalid && env.vif.s_axil_wready) w_at = count;
          if (env.vif.s_req_tvalid && env.vif.s_req_tready) begin
            if (aw_at >= 0 && w_at >= 0) timing.requests++;
            if (watch_tag && request.tag == tag) held_at = count;
          end
          if (aw_at >= 0 && w_at >= 0 && env.vif.s_axil_bvalid) b_at = count;
        end
      end
    join
    later = aw_at > w_at ? aw_at : w_at;
    timing.latency = b_at - later;
    timing.held_accept = held_at < 0 ? -1 : held_at - later;
  endtask

  // Window lengths from 1 ms to 3,600 s
  function longint unsigned pick_window(input int i);
    longint unsigned windows[6];
    windows = '{MS, 64'd1_234_567, 7 * MS, 1000 * MS, 3_600_000 * MS, 64'd0};
    if (i % 6 == 5) return MS + 64'($urandom_range(1_000_000_000));
    return windows[i%6];
  endfunction

  // Policy write command timed on an idle block, with traffic and at a time gate hold
  task test_policy_write_time();
    logic [127:0] keys[16];
    command_time_t timing;
    logic [63:0] t;
    logic [31:0] tag;
    logic [31:0] behind;
    int low;
    int high;
    foreach (keys[i]) keys[i] = env.random_digest();
    env.bring_up();
    env.program_policy(1, 1_000_000, 1_000_000, MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(
                      tiers_mask(3'b111), 1, TEMPLATE_DIGEST, 1, TEMPLATE_TENANT, 1, TEMPLATE_ROUTE
                      ));
    env.enable(1'b1);

    env.note("policy write commands on an idle block");
    low  = 1 << 30;
    high = 0;
    for (int i = 0; i < 8; i++) begin
      stage_policy(100 + i, pick_window(i));
      time_policy_command(8 + i, 1'b0, '0, timing);
      env.sb.check(timing.latency >= POLICY_ANSWER_MIN && timing.latency <= POLICY_ANSWER_MAX,
                   $sformatf(
                   "idle policy write %0d answered after %0d cycles, expected %0d or %0d",
                   i,
                   timing.latency,
                   POLICY_ANSWER_MIN,
                   POLICY_ANSWER_MAX
                   ));
      if (timing.latency < low) low = timing.latency;
      if (timing.latency > high) high = timing.latency;
    end
    env.figure($sformatf(
               "policy write on an idle block: BVALID %0d to %0d cycles after AW and W", low, high
               ));

    env.note("one gate beat and its pass, then traffic at up to one request a cycle");
    env.send(keys[0], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, START_TS);
    env.drain();
    wait_pass_end();
    for (int i = 0; i < 6000; i++) begin
      env.send(keys[$urandom_range(15)], TENANT_A, ROUTE_A, METHOD_GET, 16'd1,
               START_TS + 1000 + 64'(i) * 20);
    end
    env.wait_cycles(100);
    low  = 1 << 30;
    high = 0;
    for (int i = 0; i < 8; i++) begin
      stage_policy(200 + i, pick_window(i + 3));
      time_policy_command(16 + i, 1'b0, '0, timing);
      env.sb.check(timing.requests > 0, $sformatf(
                   "no request accepted while policy write %0d waited for its response", i));
      env.sb.check(timing.latency >= POLICY_ANSWER_MIN && timing.latency <= POLICY_ANSWER_MAX,
                   $sformatf(
                   "policy write %0d in traffic answered after %0d cycles, expected %0d or %0d",
                   i,
                   timing.latency,
                   POLICY_ANSWER_MIN,
                   POLICY_ANSWER_MAX
                   ));
      if (timing.latency < low) low = timing.latency;
      if (timing.latency > high) high = timing.latency;
    end
    env.figure($sformatf(
               "policy write in traffic: BVALID %0d to %0d cycles after AW and W", low, high));
    env.drain();
    env.policy_read(16);

    // Send a gate beat and a beat behind it, then write the command in the hold
    env.note("a policy write command in the hold of a gate beat");
    watch_gate();
    gate_hold_slack = GATE_ANSWER_MAX + 8;
    stage_policy(300, 2 * MS);
    t = env.sb.stream_now + MS;
    tag = env.next_tag;
    env.send(keys[1], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t);
    behind = env.next_tag;
    env.send(keys[2], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t + 1);
    while (!accepted_at.exists(tag)) env.wait_cycles(1);
    watch_command(REG_POL_CMD);
    time_policy_command(30, 1'b1, behind, timing);
    env.figure($sformatf(
               "policy write in a gate hold: BVALID %0d cycles after the hold's last cycle",
               command_b_cycle - accepted_at[tag] - GATE_HOLD
               ));
    env.sb.check(timing.held_accept > 0, $sformatf(
                 "beat behind the gate beat accepted %0d cycles after the command, inside the hold",
                 timing.held_accept));
    expect_answer_after_hold(accepted_at[tag], GATE_ANSWER_MAX, "policy write in a gate hold");
    env.drain();
    env.policy_read(30);
  endtask

endclass
