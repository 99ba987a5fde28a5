// Events, registers, reset and control request tests

class ldn_test_system extends ldn_test_directed;

  function new(ldn_env env);
    super.new(env);
  endfunction

  // One record per key, tier and window
  task test_exhaustion_records();
    logic [127:0] keys[4];
    foreach (keys[i]) keys[i] = env.random_digest();
    setup_three_policies(MS, 5, MS, 12, MS, 1000);

    env.note("a hot key crosses its limit at full rate");
    send_burst(keys[0], TENANT_A, ROUTE_A, METHOD_GET, 40, START_TS, 10);
    env.drain();
    env.check_events();
    if (model.events_present) begin
      env.sb.check(
          env.sb.records_seen == 1, $sformatf(
          "hot key crossing its limit sent %0d records, expected exactly one", env.sb.records_seen
          ));
    end

    env.note("four keys of one tenant in the next window");
    for (int i = 0; i < 32; i++) begin
      env.send(keys[i%4], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, START_TS + MS + 64'(i));
    end
    env.note("the hot key again two windows on");
    send_burst(keys[0], TENANT_A, ROUTE_A, METHOD_GET, 40, START_TS + 2 * MS, 10);
    env.drain();
    env.check_events();
    foreach (keys[i]) env.counter_request(keys[i], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    if (model.events_present) expect_hits(COVER_RECORD, "exhaustion record");
  endtask

  // A full ring drops records and counts them
  task test_ring_full();
    logic [47:0] base;
    base = 48'h00AB_CDEF_0000;
    env.bring_up(1'b0);
    if (model.events_present) env.setup_ring(base, 4, 1'b1);
    env.program_policy(1, 1, 1, MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 1, TEMPLATE_DIGEST));
    env.enable(1'b1);

    env.note("seven records into a ring of four");
    for (int i = 0; i < 7; i++)
      send_burst(env.random_digest(), TENANT_A, ROUTE_A, METHOD_GET, 2, START_TS + 64'(i) * 100, 1);
    env.drain();
    env.check_events();

    env.note("software consumes four, two more records fit");
    env.write(REG_CONS_INDEX, 32'd4, model.events_present ? RESP_OKAY : RESP_DECERR);
    for (int i = 0; i < 2; i++)
      send_burst(env.random_digest(), TENANT_A, ROUTE_A, METHOD_GET, 2,
                 START_TS + 1000 + 64'(i) * 100, 1);
    env.drain();
    env.check_events();

    env.note("clear the drop count and the interrupt");
    env.write(REG_DROP_COUNT, 32'hFFFF_FFFF, model.events_present ? RESP_OKAY : RESP_DECERR);
    env.write(REG_IRQ_STATUS, 32'h2);
    env.check_events();

    env.note("a disabled engine drops its record");
    env.write(REG_EVT_CTRL, 32'd0, model.events_present ? RESP_OKAY : RESP_DECERR);
    send_burst(env.random_digest(), TENANT_A, ROUTE_A, METHOD_GET, 2, START_TS + 5000, 1);
    env.drain();
    env.check_events();
    if (model.events_present) expect_hits(COVER_RECORD_DROP, "dropped record");
  endtask

  // Error response on a record write stops the engine until a soft reset
  task test_event_error();
    env.bring_up();
    env.mem.error_burst = 2;
    env.mem.response_delay_max = 30;
    env.program_policy(1, 1, 1, MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 1, TEMPLATE_DIGEST));
    env.enable(1'b1);

    env.note("ten records, the third answered with SLVERR");
    for (int i = 0; i < 10; i++)
      send_burst(env.random_digest(), TENANT_A, ROUTE_A, METHOD_GET, 2, START_TS + 64'(i) * 100, 1);
    env.drain();
    env.wait_cycles(300);
    env.check_events();
    if (!model.events_present) return;
    env.sb.check(env.sb.responses_error == 1, "the error response was not seen");

    env.note("soft reset, then records start again at the ring base");
    env.mem.error_burst = -1;
    env.event_soft_reset(1'b1);
    env.write(REG_IRQ_STATUS, 32'h3);
    for (int i = 0; i < 3; i++)
      send_burst(env.random_digest(), TENANT_A, ROUTE_A, METHOD_GET, 2,
                 START_TS + 5000 + 64'(i) * 100, 1);
    env.drain();
    env.check_events();
  endtask

  // Reset with record bursts outstanding
  task test_reset_dma();
    int waited;
    env.bring_up();
    env.mem.response_delay_max = 400;
    env.mem.aw_ready_percent   = 50;
    env.program_policy(1, 1, 1, MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 1, TEMPLATE_DIGEST));
    env.enable(1'b1);
    for (int i = 0; i < 12; i++)
      send_burst(env.random_digest(), TENANT_A, ROUTE_A, METHOD_GET, 2, START_TS + 64'(i) * 100, 1);
    waited = 0;
    while (env.mem.bursts_accepted < env.mem.responses_sent + 2 && waited < 5000) begin
      env.wait_cycles(1);
      waited++;
    end
    env.note($sformatf(
             "reset with %0d bursts outstanding", env.mem.bursts_accepted - env.mem.responses_sent
             ));
    if (model.events_present) begin
      env.sb.check(env.mem.bursts_accepted >= env.mem.responses_sent + 2,
                   "no bursts outstanding before the reset");
    end
    env.reset(6);

    env.note("bring the block up again");
    env.mem.response_delay_max = 4;
    env.mem.aw_ready_percent   = 100;
    env.wait_init();
    env.setup_ingress();
    if (model.events_present) env.setup_ring(48'h0000_2222_0000, 64, 1'b1);
    env.program_policy(1, 1, 1, MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 1, TEMPLATE_DIGEST));
    env.enable(1'b1);
    for (int i = 0; i < 4; i++)
      send_burst(env.random_digest(), TENANT_A, ROUTE_A, METHOD_GET, 2, START_TS + 64'(i) * 100, 1);
    env.drain();
    env.check_events();
  endtask

  // Reset in mid-traffic and register accesses at the edge where the ports open
  task test_reset_traffic();
    logic [127:0] keys[8];
    logic [31:0] value;
    logic [1:0] resp;
    bit completed;
    foreach (keys[i]) keys[i] = env.random_digest();
    setup_three_policies(MS, 20, 2 * MS, 100, 5 * MS, 400);
    env.dec.ready_percent = 50;
    env.req.gap_percent = 10;
    env.mem.response_delay_max = 50;
    for (int i = 0; i < 3000; i++) begin
      env.send(keys[$urandom_range(7)], TENANT_A, ROUTE_A, METHOD_GET, 16'd1,
               START_TS + 64'(i) * 700);
    end
    env.wait_cycles(1500);

    env.note("reset in mid-traffic with register reads outstanding");
    fork
      env.axil.read(REG_ID, value, resp, completed);
      env.axil.read(REG_CONFIG, value, resp, completed);
    join_none
    env.wait_cycles(1);
    fork
      env.reset(10);
      begin
        env.wait_cycles(4);
        fork
          env.read(REG_ID, value);
          env.write(REG_POL_LIMIT, 32'd77);
        join_none
        check_open_edge(1'b1);
      end
    join
    env.dec.ready_percent = 100;
    env.req.flush();

    env.note("policy write before initialization completes after it");
    env.write(REG_POL_SOFT, 32'd50);
    env.write(REG_POL_WINDOW_LO, 32'd2_000_000);
    env.write(REG_POL_WINDOW_HI, 32'd0);
    env.write(REG_POL_FLAGS, 32'd0);
    env.write(REG_POL_CMD, 32'd1);
    env.read(REG_STATUS, value);
    env.sb.check(value[STATUS_INIT_DONE_BIT], "policy write completed before initialization");
    env.wait_init();
    env.policy_read(1);

    env.note("traffic after the reset");
    env.setup_ingress();
    if (model.events_present) env.setup_ring(48'h0000_3000_0000, 128, 1'b1);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 1, TEMPLATE_DIGEST));
    env.enable(1'b1);
    env.dec.ready_percent = 70;
    for (int i = 0; i < 500; i++) begin
      env.send(keys[$urandom_range(7)], TENANT_A, ROUTE_A, METHOD_GET, 16'd1,
               START_TS + 64'(i) * 700);
    end
    env.drain();
    foreach (keys[i]) env.counter_request(keys[i], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.check_events();
    env.sb.check(env.sb.resets >= 2, "reset was not seen");

    short_reset_traffic(keys);
  endtask

  // Reset of the minimum length in mid-traffic, then a read and a write presented in the cycle
  // before the ports open
  task short_reset_traffic(input logic [127:0] keys[8]);
    logic [31:0] value;
    logic [1:0] resp;
    bit completed;
    int unsigned resets_before;
    env.note($sformatf("reset of %0d edges in mid-traffic", RESET_MIN_EDGES));
    env.dec.ready_percent = 50;
    for (int i = 0; i < 2000; i++) begin
      env.send(keys[$urandom_range(7)], TENANT_A, ROUTE_A, METHOD_GET, 16'd1,
               START_TS + 64'(500 + i) * 700);
    end
    env.wait_cycles(800);
    fork
      env.axil.read(REG_CONFIG, value, resp, completed);
    join_none
    env.wait_cycles(1);
    env.sb.check(!env.req.idle() && env.sb.expected.size() != 0,
                 "no requests in flight at the short reset");
    resets_before = env.sb.resets;
    fork
      env.reset(RESET_MIN_EDGES, OPEN_EDGE - 1);
      begin
        // Queue the accesses at the last low edge, after the driver abandoned what it held
        @(negedge env.vif.rst_n);
        repeat (RESET_MIN_EDGES) @(posedge env.vif.clk);
        fork
          env.read(REG_ID, value);
          env.write(REG_POL_LIMIT, 32'd55);
        join_none
        check_open_edge(1'b0);
      end
    join
    env.dec.ready_percent = 100;
    env.req.flush();
    env.sb.check(env.sb.resets == resets_before + 1, "short reset was not seen");

    env.note("traffic after the short reset");
    env.wait_init();
    env.setup_ingress();
    if (model.events_present) env.setup_ring(48'h0000_3400_0000, 128, 1'b1);
    env.program_policy(1, 20, 20, MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 1, TEMPLATE_DIGEST));
    env.enable(1'b1);
    env.dec.ready_percent = 70;
    for (int i = 0; i < 500; i++) begin
      env.send(keys[$urandom_range(7)], TENANT_A, ROUTE_A, METHOD_GET, 16'd1,
               START_TS + 64'(i) * 700);
    end
    env.drain();
    foreach (keys[i]) env.counter_request(keys[i], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.check_events();
  endtask

  // Counter read and clear by key
  task test_counter_access();
    logic [127:0] keys[6];
    foreach (keys[i]) keys[i] = env.random_digest();
    setup_three_policies(MS, 50, 2 * MS, 400, 3 * MS, 900);
    env.place_profile(TENANT_B, ROUTE_B, METHOD_POST, env.make_profile(3'b001, 4, TEMPLATE_ALL));
    env.program_policy(4, 7, 7, MS);

    env.note("populate six keys");
    for (int i = 0; i < 300; i++) begin
      env.send(keys[i%6], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, START_TS + 64'(i) * 1000);
      if (i % 10 == 0)
        env.send(keys[i%6], TENANT_B, ROUTE_B, METHOD_POST, 16'd1, START_TS + 64'(i) * 1000);
    end
    env.drain();
    foreach (keys[i]) env.counter_request(keys[i], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.counter_request(keys[0], TENANT_B, ROUTE_B, METHOD_POST, 1'b0);

    env.note("absent key and a key on the default entry");
    env.counter_request(env.random_digest(), TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.counter_request(keys[0], 20'h7_7777, ROUTE_A, METHOD_GET, 1'b0);

    env.note("clear one key, read it again, count it again");
    env.counter_request(keys[0], TENANT_A, ROUTE_A, METHOD_GET, 1'b1);
    env.counter_request(keys[0], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.send(keys[0], TENANT_A, ROUTE_A, METHOD_GET, 16'd1, START_TS + 400_000);
    env.drain();
    env.counter_request(keys[0], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);

    env.note("counter reads ordered with traffic");
    env.req.gap_percent = 30;
    for (int i = 0; i < 1500; i++) begin
      env.send(keys[$urandom_range(5)], TENANT_A, ROUTE_A, METHOD_GET, 16'd1,
               START_TS + 500_000 + 64'(i) * 1000);
    end
    for (int i = 0; i < 4; i++) begin
      env.wait_cycles(150);
      env.counter_request(keys[1], TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    end
    env.drain();
    env.check_events();
  endtask

  // Statistics summed over tiers, read and read-and-clear
  task test_statistics();
    logic [127:0] keys[8];
    foreach (keys[i]) keys[i] = env.random_digest();
    setup_three_policies(MS, 20, MS, 60, MS, 200);
    env.place_profile(TENANT_B, ROUTE_A, METHOD_GET, env.make_profile(
                      tiers_mask(3'b011), 1, TEMPLATE_DIGEST, 1, TEMPLATE_TENANT_ROUTE));
    for (int i = 0; i < 600; i++) begin
      env.send(keys[$urandom_range(7)], i % 3 == 0 ? TENANT_B : TENANT_A, ROUTE_A, METHOD_GET,
               16'd1, START_TS + 64'(i) * 3000);
    end
    env.drain();
    if (!model.stats_present) begin
      env.write(REG_STAT_CMD, 32'd0, RESP_DECERR);
      return;
    end
    for (int policy = 0; policy <= 4; policy++) env.stats_request(policy, 1'b0);

    env.note("read and clear, then read again");
    env.stats_request(1, 1'b1);
    env.stats_request(1, 1'b0);
    for (int i = 0; i < 200; i++) begin
      env.send(keys[$urandom_range(7)], TENANT_B, ROUTE_A, METHOD_GET, 16'd1,
               START_TS + 2 * MS + 64'(i) * 3000);
    end
    env.drain();
    env.stats_request(1, 1'b0);

    env.note("statistics reads ordered with traffic");
    env.req.gap_percent = 30;
    for (int i = 0; i < 1500; i++) begin
      env.send(keys[$urandom_range(7)], TENANT_A, ROUTE_A, METHOD_GET, 16'd1,
               START_TS + 3 * MS + 64'(i) * 1000);
    end
    for (int i = 0; i < 4; i++) begin
      env.wait_cycles(150);
      env.stats_request(2, 1'b0);
    end
    env.drain();
    env.stats_request(3, 1'b1);
    env.check_events();
  endtask

  // Control requests run while the block is disabled
  task test_disabled_control();
    logic [127:0] key;
    longint accepted;
    key = env.random_digest();
    env.bring_up();
    env.program_policy(1, 10, 10, MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 1, TEMPLATE_DIGEST));

    env.note("beats wait while the block is disabled");
    send_burst(key, TENANT_A, ROUTE_A, METHOD_GET, 5, START_TS, 100);
    env.wait_cycles(300);
    env.sb.check(env.sb.total_accepts == 0, "beat accepted while disabled");
    env.counter_request(key, TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    if (model.stats_present) env.stats_request(1, 1'b0);
    env.write(REG_TIER_SEED, 32'h1234_5678);

    env.note("enable, and seeds refuse writes");
    env.enable(1'b1);
    env.write(REG_TIER_SEED, 32'h1111_1111, RESP_SLVERR);
    env.write(REG_CLS_SEED + 16'd4, 32'h2222_2222, RESP_SLVERR);
    env.write(REG_TEMPLATE + 16'd4, 32'h3333_3333, RESP_SLVERR);
    env.drain();

    env.note("disable in mid-traffic");
    for (int i = 0; i < 600; i++)
      env.send(key, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, START_TS + 1000 + 64'(i) * 100);
    env.wait_cycles(100);
    env.enable(1'b0);
    env.wait_cycles(40);
    accepted = env.sb.total_accepts;
    env.wait_cycles(300);
    env.sb.check(env.sb.total_accepts == accepted, "beat accepted after the disable landed");
    env.counter_request(key, TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    if (model.stats_present) env.stats_request(1, 1'b0);
    env.enable(1'b1);
    env.drain();
    env.counter_request(key, TENANT_A, ROUTE_A, METHOD_GET, 1'b0);
    env.check_events();
  endtask

  // Register map, error responses and ordering of outstanding accesses
  task access (input logic [15:0] addr, input bit is_write, input logic [31:0] data = 32'h0);
    logic [1:0] resp;
    logic [31:0] value;
    bit completed;
    if (is_write) env.axil.write(addr, data, resp, completed);
    else env.axil.read(addr, value, resp, completed);
    env.sb.check(completed, $sformatf("access to %h abandoned", addr));
  endtask

  task test_csr_map();
    logic [15:0] holes[$];
    env.reset(4);
    env.wait_init();
    env.note("identity and configuration");
    access (REG_ID, 1'b0);
    access (REG_VERSION, 1'b0);
    access (REG_CONFIG, 1'b0);
    access (REG_STATUS, 1'b0);

    env.note("unmapped addresses answer DECERR");
    holes = '{
        16'h000C,
        16'h0020,
        16'h0FFC,
        16'h1040,
        16'h1090,
        16'h1118,
        16'h111C,
        16'h1300,
        16'h2020,
        16'h2FFC,
        16'h302C,
        16'h401C,
        16'h4118,
        16'h5020,
        16'h6008,
        16'h6030,
        16'h7000,
        16'h8000,
        16'hFFFC
    };
    foreach (holes[i]) begin
      access (holes[i], 1'b0);
      access (holes[i], 1'b1, 32'hDEAD_BEEF);
    end

    env.note("address bits 1:0 are ignored, and read-only registers ignore writes");
    access (REG_ID + 16'd1, 1'b0);
    access (REG_CONFIG + 16'd3, 1'b0);
    access (REG_IRQ_ENABLE + 16'd2, 1'b1, 32'h1);
    access (REG_IRQ_ENABLE, 1'b0);
    access (REG_ID, 1'b1, 32'h1234_5678);
    access (REG_ID, 1'b0);
    access (REG_STATUS, 1'b1, 32'h0);
    access (REG_NOW_LO, 1'b1, 32'h5);
    access (REG_CLS_BUCKETS, 1'b1, 32'h5);
    access (REG_TIER_SEED + 16'h20, 1'b0);
    access (REG_CTR_RESULT + 16'h40, 1'b0);

    env.note("write-only registers read as zero");
    access (REG_CLS_CMD, 1'b0);
    access (REG_POL_CMD, 1'b0);
    access (REG_CTR_CMD, 1'b0);
    access (REG_STAT_CMD, 1'b0);

    env.note("out-of-range values answer SLVERR");
    env.write(REG_CLS_CMD, {16'd0, 12'd8, 1'b0, CLS_TARGET_STASH}, RESP_SLVERR);
    env.write(REG_CLS_CMD, 32'h8000_0000 | {16'd0, 12'd9, 1'b0, CLS_TARGET_STASH}, RESP_SLVERR);
    env.program_policy(9, 5, 5, 64'd999_999, ACTION_ALLOW, 1'b0, RESP_SLVERR);
    env.program_policy(9, 5, 5, 64'd3_600_000_000_001, ACTION_ALLOW, 1'b0, RESP_SLVERR);
    env.program_policy(9, 5, 5, 64'd0, ACTION_ALLOW, 1'b0, RESP_SLVERR);
    env.program_policy(9, 5, 5, 64'd1_000_000);
    env.policy_read(9);
    env.program_policy(10, 5, 5, 64'd3_600_000_000_000);
    env.policy_read(10);
    env.program_policy(11, 5, 5, 64'd1_234_567_891);
    env.policy_read(11);
    if (model.events_present) begin
      access (REG_RING_BASE_LO, 1'b1, 32'h1000_0010);
      access (REG_RING_SIZE, 1'b1, 32'd0);
      access (REG_RING_SIZE, 1'b1, 32'd3);
      access (REG_RING_SIZE, 1'b1, 32'h20_0000);
      access (REG_RING_SIZE, 1'b1, 32'h10_0000);
      access (REG_RING_SIZE, 1'b0);
      access (REG_EVT_CTRL, 1'b1, 32'd1);
      access (REG_RING_BASE_LO, 1'b1, 32'h0001_0000);
      access (REG_RING_BASE_HI, 1'b1, 32'h0000_0001);
      access (REG_RING_SIZE, 1'b1, 32'd16);
      access (REG_EVT_CTRL, 1'b1, 32'd0);
      access (REG_RING_BASE_HI, 1'b1, 32'h0000_ABCD);
      access (REG_RING_BASE_HI, 1'b0);
    end
    env.enable(1'b1);
    access (REG_TIER_SEED + 16'd8, 1'b1, 32'h5);
    access (REG_TEMPLATE + 16'h0A4, 1'b1, 32'h5);
    env.enable(1'b0);

    env.note("interrupt enable and status");
    access (REG_IRQ_ENABLE, 1'b1, 32'hFFFF_FFFF);
    access (REG_IRQ_ENABLE, 1'b0);
    access (REG_IRQ_STATUS, 1'b1, 32'h3);
    access (REG_IRQ_STATUS, 1'b0);

    env.note("twelve accesses outstanding, DECERR and SLVERR among them");
    env.axil.max_delay = 6;
    env.axil.ready_percent = 40;
    fork
      access (REG_ID, 1'b0);
      access (16'h7004, 1'b0);
      access (REG_CLS_BUCKETS, 1'b0);
      access (16'h1044, 1'b0);
      access (REG_CONFIG, 1'b0);
      access (REG_POL_LIMIT, 1'b0);
      access (REG_CLS_TENANT, 1'b1, 32'h1_2345);
      access (16'h9000, 1'b1, 32'h0);
      access (REG_CLS_CMD, 1'b1, {16'd0, 12'd15, 1'b0, CLS_TARGET_STASH});
      access (REG_POL_SOFT, 1'b1, 32'h44);
      access (REG_IRQ_ENABLE, 1'b1, 32'h1);
      access (REG_KEY_TENANT, 1'b1, 32'h5);
    join
    env.axil.max_delay = 2;
    env.axil.ready_percent = 100;
    access (REG_CLS_TENANT, 1'b0);
    access (REG_CLS_BUCKETS, 1'b0);
    access (REG_POL_SOFT, 1'b0);
    env.note($sformatf(
             "register port held up to %0d writes and %0d reads",
             env.sb.writes_outstanding_max,
             env.sb.reads_outstanding_max
             ));
  endtask

  // Classification ways, stash, default and invalid entries
  task test_classification();
    logic [19:0] tenants[$];
    logic [11:0] bucket0;
    logic [11:0] bucket1;
    logic [11:0] first_bucket;
    logic [127:0] key;
    int seen[int];
    key = env.random_digest();
    env.bring_up();
    for (int policy = 1; policy <= 6; policy++) env.program_policy(policy, policy, policy, MS);

    env.note("two tenants that share bucket 0");
    for (int attempt = 0; attempt < 100000 && tenants.size() < 2; attempt++) begin
      logic [19:0] tenant;
      tenant = 20'($urandom);
      model.cls_buckets(tenant, ROUTE_A, METHOD_GET, bucket0, bucket1);
      if (seen.exists(int'(bucket0))) begin
        tenants.push_back(20'(seen[int'(bucket0)]));
        tenants.push_back(tenant);
      end else begin
        seen[int'(bucket0)] = int'(tenant);
      end
    end
    env.place_profile(tenants[0], ROUTE_A, METHOD_GET, env.make_profile(3'b001, 1, TEMPLATE_DIGEST
                      ));
    env.place_profile(tenants[1], ROUTE_A, METHOD_GET, env.make_profile(3'b001, 2, TEMPLATE_DIGEST
                      ));
    env.write_cls_entry(CLS_TARGET_STASH, 7, TENANT_A, ROUTE_B, METHOD_POST, env.make_profile(
                        3'b001, 3, TEMPLATE_DIGEST), 1'b1);
    env.write_cls_entry(CLS_TARGET_STASH, 0, TENANT_B, ROUTE_B, METHOD_POST, env.make_profile(
                        3'b001, 4, TEMPLATE_DIGEST), 1'b0);
    model.cls_buckets(TENANT_B, ROUTE_A, METHOD_GET, first_bucket, bucket1);
    env.write_cls_entry(CLS_TARGET_WAY0, int'(first_bucket), TENANT_B, ROUTE_A, METHOD_GET,
                        env.make_profile(3'b001, 5, TEMPLATE_DIGEST), 1'b0);
    env.set_default_profile(env.make_profile(3'b001, 6, TEMPLATE_DIGEST));
    env.write(REG_CLS_CMD, {16'd0, 12'd8, 1'b0, CLS_TARGET_STASH}, RESP_SLVERR);

    env.note("read back every entry and its buckets");
    env.write(REG_CLS_CMD, 32'h8000_0000 | {16'd0, 12'd7, 1'b0, CLS_TARGET_STASH});
    access (REG_CLS_TENANT, 1'b0);
    access (REG_CLS_ROUTE_METHOD, 1'b0);
    access (REG_CLS_PROF0, 1'b0);
    access (REG_CLS_PROF1, 1'b0);
    access (REG_CLS_BUCKETS, 1'b0);
    env.write(REG_CLS_CMD, 32'h8000_0000 | {16'd0, 12'd0, 1'b0, CLS_TARGET_DEFAULT});
    access (REG_CLS_PROF0, 1'b0);
    access (REG_CLS_PROF1, 1'b0);
    model.cls_buckets(tenants[1], ROUTE_A, METHOD_GET, bucket0, bucket1);
    env.write(REG_CLS_CMD, 32'h8000_0000 | {16'd0, bucket1, 1'b0, CLS_TARGET_WAY1});
    access (REG_CLS_TENANT, 1'b0);
    access (REG_CLS_PROF0, 1'b0);
    access (REG_CLS_PROF1, 1'b0);
    access (REG_CLS_BUCKETS, 1'b0);
    env.enable(1'b1);

    env.note("requests through every kind of entry");
    for (int i = 0; i < 10; i++) begin
      env.send(key, tenants[0], ROUTE_A, METHOD_GET, 16'd1, START_TS + 64'(i));
      env.send(key, tenants[1], ROUTE_A, METHOD_GET, 16'd1, START_TS + 64'(i));
      env.send(key, TENANT_A, ROUTE_B, METHOD_POST, 16'd1, START_TS + 64'(i));
      env.send(key, TENANT_B, ROUTE_B, METHOD_POST, 16'd1, START_TS + 64'(i));
      env.send(key, TENANT_B, ROUTE_A, METHOD_GET, 16'd1, START_TS + 64'(i));
    end
    env.drain();
    if (model.stats_present)
      for (int policy = 1; policy <= 6; policy++) env.stats_request(policy, 1'b0);
    env.check_events();
    expect_hits(COVER_WAY1_HIT, "way 1 hit");
    expect_hits(COVER_STASH_HIT, "stash hit");
    expect_hits(COVER_DEFAULT_ENTRY, "default entry");
  endtask

endclass
