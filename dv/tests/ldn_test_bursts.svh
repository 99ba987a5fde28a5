// Coalesced record burst tests

class ldn_test_bursts extends ldn_test_system;

  logic [63:0] record_ts;

  function new(ldn_env env);
    super.new(env);
    record_ts = START_TS;
  endfunction

  // Bring-up with one ring, one record per fresh key on tier 0 and one per tier under policy 2
  task setup_bursts(input logic [47:0] base, input int size);
    env.bring_up(1'b0);
    if (model.events_present) env.setup_ring(base, size, 1'b1);
    env.program_policy(1, 1, 1, MS);
    env.program_policy(2, 0, 0, MS);
    env.place_profile(TENANT_A, ROUTE_A, METHOD_GET, env.make_profile(3'b001, 1, TEMPLATE_DIGEST));
    env.place_profile(TENANT_B, ROUTE_B, METHOD_GET, env.make_profile(
                      tiers_mask(3'b111), 2, TEMPLATE_DIGEST, 2, TEMPLATE_ALL, 2, TEMPLATE_DIGEST));
    env.enable(1'b1);

    // Send one gate beat and wait out its pass, so that later records are not held by it
    env.send(env.random_digest(), TENANT_A, ROUTE_A, METHOD_GET, 16'd1, record_ts);
    record_ts += 1;
    env.drain();
    wait_pass_end();
  endtask

  // Queue requests that emit count records in order, one per key
  function void send_records(input int count);
    for (int i = 0; i < count; i++) begin
      logic [127:0] digest;
      digest = env.random_digest();
      env.send(digest, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, record_ts);
      env.send(digest, TENANT_A, ROUTE_A, METHOD_GET, 16'd1, record_ts + 1);
      record_ts += 2;
    end
  endfunction

  // Queue requests that each emit one record in every tier
  function void send_denials(input int count);
    for (int i = 0; i < count; i++) begin
      env.send(env.random_digest(), TENANT_B, ROUTE_B, METHOD_GET, 16'd1, record_ts);
      record_ts += 1;
    end
  endfunction

  task wait_until_w_offered();
    int waited;
    waited = 0;
    while (!env.vif.m_axi_wvalid && waited < 2000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    env.sb.check(env.vif.m_axi_wvalid, "no W beat offered");
  endtask

  // Let every queued record reach the engine
  task records_arrive();
    env.drain();
    env.wait_cycles(60);
  endtask

  // Lengths of the bursts since mark, as text
  function string lengths_since(input int mark);
    string text;
    text = "";
    for (int i = mark; i < env.sb.burst_log.size(); i++) begin
      text = {text, $sformatf(" %0d", env.sb.burst_log[i].length)};
    end
    return text;
  endfunction

  // Check the lengths of the bursts seen since mark
  function void expect_lengths(input int mark, input int lengths[$], input string what);
    bit same;
    same = env.sb.burst_log.size() - mark == lengths.size();
    foreach (lengths[i]) begin
      if (same && env.sb.burst_log[mark+i].length != lengths[i]) same = 1'b0;
    end
    env.sb.check(same, $sformatf("%s: burst lengths%s", what, lengths_since(mark)));
    env.note($sformatf("%s: burst lengths%s", what, lengths_since(mark)));
  endfunction

  // Check fixed leading lengths, then any split of the remaining records
  function void expect_split(input int mark, input int lengths[$], input int rest,
                             input string what);
    bit same;
    int total;
    same  = env.sb.burst_log.size() - mark >= lengths.size();
    total = 0;
    foreach (lengths[i]) begin
      if (same && env.sb.burst_log[mark+i].length != lengths[i]) same = 1'b0;
    end
    for (int i = mark + lengths.size(); same && i < env.sb.burst_log.size(); i++) begin
      total += env.sb.burst_log[i].length;
    end
    env.sb.check(same && total == rest, $sformatf("%s: burst lengths%s", what, lengths_since(mark)
                 ));
    env.note($sformatf("%s: burst lengths%s", what, lengths_since(mark)));
  endfunction

  // One W-stalled blocker, then count records that gather behind it
  task gather_behind_blocker(input int count);
    env.mem.hold_w = 1'b1;
    send_records(1);
    wait_until_w_offered();
    send_records(count);
    records_arrive();
    env.mem.hold_w = 1'b0;
    env.wait_host_idle();
  endtask

  // Every burst length from one to eight records
  task test_burst_lengths();
    setup_bursts(48'h0000_1234_5000, 4096);
    for (int length = 1; length <= 8; length++) begin
      int mark;
      mark = env.sb.burst_log.size();
      env.note($sformatf("a burst of %0d records behind a stalled one", length));
      gather_behind_blocker(length);
      if (model.events_present) expect_lengths(mark, '{1, length}, $sformatf("length %0d", length));
    end

    env.note("a lone record with the host idle leaves at once");
    begin
      int mark;
      mark = env.sb.burst_log.size();
      env.mem.fast();
      for (int i = 0; i < 3; i++) begin
        send_records(1);
        env.drain();
        env.wait_host_idle();
      end
      if (model.events_present) expect_lengths(mark, '{1, 1, 1}, "spaced records");
    end
    env.check_events();
    if (!model.events_present) return;
    for (int length = 1; length <= 8; length++) begin
      env.sb.check(env.mem.length_count[length] != 0, $sformatf(
                   "host never saw a burst of %0d records", length));
    end
  endtask

  // A burst cut at a 4 KB page end
  task test_burst_page_cut();
    int mark;
    setup_bursts(48'h0000_7000_0000, 256);
    env.mem.fast();
    env.note("fill the first page up to four records before its end");
    send_records(124);
    env.drain();
    env.wait_host_idle();
    env.mem.slow();

    env.note("eight records gather across the page end");
    mark = env.sb.burst_log.size();
    gather_behind_blocker(8);
    if (model.events_present) begin
      expect_split(mark, '{1, 3}, 5, "page cut");
      env.sb.check(env.sb.burst_log[mark+2].addr == 48'h0000_7000_1000, $sformatf(
                   "burst after the page end at %h", env.sb.burst_log[mark+2].addr));
    end
    env.check_events();
  endtask

  // A burst cut at the wrap of a four-record ring
  task test_burst_ring_wrap();
    int mark;
    setup_bursts(48'h0000_0ABC_D000, 4);
    env.note("two records, then software consumes them");
    send_records(2);
    env.drain();
    env.check_events();
    env.write(REG_CONS_INDEX, 32'd2, model.events_present ? RESP_OKAY : RESP_DECERR);

    env.note("three records gather behind a stalled one across the wrap");
    mark = env.sb.burst_log.size();
    gather_behind_blocker(3);
    if (model.events_present) begin
      expect_split(mark, '{1, 1}, 2, "ring wrap");
      env.sb.check(env.sb.burst_log[mark+2].addr == 48'h0000_0ABC_D000, $sformatf(
                   "burst after the wrap at %h", env.sb.burst_log[mark+2].addr));
    end

    env.note("the full ring drops the next record");
    send_records(1);
    env.drain();
    env.check_events();
    if (model.events_present) expect_hits(COVER_RECORD_DROP, "dropped record");
  endtask

  // The ring fills in the middle of a burst
  task test_burst_ring_fill();
    int mark;
    int drops;
    setup_bursts(48'h0000_5500_0000, 16);
    env.note("six records, consumed, then twelve more leave room for four");
    send_records(6);
    env.drain();
    env.check_events();
    env.write(REG_CONS_INDEX, 32'd6, model.events_present ? RESP_OKAY : RESP_DECERR);
    send_records(12);
    env.drain();
    env.check_events();

    env.note("six records gather behind a stalled one, the last three find the ring full");
    mark  = env.sb.burst_log.size();
    drops = int'(model.drop_count);
    gather_behind_blocker(6);
    env.check_events();
    if (model.events_present) begin
      expect_lengths(mark, '{1, 3}, "ring fill");
      env.sb.check(
          int'(model.drop_count) - drops == 3, $sformatf(
          "%0d records dropped by the full ring, expected 3", int'(model.drop_count) - drops));
    end
  endtask

  // Queue enough denials for long bursts while responses are held
  task long_bursts_outstanding(input int requests);
    int quiet;
    int waited;
    env.mem.hold_responses = 1'b1;
    send_denials(requests);
    env.drain();

    // Wait until the engine stops opening bursts
    quiet  = 0;
    waited = 0;
    while (quiet < 200 && waited < 20000) begin
      @(posedge env.vif.clk);
      quiet = env.vif.m_axi_awvalid || env.vif.m_axi_wvalid ? 0 : quiet + 1;
      waited++;
    end
    env.note($sformatf("%0d bursts outstanding, lengths%s", env.mem.outstanding(), lengths_since(0)
             ));
  endtask

  // Error response on a multi-record burst with later bursts outstanding
  task error_phase(input logic [1:0] resp, input string name);
    logic [31:0] value;
    int drops_before;
    env.note($sformatf("%s on the first burst of two or more records from the third on", name));
    env.mem.error_burst = env.mem.bursts_accepted + 2;
    env.mem.error_min_records = 2;
    env.mem.error_resp = resp;
    env.mem.error_number = -1;
    env.mem.error_outstanding = 0;
    long_bursts_outstanding(120);
    env.read(REG_PROD_INDEX, value);
    env.sb.check(
        value == env.sb.prod_expected || !model.events_present, $sformatf(
        "PROD_INDEX %0d with every response held, expected %0d", value, env.sb.prod_expected));
    env.mem.hold_responses = 1'b0;
    env.wait_host_idle();
    env.check_events();
    if (!model.events_present) return;
    env.sb.check(env.mem.error_number >= 0, $sformatf("no burst answered %s", name));
    env.sb.check(env.mem.error_outstanding != 0, $sformatf(
                 "%s answered with no other burst outstanding", name));
    env.note($sformatf(
             "%s on burst %0d with %0d more outstanding, PROD_INDEX stays at %0d",
             name,
             env.mem.error_number,
             env.mem.error_outstanding,
             env.sb.prod_expected
             ));

    env.note("records after the error are dropped");
    drops_before = int'(model.drop_count);
    send_records(4);
    env.drain();
    env.check_events();
    env.sb.check(int'(model.drop_count) - drops_before == 4, "stopped engine wrote a record");

    env.note("soft reset, then records from the ring base");
    env.mem.error_burst = -1;
    env.event_soft_reset(1'b1);
    env.write(REG_IRQ_STATUS, 32'h3);
    send_records(5);
    env.drain();
    env.check_events();
  endtask

  task test_burst_error();
    setup_bursts(48'h0000_0000_8000, 1024);
    error_phase(2'b10, "SLVERR");
    error_phase(2'b11, "DECERR");
  endtask

  // Wait for the last response of the drain and access the registers in the next cycles
  task access_after_drain(input int bursts);
    int answered;
    int waited;
    logic [31:0] value;
    logic [1:0] resp;
    bit completed;
    bit read_done;
    bit write_done;
    answered = 0;
    waited   = 0;
    while (answered < bursts && waited < 100000) begin
      @(posedge env.vif.clk);
      if (env.vif.m_axi_bvalid && env.vif.m_axi_bready) answered++;
      waited++;
    end
    env.sb.check(answered == bursts, $sformatf("%0d of %0d responses seen", answered, bursts));

    // Present a read and a write from the second cycle after the last response
    env.axil.max_delay = 0;
    @(posedge env.vif.clk);
    read_done  = 1'b0;
    write_done = 1'b0;
    fork
      begin
        env.axil.read(REG_EVT_STATUS, value, resp, completed);
        read_done = 1'b1;
      end
      begin
        env.write(REG_EVT_CTRL, 32'h0);
        write_done = 1'b1;
      end
    join_none
    @(posedge env.vif.clk);
    env.sb.check(env.vif.s_axil_arvalid && env.vif.s_axil_arready,
                 "read not accepted in the first cycle after the drain");
    env.sb.check(
        env.vif.s_axil_awvalid && env.vif.s_axil_awready
                 && env.vif.s_axil_wvalid && env.vif.s_axil_wready,
        "write not accepted in the first cycle after the drain");
    wait (read_done && write_done);
    env.axil.max_delay = 2;
    env.sb.check(
        completed && value[EVT_STATUS_SOFT_RESET_DONE_BIT] && !value[EVT_STATUS_ERROR_BIT]
                 && !value[EVT_STATUS_OUTSTANDING_BIT],
        $sformatf("EVT_STATUS %b read in the first cycle after the drain", value[2:0]));
  endtask

  // Hold responses and stall W early in a burst once several bursts are outstanding
  task stall_mid_burst(input int requests);
    int waited;
    env.mem.hold_responses = 1'b1;
    send_denials(requests);
    waited = 0;
    while (model.events_present && waited < 20000
           && !(env.mem.outstanding() >= 6 && env.mem.w_burst_beats >= 1
                && env.mem.w_burst_beats <= 6)) begin
      @(posedge env.vif.clk);
      waited++;
    end
    env.mem.hold_w = 1'b1;
    env.wait_cycles(2);
    env.note($sformatf(
             "%0d bursts outstanding, W stalled after beat %0d of a burst, lengths%s",
             env.mem.outstanding(),
             env.mem.w_burst_beats,
             lengths_since(
                 0
             )
             ));
    if (model.events_present) env.sb.check(env.mem.w_in_burst, "W not stalled inside a burst");
  endtask

  // Soft reset with long bursts outstanding and W beats owed
  task test_burst_soft_reset();
    logic [31:0] value;
    int bursts;
    setup_bursts(48'h0000_0066_0000, 2048);
    if (!model.events_present) return;
    stall_mid_burst(60);

    env.note("soft reset, then W and the responses are released");
    env.sb.evt_uncertain = 1'b1;
    env.write(REG_EVT_CTRL, 32'h2);
    env.mem.hold_w = 1'b0;
    env.wait_cycles(300);
    bursts = env.mem.bursts_accepted - env.mem.responses_sent;
    env.note($sformatf("drain owes %0d responses", bursts));
    env.read(REG_EVT_CTRL, value);
    env.sb.check(value[EVT_CTRL_SOFT_RESET_BIT], "soft reset done with responses held");
    env.mem.hold_responses = 1'b0;
    access_after_drain(bursts);

    finish_drain();
    env.write(REG_EVT_CTRL, 32'h1);
    env.note("records again from the ring base");
    send_records(6);
    env.drain();
    env.check_events();
  endtask

  // Registers and model after a drain that the test watched end
  task finish_drain();
    logic [31:0] value;
    env.read(REG_EVT_CTRL, value);
    env.sb.check(value == 32'h0, $sformatf("EVT_CTRL %h after the drain", value));
    env.finish_soft_reset();
    env.read(REG_PROD_INDEX, value);
    env.sb.check(value == 0, $sformatf("PROD_INDEX %0d after soft reset", value));
    env.read(REG_CONS_INDEX, value);
    env.sb.check(value == 0, $sformatf("CONS_INDEX %0d after soft reset", value));
    env.read(REG_DROP_COUNT, value);
    env.sb.check(value == model.drop_count, $sformatf(
                 "DROP_COUNT %0d after soft reset, model %0d", value, model.drop_count));
  endtask

  // rst_n with long bursts outstanding and one half sent
  task test_burst_reset();
    logic [31:0] value;
    logic [1:0] expect_resp;
    bit read_done;
    bit write_done;
    expect_resp = model.events_present ? RESP_OKAY : RESP_DECERR;
    setup_bursts(48'h0000_0077_0000, 2048);
    stall_mid_burst(60);

    env.note("reset, with a read and a write presented in the cycle before the ports open");
    read_done  = 1'b0;
    write_done = 1'b0;
    fork
      env.reset(6, OPEN_EDGE - 1);
      begin
        env.wait_cycles(3);
        fork
          begin
            env.read(REG_EVT_STATUS, value, expect_resp);
            read_done = 1'b1;
          end
          begin
            env.write(REG_CONS_INDEX, 32'd0, expect_resp);
            write_done = 1'b1;
          end
        join_none
        check_open_edge(1'b0);
      end
    join
    env.mem.hold_w = 1'b0;
    env.mem.hold_responses = 1'b0;
    wait (read_done && write_done);
    if (model.events_present) begin
      env.sb.check(value[2:0] == 3'b000, $sformatf("EVT_STATUS %b after reset", value[2:0]));
    end

    env.note("bring the block up again");
    env.wait_init();
    env.setup_ingress();
    if (model.events_present) env.setup_ring(48'h0000_0088_0000, 512, 1'b1);
    env.program_policy(2, 0, 0, MS);
    env.place_profile(TENANT_B, ROUTE_B, METHOD_GET, env.make_profile(
                      tiers_mask(3'b111), 2, TEMPLATE_DIGEST, 2, TEMPLATE_ALL, 2, TEMPLATE_DIGEST));
    env.enable(1'b1);
    send_denials(40);
    env.drain();
    env.check_events();
  endtask

  // Denial storm on a host that takes every beat at once
  task test_burst_storm();
    longint first;
    longint last;
    longint beats;
    longint holds;
    longint due_before;
    longint full_before;
    longint due;
    longint full;
    int issued_before;
    int drops_before;
    int placed;
    int dropped;
    int requests;
    int waited;
    logic [31:0] prod_index;
    real rate;
    requests = 1500;
    void'($value$plusargs("requests=%d", requests));
    setup_bursts(48'h0000_00C0_0000, 8192);
    env.mem.fast();
    env.note($sformatf("%0d requests on fresh keys, each over the limit of every tier", requests));
    due_before = model.hits[COVER_RECORD];
    full_before = model.hits[COVER_TABLE_FULL];
    issued_before = int'(model.issued);
    drops_before = int'(model.drop_count);
    send_denials(requests);

    // Count W beats until every record the model placed in the ring has been written
    first  = -1;
    last   = -1;
    beats  = 0;
    holds  = 0;
    waited = 0;
    while ((!env.req.idle() || !env.sb.settled()
            || beats < 2 * (longint'(model.issued) - issued_before)) && waited < 50 * requests) begin
      @(posedge env.vif.clk);
      waited++;
      if (env.vif.m_axi_wvalid && env.vif.m_axi_wready) begin
        if (first < 0) first = env.sb.cycle;
        last = env.sb.cycle;
        beats++;
      end
      if (first >= 0 && env.vif.s_req_tvalid && !env.vif.s_req_tready) holds++;
    end
    env.drain();
    env.check_events();
    if (model.stats_present) env.stats_request(2, 1'b0);
    if (!model.events_present) return;

    // A key whose set already holds four other keys takes the overflow action and emits no record
    due = model.hits[COVER_RECORD] - due_before;
    full = model.hits[COVER_TABLE_FULL] - full_before;
    placed = int'(model.issued) - issued_before;
    dropped = int'(model.drop_count) - drops_before;
    env.read(REG_PROD_INDEX, prod_index);
    env.note($sformatf(
             "%0d records due, %0d placed in the ring, %0d dropped, %0d lookups found a full set, PROD_INDEX %0d",
             due,
             placed,
             dropped,
             full,
             prod_index
             ));
    env.sb.check(prod_index == model.issued, $sformatf(
                 "PROD_INDEX %0d, model placed %0d", prod_index, model.issued));
    env.sb.check(
        due + full == longint'(env.num_tiers) * requests, $sformatf(
        "%0d records and %0d full sets for %0d tier lookups", due, full, env.num_tiers * requests));
    env.sb.check(beats == 2 * placed, $sformatf(
                 "%0d W beats for %0d records placed in the ring", beats, placed));
    rate = last > first ? real'(beats) / real'(last - first + 1) : 0.0;
    env.figure($sformatf(
               "W beats per cycle in a denial storm: %.4f (%0d beats in %0d cycles, intake held %0d)",
               rate,
               beats,
               last - first + 1,
               holds
               ));
    env.note($sformatf(
             "bursts of 1 to 8 records:%0d %0d %0d %0d %0d %0d %0d %0d",
             env.mem.length_count[1],
             env.mem.length_count[2],
             env.mem.length_count[3],
             env.mem.length_count[4],
             env.mem.length_count[5],
             env.mem.length_count[6],
             env.mem.length_count[7],
             env.mem.length_count[8]
             ));
    env.sb.check(rate >= 1.0, $sformatf("W beats per cycle %.4f, target 1", rate));
  endtask

endclass
