// Stalls, host errors and commands in a gate pass

class ldn_test_cover extends ldn_test_bursts;

  // Response of a command that meets a time gate hold, in cycles after the held beat
  localparam int GATE_ANSWER_MAX = 25;
  localparam int CLASSIFY_ANSWER_MAX = 10;
  localparam int COUNTER_ANSWER_MAX = 32;
  localparam int GATE_HOLD_MAX = 4200;

  typedef enum {
    HELD_POLICY_WRITE,
    HELD_CLASSIFY_WRITE,
    HELD_COUNTER_READ
  } held_command_e;

  // Port activity around one held beat, stamped with the monitor's own cycle count
  bit watching;
  int episode;
  longint watch_cycle;
  logic [31:0] held_tag;
  logic [31:0] next_tag;
  longint held_shown;
  longint held_taken;
  int held_accepts;
  bit held_decided;
  bit next_decided;
  decision_t held_decision;
  decision_t next_decision;
  logic [15:0] command_addr;
  longint command_aw;
  longint command_w;
  longint command_issued;
  longint command_answered;
  bit command_done;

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

  // Record the held beat, the beat behind it, their decisions and one command write
  task watch_held();
    int mine;
    mine = episode;
    while (watching && episode == mine) begin
      request_t  request;
      decision_t decision;
      @(posedge env.vif.clk);
      watch_cycle++;
      request = request_t'(env.vif.s_req_tdata);
      if (env.vif.s_req_tvalid && request.tag == held_tag) begin
        if (held_shown < 0) held_shown = watch_cycle;
        if (env.vif.s_req_tready) begin
          held_taken = watch_cycle;
          held_accepts++;
        end
      end
      decision = decision_t'(env.vif.m_dec_tdata);
      if (env.vif.m_dec_tvalid && env.vif.m_dec_tready) begin
        if (decision.tag == held_tag) begin
          held_decision = decision;
          held_decided  = 1'b1;
        end
        if (decision.tag == next_tag) begin
          next_decision = decision;
          next_decided  = 1'b1;
        end
      end
      if (env.vif.s_axil_wvalid && env.vif.s_axil_wready) command_w = watch_cycle;
      if (env.vif.s_axil_awvalid && env.vif.s_axil_awready
          && (env.vif.s_axil_awaddr & ~16'h3) == command_addr) begin
        command_aw = watch_cycle;
      end
      if (command_aw >= 0 && command_answered < 0 && env.vif.s_axil_bvalid) begin
        command_issued   = command_aw > command_w ? command_aw : command_w;
        command_answered = watch_cycle;
      end
    end
  endtask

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
    command_done = 1'b1;
  endtask

  // Wait for STATUS to show the gate pass running or not
  task wait_gate_pass(input bit running, output bit seen);
    logic [31:0] status;
    seen = 1'b0;
    for (int poll = 0; poll < 200 && !seen; poll++) begin
      env.read(REG_STATUS, status);
      seen = status[STATUS_GATE_PASS_BIT] == running;
      if (!seen) env.wait_cycles(20);
    end
  endtask

  // Hold a beat at the time gate, clear CTRL.enable in the pass or after it, and send one
  // command. The command must wait for the held beat, which is still accepted, and only it.
  task held_beat_command(input held_command_e kind, input bit after_pass, input logic [127:0] key,
                         output bit completed);
    logic [63:0] t;
    logic [31:0] status;
    logic [31:0] value;
    longint accepted;
    profile_t profile;
    logic [1:0] expected;
    int bound;
    int limit;
    int waited;
    bit seen;
    string when;
    completed = 1'b0;
    when = after_pass ? "after" : "during";
    env.note($sformatf(
             "%s while a held beat waits, block disabled %s the gate pass", kind.name(), when));

    // A full egress queue keeps the beat held once its pass is over
    if (after_pass) begin
      env.dec.ready_percent = 0;
      send_burst(key, TENANT_A, ROUTE_A, METHOD_GET, DECISION_QUEUE_DEPTH, env.sb.stream_now + 10,
                 10);
      waited = 0;
      while (!env.req.idle() && waited < 2000) begin
        env.wait_cycles(1);
        waited++;
      end
      env.sb.check(env.req.idle(), "the burst that takes every decision credit was held");
    end

    // Start the monitor, then present a beat 2 ms ahead and one behind it
    watching = 1'b1;
    episode++;
    watch_cycle = 0;
    held_shown = -1;
    held_taken = -1;
    held_accepts = 0;
    held_decided = 1'b0;
    next_decided = 1'b0;
    command_addr = command_register(kind);
    command_aw = -1;
    command_w = -1;
    command_issued = -1;
    command_answered = -1;
    command_done = 1'b0;
    fork
      watch_held();
    join_none
    t = env.sb.stream_now + 2 * MS;
    held_tag = env.next_tag;
    env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t);
    next_tag = env.next_tag;
    env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, t + 10);
    accepted = env.sb.total_accepts;

    // Disable during the pass, or once STATUS shows it over with the beat still held
    if (after_pass) begin
      wait_gate_pass(1'b1, seen);
      env.sb.check(seen, "no gate pass for the beat 2 ms ahead");
      wait_gate_pass(1'b0, seen);
      env.sb.check(seen, "the gate pass did not end");
      env.enable(1'b0);
      env.wait_cycles(100);
    end else begin
      env.wait_cycles(30);
      env.enable(1'b0);
      env.read(REG_STATUS, status);
      env.sb.check(status[STATUS_GATE_PASS_BIT], "the disable landed after the gate pass");
    end
    env.sb.check(held_shown >= 0 && held_accepts == 0 && env.sb.total_accepts == accepted,
                 "the beat 2 ms ahead was not held");

    // Issue the command, and let the sink go on after a while
    fork
      issue_held_command(kind, key);
      if (after_pass) begin
        env.wait_cycles(200);
        env.note("the sink takes decisions again");
        env.dec.ready_percent = 100;
      end
    join_none
    limit  = after_pass ? 1000 : GATE_HOLD_MAX + 500;
    waited = 0;
    while (command_answered < 0 && waited < limit) begin
      env.wait_cycles(1);
      waited++;
    end
    env.sb.check(command_answered >= 0, $sformatf(
                 "%s not answered within %0d cycles while disabled", kind.name(), limit));
    if (command_answered < 0) begin
      watching = 1'b0;
      return;
    end
    while (!command_done) env.wait_cycles(1);

    // The held beat went first, once, and the command answered in time
    case (kind)
      HELD_POLICY_WRITE: bound = GATE_ANSWER_MAX;
      HELD_CLASSIFY_WRITE: bound = CLASSIFY_ANSWER_MAX;
      default: bound = COUNTER_ANSWER_MAX;
    endcase
    env.figure($sformatf(
               "%s %s the pass: held beat taken %0d cycles after shown, response %0d after it",
               kind.name(),
               when,
               held_taken - held_shown,
               command_answered - held_taken
               ));
    env.sb.check(command_issued < held_taken && held_taken < command_answered, $sformatf(
                 "%s issued at %0d and answered at %0d, held beat taken at %0d",
                 kind.name(),
                 command_issued,
                 command_answered,
                 held_taken
                 ));
    env.sb.check(command_answered - held_taken <= bound, $sformatf(
                 "%s answered %0d cycles after the held beat, bound %0d",
                 kind.name(),
                 command_answered - held_taken,
                 bound
                 ));
    if (!after_pass) begin
      env.sb.check(held_taken - held_shown <= GATE_HOLD_MAX, $sformatf(
                   "held beat waited %0d cycles", held_taken - held_shown));
    end
    if (kind == HELD_COUNTER_READ) begin
      env.read(REG_CTR_RESULT + CTR_CURR_OFFSET, value);
      env.sb.check(value[23:0] == 24'd1, $sformatf(
                   "counter read shows %0d calls in the held beat's window, expected 1", value));
    end

    // Nothing else goes in while disabled
    env.wait_cycles(300);
    env.sb.check(held_accepts == 1 && env.sb.total_accepts == accepted + 1, $sformatf(
                 "%0d beats and the held one %0d times accepted while disabled",
                 env.sb.total_accepts - accepted,
                 held_accepts
                 ));
    env.sb.check(!env.req.idle(), "the beat behind the held one was accepted while disabled");

    // Enable, and check both verdicts on either side of the command
    env.enable(1'b1);
    env.drain();
    watching = 1'b0;
    env.sb.check(held_decided && held_decision.verdict == VERDICT_ALLOW, $sformatf(
                 "held beat decided %0d, verdict %0d, expected allow under the old entry",
                 held_decided,
                 held_decision.verdict
                 ));
    expected = (kind == HELD_COUNTER_READ) ? VERDICT_ALLOW : VERDICT_DENY;
    env.sb.check(next_decided && next_decision.verdict == expected, $sformatf(
                 "beat behind decided %0d, verdict %0d, expected %0d",
                 next_decided,
                 next_decision.verdict,
                 expected
                 ));

    // Put policy 1 back on the key
    if (kind == HELD_POLICY_WRITE) env.program_policy(1, 1000, 1000, MS);
    if (kind == HELD_CLASSIFY_WRITE) begin
      profile = env.make_profile(3'b001, 1, TEMPLATE_DIGEST);
      env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, profile);
    end
    completed = 1'b1;
  endtask

  // Commands reach the table while a beat held by the time gate waits with the block disabled
  task test_disable_held_beat();
    logic [127:0] key;
    bit completed;
    key = env.random_digest();
    env.bring_up();
    env.program_policy(1, 1000, 1000, MS);
    env.program_policy(2, 0, 0, MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 1, TEMPLATE_DIGEST));
    env.enable(1'b1);
    send_burst(key, TENANT_A, ROUTE_A, METHOD_GET, 20, START_TS, 10);
    env.drain();

    for (int timing = 0; timing < 2; timing++) begin
      for (int kind = HELD_POLICY_WRITE; kind <= HELD_COUNTER_READ; kind++) begin
        held_beat_command(held_command_e'(kind), timing == 1, key, completed);
        if (!completed) return;
      end
    end

    env.note("traffic with the block enabled again");
    send_burst(key, TENANT_A, ROUTE_A, METHOD_GET, 100, env.sb.stream_now + 10, 10);
    env.drain();
    env.counter_request(key, TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.check_events();
    env.check_time();
  endtask

endclass
