// Stalls, host errors and commands in a gate pass

class ldn_test_cover extends ldn_test_bursts;

  function new(ldn_env env);
    super.new(env);
  endfunction

  // Beats held through initialization, then a stalled sink fills the egress queue
  task test_stall();
    logic [127:0] keys  [8];
    logic [ 31:0] value;
    foreach (keys[i]) keys[i] = env.random_digest();

    env.note("beats presented while the tables initialize");
    env.reset(4);
    for (int i = 0; i < 4; i++) begin
      env.send(keys[i], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, START_TS + 64'(i));
    end
    env.wait_cycles(20);
    env.read(REG_STATUS, value);
    env.sb.check(!value[STATUS_INIT_DONE_BIT] && !env.req.idle(),
                 "no beat was held during initialization");
    env.wait_init();
    env.setup_ingress();
    if (model.events_present) env.setup_ring(48'h0000_4444_0000, 256, 1'b1);
    env.program_policy(1, 50, 40, MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(
                      tiers_mask(3'b111), 1, TEMPLATE_DIGEST));
    env.enable(1'b1);
    env.drain();

    env.note("the sink stops while 300 requests arrive back to back");
    env.dec.ready_percent = 0;
    for (int i = 0; i < 300; i++) begin
      env.send(keys[i%8], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, START_TS + 1000 + 64'(i) * 20);
    end
    env.wait_cycles(400);
    env.sb.check(env.sb.expected.size() >= 64 && !env.req.idle(), $sformatf(
                 "%0d decisions waited, expected a full egress queue", env.sb.expected.size()));

    env.note("the sink drains at half rate, then at full rate");
    env.dec.ready_percent = 50;
    env.wait_cycles(300);
    env.dec.ready_percent = 100;
    env.drain();
    foreach (keys[i]) env.counter_request(keys[i], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.check_events();
  endtask

  // Soft reset with bursts owed, then a DECERR on a record write
  task test_host_errors();
    int waited;
    env.bring_up();
    env.mem.response_delay_min = 300;
    env.mem.response_delay_max = 400;
    env.program_policy(1, 1, 1, MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 1, TEMPLATE_DIGEST));
    env.enable(1'b1);

    waited = 0;
    env.note("eight records answered after 300 cycles or more, soft reset with responses owed");
    for (int i = 0; i < 8; i++)
      send_burst(env.random_digest(), TENANT_A, ROUTE_A, METHOD_GET, 2, START_TS + 64'(i) * 100, 1);
    if (!model.events_present) begin
      env.drain();
      return;
    end
    while ((env.mem.bursts_accepted == 0 || !env.req.idle() || env.sb.expected.size() != 0) &&
           waited < 20000) begin
      env.wait_cycles(1);
      waited++;
    end
    env.sb.check(env.mem.bursts_accepted > env.mem.responses_sent,
                 "no responses owed before the soft reset");
    env.note($sformatf(
             "soft reset with %0d responses owed", env.mem.bursts_accepted - env.mem.responses_sent
             ));
    env.event_soft_reset(1'b1);
    env.check_events();

    env.note("ten records, the third answered with DECERR");
    env.mem.response_delay_min = 0;
    env.mem.response_delay_max = 30;
    env.mem.error_resp = 2'b11;
    env.mem.error_burst = int'(env.mem.bursts_accepted) + 2;
    for (int i = 0; i < 10; i++)
      send_burst(env.random_digest(), TENANT_A, ROUTE_A, METHOD_GET, 2,
                 START_TS + 5000 + 64'(i) * 100, 1);
    env.drain();
    env.wait_cycles(300);
    env.check_events();
    env.sb.check(env.sb.responses_error == 1, "the DECERR response was not seen");

    env.note("soft reset clears the error, records start again at the ring base");
    env.mem.error_burst = -1;
    env.event_soft_reset(1'b1);
    env.write(REG_IRQ_STATUS, 32'h3);
    for (int i = 0; i < 3; i++)
      send_burst(env.random_digest(), TENANT_A, ROUTE_A, METHOD_GET, 2,
                 START_TS + 9000 + 64'(i) * 100, 1);
    env.drain();
    env.check_events();

    // The record queue of a tier holds 128, so 200 records fill it while the host waits
    env.note("the host takes no address while 200 records queue up");
    env.mem.aw_ready_percent = 0;
    for (int i = 0; i < 200; i++)
      send_burst(env.random_digest(), TENANT_A, ROUTE_A, METHOD_GET, 2,
                 START_TS + 20000 + 64'(i) * 100, 1);
    env.wait_cycles(2000);
    env.sb.check(!env.req.idle(), "the record queue never held the request stream");
    env.mem.aw_ready_percent = 100;
    env.drain();
    env.check_events();
  endtask

  // A policy write and a counter read arrive while a beat waits at the time gate
  task test_gate_commands();
    logic [127:0] key;
    logic [ 63:0] t;
    key = env.random_digest();
    env.bring_up();
    env.program_policy(1, 1000, 1000, MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 1, TEMPLATE_DIGEST));
    env.enable(1'b1);

    env.note("traffic, then a beat 1 ms ahead holds the time gate");
    send_burst(key, TENANT_A, ROUTE_A, METHOD_GET, 50, START_TS, 10);
    env.drain();
    t = START_TS + 2000 + MS;
    env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t);
    env.wait_cycles(30);
    env.sb.check(env.sb.expected.size() == 0 && !env.req.idle(), "the beat was not held");

    env.note("write policy 2 and read the hot key during the pass");
    env.program_policy(2, 20, 10, 2 * MS);
    env.counter_request(key, TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.drain();
    env.policy_read(2);

    env.note("the hot key at full rate with reads of its counter alongside");
    fork
      send_burst(key, TENANT_A, ROUTE_A, METHOD_GET, 100, t + 100, 10);
      begin
        env.wait_cycles(20);
        env.counter_request(key, TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
      end
    join
    env.drain();
    env.counter_request(key, TENANT_A, ROUTE_A, METHOD_GET, 1'b0);

    env.note("a DECERR write between two writes that succeed");
    fork
      access (REG_IRQ_ENABLE, 1'b1, 32'h3);
      access (16'h9000, 1'b1, 32'h0);
      access (REG_IRQ_ENABLE, 1'b1, 32'h3);
    join
  endtask

endclass
