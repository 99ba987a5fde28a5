// Event engine unit test

module ldn_event_tb;
  timeunit 1ns; timeprecision 1ps;
  import ldn_pkg::*;

  localparam int unsigned NUM_TIERS = 3;
  localparam int unsigned PIPE_LATENCY = 25;
  localparam int unsigned RECORD_BYTES = 32;
  localparam int unsigned TIMEOUT_CYCLES = 200000;

  localparam logic [11:0] EVT_CTRL = 12'h000;
  localparam logic [11:0] EVT_STATUS = 12'h004;
  localparam logic [11:0] RING_BASE_LO = 12'h008;
  localparam logic [11:0] RING_BASE_HI = 12'h00C;
  localparam logic [11:0] RING_SIZE = 12'h010;
  localparam logic [11:0] PROD_INDEX = 12'h014;
  localparam logic [11:0] CONS_INDEX = 12'h018;
  localparam logic [11:0] DROP_COUNT = 12'h01C;

  localparam logic [31:0] CTRL_ENABLE = 32'h1;
  localparam logic [31:0] CTRL_SOFT_RESET = 32'h2;
  localparam logic [31:0] STATUS_ERROR = 32'h1;
  localparam logic [31:0] STATUS_RESET_DONE = 32'h2;
  localparam logic [31:0] STATUS_OUTSTANDING = 32'h4;

  logic clk = 1'b0;
  logic rst_n;
  logic error;
  logic drop;

  always #1 clk = ~clk;

  ldn_evt_if #(.NUM_TIERS(NUM_TIERS)) records ();
  ldn_resv_if resv ();
  ldn_reg_if regs ();
  ldn_axi_wr_if axi ();

  ldn_event #(
      .NUM_TIERS(NUM_TIERS)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .records(records),
      .resv   (resv),
      .regs   (regs),
      .axi    (axi),
      .error  (error),
      .drop   (drop)
  );

  // Tally
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  // ---------------------------------------------------------------------
  // Pipeline model: accepts slots while hold allows and delivers their
  // records a fixed number of cycles later
  // ---------------------------------------------------------------------

  typedef struct {
    longint unsigned         due;
    logic [NUM_TIERS-1:0]    valid;
    record_t [NUM_TIERS-1:0] rec;
  } slot_s;

  longint unsigned cycle = 0;
  bit offer_enable = 1'b0;
  int unsigned offer_percent = 100;
  int unsigned record_percent[NUM_TIERS] = '{0, 0, 0};
  int unsigned slots_to_offer = 0;
  int unsigned accepted = 0;
  int unsigned hold_seen = 0;
  int unsigned emitted = 0;
  int unsigned slot_id = 0;
  slot_s pipe[$];
  record_t expected[$];

  function automatic record_t random_record(input int unsigned tier, input int unsigned id);
    record_t rec;
    rec.ts = {$urandom, $urandom};
    rec.win_start = {$urandom, $urandom};
    rec.req_tag = id;
    rec.label = EPOCH_W'($urandom);
    rec.policy = POLICY_IDX_W'($urandom);
    rec.tier = TIER_IDX_W'(tier);
    rec.reserved = RECORD_RSVD_W'($urandom);
    rec.key_tag = KEY_TAG_W'({$urandom, $urandom});
    return rec;
  endfunction

  // Drop the reserved field, which the engine writes as zero
  function automatic record_t on_the_wire(input record_t rec);
    record_t wire_rec;
    wire_rec = rec;
    wire_rec.reserved = '0;
    return wire_rec;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    slot_s slot;
    bit want;
    if (!rst_n) begin
      pipe.delete();
      resv.accept   <= 1'b0;
      records.slot  <= 1'b0;
      records.valid <= '0;
    end else begin
      // Accept while the hold seen last cycle was low
      want = offer_enable && (slots_to_offer != 0) && ($urandom_range(99) < offer_percent);
      if (resv.hold) begin
        hold_seen++;
      end
      resv.accept <= want && !resv.hold;
      if (want && !resv.hold) begin
        slot.due = cycle + longint'(PIPE_LATENCY);
        for (int unsigned t = 0; t < NUM_TIERS; t++) begin
          slot.valid[t] = ($urandom_range(99) < record_percent[t]);
          slot.rec[t]   = random_record(t, slot_id);
        end
        slot_id++;
        pipe.push_back(slot);
        slots_to_offer--;
        accepted++;
      end

      // Deliver the slot that is due
      if (pipe.size() != 0 && pipe[0].due == cycle) begin
        slot = pipe.pop_front();
        records.slot  <= 1'b1;
        records.valid <= slot.valid;
        for (int unsigned t = 0; t < NUM_TIERS; t++) begin
          records.record[t] <= slot.rec[t];
          if (slot.valid[t]) begin
            expected.push_back(on_the_wire(slot.rec[t]));
            emitted++;
          end
        end
      end else begin
        records.slot   <= 1'b0;
        records.valid  <= '0;
        records.record <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // AXI4 write subordinate and host memory
  // ---------------------------------------------------------------------

  typedef struct {
    longint unsigned due;
    logic [1:0]      resp;
  } bresp_s;

  int unsigned aw_ready_percent = 100;
  int unsigned w_ready_percent = 100;
  int unsigned b_min_delay = 1;
  int unsigned b_max_delay = 4;
  bit b_stall = 1'b0;
  logic [AXI_ADDR_W-1:0] aw_addrs[$];
  logic [RECORD_W-1:0] w_bursts[$];
  logic [AXI_DATA_W-1:0] w_first;
  int unsigned w_beat = 0;
  bresp_s b_queue[$];
  longint unsigned b_last_due = 0;
  logic [1:0] inject_resp[int unsigned];
  logic [AXI_DATA_W-1:0] host_mem[logic [AXI_ADDR_W-1:0]];

  // Monitor state, kept per reset or soft reset of the engine
  int unsigned aw_count = 0;
  int unsigned burst_count = 0;
  int unsigned b_count = 0;
  int unsigned drop_pulses = 0;
  int unsigned skipped = 0;
  int unsigned matched = 0;
  logic [AXI_ADDR_W-1:0] ring_base_model = '0;
  int unsigned ring_size_model = 1;

  // Match one written record against the records still expected
  function automatic void match_record(input logic [AXI_ADDR_W-1:0] addr,
                                       input logic [RECORD_W-1:0] data);
    logic [AXI_ADDR_W-1:0] want_addr;
    int unsigned ring_slot;
    bit found;
    ring_slot = burst_count % ring_size_model;
    want_addr = ring_base_model + AXI_ADDR_W'(RECORD_BYTES * ring_slot);
    check(addr == want_addr, $sformatf(
          "record %0d written at %h, expected %h", burst_count, addr, want_addr));
    found = 1'b0;
    while (expected.size() != 0 && !found) begin
      if (expected[0] == data) begin
        found = 1'b1;
        matched++;
      end else begin
        skipped++;
      end
      void'(expected.pop_front());
    end
    check(found, $sformatf("record %0d (%h) is not among the records expected", burst_count, data));
    burst_count++;
  endfunction

  always @(posedge clk) begin
    bresp_s response;
    logic [AXI_ADDR_W-1:0] addr;
    logic [RECORD_W-1:0] data;
    longint unsigned due;
    if (!rst_n) begin
      axi.awready <= 1'b0;
      axi.wready <= 1'b0;
      axi.bvalid <= 1'b0;
      axi.bresp <= '0;
      axi.bid <= '0;
      aw_addrs.delete();
      w_bursts.delete();
      b_queue.delete();
      w_beat = 0;
    end else begin
      // Address channel
      if (axi.awvalid && axi.awready) begin
        check(
            axi.awlen == 8'd1 && axi.awsize == 3'd4 && axi.awburst == 2'b01 &&
              axi.awcache == 4'b0011 && axi.awprot == 3'b000 && axi.awid == '0,
            $sformatf(
            "burst fields len %0d size %0d burst %0d cache %b prot %b id %0d",
            axi.awlen,
            axi.awsize,
            axi.awburst,
            axi.awcache,
            axi.awprot,
            axi.awid
            ));
        check((axi.awaddr[11:0] + 13'd32) <= 13'h1000, $sformatf(
              "burst at %h crosses 4 KB", axi.awaddr));
        aw_addrs.push_back(axi.awaddr);
        aw_count++;
      end

      // Data channel
      if (axi.wvalid && axi.wready) begin
        check(axi.wstrb == '1, "partial strobes");
        if (w_beat == 0) begin
          check(!axi.wlast, "WLAST on the first beat");
          w_first = axi.wdata;
          w_beat  = 1;
        end else begin
          check(axi.wlast, "no WLAST on the second beat");
          w_bursts.push_back({axi.wdata, w_first});
          w_beat = 0;
        end
      end

      // Store whole bursts and schedule their responses in order
      while (aw_addrs.size() != 0 && w_bursts.size() != 0) begin
        addr = aw_addrs.pop_front();
        data = w_bursts.pop_front();
        host_mem[addr] = data[AXI_DATA_W-1:0];
        host_mem[addr+16] = data[RECORD_W-1:AXI_DATA_W];
        match_record(addr, data);
        due = cycle + longint'($urandom_range(b_max_delay, b_min_delay));
        if (due < b_last_due) begin
          due = b_last_due;
        end
        b_last_due = due;
        response.due = due;
        response.resp = inject_resp.exists(burst_count - 1) ? inject_resp[burst_count-1] : 2'b00;
        b_queue.push_back(response);
      end

      // Response channel
      if (axi.bvalid && axi.bready) begin
        void'(b_queue.pop_front());
        b_count++;
      end
      if (axi.bvalid && !axi.bready) begin
        axi.bvalid <= 1'b1;
      end else if (b_queue.size() != 0) begin
        axi.bvalid <= !b_stall && (b_queue[0].due <= cycle);
        axi.bresp  <= b_queue[0].resp;
      end else begin
        axi.bvalid <= 1'b0;
      end

      axi.awready <= ($urandom_range(99) < aw_ready_percent);
      axi.wready  <= ($urandom_range(99) < w_ready_percent);
    end
  end

  // Count drop pulses
  always @(posedge clk) begin
    if (rst_n && drop) begin
      drop_pulses++;
    end
  end

  // ---------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------

  bit reg_busy = 1'b0;

  task automatic reg_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    while (reg_busy) begin
      @(negedge clk);
    end
    reg_busy = 1'b1;
    @(negedge clk);
    regs.req_valid = 1'b1;
    regs.req_write = write;
    regs.req_addr  = addr;
    regs.req_wdata = wdata;
    regs.req_wstrb = '1;
    while (!regs.req_ready) begin
      @(negedge clk);
    end
    @(negedge clk);
    regs.req_valid = 1'b0;
    while (!regs.rsp_valid) begin
      @(negedge clk);
    end
    rdata = regs.rsp_rdata;
    err = regs.rsp_error;
    reg_busy = 1'b0;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] wdata,
                           input bit expect_error = 1'b0);
    logic [31:0] rdata;
    bit err;
    reg_access(1'b1, addr, wdata, rdata, err);
    check(err == expect_error, $sformatf(
          "write %h to %h answered error %0d, expected %0d", wdata, addr, err, expect_error));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] rdata);
    bit err;
    reg_access(1'b0, addr, '0, rdata, err);
    check(!err, $sformatf("read of %h answered error", addr));
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] want,
                            input logic [31:0] mask = '1);
    logic [31:0] rdata;
    reg_read(addr, rdata);
    check((rdata & mask) == (want & mask), $sformatf(
          "register %h reads %h, expected %h (mask %h)", addr, rdata, want, mask));
  endtask

  // Software consumer: read PROD_INDEX, check it trails the responses, free the ring
  bit consumer_enable = 1'b0;
  int unsigned consumer_period = 20;

  initial begin
    logic [31:0] prod;
    forever begin
      @(negedge clk);
      if (consumer_enable && rst_n) begin
        repeat (consumer_period) @(negedge clk);
        if (consumer_enable) begin
          reg_read(PROD_INDEX, prod);
          check(prod <= b_count, $sformatf("PROD_INDEX %0d ahead of %0d responses", prod, b_count));
          reg_write(CONS_INDEX, prod);
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------

  task automatic reset_all();
    offer_enable = 1'b0;
    consumer_enable = 1'b0;
    slots_to_offer = 0;
    while (reg_busy) begin
      @(negedge clk);
    end
    @(negedge clk);
    rst_n = 1'b0;
    regs.req_valid = 1'b0;
    repeat (4) @(negedge clk);
    expected.delete();
    inject_resp.delete();
    aw_count = 0;
    burst_count = 0;
    b_count = 0;
    drop_pulses = 0;
    skipped = 0;
    matched = 0;
    emitted = 0;
    b_last_due = 0;
    b_stall = 1'b0;
    rst_n = 1'b1;
  endtask

  // Forget the indices after a completed soft reset
  task automatic clear_monitor();
    aw_count = 0;
    burst_count = 0;
    b_count = 0;
    b_last_due = 0;
  endtask

  task automatic configure(input logic [AXI_ADDR_W-1:0] base, input int unsigned size,
                           input bit enable);
    ring_base_model = base;
    ring_size_model = size;
    reg_write(EVT_CTRL, '0);
    reg_write(RING_BASE_LO, base[31:0]);
    reg_write(RING_BASE_HI, 32'(base[AXI_ADDR_W-1:32]));
    reg_write(RING_SIZE, size);
    reg_expect(RING_BASE_LO, base[31:0]);
    reg_expect(RING_BASE_HI, 32'(base[AXI_ADDR_W-1:32]));
    reg_expect(RING_SIZE, size);
    if (enable) begin
      reg_write(EVT_CTRL, CTRL_ENABLE);
    end
  endtask

  task automatic offer(input int unsigned count, input int unsigned percent, input int unsigned p0,
                       input int unsigned p1, input int unsigned p2);
    @(negedge clk);
    record_percent = '{p0, p1, p2};
    offer_percent  = percent;
    slots_to_offer = count;
    offer_enable   = 1'b1;
  endtask

  // Wait until every offered slot has passed the pipeline
  task automatic wait_offered();
    int unsigned waited = 0;
    while ((slots_to_offer != 0 || pipe.size() != 0) && waited < TIMEOUT_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    check(waited < TIMEOUT_CYCLES, "timeout waiting for the offered slots");
    offer_enable = 1'b0;
  endtask

  // Wait until every emitted record has been written or dropped
  task automatic wait_settled();
    int unsigned waited = 0;
    wait_offered();
    while ((burst_count + drop_pulses != emitted || b_queue.size() != 0 ||
            aw_addrs.size() != 0) && waited < TIMEOUT_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    repeat (4) @(negedge clk);
    check(waited < TIMEOUT_CYCLES, $sformatf(
          "timeout: %0d written, %0d dropped, %0d emitted", burst_count, drop_pulses, emitted));
  endtask

  task automatic expect_counts(input string name, input int unsigned written,
                               input int unsigned dropped);
    check(burst_count == written, $sformatf(
          "%s: %0d records written, expected %0d", name, burst_count, written));
    check(drop_pulses == dropped, $sformatf(
          "%s: %0d records dropped, expected %0d", name, drop_pulses, dropped));
    check(expected.size() + skipped == dropped, $sformatf(
          "%s: %0d records left unmatched, expected %0d", name, expected.size() + skipped, dropped
          ));
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------

  // Random traffic, random channel latency, a ring that wraps across a carry
  task automatic test_random();
    logic [31:0] value;
    $display("event random: records, addresses and order under random latency");
    reset_all();
    configure(48'h7FFF_FFFF_F000, 256, 1'b1);
    aw_ready_percent = 60;
    w_ready_percent = 70;
    b_min_delay = 1;
    b_max_delay = 40;
    consumer_period = 30;
    consumer_enable = 1'b1;
    offer(3000, 70, 20, 10, 5);
    wait_offered();
    $display("event random: %0d slots offered, %0d records emitted", accepted, emitted);
    consumer_period = 800;
    offer(2000, 100, 60, 40, 30);
    wait_settled();
    consumer_enable = 1'b0;
    expect_counts("random", emitted - drop_pulses, drop_pulses);
    reg_read(PROD_INDEX, value);
    check(value == b_count, $sformatf("random: PROD_INDEX %0d, %0d responses", value, b_count));
    reg_read(DROP_COUNT, value);
    check(value == drop_pulses, $sformatf("random: DROP_COUNT %0d, %0d drops", value, drop_pulses));
    $display("event random: %0d written, %0d dropped, %0d hold cycles", burst_count, drop_pulses,
             hold_seen);
    aw_ready_percent = 100;
    w_ready_percent = 100;
    b_min_delay = 1;
    b_max_delay = 4;
  endtask

  // PROD_INDEX moves only when a response returns
  task automatic test_prod_after_response();
    int unsigned waited;
    $display("event prod: PROD_INDEX waits for each B response");
    reset_all();
    configure(48'h0000_0010_0000, 16, 1'b1);
    b_stall = 1'b1;
    offer(4, 100, 100, 0, 0);
    wait_offered();
    waited = 0;
    while (burst_count != 4 && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    check(burst_count == 4, "prod: four bursts not written");
    repeat (50) @(negedge clk);
    reg_expect(PROD_INDEX, 0);
    reg_expect(EVT_STATUS, STATUS_OUTSTANDING);
    for (int unsigned i = 1; i <= 4; i++) begin
      @(negedge clk);
      b_stall = 1'b0;
      while (b_count != i) begin
        @(negedge clk);
        b_stall = 1'b1;
      end
      b_stall = 1'b1;
      repeat (3) @(negedge clk);
      reg_expect(PROD_INDEX, i);
    end
    reg_expect(EVT_STATUS, 0);
    b_stall = 1'b0;
    expect_counts("prod", 4, 0);
  endtask

  // A full ring drops and counts; consuming makes room again
  task automatic test_ring_full();
    $display("event ring full: drops counted, ring reused after CONS_INDEX moves");
    reset_all();
    configure(48'h0000_ABCD_E000, 8, 1'b1);
    offer(20, 30, 100, 0, 0);
    wait_settled();
    expect_counts("ring full", 8, 12);
    reg_expect(PROD_INDEX, 8);
    reg_expect(DROP_COUNT, 12);
    reg_write(CONS_INDEX, 8);
    offer(5, 30, 100, 0, 0);
    wait_settled();
    expect_counts("ring reuse", 13, 12);
    reg_expect(PROD_INDEX, 13);
    reg_write(DROP_COUNT, 32'h1234);
    reg_expect(DROP_COUNT, 0);
  endtask

  // A disabled engine drops everything
  task automatic test_disabled();
    $display("event disabled: every record dropped and counted");
    reset_all();
    configure(48'h0000_0000_1000, 64, 1'b0);
    offer(30, 50, 100, 50, 50);
    wait_settled();
    expect_counts("disabled", 0, emitted);
    check(aw_count == 0, "disabled: a burst was issued");
    reg_expect(DROP_COUNT, emitted);
    reg_expect(PROD_INDEX, 0);
  endtask

  // An error response sets the sticky error and stops the engine
  task automatic test_error_response(input logic [1:0] resp, input string name);
    int unsigned aw_before;
    int unsigned waited;
    $display("event %s: sticky error, engine stops, soft reset recovers", name);
    reset_all();
    configure(48'h0000_0002_0000, 256, 1'b1);
    inject_resp[5] = resp;

    // Issue ten records with every response held back
    b_stall = 1'b1;
    offer(10, 30, 100, 0, 0);
    wait_offered();
    waited = 0;
    while (burst_count != 10 && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    check(burst_count == 10 && !error, $sformatf(
          "%s: %0d records issued before the responses", name, burst_count));

    // The error arrives sixth; the four issued after it still complete
    b_stall = 1'b0;
    wait_settled();
    check(error, $sformatf("%s: error output low", name));
    reg_expect(EVT_STATUS, STATUS_ERROR);
    reg_expect(PROD_INDEX, 10);
    check(b_count == 10, $sformatf("%s: %0d responses", name, b_count));

    // Stopped: later records are dropped and nothing is issued
    aw_before = aw_count;
    offer(10, 50, 100, 0, 0);
    wait_settled();
    check(aw_count == aw_before, $sformatf("%s: bursts issued while stopped", name));
    expect_counts(name, 10, 10);
    reg_expect(DROP_COUNT, 10);
    check(error, $sformatf("%s: error not sticky", name));

    // Recover with a soft reset
    reg_write(EVT_CTRL, CTRL_ENABLE | CTRL_SOFT_RESET);
    repeat (10) @(negedge clk);
    reg_expect(EVT_STATUS, STATUS_RESET_DONE);
    reg_expect(EVT_CTRL, CTRL_ENABLE);
    reg_expect(PROD_INDEX, 0);
    check(!error, $sformatf("%s: error output still high after soft reset", name));
    clear_monitor();
    inject_resp.delete();
    matched = 0;
    skipped = 0;
    emitted = 0;
    drop_pulses = 0;
    expected.delete();
    offer(6, 50, 100, 0, 0);
    wait_settled();
    expect_counts({name, " recovery"}, 6, 0);
    reg_expect(PROD_INDEX, 6);
  endtask

  // Soft reset with bursts outstanding drains, then acknowledges
  task automatic test_soft_reset();
    int unsigned aw_at_reset;
    int unsigned waited;
    logic [31:0] value;
    $display("event soft reset: drain with bursts outstanding, then acknowledge");
    reset_all();
    configure(48'h0000_0003_0000, 64, 1'b1);
    aw_ready_percent = 50;
    w_ready_percent = 40;
    b_stall = 1'b1;
    offer(40, 100, 100, 100, 100);
    waited = 0;
    while (aw_count < 4 && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    reg_write(EVT_CTRL, CTRL_ENABLE | CTRL_SOFT_RESET);
    aw_at_reset = aw_count;
    repeat (300) @(negedge clk);
    reg_expect(EVT_CTRL, CTRL_ENABLE | CTRL_SOFT_RESET);
    reg_read(EVT_STATUS, value);
    check(value == STATUS_OUTSTANDING, $sformatf("soft reset: status %h while draining", value));
    check(aw_count <= aw_at_reset + 2, $sformatf(
          "soft reset: %0d bursts started after the request", aw_count - aw_at_reset));
    check(burst_count == aw_count && w_beat == 0, "soft reset: owed W beats not finished");
    check(b_count == 0, "soft reset: responses while stalled");
    $display("event soft reset: %0d bursts outstanding, %0d records dropped while draining",
             aw_count, drop_pulses);
    b_stall = 1'b0;
    wait_settled();
    reg_expect(EVT_STATUS, STATUS_RESET_DONE);
    reg_expect(EVT_CTRL, CTRL_ENABLE);
    reg_expect(PROD_INDEX, 0);
    reg_expect(CONS_INDEX, 0);
    check(b_count == aw_count, "soft reset: acknowledged before every response");
    expect_counts("soft reset", burst_count, emitted - burst_count);

    // The ring starts again at its base
    clear_monitor();
    matched = 0;
    skipped = 0;
    emitted = 0;
    drop_pulses = 0;
    expected.delete();
    aw_ready_percent = 100;
    w_ready_percent  = 100;
    offer(5, 50, 100, 0, 0);
    wait_settled();
    expect_counts("after soft reset", 5, 0);
    reg_expect(PROD_INDEX, 5);
  endtask

  // Reset with bursts outstanding, then an access in the first cycle after it
  task automatic test_reset();
    logic [31:0] rdata;
    bit err;
    int unsigned waited;
    $display("event reset: bursts outstanding, register access in the first cycle after");
    reset_all();
    configure(48'h0000_0004_0000, 32, 1'b1);
    w_ready_percent = 30;
    b_stall = 1'b1;
    offer(30, 100, 100, 100, 0);
    waited = 0;
    while (aw_count < 3 && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    check(aw_count >= 3, "reset: no bursts outstanding");
    $display("event reset: %0d bursts outstanding at reset", aw_count);

    // Hold reset and watch the manager outputs
    rst_n = 1'b0;
    offer_enable = 1'b0;
    @(negedge clk);
    for (int unsigned i = 0; i < 3; i++) begin
      @(negedge clk);
      check(!axi.awvalid && !axi.wvalid && !axi.bready, "reset: manager outputs active in reset");
    end

    // Release reset with a read already presented
    expected.delete();
    aw_count = 0;
    burst_count = 0;
    b_count = 0;
    drop_pulses = 0;
    skipped = 0;
    matched = 0;
    emitted = 0;
    b_last_due = 0;
    b_stall = 1'b0;
    w_ready_percent = 100;
    rst_n = 1'b1;
    regs.req_valid = 1'b1;
    regs.req_write = 1'b0;
    regs.req_addr = PROD_INDEX;
    regs.req_wstrb = '1;
    check(regs.req_ready, "reset: register access refused in the first cycle");
    @(negedge clk);
    regs.req_valid = 1'b0;
    while (!regs.rsp_valid) begin
      @(negedge clk);
    end
    rdata = regs.rsp_rdata;
    err   = regs.rsp_error;
    check(!err && rdata == 0, $sformatf("reset: first read %h error %0d", rdata, err));
    reg_expect(EVT_CTRL, 0);
    reg_expect(EVT_STATUS, 0);
    configure(48'h0000_0005_0000, 32, 1'b1);
    offer(10, 50, 100, 0, 0);
    wait_settled();
    expect_counts("after reset", 10, 0);
    reg_expect(PROD_INDEX, 10);
  endtask

  // Three records per slot: intake slows and nothing is lost
  task automatic test_burst();
    longint unsigned start_cycle;
    int unsigned start_accepted;
    int unsigned burst_cycles;
    int unsigned slots;
    $display("event burst: three records per slot, reservations hold intake");
    reset_all();
    configure(48'h0000_0100_0000, 4096, 1'b1);
    consumer_period = 50;
    consumer_enable = 1'b1;
    start_cycle = cycle;
    start_accepted = accepted;
    hold_seen = 0;
    slots = 600;
    offer(slots, 100, 100, 100, 100);
    wait_offered();
    burst_cycles = int'(cycle - start_cycle);
    $display("event burst: %0d slots in %0d cycles (%0d%% intake), hold high %0d cycles",
             accepted - start_accepted, burst_cycles,
             100 * (accepted - start_accepted) / burst_cycles, hold_seen);
    check(hold_seen != 0, "burst: hold never rose");
    wait_settled();
    consumer_enable = 1'b0;
    expect_counts("burst", 3 * slots, 0);
    reg_expect(DROP_COUNT, 0);
    reg_expect(PROD_INDEX, 3 * slots);
  endtask

  // Refused ring settings
  task automatic test_bad_config();
    logic [31:0] rdata;
    bit err;
    $display("event config: bad base, bad size and writes while enabled answer SLVERR");
    reset_all();
    reg_expect(RING_SIZE, 1);
    reg_write(RING_BASE_LO, 32'h0000_1000);
    reg_write(RING_BASE_LO, 32'h0000_1800, 1'b1);
    reg_write(RING_BASE_LO, 32'h0000_2001, 1'b1);
    reg_expect(RING_BASE_LO, 32'h0000_1000);
    reg_write(RING_SIZE, 0, 1'b1);
    reg_write(RING_SIZE, 3, 1'b1);
    reg_write(RING_SIZE, 32'h0020_0000, 1'b1);
    reg_write(RING_SIZE, 32'h8000_0000, 1'b1);
    reg_expect(RING_SIZE, 1);
    reg_write(RING_SIZE, 32'h0010_0000);
    reg_expect(RING_SIZE, 32'h0010_0000);
    reg_write(RING_BASE_HI, 32'h0000_BEEF);
    reg_expect(RING_BASE_HI, 32'h0000_BEEF);
    reg_write(EVT_CTRL, CTRL_ENABLE);
    reg_write(RING_SIZE, 16, 1'b1);
    reg_write(RING_BASE_LO, 32'h0000_4000, 1'b1);
    reg_write(RING_BASE_HI, 32'h0000_0001, 1'b1);
    reg_expect(RING_SIZE, 32'h0010_0000);
    reg_expect(RING_BASE_LO, 32'h0000_1000);
    reg_expect(RING_BASE_HI, 32'h0000_BEEF);
    reg_access(1'b0, 12'h020, '0, rdata, err);
    check(err, "config: unmapped read answered OKAY");
    reg_access(1'b1, 12'hFFC, '0, rdata, err);
    check(err, "config: unmapped write answered OKAY");
  endtask

  initial begin
    string test_name;
    rst_n = 1'b0;
    regs.req_valid = 1'b0;
    regs.req_write = 1'b0;
    regs.req_addr = '0;
    regs.req_wdata = '0;
    regs.req_wstrb = '0;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "all";
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    if (test_name == "all" || test_name == "random") test_random();
    if (test_name == "all" || test_name == "prod") test_prod_after_response();
    if (test_name == "all" || test_name == "ring_full") test_ring_full();
    if (test_name == "all" || test_name == "disabled") test_disabled();
    if (test_name == "all" || test_name == "slverr") test_error_response(2'b10, "slverr");
    if (test_name == "all" || test_name == "decerr") test_error_response(2'b11, "decerr");
    if (test_name == "all" || test_name == "soft_reset") test_soft_reset();
    if (test_name == "all" || test_name == "reset") test_reset();
    if (test_name == "all" || test_name == "burst") test_burst();
    if (test_name == "all" || test_name == "config") test_bad_config();

    if (passed == 0) begin
      failed++;
      $error("no check ran for test %s", test_name);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "event tests failed");
    end
    $finish;
  end

  initial begin
    #2ms;
    $fatal(1, "timeout");
  end

endmodule
