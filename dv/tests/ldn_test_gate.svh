// Time gate tests

class ldn_test_gate extends ldn_test_retry_corners;

  localparam int GATE_POLICY_BASE = 4080;
  localparam logic [15:0] ROUTE_GATE = 16'h0303;
  localparam longint unsigned LATE_STEP = 64'd300_000;

  logic [127:0] gate_keys[3];
  logic [15:0] gate_routes[3];

  function new(ldn_env env);
    super.new(env);
    gate_routes = '{ROUTE_A, ROUTE_B, ROUTE_GATE};
  endfunction

  function longint unsigned gate_window(input int tier);
    case (tier)
      0: return MS;
      1: return 64'd2_500_000;
      default: return 10 * MS;
    endcase
  endfunction

  // The policy type turns with the route and W grows with the tier
  function int gate_policy(input int route, input int tier);
    return GATE_POLICY_BASE + 3 * ((route + tier) % 3) + tier;
  endfunction

  // Nine policies near the end of the table, which a pass reaches last, and one profile a route
  task gate_setup();
    watch_gate();
    env.axil.max_delay = 0;
    env.bring_up();
    for (int kind = 0; kind < 3; kind++) begin
      for (int tier = 0; tier < 3; tier++) begin
        int index;
        index = GATE_POLICY_BASE + 3 * kind + tier;
        case (kind)
          0: env.program_policy(index, 8, 6, gate_window(tier));
          1:
          env.program_policy(index, 8, 8, gate_window(tier), ACTION_ALLOW, 1'b0, RESP_OKAY,
                             POLICY_TOKEN, 4);
          default:
          env.program_policy(index, 8, 8, gate_window(tier), ACTION_ALLOW, 1'b1, RESP_OKAY,
                             POLICY_GCRA, 4);
        endcase
      end
    end
    foreach (gate_routes[route]) begin
      env.place_profile(TENANT_A, gate_routes[route], METHOD_GET, env.make_profile(
                        tiers_mask(3'b111), gate_policy(route, 0), TEMPLATE_DIGEST,
                        gate_policy(route, 1), TEMPLATE_ALL, gate_policy(route, 2),
                        TEMPLATE_TENANT_ROUTE));
    end
    foreach (gate_keys[route]) gate_keys[route] = env.random_digest();
    env.enable(1'b1);
  endtask

  function logic [31:0] gate_send(input int route, input logic [63:0] ts);
    logic [31:0] tag;
    tag = env.next_tag;
    env.send(gate_keys[route], TENANT_A, gate_routes[route], METHOD_GET, 16'd1, ts);
    return tag;
  endfunction

  // Cycles between the handshakes of two beats
  function longint accept_gap(input logic [31:0] first, input logic [31:0] second);
    if (!accepted_at.exists(first) || !accepted_at.exists(second)) return -1;
    return accepted_at[second] - accepted_at[first];
  endfunction

  // The beat behind a gate beat waits out the whole pass, and no longer than its bound
  function void expect_held_behind(input logic [31:0] gate_tag, input logic [31:0] behind,
                                   input string what);
    longint gap;
    gap = accept_gap(gate_tag, behind);
    env.sb.check(gap > GATE_HOLD && gap <= GATE_HOLD + 1 + gate_hold_slack, $sformatf(
                 "%s: beat behind the gate beat accepted %0d cycles after it, expected %0d to %0d",
                 what,
                 gap,
                 GATE_HOLD + 1,
                 GATE_HOLD + 1 + gate_hold_slack
                 ));
  endfunction

  function void expect_not_held(input logic [31:0] first, input logic [31:0] behind,
                                input string what);
    longint gap;
    gap = accept_gap(first, behind);
    env.sb.check(gap == 1, $sformatf(
                 "%s: beat behind accepted %0d cycles after the first, expected 1", what, gap));
  endfunction

  // Send the first beats after enable, the first of which restarts every policy
  task gate_anchor();
    logic [31:0] tags[3];
    env.note("first beats after enable");
    foreach (tags[route]) tags[route] = gate_send(route, START_TS + 64'(route));
    env.drain();
    expect_held_behind(tags[0], tags[1], "first beat after enable");
    expect_not_held(tags[1], tags[2], "second beat after enable");
    quiet_pass();
  endtask

  // One gate beat of the given kind on route's 1 ms tier, with the beats that wait behind it
  task gate_episode(input int kind, input int route);
    logic [63:0] now;
    logic [63:0] start;
    logic [63:0] t;
    logic [31:0] gate_tag;
    logic [31:0] behind;
    string what;

    // Fill the current windows of every route
    now = model.now;
    foreach (gate_keys[other]) void'(gate_send(other, now + 64'(other) + 1));
    quiet_pass();

    // Pick the gate timestamp from the 1 ms window of now
    now   = model.now;
    start = window_start(gate_policy(route, 0), now);
    case (kind)
      1: t = now + MS;
      2: t = start + 2 * MS + 64'($urandom_range(MS - 1));
      3: t = start + 3 * MS + 64'($urandom_range(MS - 1));
      4: t = start + 4 * MS - 1;
      5: t = start + 4 * MS;
      default: t = start + 4 * MS + 64'($urandom_range(30 * MS));
    endcase
    what = $sformatf("route %0d gate beat %0d ns after now (kind %0d)", route, t - now, kind);
    env.note(what);

    // Send the gate beat, the same key twice, another key and a late beat
    gate_tag = gate_send(route, t);
    behind   = gate_send(route, t);
    void'(gate_send(route, t + 1));
    void'(gate_send((route + 1) % 3, t + 2));
    void'(gate_send(route, t - LATE_STEP));
    env.drain();
    expect_held_behind(gate_tag, behind, what);

    // The gate beat's count survives the scrubber's visits during and after the pass
    env.policy_read(gate_policy(route, 0));
    env.wait_cycles(GATE_HOLD);
    env.counter_request(gate_keys[route], TENANT_A, gate_routes[route], METHOD_GET, 1'b0);
  endtask

  // Gate beats one, two and three windows ahead and restarts, on each policy type
  task test_gate_kinds();
    int sent;
    gate_setup();
    gate_anchor();
    sent = 1;
    for (int kind = 1; kind <= 6; kind++) begin
      for (int route = 0; route < 3; route++) begin
        gate_episode(kind, route);
        sent++;
      end
    end
    gate_summary(sent);
    expect_exact_latency();
    env.check_events();
    env.check_time();
    expect_hits(COVER_GATE_ADVANCE_1, "gate beat one window ahead");
    expect_hits(COVER_GATE_ADVANCE_2, "gate beat two windows ahead");
    expect_hits(COVER_GATE_ADVANCE_3, "gate beat three windows ahead");
    expect_hits(COVER_GATE_RESTART, "gate beat that restarts");
    expect_hits(COVER_GATE_BUCKET, "gate beat on a bucket tier");
    expect_hits(COVER_LATE, "late beat behind a gate beat");
    if (env.num_tiers > 1) expect_hits(COVER_GATE_MIXED, "gate beat advancing one tier, restarting another");
  endtask

  // Timestamps at T_done + 1 ms and 1 ns below, and gate beats one pass apart
  task test_gate_edge();
    logic [63:0] t;
    logic [63:0] done;
    logic [31:0] status;
    logic [31:0] tags[$];
    int sent;
    gate_setup();
    gate_anchor();
    sent = 1;

    env.note("a beat 1 ns below T_done + 1 ms");
    t = model.now + MS - 1;
    tags.delete();
    tags.push_back(gate_send(0, t));
    tags.push_back(gate_send(0, t));
    tags.push_back(gate_send(1, t));
    env.drain();
    expect_not_held(tags[0], tags[1], "beat 1 ns below T_done + 1 ms");
    expect_not_held(tags[1], tags[2], "second beat below T_done + 1 ms");
    quiet_pass();

    env.note("a beat exactly at T_done + 1 ms");
    t = model.now + MS;
    tags.delete();
    tags.push_back(gate_send(0, t));
    tags.push_back(gate_send(0, t));
    tags.push_back(gate_send(1, t + 1));
    env.drain();
    expect_held_behind(tags[0], tags[1], "beat at T_done + 1 ms");
    expect_not_held(tags[1], tags[2], "beat behind the pass");
    sent++;

    // Read T_done before the next pass can end, and STATUS after the hold
    env.read64(REG_TDONE_LO, done);
    env.read(REG_STATUS, status);
    env.wait_settled();
    env.sb.check(done == t, $sformatf("TDONE %0d after the gate beat's pass, expected %0d", done, t));
    env.sb.check(!status[STATUS_GATE_PASS_BIT], "STATUS shows a gate pass after the hold");
    quiet_pass();

    env.note("late beats right behind a gate beat");
    t = model.now + 5 * MS;
    tags.delete();
    tags.push_back(gate_send(2, t));
    tags.push_back(gate_send(2, t - 2 * MS));
    tags.push_back(gate_send(2, t - 1));
    tags.push_back(gate_send(1, 0));
    env.drain();
    expect_held_behind(tags[0], tags[1], "late beat behind a gate beat");
    sent++;
    quiet_pass();

    // The second gate beat waits out the first pass and starts its own
    env.note("two gate beats one pass apart, the second at T_done + 1 ms");
    t = model.now + 2 * MS;
    tags.delete();
    tags.push_back(gate_send(0, t));
    tags.push_back(gate_send(1, t + MS));
    tags.push_back(gate_send(1, t + MS));
    tags.push_back(gate_send(2, t + 2 * MS - 1));
    tags.push_back(gate_send(0, t + 2 * MS - 1));
    env.drain();
    expect_held_behind(tags[0], tags[1], "first of two gate beats");
    expect_held_behind(tags[1], tags[2], "second of two gate beats");
    expect_not_held(tags[2], tags[3], "beat 1 ns below the second pass's T_done + 1 ms");
    expect_not_held(tags[3], tags[4], "beat behind it");
    sent += 2;
    quiet_pass();

    env.note("a beat behind a pass 1 ns below its T_done + 1 ms");
    t = model.now + 3 * MS;
    tags.delete();
    tags.push_back(gate_send(0, t));
    tags.push_back(gate_send(1, t + MS - 1));
    tags.push_back(gate_send(2, t + MS - 1));
    env.drain();
    expect_held_behind(tags[0], tags[1], "gate beat");
    expect_not_held(tags[1], tags[2], "beat 1 ns below the pass's T_done + 1 ms");
    sent++;
    quiet_pass();

    gate_summary(sent);
    expect_exact_latency();
    foreach (gate_keys[route]) begin
      env.counter_request(gate_keys[route], TENANT_A, gate_routes[route], METHOD_GET, 1'b0);
    end
    env.check_events();
    env.check_time();
    expect_hits(COVER_LATE, "late beat behind a gate beat");
  endtask

  // A command whose write is accepted offset cycles before the gate beat is presented
  task pending_episode(input held_command_e kind, input int offset, input logic [127:0] key);
    logic [31:0] gate_tag;
    logic [31:0] behind;
    longint issued;
    longint answered;
    longint accepted;
    string what;
    what = $sformatf("%s %0d cycles ahead of the gate beat", kind.name(), offset);
    env.note(what);
    quiet_pass();
    watch_command(command_register(kind));
    fork
      issue_held_command(kind, key);
      begin
        while (command_issued() < 0 || command_aw_cycle < 0 || command_w_cycle < 0) begin
          @(posedge env.vif.clk);
        end
        repeat (offset) @(posedge env.vif.clk);
        gate_tag = env.next_tag;
        env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, model.now + 2 * MS);
        behind = env.next_tag;
        env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, model.now + 2 * MS + 1);
      end
    join
    env.drain();
    issued   = command_issued();
    answered = command_b_cycle;
    accepted = accepted_at.exists(gate_tag) ? accepted_at[gate_tag] : -1;
    expect_held_behind(gate_tag, behind, what);

    // A slot ahead of the gate beat answers within the bound of the gate beat's cycle, and one
    // that waited on the hold within the bound of the hold's last cycle
    env.note($sformatf("%s: answered %0d cycles after its write, gate beat accepted %0d after it",
                       what, answered - issued, accepted - issued));
    env.sb.check(answered >= 0 && accepted >= 0, $sformatf("%s: command or gate beat lost", what));
    if (answered - accepted > command_bound(kind)) begin
      expect_answer_after_hold(accepted, command_bound(kind), what);
    end

    // Put the key back on policy 1 with its own limit
    if (kind == HELD_POLICY_WRITE) env.program_policy(1, 1000, 1000, MS);
    if (kind == HELD_CLASSIFY_WRITE) begin
      env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 1, TEMPLATE_DIGEST));
    end
  endtask

  // A counter read, a policy write and a classification write pending at a gate beat
  task test_gate_pending();
    logic [127:0] key;
    int offsets[$];
    int episodes;
    key = env.random_digest();
    episodes = 0;
    watch_gate();
    gate_hold_slack = GATE_ANSWER_MAX + 8;
    env.axil.max_delay = 0;
    env.bring_up();
    env.program_policy(1, 1000, 1000, MS);
    env.program_policy(2, 0, 0, MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 1, TEMPLATE_DIGEST));
    env.enable(1'b1);
    send_burst(key, TENANT_A, ROUTE_A, METHOD_GET, 20, START_TS, 10);

    for (int kind = HELD_POLICY_WRITE; kind <= HELD_COUNTER_READ; kind++) begin
      if (kind == HELD_POLICY_WRITE) offsets = '{0, 40, 80, 92, 93, 94, 95, 96, 97, 120};
      else offsets = '{0, 1, 2, 3, 4, 6, 9, 14};
      foreach (offsets[i]) pending_episode(held_command_e'(kind), offsets[i], key);
      episodes += offsets.size();
    end
    quiet_pass();
    gate_summary(1 + episodes);
    expect_exact_latency();
    env.counter_request(key, TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.policy_read(1);
    env.check_events();
    env.check_time();
    env.note($sformatf("%0d table writes placed ahead of beats accepted before their response",
                       env.sb.table_writes_moved));
  endtask

  // The first beat after enable, after the initialization pass and after a reset
  task test_gate_enable();
    logic [127:0] key;
    logic [31:0] tags[$];
    key = env.random_digest();
    watch_gate();
    for (int round = 0; round < 2; round++) begin
      env.note(round == 0 ? "beats queued before the first enable" :
                            "beats queued through a reset and initialization");
      if (round == 0) env.bring_up();
      else begin
        env.reset(4);
        tags.delete();
        for (int i = 0; i < 3; i++) begin
          tags.push_back(env.next_tag);
          env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, START_TS + 64'(i));
        end
        env.wait_init();
        env.setup_ingress();
        if (model.events_present) env.setup_ring(48'h0000_1234_5000, 256, 1'b1);
      end
      env.program_policy(1, 2, 2, MS);
      env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 1, TEMPLATE_DIGEST));
      if (round == 0) begin
        tags.delete();
        for (int i = 0; i < 3; i++) begin
          tags.push_back(env.next_tag);
          env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, START_TS + 64'(i));
        end
        env.wait_cycles(200);
      end
      env.sb.check(!accepted_at.exists(tags[0]), "a beat was accepted before enable");
      env.enable(1'b1);
      env.drain();
      expect_held_behind(tags[0], tags[1], "first beat after enable");
      expect_not_held(tags[1], tags[2], "beat behind the first pass");
      env.counter_request(key, TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
      env.check_events();
    end

    env.note("a beat 5 ms ahead after the block was disabled and enabled again");
    env.enable(1'b0);
    tags.delete();
    for (int i = 0; i < 2; i++) begin
      tags.push_back(env.next_tag);
      env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, model.now + 5 * MS);
    end
    env.wait_cycles(2 * GATE_HOLD);
    env.sb.check(!env.req.idle(), "a beat was accepted while disabled");
    env.enable(1'b1);
    env.drain();
    expect_held_behind(tags[0], tags[1], "first beat after enable again");
    gate_summary(3);
    expect_exact_latency();
    env.check_time();
  endtask

  // Drive beats by hand and change TDATA and TVALID within each cycle while TREADY is sampled
  task drive_wiggled(input logic [319:0] beats[$], input logic [63:0] gate_ts, inout int samples);
    int index;
    index = 0;
    env.req.paused = 1'b1;
    while (index < beats.size()) begin
      logic ready[4];
      logic [319:0] noisy;
      request_t request;
      @(negedge env.vif.clk);

      // Sample TREADY under quiet, gate and random TDATA, with TVALID low and high
      #200ps;
      env.vif.s_req_tvalid = 1'b0;
      env.vif.s_req_tdata  = '0;
      #50ps ready[0] = env.vif.s_req_tready;
      request = request_t'(ldn_idle_source::random_beat());
      request.ts = gate_ts + 64'($urandom_range(1 << 30));
      env.vif.s_req_tdata = 320'(request);
      #50ps ready[1] = env.vif.s_req_tready;
      env.vif.s_req_tvalid = 1'b1;
      #50ps ready[2] = env.vif.s_req_tready;
      noisy = ldn_idle_source::random_beat();
      env.vif.s_req_tdata = noisy;
      #50ps ready[3] = env.vif.s_req_tready;
      samples++;
      env.sb.check(ready[0] == ready[1] && ready[0] == ready[2] && ready[0] == ready[3], $sformatf(
                   "TREADY changed within a cycle with TDATA and TVALID: %b %b %b %b",
                   ready[0],
                   ready[1],
                   ready[2],
                   ready[3]
                   ));

      // Settle on the real beat before the edge, and move on once it is taken
      #50ps;
      env.vif.s_req_tdata = beats[index];
      @(posedge env.vif.clk);
      if (env.vif.s_req_tready) index++;
    end
    @(negedge env.vif.clk);
    env.vif.s_req_tvalid = 1'b0;
    env.req.paused = 1'b0;
  endtask

  // TREADY shows no change of TDATA or TVALID within the same cycle
  task test_tready_registered();
    logic [319:0] beats[$];
    logic [63:0] t;
    int samples;
    int low;
    longint accepted;
    gate_setup();
    gate_anchor();
    samples = 0;

    env.note("TVALID low for two passes with gate timestamps on TDATA");
    accepted = env.sb.total_accepts;
    low = 0;
    env.req.paused = 1'b1;
    for (int cycle = 0; cycle < 2 * GATE_HOLD; cycle++) begin
      request_t request;
      @(negedge env.vif.clk);
      #200ps;
      request = request_t'(ldn_idle_source::random_beat());
      request.ts = model.now + MS + 64'($urandom_range(1 << 30));
      env.vif.s_req_tvalid = 1'b0;
      env.vif.s_req_tdata  = 320'(request);
      @(posedge env.vif.clk);
      if (!env.vif.s_req_tready) low++;
    end
    env.req.paused = 1'b0;
    env.sb.check(low == 0, $sformatf(
                 "TREADY low in %0d cycles with TVALID low and gate timestamps on TDATA", low));
    env.sb.check(env.sb.total_accepts == accepted, "a beat was taken with TVALID low");

    env.note("beats around a gate beat, with TDATA and TVALID changed inside every cycle");
    t = model.now;
    for (int i = 0; i < 40; i++) begin
      if (i == 10) t = t + 2 * MS;
      else t = t + 64'($urandom_range(20));
      beats.push_back(env.make_request(gate_keys[i%3], TENANT_A, gate_routes[i%3], METHOD_GET,
                                       16'd1, t));
    end
    drive_wiggled(beats, model.now + MS, samples);
    env.drain();
    env.figure($sformatf("TREADY sampled four ways in %0d cycles", samples));
    env.sb.check(samples > GATE_HOLD, $sformatf(
                 "only %0d cycles sampled, the gate pass was not among them", samples));
    quiet_pass();
    gate_summary(2);
    expect_exact_latency();
  endtask

endclass
