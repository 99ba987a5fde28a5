// Testbench environment and software helpers

class ldn_env;
  virtual ldn_tb_if vif;
  ldn_ref_model model;
  ldn_csr_model csr;
  ldn_scoreboard sb;
  ldn_req_driver req;
  ldn_dec_sink dec;
  ldn_axil_driver axil;
  ldn_host_mem mem;

  int num_tiers;
  logic [31:0] next_tag;
  logic [63:0] ts;
  string test_name;
  string figures[$];

  // Statistics commands and where they landed
  stats_t stat_seen;
  int unsigned stat_reads;
  int unsigned stat_reads_raced;
  int unsigned stat_clears;
  int unsigned stat_clears_raced;
  int unsigned stat_clears_inside;

  function new(virtual ldn_tb_if vif, input int num_tiers, input int ctr_entries,
               input bit events_present, input bit stats_present);
    this.vif = vif;
    this.num_tiers = num_tiers;
    model = new(num_tiers, ctr_entries, events_present, stats_present);
    csr = new(model);
    sb = new(vif, model, csr);
    req = new(vif);
    dec = new(vif);
    axil = new(vif);
    mem = new(vif, model);
    mem.sb = sb;
    next_tag = 32'h1000_0000;
    ts = 64'd0;
    stat_reads = 0;
    stat_reads_raced = 0;
    stat_clears = 0;
    stat_clears_raced = 0;
    stat_clears_inside = 0;
  endfunction

  task start();
    vif.rst_n = 1'b0;
    fork
      req.run();
      dec.run();
      axil.run();
      mem.run();
      sb.run();
    join_none
  endtask

  // Hold rst_n low for some edges, then present the queued register accesses as it rises, or
  // in the cycle after edge present_edge when that is 0 or more
  task reset(input int cycles, input int present_edge = -1);
    sb.check(cycles >= RESET_MIN_EDGES, $sformatf(
             "reset of %0d edges is shorter than the minimum of %0d", cycles, RESET_MIN_EDGES));
    @(negedge vif.clk);
    vif.rst_n = 1'b0;
    req.flush();
    repeat (cycles) @(negedge vif.clk);

    // Release, holding the register driver back when asked
    axil.paused = present_edge >= 0;
    vif.rst_n   = 1'b1;
    if (present_edge >= 0) begin
      repeat (present_edge + 1) @(posedge vif.clk);
      @(negedge vif.clk);
      axil.paused = 1'b0;
    end
    axil.drive(1'b1);
  endtask

  task wait_cycles(input int cycles);
    repeat (cycles) @(posedge vif.clk);
  endtask

  function void note(input string text);
    $display("[%0d] %s: %s", sb.cycle, test_name, text);
  endfunction

  function void figure(input string text);
    figures.push_back(text);
    $display("[%0d] %s: measured %s", sb.cycle, test_name, text);
  endfunction

  // Register accesses as software makes them
  task write(input logic [15:0] addr, input logic [31:0] data,
             input logic [1:0] expect_resp = RESP_OKAY);
    logic [1:0] resp;
    bit completed;
    axil.write(addr, data, resp, completed);
    sb.check(completed, $sformatf("write %h abandoned", addr));
    if (completed) begin
      sb.check(resp == expect_resp, $sformatf(
               "write %h data %h: resp %0d, test expected %0d", addr, data, resp, expect_resp));
    end
  endtask

  task read(input logic [15:0] addr, output logic [31:0] data,
            input logic [1:0] expect_resp = RESP_OKAY);
    logic [1:0] resp;
    bit completed;
    axil.read(addr, data, resp, completed);
    sb.check(completed, $sformatf("read %h abandoned", addr));
    if (completed) begin
      sb.check(resp == expect_resp, $sformatf(
               "read %h: resp %0d, test expected %0d", addr, resp, expect_resp));
    end
  endtask

  task read64(input logic [15:0] addr, output logic [63:0] data);
    logic [31:0] low;
    logic [31:0] high;
    read(addr, low);
    read(addr + 16'd4, high);
    data = {high, low};
  endtask

  task wait_init();
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      read(REG_STATUS, status);
      polls++;
      if (!status[STATUS_INIT_DONE_BIT]) wait_cycles(100);
    end while (!status[STATUS_INIT_DONE_BIT] && polls < 200);
    sb.check(status[STATUS_INIT_DONE_BIT], "initialization did not finish");
    note($sformatf("initialization done after %0d polls", polls));
  endtask

  task enable(input bit on);
    write(REG_CTRL, 32'(on));
  endtask

  // Seeds and the standard templates
  task setup_ingress();
    logic [167:0] masks[6];
    masks[0] = '0;
    masks[1] = {40'd0, {128{1'b1}}};
    masks[2] = {20'd0, {20{1'b1}}, 128'd0};
    masks[3] = {{20{1'b1}}, 148'd0};
    masks[4] = '1;
    masks[5] = {4'd0, {36{1'b1}}, 128'd0};
    for (int word = 0; word < 4; word++) write(REG_CLS_SEED + 16'(4 * word), $urandom);
    for (int tier = 0; tier < num_tiers; tier++) begin
      for (int word = 0; word < 4; word++) begin
        write(REG_TIER_SEED + 16'(16 * tier + 4 * word), $urandom);
      end
    end
    for (int index = 0; index < 6; index++) begin
      for (int word = 0; word < TEMPLATE_WORDS; word++) begin
        write(REG_TEMPLATE + 16'(32 * index + 4 * word), 32'(masks[index] >> (32 * word)));
      end
    end
  endtask

  task program_policy(input int index, input int limit, input int soft_mark,
                      input longint unsigned window, input int action = ACTION_ALLOW,
                      input bit count_denied = 1'b0, input logic [1:0] expect_resp = RESP_OKAY,
                      input int policy_type = POLICY_SLIDING, input int burst = 0);
    write(REG_POL_LIMIT, 32'(limit));
    write(REG_POL_SOFT, 32'(soft_mark));
    write(REG_POL_WINDOW_LO, window[31:0]);
    write(REG_POL_WINDOW_HI, window[63:32]);
    if (policy_type != POLICY_SLIDING || burst != 0) write(REG_POL_BURST, 32'(burst));
    write(REG_POL_FLAGS, {22'd0, 2'(policy_type), 3'd0, count_denied, 2'b00, 2'(action)});
    write(REG_POL_CMD, 32'(index), expect_resp);
  endtask

  function profile_t make_profile(input logic [2:0] tier_enable, input int policy0,
                                  input int template0, input int policy1 = 0,
                                  input int template1 = 0, input int policy2 = 0,
                                  input int template2 = 0, input bit cost_per_call = 1'b1);
    profile_t profile;
    profile.tier_enable = tier_enable;
    profile.policy0 = 12'(policy0);
    profile.template0 = 4'(template0);
    profile.policy1 = 12'(policy1);
    profile.template1 = 4'(template1);
    profile.policy2 = 12'(policy2);
    profile.template2 = 4'(template2);
    profile.cost_per_call = cost_per_call;
    return profile;
  endfunction

  // Both of the key's ways are free
  function bit cls_room(input logic [19:0] tenant, input logic [15:0] route,
                        input logic [3:0] method);
    logic [11:0] bucket0;
    logic [11:0] bucket1;
    model.cls_buckets(tenant, route, method, bucket0, bucket1);
    return !model.cls_way0[bucket0].valid && !model.cls_way1[bucket1].valid;
  endfunction

  // Place an entry where software would, reusing the key's own slot
  task place_profile(input logic [19:0] tenant, input logic [15:0] route, input logic [3:0] method,
                     input profile_t profile, input bit valid = 1'b1);
    logic [11:0] bucket0;
    logic [11:0] bucket1;
    int target;
    int index;
    model.cls_buckets(tenant, route, method, bucket0, bucket1);
    target = -1;
    if (model.entry_matches(model.cls_way0[bucket0], tenant, route, method)) begin
      target = 0;
      index  = bucket0;
    end else if (model.entry_matches(model.cls_way1[bucket1], tenant, route, method)) begin
      target = 1;
      index  = bucket1;
    end else begin
      for (int slot = 0; slot < STASH_SLOTS; slot++) begin
        if (target < 0 && model.entry_matches(model.cls_stash[slot], tenant, route, method)) begin
          target = 2;
          index  = slot;
        end
      end
    end
    if (target < 0 && !model.cls_way0[bucket0].valid) begin
      target = 0;
      index  = bucket0;
    end else if (target < 0 && !model.cls_way1[bucket1].valid) begin
      target = 1;
      index  = bucket1;
    end else if (target < 0) begin
      for (int slot = 0; slot < STASH_SLOTS; slot++) begin
        if (target < 0 && !model.cls_stash[slot].valid) begin
          target = 2;
          index  = slot;
        end
      end
    end
    sb.check(target >= 0, "classification table has no room for the key");
    if (target < 0) return;
    write_cls_entry(target, index, tenant, route, method, profile, valid);
  endtask

  task write_cls_entry(input int target, input int index, input logic [19:0] tenant,
                       input logic [15:0] route, input logic [3:0] method, input profile_t profile,
                       input bit valid, input logic [1:0] expect_resp = RESP_OKAY);
    logic [31:0] prof1;
    prof1 = '0;
    prof1[11:0] = profile.policy2;
    prof1[15:12] = profile.template2;
    prof1[18:16] = profile.tier_enable;
    prof1[PROF1_COST_PER_CALL_BIT] = profile.cost_per_call;
    prof1[PROF1_VALID_BIT] = valid;
    write(REG_CLS_TENANT, 32'(tenant));
    write(REG_CLS_ROUTE_METHOD, {12'd0, method, route});
    write(REG_CLS_PROF0, {profile.template1, profile.policy1, profile.template0, profile.policy0});
    write(REG_CLS_PROF1, prof1);
    write(REG_CLS_CMD, cls_command(target, index, 1'b0), expect_resp);
  endtask

  function logic [31:0] cls_command(input int target, input int index, input bit read);
    return {read, 15'd0, 12'(index), 1'b0, 3'(target)};
  endfunction

  // Stage a wildcard entry, value and care mask laid out as {method, route, tenant}, and write it
  task write_tcam_entry(input int index, input logic [CLS_KEY_W-1:0] value,
                        input logic [CLS_KEY_W-1:0] mask, input profile_t profile, input bit valid,
                        input logic [1:0] expect_resp = RESP_OKAY);
    stage_tcam_entry(value, mask, profile, valid);
    write(REG_CLS_CMD, cls_command(CLS_TARGET_TCAM, index, 1'b0), expect_resp);
  endtask

  task stage_tcam_entry(input logic [CLS_KEY_W-1:0] value, input logic [CLS_KEY_W-1:0] mask,
                        input profile_t profile, input bit valid);
    logic [31:0] prof1;
    prof1 = '0;
    prof1[11:0] = profile.policy2;
    prof1[15:12] = profile.template2;
    prof1[18:16] = profile.tier_enable;
    prof1[PROF1_COST_PER_CALL_BIT] = profile.cost_per_call;
    prof1[PROF1_VALID_BIT] = valid;
    write(REG_CLS_TENANT, 32'(value[19:0]));
    write(REG_CLS_ROUTE_METHOD, 32'(value[39:20]));
    write(REG_CLS_MASK_TENANT, 32'(mask[19:0]));
    write(REG_CLS_MASK_ROUTE_METHOD, 32'(mask[39:20]));
    write(REG_CLS_PROF0, {profile.template1, profile.policy1, profile.template0, profile.policy0});
    write(REG_CLS_PROF1, prof1);
  endtask

  // Load a wildcard entry into the staging registers and read them back, each checked by the model
  task read_tcam_entry(input int index, input logic [1:0] expect_resp = RESP_OKAY);
    logic [31:0] value;
    write(REG_CLS_CMD, cls_command(CLS_TARGET_TCAM, index, 1'b1), expect_resp);
    read(REG_CLS_TENANT, value);
    read(REG_CLS_ROUTE_METHOD, value);
    read(REG_CLS_MASK_TENANT, value);
    read(REG_CLS_MASK_ROUTE_METHOD, value);
    read(REG_CLS_PROF0, value);
    read(REG_CLS_PROF1, value);
  endtask

  task set_default_profile(input profile_t profile);
    write_cls_entry(CLS_TARGET_DEFAULT, 0, '0, '0, '0, profile, 1'b1);
  endtask

  task setup_ring(input logic [47:0] base, input int size, input bit on);
    write(REG_EVT_CTRL, 32'd0);
    write(REG_RING_BASE_LO, base[31:0]);
    write(REG_RING_BASE_HI, 32'(base[47:32]));
    write(REG_RING_SIZE, 32'(size));
    write(REG_CONS_INDEX, 32'd0);
    write(REG_EVT_CTRL, 32'(on));
  endtask

  // Reset, initialization, seeds and templates, events on, block enabled
  task bring_up(input bit with_ring = 1'b1);
    reset(4);
    wait_init();
    setup_ingress();
    if (model.events_present && with_ring) setup_ring(48'h0000_1234_5000, 256, 1'b1);
    write(REG_IRQ_ENABLE, 32'h3);
  endtask

  function logic [319:0] make_request(input logic [127:0] digest, input logic [19:0] tenant,
                                      input logic [15:0] route, input logic [3:0] method,
                                      input logic [15:0] cost, input logic [63:0] timestamp);
    request_t request;
    request.reserved = {$urandom, 8'($urandom)};
    request.tag = next_tag++;
    request.ts = timestamp;
    request.cost = cost;
    request.method = method;
    request.route = route;
    request.tenant = tenant;
    request.digest = digest;
    return 320'(request);
  endfunction

  function void send(input logic [127:0] digest, input logic [19:0] tenant,
                     input logic [15:0] route, input logic [3:0] method, input logic [15:0] cost,
                     input logic [63:0] timestamp);
    req.push(make_request(digest, tenant, route, method, cost, timestamp));
  endfunction

  function logic [127:0] random_digest();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // Wait for every request to be decided
  task drain(input int limit = 200000);
    int waited;
    waited = 0;
    while ((!req.idle() || !sb.settled()) && waited < limit) begin
      @(posedge vif.clk);
      waited++;
    end
    sb.check(req.idle() && sb.settled(), $sformatf(
             "traffic did not drain: %0d beats queued, %0d decisions outstanding, %0d events held",
             req.beats.size(),
             sb.expected.size(),
             sb.events.size()
             ));
    wait_cycles(4);
  endtask

  // Wait until every register event has reached the model
  task wait_settled();
    int waited;
    waited = 0;
    while ((sb.deferring || sb.events.size() != 0) && waited < 100000) begin
      @(posedge vif.clk);
      waited++;
    end
    sb.check(!sb.deferring && sb.events.size() == 0, "table write never placed");
  endtask

  // Counter read or clear by key, checked against the model
  task counter_request(input logic [127:0] digest, input logic [19:0] tenant,
                       input logic [15:0] route, input logic [3:0] method, input bit clear);
    logic [31:0] values[MAX_TIERS][6];
    bit matched;
    for (int word = 0; word < 4; word++) write(REG_KEY_DIGEST + 16'(4 * word), digest[32*word+:32]);
    write(REG_KEY_TENANT, 32'(tenant));
    write(REG_KEY_ROUTE_METHOD, {12'd0, method, route});
    write(REG_CTR_CMD, 32'(clear));
    for (int tier = 0; tier < num_tiers; tier++) begin
      for (int word = 0; word < 6; word++) begin
        read(REG_CTR_RESULT + 16'(32 * tier + 4 * word), values[tier][word]);
      end
    end
    wait_settled();
    matched = 1'b0;
    foreach (csr.ctr_candidates[candidate]) begin
      if (counter_matches(csr.ctr_candidates[candidate], values)) matched = 1'b1;
    end
    sb.check(matched, $sformatf(
             "counter %s by key: result matches none of %0d model states%s",
             clear ? "clear" : "read",
             csr.ctr_candidates.size(),
             counter_text(
                 values
             )
             ));
  endtask

  function bit counter_matches(input ctr_results_t expected,
                               input logic [31:0] values[MAX_TIERS][6]);
    for (int tier = 0; tier < num_tiers; tier++) begin
      ctr_result_t result;
      logic [31:0] status;
      result = expected[tier];
      status = values[tier][0];
      if (status[CTR_STATUS_ENABLED_BIT] != result.enabled) return 1'b0;
      if (!result.enabled) continue;
      if (status[10:8] != result.bank || values[tier][1][12:0] != result.row) return 1'b0;
      if (values[tier][5][19:0] != result.label) return 1'b0;
      if (status[CTR_STATUS_HIT_BIT] != result.hit) return 1'b0;
      if (!result.hit) continue;
      if (status[CTR_STATUS_EVENT_SENT_BIT] != result.stored.event_sent) return 1'b0;
      if (status[3:2] != result.way) return 1'b0;
      if (values[tier][2] != {result.stored.policy, result.stored.epoch}) return 1'b0;
      if (values[tier][3][23:0] != result.stored.curr) return 1'b0;
      if (values[tier][4][23:0] != result.stored.prev) return 1'b0;
    end
    return 1'b1;
  endfunction

  function string counter_text(input logic [31:0] values[MAX_TIERS][6]);
    string text;
    text = "";
    for (int tier = 0; tier < num_tiers; tier++) begin
      text = {
        text,
        $sformatf(
            "\n  tier %0d seen: status %h row %0d epoch %h curr %0d prev %0d label %0d",
            tier,
            values[tier][0],
            values[tier][1],
            values[tier][2],
            values[tier][3],
            values[tier][4],
            values[tier][5]
        )
      };
      foreach (csr.ctr_candidates[candidate]) begin
        ctr_results_t results;
        ctr_result_t  result;
        if (candidate != 0 && candidate != csr.ctr_candidates.size() - 1) continue;
        results = csr.ctr_candidates[candidate];
        result = results[tier];
        text = {
          text,
          $sformatf(
              "\n  tier %0d model %s: enabled %0d hit %0d way %0d bank %0d row %0d epoch %0d policy %0d curr %0d prev %0d sent %0d label %0d",
              tier,
              candidate == 0 ? "first" : "last",
              result.enabled,
              result.hit,
              result.way,
              result.bank,
              result.row,
              result.stored.epoch,
              result.stored.policy,
              result.stored.curr,
              result.stored.prev,
              result.stored.event_sent,
              result.label
          )
        };
      end
    end
    return text;
  endfunction

  // Statistics read or read-and-clear, which must equal the model's sums at one of its places
  task stats_request(input int policy, input bit clear);
    logic [63:0] values[4];
    stats_t first;
    stats_t last;
    string kind;
    int place;
    bit raced;
    write(REG_STAT_POLICY, 32'(policy));
    write(REG_STAT_CMD, 32'(clear));
    read64(REG_STAT_ALLOWED, values[0]);
    read64(REG_STAT_MARKED, values[1]);
    read64(REG_STAT_DENIED, values[2]);
    read64(REG_STAT_TABLE_FULL, values[3]);
    wait_settled();
    stat_seen.allowed = values[0];
    stat_seen.marked = values[1];
    stat_seen.denied = values[2];
    stat_seen.table_full = values[3];
    place = csr.stat_place(stat_seen);
    if (clear) kind = "clear";
    else kind = "read";
    first = csr.stat_candidates.size() != 0 ? csr.stat_candidates[0] : '0;
    last  = csr.stat_candidates.size() != 0 ? csr.stat_candidates[$] : '0;
    sb.check(place >= 0, $sformatf(
             "statistics %s of policy %0d: seen %s, none of %0d places fits, first %s, last %s",
             kind,
             policy,
             stats_text(
                 stat_seen
             ),
             csr.stat_candidates.size(),
             stats_text(
                 first
             ),
             stats_text(
                 last
             )
             ));

    // Count the commands that requests of the same policy overtook, and the clears between them
    raced = first != last;
    if (clear) begin
      stat_clears++;
      if (raced) stat_clears_raced++;
      if (place >= 0 && stat_seen != first && stat_seen != last) stat_clears_inside++;
      csr.stat_clear_settle(stat_seen, place);
    end else begin
      stat_reads++;
      if (raced) stat_reads_raced++;
    end
  endtask

  // Final read with the block quiet: exact, and with the clears it adds up to every increment
  task stats_balance(input int policy);
    stats_t returned;
    stats_t total;
    stats_request(policy, 1'b0);
    sb.check(csr.stat_candidates.size() == 1, $sformatf(
             "final statistics read of policy %0d overtaken by %0d requests",
             policy,
             csr.stat_candidates.size() - 1
             ));
    returned = csr.stat_cleared.exists(policy) ? csr.stat_cleared[policy] : '0;
    returned.allowed += stat_seen.allowed;
    returned.marked += stat_seen.marked;
    returned.denied += stat_seen.denied;
    returned.table_full += stat_seen.table_full;
    total = model.stats_total[policy];
    sb.check(returned == total, $sformatf(
             "policy %0d: clears and final read add up to %s, model counted %s",
             policy,
             stats_text(
                 returned
             ),
             stats_text(
                 total
             )
             ));
  endtask

  function string stats_text(input stats_t value);
    return
        $sformatf("%0d/%0d/%0d/%0d", value.allowed, value.marked, value.denied, value.table_full);
  endfunction

  // Policy read: staged fields, reciprocal and a label and start on the policy's grid
  task policy_read(input int index);
    logic [31:0] value;
    logic [31:0] label;
    logic [63:0] start;
    logic [63:0] window;
    logic [63:0] steps;
    write(REG_POL_CMD, 32'h8000_0000 | 32'(index));
    read(REG_POL_LIMIT, value);
    read(REG_POL_RECIP, value);
    read(REG_POL_LABEL, label);
    read64(REG_POL_START_LO, start);
    wait_settled();
    window = 64'(model.policies[index].window);
    steps  = (start - model.anchor_start[index]) / window;
    sb.check(
        start >= model.anchor_start[index] && start <= model.now
             && (start - model.anchor_start[index]) % window == 0
             && label[19:0] == 20'(model.anchor_label[index] + 20'(steps)),
        $sformatf(
        "policy %0d read label %0d start %0d, model anchor %0d at %0d window %0d now %0d",
        index,
        label,
        start,
        model.anchor_label[index],
        model.anchor_start[index],
        window,
        model.now
        ));
  endtask

  // Time registers when the stream is idle
  task check_time();
    logic [63:0] now;
    logic [63:0] done;
    read64(REG_NOW_LO, now);
    read64(REG_TDONE_LO, done);
    wait_settled();
    sb.check(now == model.now, $sformatf("NOW %0d, model %0d", now, model.now));
    sb.check(done <= now, $sformatf("TDONE %0d beyond NOW %0d", done, now));
  endtask

  // Wait until the host has answered every burst and each record was compared
  task wait_host_idle(input int limit = 20000);
    int waited;
    wait_settled();
    waited = 0;
    while ((!mem.idle() || sb.host_addrs.size() != 0 || sb.host_records.size() != 0
            || (!sb.evt_uncertain && model.records.size() != 0)) && waited < limit) begin
      @(posedge vif.clk);
      waited++;
    end
    wait_cycles(20);
    sb.check(mem.idle(), $sformatf(
             "host port not idle: %0d bursts accepted, %0d written, %0d answered",
             mem.bursts_accepted,
             mem.bursts_written,
             mem.responses_sent
             ));
  endtask

  // Let a stopped or disabled engine drop what its queues still hold, one record a cycle
  task wait_queues_dropped();
    wait_cycles(MAX_TIERS * RECORD_QUEUE_DEPTH + 100);
  endtask

  // Records that the engine never wrote count as dropped once it stopped or drained
  function void settle_unwritten();
    if (model.records.size() != 0) model.irq_status[IRQ_DROP_BIT] = 1'b1;
    model.drop_count += model.records.size();
    model.records.delete();
  endfunction

  // Ring slots in host memory hold the last record written to each
  function void check_ring();
    int unsigned wrong;
    wrong = 0;
    foreach (model.ring_image[address]) begin
      logic [255:0] seen;
      seen[127:0]   = mem.memory.exists(address) ? mem.memory[address] : 'x;
      seen[255:128] = mem.memory.exists(address + 16) ? mem.memory[address+16] : 'x;
      if (seen !== 256'(model.ring_image[address])) wrong++;
    end
    sb.check(wrong == 0, $sformatf(
             "%0d of %0d ring slots in host memory differ from the records written",
             wrong,
             model.ring_image.size()
             ));
  endfunction

  // Event engine registers once every record has been answered
  task check_events();
    logic [31:0] value;
    if (!model.events_present) return;
    wait_host_idle();
    if (sb.evt_uncertain) begin
      wait_queues_dropped();
      settle_unwritten();
    end
    sb.check(model.records.size() == 0, $sformatf("%0d records never written", model.records.size()
             ));
    check_ring();
    read(REG_PROD_INDEX, value);
    sb.check(value == sb.prod_expected, $sformatf(
             "PROD_INDEX %0d, expected %0d from %0d OKAY and %0d error responses",
             value,
             sb.prod_expected,
             sb.responses_ok,
             sb.responses_error
             ));
    read(REG_DROP_COUNT, value);
    sb.check(value == model.drop_count, $sformatf(
             "DROP_COUNT %0d, model %0d", value, model.drop_count));
    read(REG_IRQ_STATUS, value);
    sb.check(value[1:0] == model.irq_status, $sformatf(
             "IRQ_STATUS %b, model %b", value[1:0], model.irq_status));
    sb.check(vif.irq == csr.irq_line(), $sformatf("irq %b, model %b", vif.irq, csr.irq_line()));
    read(REG_EVT_STATUS, value);
    sb.check(value[EVT_STATUS_ERROR_BIT] == model.evt_error && !value[EVT_STATUS_OUTSTANDING_BIT],
             $sformatf("EVT_STATUS %b, model error %b", value[2:0], model.evt_error));
  endtask

  // Soft reset of the event engine, then enable it again
  task event_soft_reset(input bit enable_after);
    logic [31:0] value;
    int polls;
    sb.evt_uncertain = 1'b1;
    write(REG_EVT_CTRL, 32'h2);
    polls = 0;
    do begin
      read(REG_EVT_CTRL, value);
      polls++;
    end while (value[EVT_CTRL_SOFT_RESET_BIT] && polls < 1000);
    sb.check(!value[EVT_CTRL_SOFT_RESET_BIT], "soft reset did not finish");
    sb.check(mem.outstanding() == 0 && !vif.m_axi_awvalid && !vif.m_axi_wvalid, $sformatf(
             "soft reset done with %0d bursts outstanding on the host port", mem.outstanding()));
    read(REG_EVT_STATUS, value);
    sb.check(value[EVT_STATUS_SOFT_RESET_DONE_BIT] && !value[EVT_STATUS_ERROR_BIT], $sformatf(
             "EVT_STATUS %b after soft reset", value[2:0]));
    finish_soft_reset();
    read(REG_PROD_INDEX, value);
    sb.check(value == 0, $sformatf("PROD_INDEX %0d after soft reset", value));
    read(REG_CONS_INDEX, value);
    sb.check(value == 0, $sformatf("CONS_INDEX %0d after soft reset", value));
    if (enable_after) write(REG_EVT_CTRL, 32'h1);
  endtask

  // Model side of a finished soft reset: unwritten records were dropped by the drain
  task finish_soft_reset();
    wait_host_idle();
    wait_queues_dropped();
    settle_unwritten();
    model.evt_soft_reset();
    model.evt_draining = 1'b0;
    sb.evt_restart();
  endtask

  // Summary, cover points and the closing line
  function void finish();
    $display("[%0d] %s: %0d decisions, latency %0d to %0d cycles, %0d checked exactly", sb.cycle,
             test_name, sb.decisions, sb.decisions ? sb.latency_min : 0, sb.latency_max,
             sb.exact_latency_checks);
    $display(
        "[%0d] %s: accuracy over %0d estimates, largest excess %.9f, %0d below, %0d beyond 1/64",
        sb.cycle, test_name, model.estimates, model.max_error, model.below_real,
        model.beyond_bound);
    $display(
        "[%0d] %s: %0d table writes, %0d placed ahead of requests accepted before their response",
        sb.cycle, test_name, sb.table_writes, sb.table_writes_moved);
    sb.check(model.below_real == 0 && model.beyond_bound == 0,
             "fixed-point estimate outside its bound");
    if (model.ideal.calls != 0) begin
      $display(
          "[%0d] %s: ideal forms judged %0d bucket calls, %0d admitted, %0d denied where the ideal conforms, largest excess %.6f (token bucket) and %.6f (GCRA) calls",
          sb.cycle, test_name, model.ideal.calls, model.ideal.admitted,
          model.ideal.denied_conforming, model.ideal.excess_max[0], model.ideal.excess_max[1]);
    end
    if (model.retry_checked != 0) begin
      $display(
          "[%0d] %s: retry promises checked on %0d denied decisions, %0d replays, largest wait %0d ns (field %h)",
          sb.cycle, test_name, model.retry_checked, model.retry_replays, model.retry_max_wait,
          model.retry_max_field);
    end
    sb.report_model_failures();
    sb.check(model.bucket_overflows == 0, $sformatf(
             "%0d bucket values below zero or at or above limit + B", model.bucket_overflows));
    sb.check(sb.expected.size() == 0, $sformatf("%0d decisions never seen", sb.expected.size()));
    for (int point = 0; point < COVER_COUNT; point++) begin
      if (model.hits[point] != 0) begin
        $display("[%0d] %s: cover %s %0d", sb.cycle, test_name, model.cover_name(point),
                 model.hits[point]);
      end
    end
    if (model.hits[COVER_TCAM_HIT] != 0) begin
      $display("[%0d] %s: cover TCAM_INDEX %0d of %0d indices answered", sb.cycle, test_name,
               model.tcam_indices_answered(), TCAM_ENTRIES);
    end
    if (mem.bursts_accepted != 0) begin
      $display(
          "[%0d] %s: host saw bursts of 1 to 8 records %0d %0d %0d %0d %0d %0d %0d %0d, %0d beats ahead of their AW, up to %0d bursts outstanding",
          sb.cycle, test_name, mem.length_count[1], mem.length_count[2], mem.length_count[3],
          mem.length_count[4], mem.length_count[5], mem.length_count[6], mem.length_count[7],
          mem.length_count[8], mem.beats_ahead, mem.outstanding_max);
    end
    foreach (figures[i]) $display("[%0d] %s: figure %s", sb.cycle, test_name, figures[i]);
    $display("%0d passed, %0d failed", sb.passed, sb.failed);
    if (sb.failed != 0) $fatal(1, "%s failed", test_name);
    $finish;
  endfunction

endclass
