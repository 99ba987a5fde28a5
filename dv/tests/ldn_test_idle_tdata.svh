// TREADY under moving TDATA with TVALID low

// TDATA while TVALID is low: one beat held still, or a new beat every cycle
class ldn_idle_beats extends ldn_idle_source;
  ldn_ref_model model;
  bit moving;
  logic [319:0] still;
  logic [CLS_KEY_W-1:0] keys[$];
  logic [127:0] digests[$];
  longint unsigned shown;
  longint unsigned past_gate;

  function new(ldn_ref_model model);
    this.model = model;
    moving = 1'b0;
    still = '0;
    shown = 0;
    past_gate = 0;
  endfunction

  // Mostly placed keys, with timestamps at, past and far past the gate limit of now
  virtual function logic [319:0] next();
    request_t request;
    logic [63:0] limit;
    int pick;
    if (!moving) return still;
    request = request_t'(super.next());
    limit   = model.now + GATE_NS;
    if ($urandom_range(3) != 0 && keys.size() != 0) begin
      logic [CLS_KEY_W-1:0] key;
      key = keys[$urandom_range(keys.size()-1)];
      request.tenant = key[19:0];
      request.route = key[35:20];
      request.method = key[39:36];
      if ($urandom_range(1) && digests.size() != 0) begin
        request.digest = digests[$urandom_range(digests.size()-1)];
      end
    end
    pick = $urandom_range(7);
    case (pick)
      0: request.ts = limit;
      1: request.ts = limit + 64'($urandom_range(1 << 30));
      2: request.ts = limit + ({$urandom, $urandom} >> $urandom_range(63));
      3: request.ts = '1;
      4: request.ts = limit - 64'd1;
      5: request.ts = model.now - 64'($urandom_range(5000));
      default: ;
    endcase
    shown++;
    if (request.ts >= limit && limit >= model.now) past_gate++;
    return 320'(request);
  endfunction
endclass

class ldn_test_idle_tdata extends ldn_test_tcam;

  localparam int IDLE_POLICY = 20;
  localparam int IDLE_STATUS_READS = 16;
  localparam int IDLE_CYCLES = 2 * GATE_HOLD + 200;
  localparam int FIRST_BEATS = 48;
  localparam int LATER_BEATS = 64;
  localparam longint unsigned FIRST_STEP = 64'd2_000;
  localparam longint unsigned LATER_STEP = 64'd1_500;

  ldn_idle_beats idle_beats;
  logic [31:0] idle_seeds[4 + 4 * MAX_TIERS];
  logic [127:0] idle_digests[4];
  logic [319:0] first_beats[$];
  logic [319:0] later_beats[$];

  // TREADY in every cycle since rst_n last rose, while recording
  bit tready_recording;
  bit tready_trace[$];
  longint trace_cycle;

  // Low cycles of TREADY in the idle stretch, outside and inside a command's window
  bit idle_checking;
  int idle_lows;
  longint idle_first_low;
  bit ready_before;
  bit bvalid_before;
  bit window_open;
  logic [15:0] window_command;
  int window_lows;
  int window_runs;
  longint window_first_low;
  longint window_last_low;
  longint window_aw;
  longint window_w;
  longint window_response;

  function new(ldn_env env);
    super.new(env);
  endfunction

  // Record TREADY and judge the idle cycles, sampled on the rising edge
  task watch_tready();
    fork
      forever begin
        @(posedge env.vif.clk);
        if (!env.vif.rst_n) begin
          trace_cycle = 0;
          if (tready_recording) tready_trace.delete();
          continue;
        end
        trace_cycle++;
        if (tready_recording) tready_trace.push_back(env.vif.s_req_tready);
        if (idle_checking) sample_idle();
      end
    join_none
  endtask

  function void sample_idle();
    logic ready;
    ready = env.vif.s_req_tready;
    if (window_open) begin
      if (env.vif.s_axil_awvalid && env.vif.s_axil_awready
          && (env.vif.s_axil_awaddr & ~16'h3) == window_command) begin
        window_aw = trace_cycle;
      end
      if (env.vif.s_axil_wvalid && env.vif.s_axil_wready) window_w = trace_cycle;
      if (env.vif.s_axil_bvalid && !bvalid_before) window_response = trace_cycle;
    end
    if (!ready && window_open) begin
      if (ready_before) window_runs++;
      if (window_lows == 0) window_first_low = trace_cycle;
      window_lows++;
      window_last_low = trace_cycle;
    end else if (!ready) begin
      if (idle_lows == 0) idle_first_low = trace_cycle;
      idle_lows++;
    end
    ready_before  = ready;
    bvalid_before = env.vif.s_axil_bvalid;
  endfunction

  // Follow one command, the last write that the caller makes before closing the window
  function void open_window(input logic [15:0] command);
    window_open = 1'b1;
    window_command = command;
    window_lows = 0;
    window_runs = 0;
    window_first_low = -1;
    window_last_low = -1;
    window_aw = -1;
    window_w = -1;
    window_response = -1;
  endfunction

  // A control request takes one cycle, a table command holds from its slot to its response
  task close_window(input string what, input bit table_access);
    longint issued;
    env.wait_cycles(2);
    window_open = 1'b0;
    issued = window_aw > window_w ? window_aw : window_w;
    env.note($sformatf(
             "%s: TREADY low in %0d cycles, from %0d to %0d cycles after the command, response at %0d",
             what,
             window_lows,
             window_first_low - issued,
             window_last_low - issued,
             window_response - issued
             ));
    env.sb.check(window_aw >= 0 && window_w >= 0 && window_response > issued, $sformatf(
                 "%s: command or its response not seen", what));
    if (table_access) begin
      env.sb.check(
          window_runs == 1 && window_first_low >= issued
          && (window_last_low == window_response || window_last_low == window_response - 1),
          $sformatf(
          "%s: TREADY low in %0d runs, cycles %0d to %0d, expected one run from the slot to the response at %0d (write at %0d)",
          what,
          window_runs,
          window_first_low,
          window_last_low,
          window_response,
          issued
          ));
    end else begin
      env.sb.check(
          window_lows == 1 && window_first_low >= issued && window_first_low <= window_response,
          $sformatf(
          "%s: TREADY low in %0d cycles from %0d, expected the one stolen slot between %0d and %0d",
          what,
          window_lows,
          window_first_low,
          issued,
          window_response
          ));
    end
  endtask

  // Draw what every round shares: seeds, keys and the real beats
  function void idle_draw();
    logic [63:0] t;
    foreach (idle_seeds[i]) idle_seeds[i] = $urandom;
    foreach (idle_digests[i]) idle_digests[i] = env.random_digest();
    idle_beats = new(model);
    idle_beats.keys = '{{METHOD_GET, ROUTE_A, TENANT_A}, {METHOD_POST, ROUTE_B, TENANT_B}};
    foreach (idle_digests[i]) idle_beats.digests.push_back(idle_digests[i]);
    idle_beats.still = env.make_request(idle_digests[0], TENANT_A, ROUTE_A, METHOD_GET, 16'd1,
                                        START_TS + 64'd3 * MS);
    env.req.idle_source = idle_beats;

    // First beats: a gate beat, then a key over its limit beside three others
    for (int i = 0; i < FIRST_BEATS; i++) begin
      int key;
      key = i % 2 == 0 ? 0 : 1 + $urandom_range(2);
      t   = START_TS + 64'(i) * FIRST_STEP;
      first_beats.push_back(idle_beat(key, 16'($urandom_range(1, 3)), t));
    end

    // Later beats: ahead of now, late and 1 ns below the gate limit, never a gate beat
    for (int i = 0; i < LATER_BEATS; i++) begin
      t = t + LATER_STEP;
      if (i % 9 == 4) t = t - 64'd4_000;
      if (i == LATER_BEATS - 1) t = START_TS + 64'(FIRST_BEATS - 1) * FIRST_STEP + MS - 64'd1;
      later_beats.push_back(idle_beat(i % 4, 16'($urandom_range(1, 3)), t));
    end
  endfunction

  function logic [319:0] idle_beat(input int key, input logic [15:0] cost, input logic [63:0] t);
    if (key == 3)
      return env.make_request(idle_digests[key], TENANT_B, ROUTE_B, METHOD_POST, cost, t);
    return env.make_request(idle_digests[key], TENANT_A, ROUTE_A, METHOD_GET, cost, t);
  endfunction

  // Policies of the three types on the first profile, a cost-based one on the second
  task idle_setup();
    env.bring_up();
    for (int word = 0; word < 4 + 4 * env.num_tiers; word++) begin
      env.write(word < 4 ? REG_CLS_SEED + 16'(4 * word) : REG_TIER_SEED + 16'(4 * (word - 4)),
                idle_seeds[word]);
    end
    env.program_policy(IDLE_POLICY, 24, 16, MS, ACTION_DENY);
    env.program_policy(IDLE_POLICY + 1, 50, 40, 64'd2_500_000, ACTION_ALLOW, 1'b0, RESP_OKAY,
                       POLICY_TOKEN, 30);
    env.program_policy(IDLE_POLICY + 2, 100, 90, 10 * MS, ACTION_ALLOW, 1'b1, RESP_OKAY,
                       POLICY_GCRA, 40);
    env.program_policy(IDLE_POLICY + 3, 1000, 800, MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, idle_profile_a());
    env.place_profile(TENANT_B, ROUTE_B, METHOD_POST, env.make_profile(
                      3'b001, IDLE_POLICY + 3, TEMPLATE_DIGEST, 0, 0, 0, 0, 1'b0));
    env.enable(1'b1);
  endtask

  function profile_t idle_profile_a();
    return env.make_profile(
        tiers_mask(
            3'b111
        ),
        IDLE_POLICY,
        TEMPLATE_DIGEST,
        IDLE_POLICY + 1,
        TEMPLATE_ALL,
        IDLE_POLICY + 2,
        TEMPLATE_TENANT_ROUTE
    );
  endfunction

  // T_done caught up with now, no pass pending, no beat taken
  task expect_no_gate(input string what, input longint accepted);
    logic [63:0] now;
    logic [63:0] done;
    logic [31:0] status;
    env.read64(REG_NOW_LO, now);
    env.read64(REG_TDONE_LO, done);
    env.read(REG_STATUS, status);
    env.wait_settled();
    env.sb.check(
        now == model.now && done == model.now && !status[STATUS_GATE_PASS_BIT]
                 && env.sb.total_accepts == accepted,
        $sformatf(
        "%s: NOW %0d, TDONE %0d, STATUS %b and %0d beats taken, expected NOW and TDONE %0d, no pass and no beat",
        what,
        now,
        done,
        status[1:0],
        env.sb.total_accepts - accepted,
        model.now
        ));
  endtask

  // One round from reset: beats, the idle stretch with its commands, beats again
  task idle_round(input bit moving, output bit trace[$]);
    request_t first;
    longint accepted;
    longint gap;
    logic [31:0] status;
    int waited;
    string kind;
    kind = moving ? "moving" : "still";
    env.note($sformatf("round with TDATA %s while TVALID is low", kind));
    idle_beats.moving = moving;
    tready_recording  = 1'b1;
    idle_setup();
    foreach (first_beats[i]) env.req.push(first_beats[i]);
    env.drain();

    // Stay idle for two passes, reading STATUS on the way
    env.note($sformatf("idle stretch of %0d cycles, TDATA %s", IDLE_CYCLES, kind));
    accepted = env.sb.total_accepts;
    idle_lows = 0;
    ready_before = env.vif.s_req_tready;
    bvalid_before = env.vif.s_axil_bvalid;
    idle_checking = 1'b1;
    for (int i = 0; i < IDLE_STATUS_READS; i++) begin
      env.wait_cycles(IDLE_CYCLES / IDLE_STATUS_READS);
      env.read(REG_STATUS, status);
      env.sb.check(!status[STATUS_GATE_PASS_BIT], $sformatf(
                   "STATUS shows a gate pass in the idle stretch (read %0d)", i));
    end
    expect_no_gate("after the idle stretch", accepted);

    // Commands in the idle stretch, each in a window of its own
    env.note("commands in the idle stretch");
    open_window(REG_CTR_CMD);
    env.counter_request(idle_digests[0], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    close_window("counter read", 1'b0);
    if (model.stats_present) begin
      open_window(REG_STAT_CMD);
      env.stats_request(IDLE_POLICY, 1'b0);
      close_window("statistics read", 1'b0);
    end
    open_window(REG_POL_CMD);
    env.policy_read(IDLE_POLICY);
    close_window("policy read", 1'b1);
    open_window(REG_POL_CMD);
    env.program_policy(IDLE_POLICY + 3, 1000, 800, MS);
    close_window("policy write", 1'b1);
    open_window(REG_CLS_CMD);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, idle_profile_a());
    close_window("classification write", 1'b1);
    open_window(REG_CLS_CMD);
    env.write_tcam_entry(200, '0, '0, env.make_profile(3'b001, IDLE_POLICY + 3, TEMPLATE_DIGEST),
                         1'b0);
    close_window("TCAM write", 1'b1);
    env.wait_settled();
    idle_checking = 1'b0;
    env.sb.check(idle_lows == 0, $sformatf(
                 "TDATA %s: TREADY low in %0d idle cycles with no command open, first at cycle %0d after reset",
                 kind,
                 idle_lows,
                 idle_first_low
                 ));
    expect_no_gate("after the commands", accepted);

    // Beats again: the first is taken at once and the rest back to back
    first = request_t'(later_beats[0]);
    fork
      beat_wait(first.tag, waited);
      begin
        foreach (later_beats[i]) env.req.push(later_beats[i]);
        env.drain();
      end
    join
    env.sb.check(waited == 0, $sformatf("first beat after the idle stretch held %0d cycles", waited
                 ));
    for (int i = 1; i < later_beats.size(); i++) begin
      request_t earlier;
      request_t later;
      earlier = request_t'(later_beats[i-1]);
      later = request_t'(later_beats[i]);
      gap = accept_gap(earlier.tag, later.tag);
      env.sb.check(gap == 1, $sformatf(
                   "beat %0d after the idle stretch taken %0d cycles after the one before", i, gap
                   ));
    end
    foreach (idle_digests[key]) begin
      if (key == 3) env.counter_request(idle_digests[key], TENANT_B, ROUTE_B, METHOD_POST, 1'b0);
      else env.counter_request(idle_digests[key], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    end
    tready_recording = 1'b0;
    trace = tready_trace;

    env.check_events();
    env.check_time();
    if (model.stats_present) begin
      for (int policy = IDLE_POLICY; policy <= IDLE_POLICY + 3; policy++) begin
        env.stats_balance(policy);
      end
    end
  endtask

  // TREADY follows only the holds, whatever TDATA shows while TVALID is low
  task test_tready_idle_tdata();
    bit still[$];
    bit moving[$];
    int first_difference;
    int lows;
    watch_gate();
    watch_tready();
    env.axil.max_delay = 0;
    idle_draw();
    idle_round(1'b0, still);
    idle_round(1'b1, moving);

    // Compare the two rounds cycle by cycle from the rise of rst_n
    first_difference = -1;
    lows = 0;
    for (int i = 0; i < still.size() && i < moving.size(); i++) begin
      if (!still[i]) lows++;
      if (first_difference < 0 && still[i] != moving[i]) first_difference = i;
    end
    env.figure($sformatf(
               "TREADY traces of %0d and %0d cycles, %0d low, TDATA moved %0d times, %0d at or past the gate limit",
               still.size(),
               moving.size(),
               lows,
               idle_beats.shown,
               idle_beats.past_gate
               ));
    env.sb.check(still.size() == moving.size() && first_difference < 0, $sformatf(
                 "TREADY with moving TDATA differs from the round with still TDATA: %0d and %0d cycles, first difference at cycle %0d after reset",
                 still.size(),
                 moving.size(),
                 first_difference
                 ));
    env.sb.check(
        idle_beats.past_gate > IDLE_CYCLES / 2, $sformatf(
        "only %0d cycles showed a timestamp at or past the gate limit", idle_beats.past_gate));
    gate_summary(2);
    expect_exact_latency();
    expect_hits(COVER_LATE, "late beat after the idle stretch");
  endtask

endclass
