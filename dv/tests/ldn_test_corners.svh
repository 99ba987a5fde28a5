// Statistics pool hold and expired keys

class ldn_test_corners extends ldn_test_cover;

  localparam int STAT_BANKS = 16;
  localparam int POOL_POLICIES = 96;
  localparam int POOL_REQUESTS = 3000;

  function new(ldn_env env);
    super.new(env);
  endfunction

  // Decision beat of one tag, as the sink takes it
  task decision_wait(input logic [31:0] tag, output decision_t decision);
    forever begin
      @(posedge env.vif.clk);
      decision = decision_t'(env.vif.m_dec_tdata);
      if (env.vif.m_dec_tvalid && env.vif.m_dec_tready && decision.tag == tag) return;
    end
  endtask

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

    // Clear only between runs, because the testbench cannot order a clear with traffic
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

  // A key returns to its own way after the way has expired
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
    expect_hits(COVER_EXPIRED_MATCH, "expired way matched by its key");
  endtask

endclass
