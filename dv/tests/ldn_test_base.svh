// Shared test helpers

class ldn_test_base;
  ldn_env env;
  ldn_ref_model model;

  localparam logic [19:0] TENANT_A = 20'h0_0011;
  localparam logic [19:0] TENANT_B = 20'h0_0022;
  localparam logic [15:0] ROUTE_A = 16'h0101;
  localparam logic [15:0] ROUTE_B = 16'h0202;
  localparam logic [3:0] METHOD_GET = 4'd1;
  localparam logic [3:0] METHOD_POST = 4'd2;
  localparam longint unsigned MS = 64'd1_000_000;
  localparam longint unsigned START_TS = 64'd100_000_000;

  // Template indices set up by the environment
  localparam int TEMPLATE_NONE = 0;
  localparam int TEMPLATE_DIGEST = 1;
  localparam int TEMPLATE_TENANT = 2;
  localparam int TEMPLATE_ROUTE = 3;
  localparam int TEMPLATE_ALL = 4;
  localparam int TEMPLATE_TENANT_ROUTE = 5;

  // TREADY and the stolen slots are held for exactly this many cycles after a gate beat
  localparam int GATE_HOLD = 4120;

  // TREADY at the port around beats that are surely gate beats (ts at or beyond now + 1 ms)
  bit gate_watching;
  logic [63:0] gate_now;
  int gate_beats;
  int gate_holds[$];
  longint accepted_at[logic [31:0]];
  longint gate_cycle;
  longint gate_accept_cycle;
  longint gate_release_cycle;
  int gate_run;
  bit gate_open;

  // Cycles a gate hold may run past GATE_HOLD, because commands that waited on it take their
  // slots and table access holds first, and a bit that lets a disable or a full queue lengthen it
  int gate_hold_slack;
  bit gate_bound_off;

  // Every run of TREADY low that begins in the cycle after a handshake, whatever the beat
  int hold_runs[$];
  int hold_run;
  bit hold_open;

  // Cycles of the later of AW and W and of BVALID for one watched register write
  logic [15:0] command_watched;
  longint command_aw_cycle;
  longint command_w_cycle;
  longint command_b_cycle;

  // AW and W handshakes since the watch began, to pair the watched AW with its W by order
  int command_aw_count;
  int command_aw_index;
  longint command_w_cycles[$];

  function new(ldn_env env);
    this.env   = env;
    this.model = env.model;
  endfunction

  // Follow every handshake from now on, with a hold counted after each certain gate beat
  task watch_gate();
    if (gate_watching) return;
    gate_watching = 1'b1;
    gate_now = env.sb.stream_now;
    gate_release_cycle = -1;
    fork
      forever begin
        @(posedge env.vif.clk);
        gate_cycle++;
        if (!env.vif.rst_n) begin
          gate_now  = '0;
          gate_open = 1'b0;
          hold_open = 1'b0;
          continue;
        end
        if (gate_open) check_gate_hold();
        if (hold_open) begin
          if (env.vif.s_req_tready) begin
            if (hold_run > 0) hold_runs.push_back(hold_run);
            hold_open = 1'b0;
          end else begin
            hold_run++;
          end
        end
        watch_command_port();
        if (env.vif.s_req_tvalid && env.vif.s_req_tready) begin
          request_t request;
          hold_open = 1'b1;
          hold_run  = 0;
          request = request_t'(env.vif.s_req_tdata);
          accepted_at[request.tag] = gate_cycle;
          if (request.ts >= gate_now && request.ts - gate_now >= GATE_NS) begin
            gate_beats++;
            gate_open = 1'b1;
            gate_run = 0;
            gate_accept_cycle = gate_cycle;
          end
          if (request.ts > gate_now) gate_now = request.ts;
        end
      end
    join_none
  endtask

  // Clear the record, then follow the next write of this register
  function void watch_command(input logic [15:0] addr);
    command_watched  = addr;
    command_aw_cycle = -1;
    command_w_cycle  = -1;
    command_b_cycle  = -1;
    command_aw_count = 0;
    command_aw_index = -1;
    command_w_cycles.delete();
  endfunction

  // Follow the watched write. The block pairs AW and W by their order, and W may come first,
  // so the watched AW takes the W handshake of the same rank.
  function void watch_command_port();
    if (command_b_cycle >= 0) return;
    if (env.vif.s_axil_awvalid && env.vif.s_axil_awready) begin
      command_aw_count++;
      if (command_aw_cycle < 0 && (env.vif.s_axil_awaddr & ~16'h3) == command_watched) begin
        command_aw_cycle = gate_cycle;
        command_aw_index = command_aw_count;
      end
    end
    if (env.vif.s_axil_wvalid && env.vif.s_axil_wready) command_w_cycles.push_back(gate_cycle);
    if (command_aw_index > 0 && command_w_cycle < 0 && command_w_cycles.size() >= command_aw_index)
      command_w_cycle = command_w_cycles[command_aw_index-1];
    if (command_aw_cycle >= 0 && command_w_cycle >= 0 && env.vif.s_axil_bvalid) begin
      command_b_cycle = gate_cycle;
    end
  endfunction

  function longint command_issued();
    return command_aw_cycle > command_w_cycle ? command_aw_cycle : command_w_cycle;
  endfunction

  // TREADY falls in the cycle after the gate beat and stays low for the whole hold
  function void check_gate_hold();
    if (!env.vif.s_req_tready) begin
      gate_run++;
      return;
    end
    gate_open = 1'b0;
    gate_release_cycle = gate_cycle;
    gate_holds.push_back(gate_run);
    env.sb.check(gate_run >= GATE_HOLD && (gate_bound_off || gate_run <= GATE_HOLD + gate_hold_slack),
                 $sformatf(
                 "TREADY held %0d cycles after the gate beat at %0d, expected %0d%s",
                 gate_run,
                 gate_now,
                 GATE_HOLD,
                 gate_bound_off ? " or more" : gate_hold_slack ? $sformatf(" to %0d", GATE_HOLD + gate_hold_slack) : ""
                 ));
  endfunction

  // Sum up the holds, expecting the given number of certain gate beats when it is not negative
  function void gate_summary(input int expected = -1);
    int low;
    int high;
    low  = 1 << 30;
    high = 0;
    foreach (gate_holds[i]) begin
      if (gate_holds[i] < low) low = gate_holds[i];
      if (gate_holds[i] > high) high = gate_holds[i];
    end
    env.figure($sformatf(
               "%0d certain gate beats, TREADY held %0d to %0d cycles after them",
               gate_beats,
               gate_holds.size() ? low : 0,
               high
               ));
    env.sb.check(!gate_open, "a gate hold was still open at the end");
    if (expected >= 0) begin
      env.sb.check(gate_beats == expected, $sformatf(
                   "%0d certain gate beats, test sent %0d", gate_beats, expected));
    end
  endfunction

  // Every decision left exactly DECISION_LATENCY cycles after its handshake
  function void expect_exact_latency();
    env.sb.check(env.sb.decisions != 0 && env.sb.latency_min == DECISION_LATENCY
                 && env.sb.latency_max == DECISION_LATENCY, $sformatf(
                 "decision latency %0d to %0d cycles over %0d decisions, expected %0d",
                 env.sb.latency_min,
                 env.sb.latency_max,
                 env.sb.decisions,
                 DECISION_LATENCY
                 ));
  endfunction

  // Wait until STATUS shows no time gate pass
  task wait_pass_end();
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      env.read(REG_STATUS, status);
      polls++;
      if (status[STATUS_GATE_PASS_BIT]) env.wait_cycles(50);
    end while (status[STATUS_GATE_PASS_BIT] && polls < 200);
    env.sb.check(!status[STATUS_GATE_PASS_BIT], "the time gate pass did not end");
  endtask

  // Drain, then stay idle for two passes, after which T_done has caught up with now
  task quiet_pass();
    logic [63:0] done;
    env.drain();
    env.wait_cycles(2 * GATE_HOLD + 200);
    env.read64(REG_TDONE_LO, done);
    env.wait_settled();
    env.sb.check(done == model.now, $sformatf(
                 "TDONE %0d after an idle spell of two passes, NOW %0d", done, model.now));
  endtask

  function logic [2:0] tiers_mask(input logic [2:0] wanted);
    return wanted & 3'((1 << env.num_tiers) - 1);
  endfunction

  // Bank, row and key tag of a key in one tier
  function void locate_key(input int tier, input int template_index, input logic [127:0] digest,
                           input logic [19:0] tenant, input logic [15:0] route,
                           input logic [3:0] method, output logic [2:0] bank,
                           output logic [12:0] row, output logic [47:0] key_tag);
    request_t request;
    logic [63:0] h;
    request = '0;
    request.digest = digest;
    request.tenant = tenant;
    request.route = route;
    request.method = method;
    h = tier_hash(model.tier_seed[tier], model.templates[template_index], request);
    model.tier_address(tier, h, bank, row, key_tag);
  endfunction

  // Bank and row of a key in one tier
  function void locate(input int tier, input int template_index, input logic [127:0] digest,
                       input logic [19:0] tenant, input logic [15:0] route,
                       input logic [3:0] method, output logic [2:0] bank, output logic [12:0] row);
    logic [47:0] key_tag;
    locate_key(tier, template_index, digest, tenant, route, method, bank, row, key_tag);
  endfunction

  // Digests that share one set of a tier under the digest template
  function void find_set_keys(input int tier, input int count, input logic [19:0] tenant,
                              input logic [15:0] route, input logic [3:0] method,
                              output logic [127:0] digests[$]);
    logic [127:0] buckets[int][$];
    logic [2:0] bank;
    logic [12:0] row;
    int set;
    for (int attempt = 0; attempt < 400000; attempt++) begin
      logic [127:0] digest;
      digest = env.random_digest();
      locate(tier, TEMPLATE_DIGEST, digest, tenant, route, method, bank, row);
      set = (int'(bank) << 13) | int'(row);
      buckets[set].push_back(digest);
      if (buckets[set].size() == count) begin
        digests = buckets[set];
        env.note($sformatf(
                 "%0d keys share bank %0d row %0d of tier %0d after %0d draws",
                 count,
                 bank,
                 row,
                 tier,
                 attempt + 1
                 ));
        return;
      end
    end
    $fatal(1, "no set with %0d keys found", count);
  endfunction

  // Distinct digests that land in one bank of every tier in the mask
  function void find_bank_keys(input logic [2:0] tiers, input int bank_wanted, input int count,
                               input logic [19:0] tenant, input logic [15:0] route,
                               input logic [3:0] method, output logic [127:0] digests[$]);
    logic [ 2:0] bank;
    logic [12:0] row;
    digests.delete();
    while (digests.size() < count) begin
      logic [127:0] digest;
      bit aimed;
      digest = env.random_digest();
      aimed  = 1'b1;
      for (int tier = 0; tier < 3 && aimed; tier++) begin
        if (!tiers[tier]) continue;
        locate(tier, TEMPLATE_DIGEST, digest, tenant, route, method, bank, row);
        aimed = int'(bank) == bank_wanted;
      end
      if (aimed) digests.push_back(digest);
    end
  endfunction

  function logic [63:0] window_start(input int policy, input logic [63:0] t);
    logic [19:0] label;
    logic [63:0] start;
    model.window_at(policy, t, label, start);
    return start;
  endfunction

  // Cycles that the beat with this tag waited with TVALID high
  task beat_wait(input logic [31:0] tag, output int waited);
    request_t request;
    waited = 0;
    forever begin
      @(posedge env.vif.clk);
      request = request_t'(env.vif.s_req_tdata);
      if (env.vif.s_req_tvalid && request.tag == tag) begin
        if (env.vif.s_req_tready) return;
        waited++;
      end
    end
  endtask

  // One key of one profile, sent back to back
  function void send_burst(input logic [127:0] digest, input logic [19:0] tenant,
                           input logic [15:0] route, input logic [3:0] method, input int count,
                           input logic [63:0] first_ts, input longint unsigned step,
                           input logic [15:0] cost = 16'd1);
    for (int i = 0; i < count; i++) begin
      env.send(digest, tenant, route, method, cost, first_ts + 64'(i) * step);
    end
  endfunction

  // Watch a read and a write that wait for the end of a reset. Presented early, from the rise of
  // rst_n, they must wait through the closed edges. Otherwise the test presents them in the
  // cycle after the last closed edge. Either way they must be accepted at the edge where the
  // ports open.
  task check_open_edge(input bit early);
    @(posedge env.vif.rst_n);
    for (int edge_number = 0; edge_number < OPEN_EDGE; edge_number++) begin
      @(posedge env.vif.clk);
      if (early) begin
        env.sb.check(env.vif.s_axil_arvalid && env.vif.s_axil_awvalid && env.vif.s_axil_wvalid,
                     $sformatf("read and write not presented at edge %0d after reset", edge_number
                     ));
        env.sb.check(
            !env.vif.s_axil_arready && !env.vif.s_axil_awready && !env.vif.s_axil_wready, $sformatf(
            "register access accepted at edge %0d after reset, while closed", edge_number));
      end else begin
        env.sb.check(!env.vif.s_axil_arvalid && !env.vif.s_axil_awvalid && !env.vif.s_axil_wvalid,
                     $sformatf("read or write presented before edge %0d after reset", OPEN_EDGE));
      end
    end

    // Check the handshakes at the opening edge
    @(posedge env.vif.clk);
    env.sb.check(env.vif.s_axil_arvalid && env.vif.s_axil_arready, $sformatf(
                 "read not accepted at edge %0d after reset, where the ports open", OPEN_EDGE));
    env.sb.check(
        env.vif.s_axil_awvalid && env.vif.s_axil_awready
                 && env.vif.s_axil_wvalid && env.vif.s_axil_wready,
        $sformatf("write not accepted at edge %0d after reset, where the ports open", OPEN_EDGE));
    env.note($sformatf("read and write accepted at edge %0d after reset", OPEN_EDGE));
  endtask

  function void expect_hits(input cover_e point, input string what);
    env.sb.check(model.hits[point] != 0, $sformatf("%s never happened (%s)", what, point.name()));
  endfunction

endclass
