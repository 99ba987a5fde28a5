// Wildcard classification tests

class ldn_test_tcam extends ldn_test_scrub_gate;

  localparam logic [19:0] TENANT_C = 20'h0_0033;
  localparam logic [19:0] TENANT_D = 20'h0_0044;
  localparam logic [19:0] TENANT_OLD = 20'h0_0005;
  localparam logic [19:0] TENANT_NEW = 20'h0_0009;
  localparam logic [15:0] ROUTE_ODD = 16'h0301;
  localparam logic [15:0] ROUTE_EVEN = 16'h0302;
  localparam logic [CLS_KEY_W-1:0] MASK_ALL = '1;
  localparam logic [CLS_KEY_W-1:0] MASK_TENANT = 40'h0_0000_FFFFF;
  localparam logic [CLS_KEY_W-1:0] MASK_ROUTE = 40'h0_FFFF_00000;
  localparam logic [CLS_KEY_W-1:0] MASK_METHOD = 40'hF_0000_00000;
  localparam logic [CLS_KEY_W-1:0] MASK_NONE = '0;
  localparam int WRITE_ORDER_ROUNDS = 24;

  // Timestamp of the next beat, one nanosecond a beat, which stays behind real time
  logic [63:0] tcam_ts;

  // Write-order rounds: the keys just before and after the stolen slot, old key first or new
  int slot_orders[string];

  function new(ldn_env env);
    super.new(env);
  endfunction

  function logic [CLS_KEY_W-1:0] cls_key(input logic [19:0] tenant, input logic [15:0] route,
                                         input logic [3:0] method);
    return {method, route, tenant};
  endfunction

  function profile_t tier0_profile(input int policy);
    return env.make_profile(3'b001, policy, TEMPLATE_DIGEST);
  endfunction

  function void send_key(input logic [127:0] digest, input logic [CLS_KEY_W-1:0] key);
    env.send(digest, key[19:0], key[35:20], key[39:36], 16'd1, tcam_ts);
    tcam_ts = tcam_ts + 64'd1;
  endfunction

  // Where the model looks the key up, against what the test set out to reach
  function void expect_source(input string what, input logic [CLS_KEY_W-1:0] key, input int source,
                              input int policy);
    profile_t profile;
    int seen;
    profile = model.classify(key[19:0], key[35:20], key[39:36], seen);
    env.sb.check(seen == source && int'(profile.policy0) == policy, $sformatf(
                 "%s: key %h looks up source %0d policy %0d, test meant source %0d policy %0d",
                 what,
                 key,
                 seen,
                 profile.policy0,
                 source,
                 policy
                 ));
  endfunction

  // Take the time gate's hold with one beat and wait it out, so that later streams run free
  task anchor_time();
    tcam_ts = START_TS;
    send_key(env.random_digest(), cls_key(TENANT_D, ROUTE_B, METHOD_POST));
    env.drain();
    env.wait_cycles(GATE_HOLD);
    tcam_ts = START_TS + 64'd1_000;
  endtask

  // Policies 1 to count with limits base + index, written through the staging registers once
  task program_policies(input int count, input int base);
    env.program_policy(1, base + 1, base + 1, MS);
    for (int policy = 2; policy <= count; policy++) begin
      env.write(REG_POL_LIMIT, 32'(base + policy));
      env.write(REG_POL_SOFT, 32'(base + policy));
      env.write(REG_POL_CMD, 32'(policy));
    end
  endtask

  // Lookup order: exact, lowest valid wildcard index, default
  task test_tcam_lookup();
    logic [CLS_KEY_W-1:0] keys[$];
    env.bring_up();
    program_policies(9, 100);
    env.set_default_profile(tier0_profile(9));

    env.note("overlapping entries in both orders, an exact entry and an invalid catch-all");
    env.write_tcam_entry(20, cls_key(TENANT_A, ROUTE_A, METHOD_GET), MASK_ALL, tier0_profile(1),
                         1'b1);
    env.write_tcam_entry(21, cls_key(TENANT_A, 16'hFFFF, 4'hF), MASK_TENANT, tier0_profile(2),
                         1'b1);
    env.write_tcam_entry(40, cls_key(TENANT_B, 16'h0000, 4'h0), MASK_TENANT, tier0_profile(3),
                         1'b1);
    env.write_tcam_entry(41, cls_key(TENANT_B, ROUTE_A, METHOD_GET), MASK_ALL, tier0_profile(4),
                         1'b1);
    env.place_profile(TENANT_A, ROUTE_B, METHOD_POST, tier0_profile(5));
    env.write_tcam_entry(2, cls_key(TENANT_C, ROUTE_A, METHOD_GET), MASK_NONE, tier0_profile(6),
                         1'b0);
    env.write_tcam_entry(0, cls_key(TENANT_D, ROUTE_B, METHOD_GET), MASK_ALL, tier0_profile(6),
                         1'b0);

    env.note("one care bit: route bit 0");
    env.write_tcam_entry(100, cls_key(20'hABCDE, 16'h0001, 4'h7), 40'h0_0001_00000, tier0_profile(7
                         ), 1'b1);
    env.wait_settled();
    expect_source("both match, 20 first", cls_key(TENANT_A, ROUTE_A, METHOD_GET), 4, 1);
    expect_source("tenant entry 21", cls_key(TENANT_A, ROUTE_B, METHOD_GET), 4, 2);
    expect_source("both match, 40 first", cls_key(TENANT_B, ROUTE_A, METHOD_GET), 4, 3);
    expect_source("exact hides 21", cls_key(TENANT_A, ROUTE_B, METHOD_POST), 0, 5);
    expect_source("invalid entries skipped", cls_key(TENANT_D, ROUTE_B, METHOD_GET), 3, 9);
    expect_source("odd route", cls_key(TENANT_C, ROUTE_ODD, METHOD_POST), 4, 7);
    expect_source("even route", cls_key(TENANT_C, ROUTE_EVEN, METHOD_POST), 3, 9);
    keys = '{
        cls_key(TENANT_A, ROUTE_A, METHOD_GET),
        cls_key(TENANT_A, ROUTE_B, METHOD_GET),
        cls_key(TENANT_B, ROUTE_A, METHOD_GET),
        cls_key(TENANT_B, ROUTE_B, METHOD_POST),
        cls_key(TENANT_A, ROUTE_B, METHOD_POST),
        cls_key(TENANT_D, ROUTE_B, METHOD_GET),
        cls_key(TENANT_C, ROUTE_ODD, METHOD_POST),
        cls_key(TENANT_C, ROUTE_EVEN, METHOD_POST),
        cls_key(TENANT_C, ROUTE_EVEN, METHOD_GET)
    };
    env.enable(1'b1);
    anchor_time();
    for (int round = 0; round < 3; round++) begin
      foreach (keys[i]) send_key(env.random_digest(), keys[i]);
    end
    env.drain();

    env.note("catch-all at 255 takes what fell to the default");
    env.write_tcam_entry(255, 40'hF_FFFF_FFFFF, MASK_NONE, tier0_profile(8), 1'b1);
    env.wait_settled();
    expect_source("catch-all", cls_key(TENANT_C, ROUTE_EVEN, METHOD_POST), 4, 8);
    expect_source("catch-all below 20", cls_key(TENANT_A, ROUTE_A, METHOD_GET), 4, 1);
    for (int round = 0; round < 3; round++) begin
      foreach (keys[i]) send_key(env.random_digest(), keys[i]);
    end
    send_key(env.random_digest(), {$urandom, 8'($urandom)});
    env.drain();
    if (model.stats_present)
      for (int policy = 1; policy <= 9; policy++) env.stats_request(policy, 1'b0);
    env.check_events();
    expect_hits(COVER_TCAM_HIT, "wildcard answer");
    expect_hits(COVER_TCAM_OVERLAP, "overlapping wildcard entries");
    expect_hits(COVER_TCAM_HIDDEN, "exact entry over a matching wildcard entry");
    expect_hits(COVER_TCAM_MISS, "default with valid wildcard entries");
    expect_hits(COVER_TCAM_INVALID_SKIPPED, "invalid entry that would match");
    env.sb.check(model.tcam_hits[8'd255] != 0 && model.tcam_hits[100] != 0, $sformatf(
                 "index 255 answered %0d times, index 100 %0d times",
                 model.tcam_hits[8'd255],
                 model.tcam_hits[100]
                 ));
  endtask

  // Every index answers, each with its own policy limit so that a wrong index shows
  task test_tcam_every_index();
    logic [CLS_KEY_W-1:0] keys[TCAM_ENTRIES];
    int missing;
    env.bring_up();
    env.note("256 policies and 256 entries, tenant-only and exact masks in turn");
    program_policies(TCAM_ENTRIES, 1000);
    for (int index = 0; index < TCAM_ENTRIES; index++) begin
      keys[index] = cls_key(20'h1_0000 + 20'(index), ROUTE_A, METHOD_GET);
      env.write_tcam_entry(index, index % 2 ? keys[index] : keys[index] | MASK_ROUTE,
                           index % 2 ? MASK_ALL : MASK_TENANT, tier0_profile(index + 1), 1'b1);
    end
    env.enable(1'b1);
    anchor_time();

    env.note("two requests for each index, lowest index last");
    for (int index = TCAM_ENTRIES - 1; index >= 0; index--) begin
      send_key(env.random_digest(), keys[index]);
      send_key(env.random_digest(), keys[index] ^ (index % 2 ? '0 : MASK_METHOD));
    end
    env.drain();
    missing = 0;
    for (int index = 0; index < TCAM_ENTRIES; index++) begin
      if (model.tcam_hits[index] != 2) missing++;
    end
    env.figure($sformatf("%0d of %0d indices answered", model.tcam_indices_answered(), TCAM_ENTRIES
               ));
    env.sb.check(missing == 0, $sformatf("%0d indices did not answer exactly twice", missing));
    env.check_events();
  endtask

  // One decision a cycle over exact, wildcard and default profiles
  task test_tcam_traffic();
    logic [19:0] exact_tenants[8];
    logic [CLS_KEY_W-1:0] keys[$];
    logic [127:0] digests[$];
    int total;
    longint holds;
    real rate;
    bit hot;
    total = 6000;
    void'($value$plusargs("requests=%d", total));
    env.bring_up();
    program_policies(4, 100_000);
    env.set_default_profile(env.make_profile(
                            tiers_mask(3'b011), 4, TEMPLATE_DIGEST, 3, TEMPLATE_TENANT));

    env.note("eight exact keys, sixteen wildcard entries, strangers to the default");
    foreach (exact_tenants[i]) begin
      do
      exact_tenants[i] = 20'($urandom);
      while (!env.cls_room(
          exact_tenants[i], ROUTE_A, METHOD_GET
      ));
      env.place_profile(exact_tenants[i], ROUTE_A, METHOD_GET, env.make_profile(
                        tiers_mask(3'b101), 1, TEMPLATE_DIGEST, 0, 0, 2, TEMPLATE_ROUTE));
      keys.push_back(cls_key(exact_tenants[i], ROUTE_A, METHOD_GET));
    end
    for (int index = 0; index < 16; index++) begin
      logic [CLS_KEY_W-1:0] value;
      value = cls_key(20'hA_0000 | 20'(index << 4), ROUTE_B, 4'(index));
      env.write_tcam_entry(index * 16, value, index % 4 == 0 ? MASK_TENANT : 40'hF_FFFF_FFFF0,
                           env.make_profile(
                           tiers_mask(
                               3'b111
                           ),
                           1 + index % 3,
                           TEMPLATE_DIGEST,
                           2,
                           TEMPLATE_TENANT_ROUTE,
                           3,
                           TEMPLATE_ALL
                           ), 1'b1);
      keys.push_back(value);
      keys.push_back(value | 40'h0_0000_0000F);
    end
    for (int i = 0; i < 200; i++) digests.push_back(env.random_digest());
    env.enable(1'b1);
    anchor_time();

    hot = $test$plusargs("hot_key");
    if (hot) begin
      env.note($sformatf("%0d requests of one hot key on a wildcard profile", total));
    end else begin
      env.note($sformatf("%0d requests, a third each to exact, wildcard and default", total));
    end
    for (int i = 0; i < total; i++) begin
      logic [CLS_KEY_W-1:0] key;
      logic [127:0] digest;
      case ($urandom_range(
          2
      ))
        0: key = keys[$urandom_range(7)];
        1: key = keys[$urandom_range(keys.size()-1, 8)];
        default: key = cls_key(20'($urandom_range(20'h9_FFFF)), 16'($urandom), 4'($urandom));
      endcase
      digest = digests[$urandom_range(digests.size()-1)];

      // Send one wildcard key and digest every cycle for the hot key
      if (hot) begin
        key    = keys[8];
        digest = digests[0];
      end
      env.send(digest, key[19:0], key[35:20], key[39:36], 16'd1, tcam_ts);
      tcam_ts = tcam_ts + 64'($urandom_range(1));
    end
    while (env.sb.total_accepts < 500) env.wait_cycles(1);
    env.sb.start_measure();
    while (!env.req.idle()) env.wait_cycles(1);
    env.sb.stop_measure();
    rate  = real'(env.sb.measure_accepts) / real'(env.sb.measure_cycles);
    holds = env.sb.measure_holds;
    env.figure($sformatf(
               "%s: %0d requests in %0d cycles, %.4f decisions per cycle, %0d holds",
               hot ? "hot wildcard key" : "exact, wildcard and default",
               env.sb.measure_accepts,
               env.sb.measure_cycles,
               rate,
               holds
               ));
    env.drain();
    env.sb.check(holds == 0, $sformatf("%0d TREADY holds in the measured stream", holds));
    env.sb.check(rate >= 0.999, $sformatf("%.4f decisions per cycle, target 1.0", rate));
    expect_exact_latency();
    expect_hits(COVER_TCAM_HIT, "wildcard answer");

    // Check the mix of answers, or that the hot key always took its wildcard entry
    if (hot) begin
      env.sb.check(model.hits[COVER_TCAM_HIT] >= total, $sformatf(
                   "%0d wildcard answers of %0d", model.hits[COVER_TCAM_HIT], total));
    end else begin
      expect_hits(COVER_TCAM_MISS, "default with valid wildcard entries");
      env.sb.check(model.hits[COVER_TCAM_HIT] > 1000 && model.hits[COVER_DEFAULT_ENTRY] > 1000,
                   $sformatf(
                   "%0d wildcard and %0d default answers of %0d",
                   model.hits[COVER_TCAM_HIT],
                   model.hits[COVER_DEFAULT_ENTRY],
                   total
                   ));
    end
    env.check_events();
  endtask

  // Tenant of the beat taken just before and just after the first TREADY hold that follows
  // the command's W handshake
  task watch_slot(output logic [19:0] earlier, output logic [19:0] later, output bit found);
    request_t request;
    logic [19:0] last;
    bit held;
    bit issued;
    found  = 1'b0;
    held   = 1'b0;
    issued = 1'b0;
    last   = 'x;
    for (int waited = 0; waited < 400 && !found; waited++) begin
      @(posedge env.vif.clk);
      if (env.vif.s_axil_wvalid && env.vif.s_axil_wready) issued = 1'b1;
      if (env.vif.s_req_tvalid && env.vif.s_req_tready) begin
        request = request_t'(env.vif.s_req_tdata);
        if (held) begin
          later = request.tenant;
          found = 1'b1;
        end
        last = request.tenant;
      end else if (issued && !held && env.vif.s_req_tvalid) begin
        held = 1'b1;
        earlier = last;
      end
    end
  endtask

  function string slot_order(input logic [19:0] earlier, input logic [19:0] later,
                             input bit to_new);
    return $sformatf(
        "tenant %0d before the slot and %0d after, entry moving from tenant %0d to %0d",
        earlier,
        later,
        to_new ? TENANT_OLD : TENANT_NEW,
        to_new ? TENANT_NEW : TENANT_OLD
    );
  endfunction

  // Index 7 moves between tenant 5 (policy 1, deny) and tenant 9 (policy 2, allow) while
  // both keys stream back to back, with the command placed a cycle later each round
  task test_tcam_write_order();
    logic [127:0] digest_old;
    logic [127:0] digest_new;
    logic [CLS_KEY_W-1:0] key_old;
    logic [CLS_KEY_W-1:0] key_new;
    digest_old = env.random_digest();
    digest_new = env.random_digest();
    key_old = cls_key(TENANT_OLD, ROUTE_A, METHOD_GET);
    key_new = cls_key(TENANT_NEW, ROUTE_B, METHOD_POST);
    env.bring_up();
    env.program_policy(1, 0, 0, MS, ACTION_DENY);
    env.program_policy(2, 1_000_000, 1_000_000, MS);
    env.write_tcam_entry(7, key_old, MASK_TENANT, tier0_profile(1), 1'b1);
    env.enable(1'b1);
    anchor_time();
    env.axil.max_delay = 0;

    for (int round = 0; round < WRITE_ORDER_ROUNDS; round++) begin
      bit to_new;
      bit paired;
      int phase;
      logic [19:0] earlier;
      logic [19:0] later;
      bit found;
      string order;
      to_new = round % 2 == 0;
      phase  = (round / 2) % 8;
      paired = round >= 16;
      env.stage_tcam_entry(to_new ? key_new : key_old, MASK_TENANT, tier0_profile(to_new ? 2 : 1),
                           1'b1);

      // Alternate the keys one by one, or two by two in the last rounds
      for (int i = 0; i < 120; i++) begin
        bit old_key;
        old_key = paired ? (i / 2) % 2 == 0 : i % 2 == 0;
        send_key(old_key ? digest_old : digest_new, old_key ? key_old : key_new);
      end
      env.wait_cycles(30 + phase);
      fork
        env.write(REG_CLS_CMD, env.cls_command(CLS_TARGET_TCAM, 7, 1'b0));
        watch_slot(earlier, later, found);
      join
      env.drain();
      env.sb.check(found, $sformatf("round %0d: no TREADY hold for the stolen slot", round));
      if (!found) continue;
      order = slot_order(earlier, later, to_new);
      slot_orders[order]++;
      env.note($sformatf("round %0d, command %0d cycles in: %s", round, 30 + phase, order));
    end
    env.axil.max_delay = 2;

    foreach (slot_orders[order]) env.figure($sformatf("%0d rounds: %s", slot_orders[order], order));
    env.figure($sformatf(
               "%0d table writes, %0d placed ahead of requests accepted before their response",
               env.sb.table_writes,
               env.sb.table_writes_moved
               ));
    env.sb.check(
        slot_orders.exists(slot_order(TENANT_OLD, TENANT_NEW, 1'b1)) && slot_orders.exists(
        slot_order(TENANT_NEW, TENANT_OLD, 1'b1)) && slot_orders.exists(
        slot_order(TENANT_OLD, TENANT_NEW, 1'b0)) && slot_orders.exists(
        slot_order(TENANT_NEW, TENANT_OLD, 1'b0)),
        "the stolen slot did not fall between the two keys in both orders for both writes");
    env.read_tcam_entry(7);
    expect_hits(COVER_TCAM_HIT, "wildcard answer");
    expect_hits(COVER_TCAM_MISS, "default with valid wildcard entries");
  endtask

  // Random rewrites of sixteen entries while the stream runs at one beat a cycle
  task test_tcam_write_traffic();
    logic [19:0] tenants[8];
    logic [15:0] routes[2];
    logic [3:0] methods[2];
    logic [127:0] digests[$];
    logic [CLS_KEY_W-1:0] masks[6];
    int total;
    int writes;
    total = 4000;
    void'($value$plusargs("requests=%d", total));
    routes = '{ROUTE_A, ROUTE_B};
    methods = '{METHOD_GET, METHOD_POST};
    masks = '{MASK_ALL, MASK_TENANT, MASK_ROUTE, MASK_METHOD, MASK_NONE, MASK_TENANT | MASK_METHOD};
    env.bring_up();
    env.program_policy(1, 40, 30, MS, ACTION_DENY);
    env.program_policy(2, 2000, 1500, MS);
    env.program_policy(3, 100, 100, 2 * MS, ACTION_MARK);
    env.program_policy(4, 1_000_000, 1_000_000, MS);
    env.set_default_profile(tier0_profile(4));
    foreach (tenants[i]) begin
      do tenants[i] = 20'($urandom); while (!env.cls_room(tenants[i], ROUTE_A, METHOD_GET));
    end
    env.place_profile(tenants[0], ROUTE_A, METHOD_GET, tier0_profile(2));
    env.place_profile(tenants[1], ROUTE_A, METHOD_GET, tier0_profile(3));
    for (int i = 0; i < 32; i++) digests.push_back(env.random_digest());

    env.note("sixteen random entries, then a stream with rewrites under it");
    for (int index = 0; index < 16; index++)
      random_tcam_write(index, tenants, routes, methods, masks);
    env.write_tcam_entry(100, '0, MASK_NONE, tier0_profile(4), 1'b1);
    env.enable(1'b1);
    anchor_time();
    for (int i = 0; i < total; i++) begin
      env.send(digests[$urandom_range(31)], tenants[$urandom_range(7)], routes[$urandom_range(1)],
               methods[$urandom_range(1)], 16'd1, tcam_ts);
      tcam_ts = tcam_ts + 64'd1;
    end
    writes = 0;
    while (!env.req.idle()) begin
      random_tcam_write($urandom_range(15), tenants, routes, methods, masks);
      writes++;
    end
    env.drain();
    env.figure($sformatf(
               "%0d entries rewritten under %0d requests, %0d placed ahead of requests accepted before their response",
               writes,
               total,
               env.sb.table_writes_moved
               ));
    env.sb.check(writes >= 20, $sformatf("only %0d rewrites under the stream", writes));
    expect_exact_latency();
    for (int index = 0; index < 16; index++) env.read_tcam_entry(index);
    if (model.stats_present)
      for (int policy = 1; policy <= 4; policy++) env.stats_request(policy, 1'b0);
    env.check_events();
    expect_hits(COVER_TCAM_HIT, "wildcard answer");
    expect_hits(COVER_TCAM_HIDDEN, "exact entry over a matching wildcard entry");
    expect_hits(COVER_TCAM_OVERLAP, "overlapping wildcard entries");
  endtask

  task random_tcam_write(input int index, input logic [19:0] tenants[8],
                         input logic [15:0] routes[2], input logic [3:0] methods[2],
                         input logic [CLS_KEY_W-1:0] masks[6]);
    logic [CLS_KEY_W-1:0] mask;
    logic [CLS_KEY_W-1:0] value;
    profile_t profile;
    mask = masks[$urandom_range(5)];
    value =
        cls_key(tenants[$urandom_range(7)], routes[$urandom_range(1)], methods[$urandom_range(1)]);
    value = value | ({$urandom, 8'($urandom)} & ~mask);
    profile = env.make_profile(
        tiers_mask(
            3'($urandom_range(7))
        ),
        $urandom_range(
            3, 1
        ),
        TEMPLATE_DIGEST,
        $urandom_range(
            4, 1
        ),
        TEMPLATE_TENANT,
        $urandom_range(
            4, 1
        ),
        TEMPLATE_ROUTE,
        1'($urandom)
    );
    env.write_tcam_entry(index, value, mask, profile, $urandom_range(4) != 0);
  endtask

  // Refused commands, staging registers, identification and the wait for initialization
  task test_tcam_registers();
    logic [31:0] value;
    logic [31:0] status;
    int refused[5];
    refused = '{256, 257, 273, 511, 4095};
    env.reset(4);

    env.note("wildcard write at once after reset waits for the initialization pass");
    env.write_tcam_entry(17, cls_key(TENANT_A, ROUTE_A, METHOD_GET), MASK_TENANT, tier0_profile(3),
                         1'b1);
    env.read(REG_STATUS, status);
    env.sb.check(status[STATUS_INIT_DONE_BIT], "wildcard write completed before initialization");
    env.wait_init();
    env.read_tcam_entry(17);
    env.read_tcam_entry(16);

    env.note("identification");
    env.read(REG_VERSION, value);
    env.sb.check(value == 32'h0001_0003, $sformatf("VERSION %h", value));
    env.read(REG_CONFIG, value);
    env.sb.check(value[CONFIG_TCAM_BIT] && value[CONFIG_LOG2_TCAM_LSB+:4] == 4'd8, $sformatf(
                 "CONFIG %h: TCAM bit %0d, log2 entries %0d",
                 value,
                 value[CONFIG_TCAM_BIT],
                 value[CONFIG_LOG2_TCAM_LSB+:4]
                 ));

    env.note("every field read back, in two patterns");
    env.write_tcam_entry(255, 40'hA_5A5A_5A5A5, 40'h5_A5A5_A5A5A, env.make_profile(
                         3'b111, 12'hABC, 4'h5, 12'h123, 4'hA, 12'hFED, 4'h3, 1'b1), 1'b1);
    env.write_tcam_entry(0, 40'h5_A5A5_A5A5A, 40'hA_5A5A_5A5A5, env.make_profile(
                         3'b010, 12'h543, 4'hA, 12'hEDC, 4'h5, 12'h012, 4'hC, 1'b0), 1'b0);
    env.write_tcam_entry(128, '1, '1, env.make_profile(
                         3'b111, 12'hFFF, 4'hF, 12'hFFF, 4'hF, 12'hFFF, 4'hF, 1'b1), 1'b1);
    env.read_tcam_entry(255);
    env.read_tcam_entry(0);
    env.read_tcam_entry(128);
    env.write(REG_CLS_MASK_TENANT, 32'hFFFF_FFFF);
    env.write(REG_CLS_MASK_ROUTE_METHOD, 32'hFFFF_FFFF);
    env.read(REG_CLS_MASK_TENANT, value);
    env.read(REG_CLS_MASK_ROUTE_METHOD, value);

    env.note("other targets leave the mask registers alone");
    env.write(REG_CLS_MASK_TENANT, 32'h1_2345);
    env.write(REG_CLS_MASK_ROUTE_METHOD, 32'h6_789A);
    env.write_cls_entry(CLS_TARGET_STASH, 3, TENANT_B, ROUTE_B, METHOD_POST, tier0_profile(2),
                        1'b1);
    env.write(REG_CLS_CMD, env.cls_command(CLS_TARGET_STASH, 3, 1'b1));
    env.write(REG_CLS_CMD, env.cls_command(CLS_TARGET_DEFAULT, 0, 1'b1));
    env.write(REG_CLS_CMD, env.cls_command(CLS_TARGET_WAY0, 99, 1'b1));
    env.write(REG_CLS_CMD, env.cls_command(CLS_TARGET_WAY1, 4095, 1'b1));
    env.read(REG_CLS_MASK_TENANT, value);
    env.read(REG_CLS_MASK_ROUTE_METHOD, value);
    env.read(REG_CLS_TENANT, value);
    env.read(REG_CLS_PROF1, value);

    env.note("index 256 and above, and targets 5 to 7, answer SLVERR and change nothing");
    env.stage_tcam_entry(cls_key(TENANT_C, ROUTE_B, METHOD_POST), MASK_ALL, tier0_profile(4), 1'b1);
    foreach (refused[i]) begin
      int index;
      index = refused[i];
      env.write(REG_CLS_CMD, env.cls_command(CLS_TARGET_TCAM, index, 1'b0), RESP_SLVERR);
      env.write(REG_CLS_CMD, env.cls_command(CLS_TARGET_TCAM, index, 1'b1), RESP_SLVERR);
    end
    for (int target = 5; target < 8; target++) begin
      env.write(REG_CLS_CMD, env.cls_command(target, 17, 1'b0), RESP_SLVERR);
      env.write(REG_CLS_CMD, env.cls_command(target, 17, 1'b1), RESP_SLVERR);
      env.write(REG_CLS_CMD, env.cls_command(target, 1, 1'b0), RESP_SLVERR);
    end
    env.read(REG_CLS_TENANT, value);
    env.read(REG_CLS_ROUTE_METHOD, value);
    env.read(REG_CLS_MASK_TENANT, value);
    env.read(REG_CLS_MASK_ROUTE_METHOD, value);
    env.read(REG_CLS_PROF0, value);
    env.read(REG_CLS_PROF1, value);
    env.read_tcam_entry(17);
    env.read_tcam_entry(1);
    env.read_tcam_entry(0);
    env.read_tcam_entry(255);
    env.read(REG_CLS_CMD, value);
    env.read(16'h2020, value, RESP_DECERR);
    env.wait_settled();

    env.note("traffic through the entries that the refused commands named");
    env.program_policy(3, 1000, 1000, MS);
    env.program_policy(4, 2000, 2000, MS);
    env.setup_ingress();
    env.enable(1'b1);
    anchor_time();
    for (int i = 0; i < 20; i++) begin
      send_key(env.random_digest(), cls_key(TENANT_A, ROUTE_A, METHOD_GET));
      send_key(env.random_digest(), cls_key(TENANT_C, ROUTE_B, METHOD_POST));
    end
    env.drain();
    expect_source("index 17 as first written", cls_key(TENANT_A, ROUTE_A, METHOD_GET), 4, 3);
    expect_source("no entry for the refused key", cls_key(TENANT_C, ROUTE_B, METHOD_POST), 3, 0);
    env.check_events();
  endtask

  // Reset in mid-traffic with entries written, then every entry reads zero and misses
  task test_tcam_reset();
    logic [127:0] digests[8];
    logic [CLS_KEY_W-1:0] keys[$];
    longint unsigned answered;
    foreach (digests[i]) digests[i] = env.random_digest();
    env.bring_up();
    program_policies(4, 50);
    for (int index = 0; index < 32; index++) begin
      logic [CLS_KEY_W-1:0] key;
      key = cls_key(20'h2_0000 + 20'(index), ROUTE_A, METHOD_GET);
      keys.push_back(key);
      env.write_tcam_entry(index * 8, key, index % 2 ? MASK_ALL : MASK_TENANT, tier0_profile(
                           1 + index % 4), 1'b1);
    end
    env.write_tcam_entry(255, '0, MASK_NONE, tier0_profile(4), 1'b1);
    env.enable(1'b1);
    anchor_time();
    env.dec.ready_percent = 50;
    env.req.gap_percent   = 10;
    for (int i = 0; i < 3000; i++) begin
      send_key(digests[$urandom_range(7)], keys[$urandom_range(keys.size()-1)]);
    end
    env.wait_cycles(1500);

    env.note("reset in mid-traffic");
    env.reset(10);
    env.dec.ready_percent = 100;
    env.req.gap_percent   = 0;
    env.req.flush();
    env.wait_init();
    env.sb.check(env.sb.resets >= 2, "reset was not seen");
    answered = model.hits[COVER_TCAM_HIT];

    env.note("every entry reads back zero");
    for (int index = 0; index < TCAM_ENTRIES; index++) env.read_tcam_entry(index);

    env.note("the keys that matched now fall to the default");
    env.setup_ingress();
    if (model.events_present) env.setup_ring(48'h0000_3000_0000, 128, 1'b1);
    env.set_default_profile(tier0_profile(2));
    env.program_policy(2, 7, 7, MS, ACTION_DENY);
    env.enable(1'b1);
    anchor_time();
    foreach (keys[i]) send_key(digests[i%8], keys[i]);
    env.drain();
    env.sb.check(answered != 0 && model.hits[COVER_TCAM_HIT] == answered, $sformatf(
                 "model answered %0d requests from the wildcard table after reset, %0d before",
                 model.hits[COVER_TCAM_HIT] - answered,
                 answered
                 ));
    env.check_events();
  endtask

endclass
