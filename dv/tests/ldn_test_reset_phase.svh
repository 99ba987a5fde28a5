// Reset in every phase of a transfer

typedef enum int {
  HANDSHAKE_REQ,
  HANDSHAKE_DEC,
  HANDSHAKE_AXIL_AW,
  HANDSHAKE_AXIL_W,
  HANDSHAKE_AXIL_B,
  HANDSHAKE_AXIL_AR,
  HANDSHAKE_AXIL_R,
  HANDSHAKE_HOST_AW,
  HANDSHAKE_HOST_W,
  HANDSHAKE_HOST_B,
  HANDSHAKE_KINDS
} port_handshake_e;

class ldn_test_reset_phase extends ldn_test_idle_tdata;

  // Requests run again after every reset, all below 1 ms so that none is a gate beat
  localparam int RERUN_REQUESTS = 300;
  localparam logic [63:0] RERUN_TS = 64'd200_000;
  localparam longint unsigned RERUN_STEP = 64'd700;
  localparam logic [63:0] CAPACITY_TS = 64'd450_000;
  localparam logic [63:0] TRAFFIC_TS = 64'd500_000;
  localparam logic [47:0] RERUN_RING = 48'h0000_5150_0000;
  localparam logic [47:0] SMALL_RING = 48'h0000_5160_0000;
  localparam int BURST_POLICY = 4;

  localparam int PHASE_OPEN = 0;
  localparam int PHASE_CLOSED = 1;
  localparam int PHASE_QUIET = 2;

  // Port monitor state
  bit monitor_on;
  bit monitor_low;
  int monitor_phase;
  int monitor_high;
  longint handshakes[HANDSHAKE_KINDS];
  longint snapshot[HANDSHAKE_KINDS];
  longint before_edge[HANDSHAKE_KINDS];
  bit edge_seen[HANDSHAKE_KINDS];
  bit edge_dec_held;
  bit edge_req_refused;
  bit edge_irq;
  bit edge_wlast;
  logic [31:0] first_new_tag;
  int resets_seen;
  int resets_judged;
  int reset_length;
  int closed_edges;
  int quiet_edges;
  int quiet_edges_min;
  int quiet_aw;
  int quiet_w;
  int quiet_b;
  int quiet_ar;
  int quiet_r;
  int port_faults;
  longint closed_total;

  // Phases that the reset edges met, by name
  int phases[string];

  // Decisions of the rerun, with the tag cleared, and the first rerun after power-up
  bit capturing;
  logic [127:0] captured[$];
  logic [127:0] reference[$];
  longint rerun_holds;
  longint reference_holds;
  logic [127:0] rerun_keys[8];
  int rerun_order[RERUN_REQUESTS];
  int capacity_first;

  function new(ldn_env env);
    super.new(env);
    quiet_edges_min = 1 << 30;
    capacity_first  = -1;
  endfunction

  function bit handshake_due(input port_handshake_e kind);
    case (kind)
      HANDSHAKE_REQ: return env.vif.s_req_tvalid && env.vif.s_req_tready;
      HANDSHAKE_DEC: return env.vif.m_dec_tvalid && env.vif.m_dec_tready;
      HANDSHAKE_AXIL_AW: return env.vif.s_axil_awvalid && env.vif.s_axil_awready;
      HANDSHAKE_AXIL_W: return env.vif.s_axil_wvalid && env.vif.s_axil_wready;
      HANDSHAKE_AXIL_B: return env.vif.s_axil_bvalid && env.vif.s_axil_bready;
      HANDSHAKE_AXIL_AR: return env.vif.s_axil_arvalid && env.vif.s_axil_arready;
      HANDSHAKE_AXIL_R: return env.vif.s_axil_rvalid && env.vif.s_axil_rready;
      HANDSHAKE_HOST_AW: return env.vif.m_axi_awvalid && env.vif.m_axi_awready;
      HANDSHAKE_HOST_W: return env.vif.m_axi_wvalid && env.vif.m_axi_wready;
      HANDSHAKE_HOST_B: return env.vif.m_axi_bvalid && env.vif.m_axi_bready;
      default: return 1'b0;
    endcase
  endfunction

  // Handshakes of a kind since the snapshot and before the last reset edge
  function longint taken_before_edge(input port_handshake_e kind);
    return before_edge[kind] - snapshot[kind];
  endfunction

  function void take_snapshot();
    foreach (snapshot[kind]) snapshot[kind] = handshakes[kind];
  endfunction

  function void port_fault(input string message);
    port_faults++;
    if (port_faults <= 10) env.sb.check(1'b0, message);
  endfunction

  // Follow every edge from now on
  task watch_ports();
    if (monitor_on) return;
    monitor_on = 1'b1;
    fork
      forever begin
        @(posedge env.vif.clk);
        sample_ports();
      end
    join_none
  endtask

  function void sample_ports();
    if (!env.vif.rst_n) begin
      if (!monitor_low) note_reset_edge();
      else check_closed_ports("while rst_n is low");
      monitor_low  = 1'b1;
      monitor_high = 0;
      return;
    end
    monitor_low = 1'b0;

    // Closed up to the opening edge, then quiet until the test has seen the pass end
    if (monitor_phase == PHASE_CLOSED) begin
      if (monitor_high < OPEN_EDGE) begin
        check_closed_ports($sformatf("at edge %0d after the rise of rst_n", monitor_high));
        monitor_high++;
        return;
      end
      monitor_phase = PHASE_QUIET;
      quiet_aw = 0;
      quiet_w = 0;
      quiet_b = 0;
      quiet_ar = 0;
      quiet_r = 0;
    end
    if (monitor_phase == PHASE_QUIET) check_quiet_ports();
    check_stale_decision();
    foreach (handshakes[kind]) begin
      if (handshake_due(port_handshake_e'(kind))) handshakes[kind]++;
    end
    if (capturing) begin
      if (env.vif.s_req_tvalid && !env.vif.s_req_tready) rerun_holds++;
      if (env.vif.m_dec_tvalid && env.vif.m_dec_tready) begin
        captured.push_back({env.vif.m_dec_tdata[127:32], 32'd0});
      end
    end
  endfunction

  // The outputs still show the state before this edge, and nothing at it counts
  function void note_reset_edge();
    resets_seen++;
    foreach (edge_seen[kind]) begin
      edge_seen[kind]   = handshake_due(port_handshake_e'(kind));
      before_edge[kind] = handshakes[kind];
    end
    edge_dec_held = env.vif.m_dec_tvalid && !env.vif.m_dec_tready;
    edge_req_refused = env.vif.s_req_tvalid && !env.vif.s_req_tready;
    edge_irq = env.vif.irq;
    edge_wlast = env.vif.m_axi_wlast;
    first_new_tag = env.next_tag;
    monitor_phase = PHASE_CLOSED;
    closed_edges = 0;
    quiet_edges = 0;
  endfunction

  function void check_closed_ports(input string where);
    closed_edges++;
    closed_total++;
    if (env.vif.s_req_tready || env.vif.s_axil_awready || env.vif.s_axil_wready
        || env.vif.s_axil_arready || env.vif.m_axi_bready || env.vif.m_dec_tvalid
        || env.vif.s_axil_bvalid || env.vif.s_axil_rvalid || env.vif.m_axi_awvalid
        || env.vif.m_axi_wvalid || env.vif.irq) begin
      port_fault($sformatf(
                 "port open %s after a reset edge: tready %b awready %b wready %b arready %b bready %b, valid dec %b b %b r %b aw %b w %b, irq %b",
                 where,
                 env.vif.s_req_tready,
                 env.vif.s_axil_awready,
                 env.vif.s_axil_wready,
                 env.vif.s_axil_arready,
                 env.vif.m_axi_bready,
                 env.vif.m_dec_tvalid,
                 env.vif.s_axil_bvalid,
                 env.vif.s_axil_rvalid,
                 env.vif.m_axi_awvalid,
                 env.vif.m_axi_wvalid,
                 env.vif.irq
                 ));
    end
  endfunction

  // Until the pass has ended only the test's own register accesses are answered
  function void check_quiet_ports();
    int pairs;
    quiet_edges++;
    pairs = quiet_aw < quiet_w ? quiet_aw : quiet_w;
    if (env.vif.s_axil_bvalid && pairs <= quiet_b) begin
      port_fault($sformatf(
                 "write response %0d cycles after the ports opened, with %0d writes made since",
                 quiet_edges - 1,
                 pairs
                 ));
    end
    if (env.vif.s_axil_rvalid && quiet_ar <= quiet_r) begin
      port_fault($sformatf(
                 "read response %0d cycles after the ports opened, with %0d reads made since",
                 quiet_edges - 1,
                 quiet_ar
                 ));
    end
    if (env.vif.m_dec_tvalid || env.vif.m_axi_awvalid || env.vif.m_axi_wvalid || env.vif.irq
        || env.vif.s_req_tready) begin
      port_fault($sformatf(
                 "%0d cycles after the ports opened, before init_done was read: dec %b aw %b w %b irq %b tready %b",
                 quiet_edges - 1,
                 env.vif.m_dec_tvalid,
                 env.vif.m_axi_awvalid,
                 env.vif.m_axi_wvalid,
                 env.vif.irq,
                 env.vif.s_req_tready
                 ));
    end
    quiet_aw += handshake_due(HANDSHAKE_AXIL_AW);
    quiet_w += handshake_due(HANDSHAKE_AXIL_W);
    quiet_b += handshake_due(HANDSHAKE_AXIL_B);
    quiet_ar += handshake_due(HANDSHAKE_AXIL_AR);
    quiet_r += handshake_due(HANDSHAKE_AXIL_R);
  endfunction

  // No decision of a request from before the last reset edge
  function void check_stale_decision();
    decision_t decision;
    decision = decision_t'(env.vif.m_dec_tdata);
    if (env.vif.m_dec_tvalid && decision.tag < first_new_tag) begin
      port_fault($sformatf(
                 "decision of tag %h shown after the reset, tags from %h on are new",
                 decision.tag,
                 first_new_tag
                 ));
    end
  endfunction

  // Pull rst_n low so that the next edge is the first to sample it, and hold it for length
  // edges. The accesses that the register driver holds are presented as it rises.
  task pull_reset(input int length);
    reset_length  = length;
    env.vif.rst_n = 1'b0;
    env.req.flush();
    repeat (length) @(posedge env.vif.clk);
    @(negedge env.vif.clk);
    env.vif.rst_n = 1'b1;
    env.axil.drive(1'b1);
  endtask

  // Pull the reset so that its first edge comes offset edges after the next handshake of a kind.
  // The ports are looked at after the drivers have moved for the coming edge.
  task reset_at(input port_handshake_e kind, input int offset, input int length);
    bit found;
    int waited;
    found  = 1'b0;
    waited = 0;
    while (!found && waited < 20000) begin
      @(negedge env.vif.clk);
      #200ps;
      found = handshake_due(kind);
      waited++;
    end
    env.sb.check(found, $sformatf("no %s handshake within %0d cycles", kind.name(), waited));
    if (offset != 0) begin
      repeat (offset) @(negedge env.vif.clk);
      #200ps;
    end
    pull_reset(length);
  endtask

  // Present a read and a write from the rise of rst_n, which must wait for the opening edge
  task present_early();
    logic [31:0] value;
    @(negedge env.vif.rst_n);
    repeat (2) @(posedge env.vif.clk);
    fork
      env.read(REG_VERSION, value);
      env.write(REG_POL_SOFT, 32'd9);
    join_none
    check_open_edge(1'b1);
  endtask

  function void count_phase(input string name);
    if (phases.exists(name)) phases[name]++;
    else phases[name] = 1;
    env.note($sformatf("reset edge met: %s", name));
  endfunction

  function void expect_phases(input string names[$]);
    foreach (phases[name]) env.figure($sformatf("%0d resets met: %s", phases[name], name));
    foreach (names[i]) begin
      env.sb.check(phases.exists(names[i]), $sformatf("no reset edge met: %s", names[i]));
    end
    env.figure($sformatf(
               "%0d resets judged, %0d closed edges checked, at least %0d quiet cycles after each",
               resets_judged,
               closed_total,
               quiet_edges_min
               ));
    env.sb.check(port_faults == 0, $sformatf("%0d port faults around resets", port_faults));
  endfunction

  // Wait for the pass, then check what the monitor saw of the reset
  task wait_init_quiet(input bit judged = 1'b1);
    env.wait_init();
    monitor_phase = PHASE_OPEN;
    if (!judged) return;
    resets_judged++;
    if (quiet_edges < quiet_edges_min) quiet_edges_min = quiet_edges;
    env.sb.check(resets_seen == resets_judged + 1, $sformatf(
                 "%0d reset edges seen, the test pulled %0d resets", resets_seen - 1, resets_judged
                 ));
    env.sb.check(closed_edges == reset_length - 1 + OPEN_EDGE, $sformatf(
                 "%0d closed edges checked after a reset of %0d edges, expected %0d",
                 closed_edges,
                 reset_length,
                 reset_length - 1 + OPEN_EDGE
                 ));
    env.sb.check(quiet_edges > 0, "no cycle checked between the opening edge and init_done");
  endtask

  // Software set-up, the same after power-up and after every reset
  task configure();
    env.setup_ingress();
    if (model.events_present) env.setup_ring(RERUN_RING, 256, 1'b1);
    env.write(REG_IRQ_ENABLE, 32'h3);
    env.program_policy(1, 30, 24, MS);
    env.program_policy(2, 200, 150, 2 * MS);
    env.program_policy(3, 250, 200, 5 * MS);
    env.program_policy(BURST_POLICY, 1, 1, MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(
                      tiers_mask(3'b111), 1, TEMPLATE_DIGEST, 2, TEMPLATE_TENANT, 3, TEMPLATE_ROUTE
                      ));
    env.place_profile(TENANT_B, ROUTE_B, METHOD_POST, env.make_profile(
                      3'b001, BURST_POLICY, TEMPLATE_DIGEST));
    env.enable(1'b1);
  endtask

  // The same requests at full rate, whose decisions must equal those after power-up
  task rerun(input string what);
    int count[3];
    env.req.gap_percent   = 0;
    env.dec.ready_percent = 100;
    captured.delete();
    rerun_holds = 0;
    capturing   = 1'b1;
    for (int i = 0; i < RERUN_REQUESTS; i++) begin
      env.send(rerun_keys[rerun_order[i]], TENANT_A, ROUTE_A, METHOD_GET, 16'd1,
               RERUN_TS + 64'(i) * RERUN_STEP);
    end
    env.drain();
    capturing = 1'b0;
    env.check_events();
    if (reference.size() == 0) begin
      reference = captured;
      reference_holds = rerun_holds;
      count = '{0, 0, 0};
      foreach (reference[i]) begin
        decision_t decision;
        decision = decision_t'(reference[i]);
        if (decision.verdict <= VERDICT_DENY) count[decision.verdict]++;
      end
      env.figure($sformatf(
                 "rerun after power-up: %0d allowed, %0d marked, %0d denied, TREADY low %0d cycles",
                 count[0],
                 count[1],
                 count[2],
                 reference_holds
                 ));
      env.sb.check(
          reference.size() == RERUN_REQUESTS && count[0] != 0 && count[1] != 0 && count[2] != 0,
          "rerun after power-up lacks a verdict");
      return;
    end
    env.sb.check(
        captured.size() == reference.size(), $sformatf(
        "rerun %s: %0d decisions, %0d after power-up", what, captured.size(), reference.size()));
    foreach (captured[i]) begin
      if (i < reference.size() && captured[i] != reference[i]) begin
        env.sb.check(1'b0, $sformatf(
                     "rerun %s: decision %0d is %s, after power-up %s",
                     what,
                     i,
                     env.sb.decision_text(
                         captured[i]
                     ),
                     env.sb.decision_text(
                         reference[i]
                     )
                     ));
        break;
      end
    end
    env.sb.check(
        rerun_holds == reference_holds, $sformatf(
        "rerun %s: TREADY low %0d cycles, %0d after power-up", what, rerun_holds, reference_holds));
  endtask

  // Power-up, set-up and the first rerun
  task power_up();
    foreach (rerun_keys[i]) rerun_keys[i] = env.random_digest();
    foreach (rerun_order[i]) rerun_order[i] = $urandom_range(7);
    watch_ports();
    env.reset(4);
    wait_init_quiet(1'b0);
    configure();
    rerun("after power-up");
  endtask

  // After a reset: the pass, a read of one register, the set-up and the rerun
  task start_again(input string what, input logic [15:0] addr = REG_CTRL);
    logic [31:0] value;
    env.req.gap_percent = 0;
    env.dec.ready_percent = 100;
    env.axil.ready_percent = 100;
    wait_init_quiet();
    env.read(addr, value);
    if (addr == REG_CTRL) begin
      env.sb.check(!value[CTRL_ENABLE_BIT], "CTRL.enable set after reset");
    end
    configure();
    rerun(what);
  endtask

  // Write with AW and W gap cycles apart, reset at a chosen edge
  task register_write_round(input bit aw_first, input int gap, input bit at_response,
                            input int offset);
    logic [15:0] addr;
    logic [31:0] data;
    logic [1:0] resp;
    bit completed;
    bit done;
    bit early;
    int length;
    string order;
    string phase;
    port_handshake_e first;
    port_handshake_e second;
    case ($urandom_range(
        2
    ))
      0: begin
        addr = REG_CTRL;
        data = 32'd0;
      end
      1: begin
        addr = REG_IRQ_ENABLE;
        data = 32'd2;
      end
      default: begin
        addr = REG_POL_LIMIT;
        data = 32'($urandom_range(1, 1 << 20));
      end
    endcase
    first  = aw_first ? HANDSHAKE_AXIL_AW : HANDSHAKE_AXIL_W;
    second = aw_first ? HANDSHAKE_AXIL_W : HANDSHAKE_AXIL_AW;
    order  = aw_first ? "AW before W" : "W before AW";
    length = $urandom_range(RESET_MIN_EDGES, 6);
    early  = offset % 3 == 1;
    env.note($sformatf(
             "write %h, %s by %0d cycles, reset %s%0d edges, %0d edges long%s",
             addr,
             order,
             gap,
             at_response ? "at the response after " : "after the first handshake by ",
             offset,
             length,
             early ? ", early accesses" : ""
             ));

    // Start the write and pull the reset
    env.axil.ready_percent = 40;
    take_snapshot();
    done = 1'b0;
    fork
      begin
        env.axil.write_timed(addr, data, aw_first ? 0 : gap, aw_first ? gap : 0, resp, completed);
        done = 1'b1;
      end
    join_none
    fork
      if (at_response) reset_at(HANDSHAKE_AXIL_B, 0, length);
      else reset_at(first, offset, length);
      if (early) present_early();
    join
    wait (done);

    // Name the phase that the reset edge met
    if (edge_seen[first]) phase = "first at the edge";
    else if (taken_before_edge(first) == 0) phase = "before the write";
    else if (edge_seen[second]) phase = "second at the edge";
    else if (taken_before_edge(second) == 0) phase = "only the first taken";
    else if (edge_seen[HANDSHAKE_AXIL_B]) phase = "response at the edge";
    else if (taken_before_edge(HANDSHAKE_AXIL_B) == 0) phase = "response owed";
    else phase = "after the response";
    count_phase({order, ", ", phase});
    env.sb.check(completed == (taken_before_edge(HANDSHAKE_AXIL_B) != 0), $sformatf(
                 "write %s with its response %s the reset edge",
                 completed ? "completed" : "abandoned",
                 taken_before_edge(
                     HANDSHAKE_AXIL_B
                 ) != 0 ? "before" : "not before"
                 ));
    if (completed) env.sb.check(resp == RESP_OKAY, $sformatf("write %h: resp %0d", addr, resp));

    start_again({order, ", ", phase}, addr);
  endtask

  task test_reset_register_write();
    int gap;
    int offsets[$];
    power_up();
    gap = $urandom_range(2, 3);
    for (int offset = 0; offset <= gap + 3; offset++) offsets.push_back(offset);
    offsets = {offsets, gap + 8, gap + 16, gap + 30};
    for (int order = 0; order < 2; order++) begin
      foreach (offsets[i]) register_write_round(order == 0, gap, 1'b0, offsets[i]);
      register_write_round(order == 0, gap, 1'b1, 0);
    end
    expect_phases({
                  "AW before W, first at the edge",
                  "AW before W, only the first taken",
                  "AW before W, second at the edge",
                  "AW before W, response owed",
                  "AW before W, response at the edge",
                  "AW before W, after the response",
                  "W before AW, first at the edge",
                  "W before AW, only the first taken",
                  "W before AW, second at the edge",
                  "W before AW, response owed",
                  "W before AW, response at the edge",
                  "W before AW, after the response"
                  });
  endtask

  // Two reads, reset at a chosen edge of the first
  task register_read_round(input bit at_response, input int offset, input int ready_percent);
    logic [15:0] addrs[6];
    logic [31:0] value[2];
    logic [1:0] resp[2];
    bit completed[2];
    bit done[2];
    int length;
    string phase;
    addrs  = '{REG_ID, REG_VERSION, REG_CONFIG, REG_CTRL, REG_STATUS, REG_NOW_LO};
    length = $urandom_range(RESET_MIN_EDGES, 6);
    env.note($sformatf(
             "two reads, rready %0d%%, reset %s%0d edges, %0d edges long",
             ready_percent,
             at_response ? "at the first response after " : "after the first AR by ",
             offset,
             length
             ));
    env.axil.ready_percent = ready_percent;
    take_snapshot();
    done = '{1'b0, 1'b0};
    for (int i = 0; i < 2; i++) begin
      fork
        automatic int index = i;
        automatic logic [15:0] addr = addrs[$urandom_range(5)];
        begin
          env.axil.read(addr, value[index], resp[index], completed[index]);
          done[index] = 1'b1;
        end
      join_none
    end
    fork
      if (at_response) reset_at(HANDSHAKE_AXIL_R, 0, length);
      else reset_at(HANDSHAKE_AXIL_AR, offset, length);
      if (offset % 3 == 2) present_early();
    join
    wait (done[0] && done[1]);

    if (edge_seen[HANDSHAKE_AXIL_AR] && taken_before_edge(HANDSHAKE_AXIL_AR) == 0) begin
      phase = "AR at the edge";
    end else if (taken_before_edge(HANDSHAKE_AXIL_AR) == 0) begin
      phase = "before the read";
    end else if (edge_seen[HANDSHAKE_AXIL_R] && taken_before_edge(HANDSHAKE_AXIL_R) == 0) begin
      phase = "response at the edge";
    end else if (taken_before_edge(HANDSHAKE_AXIL_R) == 0) begin
      phase = "response owed";
    end else begin
      phase = "after the response";
    end
    count_phase(phase);
    for (int i = 0; i < 2; i++) begin
      env.sb.check(completed[i] == (taken_before_edge(HANDSHAKE_AXIL_R) > i), $sformatf(
                   "read %0d %s, %0d responses before the reset edge",
                   i,
                   completed[i] ? "completed" : "abandoned",
                   taken_before_edge(
                       HANDSHAKE_AXIL_R
                   )
                   ));
    end
    start_again(phase, addrs[$urandom_range(5)]);
  endtask

  task test_reset_register_read();
    power_up();
    for (int round = 0; round < 2; round++) begin
      for (int offset = 0; offset <= 6; offset++) begin
        register_read_round(1'b0, offset, round == 0 ? 30 : 100);
      end
      register_read_round(1'b1, 0, round == 0 ? 30 : 100);
    end
    expect_phases({"AR at the edge", "response owed", "response at the edge", "after the response"
                  });
  endtask

  // A stream at full rate, reset a chosen number of edges after its first beat
  task test_reset_request_stream();
    int offsets[$];
    power_up();
    offsets = {0, 1, 2, 20, 39, 40, 41, 42, 100, 300};
    repeat (2) offsets.push_back($urandom_range(43, 900));
    foreach (offsets[round]) begin
      int length;
      string phase;
      length = $urandom_range(RESET_MIN_EDGES, 6);
      env.note($sformatf(
               "stream at full rate, reset %0d edges after its first beat, %0d edges long",
               offsets[round],
               length
               ));
      for (int i = 0; i < 1500; i++) begin
        env.send(i % 3 == 0 ? env.random_digest() : rerun_keys[$urandom_range(7)], TENANT_A,
                 ROUTE_A, METHOD_GET, 16'd1, TRAFFIC_TS + 64'(i) * 150);
      end
      take_snapshot();
      reset_at(HANDSHAKE_REQ, offsets[round], length);
      if (!edge_seen[HANDSHAKE_REQ]) phase = "no beat at the edge";
      else if (edge_seen[HANDSHAKE_DEC]) phase = "beat and decision at the edge";
      else if (taken_before_edge(HANDSHAKE_DEC) == 0) phase = "beat at the edge, none decided";
      else phase = "beat at the edge, decision waiting";
      count_phase(phase);
      start_again(phase);
    end
    expect_phases({"beat and decision at the edge", "beat at the edge, none decided"});
  endtask

  // Requests held back by the sink, measured after power-up and after every reset
  task measure_capacity(input string what);
    longint start_count;
    int accepted;
    env.dec.ready_percent = 0;
    start_count = env.sb.total_accepts;
    for (int i = 0; i < 100; i++) begin
      env.send(rerun_keys[i%8], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, CAPACITY_TS + 64'(i) * 300);
    end
    env.wait_cycles(400);
    accepted = int'(env.sb.total_accepts - start_count);
    env.dec.ready_percent = 100;
    env.drain();
    if (capacity_first < 0) begin
      capacity_first = accepted;
      env.figure($sformatf("%0d requests accepted with the sink stopped after power-up", accepted));
      env.sb.check(accepted == DECISION_QUEUE_DEPTH, $sformatf(
                   "%0d requests accepted with the sink stopped, the decision queue holds %0d",
                   accepted,
                   DECISION_QUEUE_DEPTH
                   ));
      return;
    end
    env.sb.check(accepted == capacity_first, $sformatf(
                 "%s: %0d requests accepted with the sink stopped, %0d after power-up",
                 what,
                 accepted,
                 capacity_first
                 ));
  endtask

  // Decisions held by m_dec_tready low, reset while one is shown
  task test_reset_decision_held();
    int holds[$];
    power_up();
    measure_capacity("after power-up");
    holds = {0, 1, 2, 5, 17, 40, 100};
    holds.push_back($urandom_range(3, 120));
    foreach (holds[round]) begin
      for (int taken = 0; taken < 2; taken++) begin
        int length;
        string phase;
        length = $urandom_range(RESET_MIN_EDGES, 6);
        env.note($sformatf(
                 "sink stopped, reset %0d edges after the first decision is shown%s, %0d edges long",
                 holds[round],
                 taken ? ", taken at the edge" : "",
                 length
                 ));
        env.dec.ready_percent = 0;
        for (int i = 0; i < 120; i++) begin
          env.send(rerun_keys[$urandom_range(7)], TENANT_A, ROUTE_A, METHOD_GET, 16'd1,
                   TRAFFIC_TS + 64'(i) * 300);
        end
        take_snapshot();

        // Find the first decision shown, wait, and let the sink take the one at the reset edge
        do begin
          @(negedge env.vif.clk);
          #200ps;
        end while (!env.vif.m_dec_tvalid);
        if (holds[round] != 0) begin
          repeat (holds[round]) @(negedge env.vif.clk);
          #200ps;
        end
        if (taken) env.vif.m_dec_tready = 1'b1;
        pull_reset(length);

        if (edge_seen[HANDSHAKE_DEC] && edge_req_refused) phase = "decision taken, queue full";
        else if (edge_seen[HANDSHAKE_DEC]) phase = "decision taken";
        else if (edge_dec_held && edge_req_refused) phase = "decision held, queue full";
        else if (edge_dec_held) phase = "decision held";
        else phase = "no decision shown";
        count_phase(phase);
        start_again(phase);
        measure_capacity(phase);
      end
    end
    expect_phases(
        {
        "decision taken", "decision taken, queue full", "decision held", "decision held, queue full"
        });
  endtask

  // Records on a slow host, reset at a handshake or while bursts wait for B
  task test_reset_host_burst();
    power_up();
    if (!model.events_present) begin
      env.sb.check(handshakes[HANDSHAKE_HOST_AW] == 0 && handshakes[HANDSHAKE_HOST_W] == 0,
                   "host port written in a build without events");
      return;
    end
    for (int round = 0; round < 12; round++) begin
      int mode;
      int offset;
      int length;
      bit small_ring;
      string phase;
      port_handshake_e kind;
      mode = round % 4;
      small_ring = round % 3 == 2;
      length = $urandom_range(RESET_MIN_EDGES, 6);
      kind = mode == 0 ? HANDSHAKE_HOST_AW : mode == 1 ? HANDSHAKE_HOST_W : HANDSHAKE_HOST_B;
      offset = mode == 3 ? $urandom_range(1, 60) : 0;
      if (mode == 3) kind = HANDSHAKE_HOST_AW;
      env.note($sformatf(
               "records on a slow host%s, reset %0d edges after a %s handshake, %0d edges long",
               small_ring ? ", ring of 8" : "",
               offset,
               kind.name(),
               length
               ));
      if (small_ring) env.setup_ring(SMALL_RING, 8, 1'b1);
      env.mem.response_delay_min = 100;
      env.mem.response_delay_max = 400;
      env.mem.aw_ready_percent   = 50;
      env.mem.w_ready_percent    = 70;
      take_snapshot();
      for (int i = 0; i < 12; i++) begin
        send_burst(env.random_digest(), TENANT_B, ROUTE_B, METHOD_POST, 2,
                   TRAFFIC_TS + 64'(i) * 100, 1);
      end
      reset_at(kind, offset, length);
      env.mem.slow();

      // Name every phase that the edge met
      phase = "";
      if (edge_seen[HANDSHAKE_HOST_AW]) phase = "AW at the edge";
      if (edge_seen[HANDSHAKE_HOST_W]) begin
        if (phase != "") count_phase(phase);
        phase = edge_wlast ? "last W beat at the edge" : "W beat before the last at the edge";
      end
      if (edge_seen[HANDSHAKE_HOST_B]) begin
        if (phase != "") count_phase(phase);
        phase = "B at the edge";
      end
      if (phase == "") begin
        if (taken_before_edge(HANDSHAKE_HOST_AW) > taken_before_edge(HANDSHAKE_HOST_B)) begin
          phase = "B owed";
        end else begin
          phase = "no burst owed";
        end
      end
      count_phase(phase);
      if (edge_irq) count_phase("irq high at the edge");
      if (taken_before_edge(HANDSHAKE_HOST_AW) > taken_before_edge(HANDSHAKE_HOST_B) + 1) begin
        count_phase("two or more bursts owed");
      end
      start_again(phase, REG_PROD_INDEX);
    end
    expect_phases({
                  "AW at the edge",
                  "W beat before the last at the edge",
                  "B at the edge",
                  "B owed",
                  "irq high at the edge",
                  "two or more bursts owed"
                  });
  endtask

endclass
