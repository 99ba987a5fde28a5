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

  // Response time of a policy write command
  localparam int POLICY_ANSWER_MIN = 96;
  localparam int POLICY_ANSWER_MAX = 97;
  localparam int GATE_ANSWER_MAX = 25;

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
    logic [63:0] done;
    logic [31:0] tag;
    int low;
    int high;
    int held;
    bit taken;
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

    env.note("one request closes the time gate, then traffic at up to one request a cycle");
    env.send(keys[0], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, START_TS);
    env.drain();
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

    // Hold a beat at the time gate, then write the command while it waits
    env.note("a policy write command that meets a time gate hold");
    stage_policy(300, 2 * MS);
    env.read64(REG_TDONE_LO, done);
    tag = env.next_tag;
    env.send(keys[1], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, done + MS);
    held  = 0;
    taken = 1'b0;
    while (held < 2 && !taken) begin
      request_t request;
      @(posedge env.vif.clk);
      request = request_t'(env.vif.s_req_tdata);
      if (env.vif.s_req_tvalid && request.tag == tag) begin
        if (env.vif.s_req_tready) taken = 1'b1;
        else held++;
      end
    end
    env.sb.check(!taken, "beat 1 ms ahead of TDONE was not held by the time gate");
    time_policy_command(30, 1'b1, tag, timing);
    env.figure($sformatf(
               "policy write at a time gate hold: BVALID %0d cycles after AW and W, %0d after the held beat",
               timing.latency,
               timing.latency - timing.held_accept
               ));
    env.sb.check(
        timing.held_accept > 0, $sformatf(
        "held beat accepted %0d cycles after the command, which met no hold", timing.held_accept));
    env.sb.check(
        timing.latency >= POLICY_ANSWER_MIN && (timing.latency <= POLICY_ANSWER_MAX
                 || timing.latency - timing.held_accept <= GATE_ANSWER_MAX),
        $sformatf(
        "policy write at a time gate hold answered after %0d cycles, %0d after the held beat",
        timing.latency,
        timing.latency - timing.held_accept
        ));
    env.drain();
    env.policy_read(30);
  endtask

endclass
