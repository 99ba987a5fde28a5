// Stalls, host errors and commands in a gate pass

class ldn_test_cover extends ldn_test_bursts;

  // Response of a command that waited on a time gate hold, in cycles after the hold's last cycle
  localparam int GATE_ANSWER_MAX = 27;
  localparam int GATE_READ_ANSWER_MAX = 11;
  localparam int CLASSIFY_ANSWER_MAX = 9;
  localparam int COUNTER_ANSWER_MAX = 31;

  typedef enum {
    HELD_POLICY_WRITE,
    HELD_CLASSIFY_WRITE,
    HELD_COUNTER_READ
  } held_command_e;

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

  // A policy write and a counter read issued during a gate beat's pass
  task test_gate_commands();
    logic [127:0] key;
    logic [31:0] gate_tag;
    logic [31:0] behind;
    logic [31:0] status;
    logic [63:0] t;
    longint accepted;
    watch_gate();
    gate_hold_slack = GATE_ANSWER_MAX + 8;
    env.axil.max_delay = 0;
    key = env.random_digest();
    env.bring_up();
    env.program_policy(1, 1000, 1000, MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 1, TEMPLATE_DIGEST));
    env.enable(1'b1);

    env.note("traffic, then a gate beat 1 ms ahead and a beat behind it");
    send_burst(key, TENANT_A, ROUTE_A, METHOD_GET, 50, START_TS, 10);
    env.drain();
    wait_pass_end();
    t = env.sb.stream_now + MS;
    gate_tag = env.next_tag;
    env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t);
    behind = env.next_tag;
    env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t + 10);
    env.wait_cycles(60);
    env.sb.check(accepted_at.exists(gate_tag) && !accepted_at.exists(behind) && env.sb.expected.size() == 0
                 && env.sb.decisions != 0, "the gate beat was not taken and decided at once");
    env.read(REG_STATUS, status);
    env.sb.check(status[STATUS_GATE_PASS_BIT], "STATUS shows no time gate pass after the gate beat");

    env.note("write policy 2 and read the hot key during the pass");
    accepted = accepted_at[gate_tag];
    watch_command(REG_POL_CMD);
    env.program_policy(2, 20, 10, 2 * MS);
    expect_answer_after_hold(accepted, GATE_ANSWER_MAX, "policy write in the pass");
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
    gate_summary(2);
    expect_exact_latency();
  endtask

  // The watched command was issued in a gate beat's hold and answered within bound after it
  function void expect_answer_after_hold(input longint accepted, input int bound,
                                         input string what);
    longint after;
    after = command_b_cycle - (accepted + GATE_HOLD);
    env.note($sformatf("%s: issued %0d cycles after the gate beat, answered %0d after its hold",
                       what, command_issued() - accepted, after));
    env.sb.check(command_b_cycle >= 0 && command_issued() - accepted <= GATE_HOLD, $sformatf(
                 "%s: issued %0d cycles after the gate beat, not in its hold",
                 what,
                 command_issued() - accepted
                 ));
    env.sb.check(after >= 1 && after <= bound, $sformatf(
                 "%s: answered %0d cycles after the last cycle of the hold, expected 1 to %0d",
                 what,
                 after,
                 bound
                 ));
  endfunction

  function int command_bound(input held_command_e kind);
    case (kind)
      HELD_POLICY_WRITE: return GATE_ANSWER_MAX;
      HELD_CLASSIFY_WRITE: return CLASSIFY_ANSWER_MAX;
      default: return COUNTER_ANSWER_MAX;
    endcase
  endfunction

  function logic [15:0] command_register(input held_command_e kind);
    case (kind)
      HELD_POLICY_WRITE: return REG_POL_CMD;
      HELD_CLASSIFY_WRITE: return REG_CLS_CMD;
      default: return REG_CTR_CMD;
    endcase
  endfunction

  // Move the key to policy 2 (limit 0) by either table, or read its counter
  task issue_held_command(input held_command_e kind, input logic [127:0] key);
    profile_t profile;
    profile = env.make_profile(3'b001, 2, TEMPLATE_DIGEST);
    case (kind)
      HELD_POLICY_WRITE: env.program_policy(1, 0, 0, MS);
      HELD_CLASSIFY_WRITE: env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, profile);
      default: env.counter_request(key, TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    endcase
  endtask

  // Disable the block a given number of cycles after a gate beat, then issue a command in the
  // pass. The command waits for the pass alone, and the beat behind waits for the enable.
  task disabled_pass_command(input held_command_e kind, input int disable_after,
                             input logic [127:0] key);
    logic [63:0] t;
    logic [31:0] status;
    logic [31:0] value;
    logic [31:0] gate_tag;
    logic [31:0] behind;
    longint accepted;
    longint disabled;
    string what;
    what = $sformatf("%s with the block disabled %0d cycles after a gate beat", kind.name(),
                     disable_after);
    env.note(what);
    env.drain();
    wait_pass_end();

    // Present a gate beat 2 ms ahead and one behind it, and disable on the chosen cycle
    t = env.sb.stream_now + 2 * MS;
    gate_tag = env.next_tag;
    env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t);
    behind = env.next_tag;
    env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t + 10);
    forever begin
      request_t request;
      @(posedge env.vif.clk);
      request = request_t'(env.vif.s_req_tdata);
      if (env.vif.s_req_tvalid && env.vif.s_req_tready && request.tag == gate_tag) break;
    end
    repeat (disable_after - 1) @(posedge env.vif.clk);
    watch_command(REG_CTRL);
    env.enable(1'b0);
    accepted = accepted_at[gate_tag];
    disabled = command_issued();
    env.note($sformatf("CTRL write taken %0d cycles after the gate beat", disabled - accepted));
    if (disable_after == 1) begin
      env.sb.check(disabled - accepted == 1, $sformatf(
                   "%s: CTRL write taken %0d cycles after the gate beat, test wanted 1",
                   what,
                   disabled - accepted
                   ));
    end
    env.read(REG_STATUS, status);
    env.sb.check(status[STATUS_GATE_PASS_BIT], $sformatf("%s: no time gate pass after the disable", what));

    // The command is answered after the pass, without an enable
    watch_command(command_register(kind));
    issue_held_command(kind, key);
    expect_answer_after_hold(accepted, command_bound(kind), what);
    env.read(REG_STATUS, status);
    env.sb.check(!status[STATUS_GATE_PASS_BIT], $sformatf(
                 "%s: answered while the pass still runs", what));
    if (kind == HELD_COUNTER_READ) begin
      env.read(REG_CTR_RESULT + CTR_CURR_OFFSET, value);
      env.sb.check(value[23:0] == 24'd1, $sformatf(
                   "counter read shows %0d calls in the gate beat's window, expected 1", value));
    end

    // Nothing goes in while disabled, and the beat behind sees the command once enabled
    env.wait_cycles(300);
    env.sb.check(!accepted_at.exists(behind) && !env.req.idle(), $sformatf(
                 "%s: the beat behind the gate beat was accepted while disabled", what));
    env.enable(1'b1);
    env.drain();
    env.sb.check(accepted_at.exists(behind), $sformatf("%s: beat behind never accepted", what));

    // Put policy 1 back on the key
    if (kind == HELD_POLICY_WRITE) env.program_policy(1, 1000, 1000, MS);
    if (kind == HELD_CLASSIFY_WRITE) begin
      env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 1, TEMPLATE_DIGEST));
    end
  endtask

  // Commands reach the tables in a gate beat's pass while the block is disabled
  task test_disable_in_pass();
    logic [127:0] key;
    int disable_after[2];
    key = env.random_digest();
    watch_gate();
    gate_bound_off = 1'b1;
    env.axil.max_delay = 0;
    env.bring_up();
    env.program_policy(1, 1000, 1000, MS);
    env.program_policy(2, 0, 0, MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 1, TEMPLATE_DIGEST));
    env.enable(1'b1);
    send_burst(key, TENANT_A, ROUTE_A, METHOD_GET, 20, START_TS, 10);

    disable_after = '{1, 1500};
    foreach (disable_after[i]) begin
      for (int kind = HELD_POLICY_WRITE; kind <= HELD_COUNTER_READ; kind++) begin
        disabled_pass_command(held_command_e'(kind), disable_after[i], key);
      end
    end

    env.note("traffic with the block enabled again");
    send_burst(key, TENANT_A, ROUTE_A, METHOD_GET, 100, env.sb.stream_now + 10, 10);
    env.drain();
    gate_summary(7);
    expect_exact_latency();
    env.counter_request(key, TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.check_events();
    env.check_time();
  endtask

endclass
