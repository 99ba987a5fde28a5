// Event engine unit test

module ldn_event_tb;
  timeunit 1ns; timeprecision 1ps;
  import ldn_pkg::*;
  import ldn_tb_check_pkg::*;

  localparam int unsigned NUM_TIERS = 3;
  localparam int unsigned PIPE_LATENCY = STAGE_DECISION;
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
    int unsigned     records;
  } bresp_s;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           beats;
  } aw_s;

  int unsigned aw_ready_percent = 100;
  int unsigned w_ready_percent = 100;
  int unsigned b_min_delay = 1;
  int unsigned b_max_delay = 4;
  bit b_stall = 1'b0;
  aw_s aw_queue[$];
  logic [AXI_DATA_W-1:0] w_data[$];
  int unsigned w_lengths[$];
  int unsigned w_beat = 0;
  bresp_s b_queue[$];
  longint unsigned b_last_due = 0;
  logic [1:0] inject_resp[int unsigned];
  logic [AXI_DATA_W-1:0] host_mem[logic [AXI_ADDR_W-1:0]];

  // Monitor state, kept per reset or soft reset of the engine
  int unsigned aw_count = 0;
  int unsigned written = 0;
  int unsigned bursts_written = 0;
  int unsigned b_count = 0;
  int unsigned prod_model = 0;
  bit error_model = 1'b0;
  int unsigned burst_lengths[$];
  int unsigned drop_pulses = 0;
  int unsigned skipped = 0;
  int unsigned matched = 0;
  logic [AXI_ADDR_W-1:0] ring_base_model = '0;
  int unsigned ring_size_model = 1;

  // W throughput over a measured window
  bit w_measure = 1'b0;
  int unsigned w_measured_beats = 0;
  longint unsigned w_first_cycle = 0;
  longint unsigned w_last_cycle = 0;

  // Match one written record against the records still expected
  function automatic void match_record(input logic [AXI_ADDR_W-1:0] addr,
                                       input logic [RECORD_W-1:0] data);
    logic [AXI_ADDR_W-1:0] want_addr;
    int unsigned ring_slot;
    bit found;
    ring_slot = written % ring_size_model;
    want_addr = ring_base_model + AXI_ADDR_W'(RECORD_BYTES * ring_slot);
    check(addr == want_addr, $sformatf(
          "record %0d written at %h, expected %h", written, addr, want_addr));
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
    check(found, $sformatf("record %0d (%h) is not among the records expected", written, data));
    written++;
  endfunction

  // Check one whole burst and split it into records
  function automatic void match_burst(input aw_s aw, input int unsigned beats);
    logic [RECORD_W-1:0] data;
    int unsigned records;
    check(beats == aw.beats, $sformatf(
          "burst at %h has %0d W beats, AWLEN says %0d", aw.addr, beats, aw.beats));
    check(beats % 2 == 0 && beats >= 2 && beats <= 16, $sformatf(
          "burst at %h has %0d beats", aw.addr, beats));
    check(int'(aw.addr[11:0]) + 16 * beats <= 4096, $sformatf(
          "burst at %h of %0d beats crosses 4 KB", aw.addr, beats));
    records = beats / 2;
    for (int unsigned k = 0; k < records; k++) begin
      data = {w_data[1], w_data[0]};
      void'(w_data.pop_front());
      void'(w_data.pop_front());
      host_mem[aw.addr+32*k] = data[AXI_DATA_W-1:0];
      host_mem[aw.addr+32*k+16] = data[RECORD_W-1:AXI_DATA_W];
      match_record(aw.addr + AXI_ADDR_W'(32 * k), data);
    end
    burst_lengths.push_back(records);
  endfunction

  always @(posedge clk) begin
    bresp_s response;
    aw_s aw;
    int unsigned beats;
    longint unsigned due;
    if (!rst_n) begin
      axi.awready <= 1'b0;
      axi.wready <= 1'b0;
      axi.bvalid <= 1'b0;
      axi.bresp <= '0;
      axi.bid <= '0;
      aw_queue.delete();
      w_data.delete();
      w_lengths.delete();
      b_queue.delete();
      w_beat = 0;
    end else begin
      // Address channel
      if (axi.awvalid && axi.awready) begin
        check(
            axi.awlen[0] && axi.awlen <= 8'd15 && axi.awsize == 3'd4 && axi.awburst == 2'b01 &&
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
        aw.addr  = axi.awaddr;
        aw.beats = int'(axi.awlen) + 1;
        aw_queue.push_back(aw);
        aw_count++;
      end

      // Data channel
      if (axi.wvalid && axi.wready) begin
        check(axi.wstrb == '1, "partial strobes");
        check(w_beat < 16, "burst longer than 16 beats");
        w_data.push_back(axi.wdata);
        w_beat++;
        if (axi.wlast) begin
          w_lengths.push_back(w_beat);
          w_beat = 0;
        end
        if (w_measure) begin
          if (w_measured_beats == 0) begin
            w_first_cycle = cycle;
          end
          w_last_cycle = cycle;
          w_measured_beats++;
        end
      end

      // Store whole bursts and schedule their responses in order
      while (aw_queue.size() != 0 && w_lengths.size() != 0) begin
        aw = aw_queue.pop_front();
        beats = w_lengths.pop_front();
        match_burst(aw, beats);
        due = cycle + longint'($urandom_range(b_max_delay, b_min_delay));
        if (due < b_last_due) begin
          due = b_last_due;
        end
        b_last_due = due;
        response.due = due;
        response.resp = inject_resp.exists(bursts_written) ? inject_resp[bursts_written] : 2'b00;
        response.records = beats / 2;
        b_queue.push_back(response);
        bursts_written++;
      end

      // Response channel
      if (axi.bvalid && axi.bready) begin
        response = b_queue.pop_front();
        b_count++;
        if (response.resp[1]) begin
          error_model = 1'b1;
        end else if (!error_model) begin
          prod_model += response.records;
        end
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
          check(prod <= prod_model, $sformatf(
                "PROD_INDEX %0d ahead of %0d records answered", prod, prod_model));
          reg_write(CONS_INDEX, prod);
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------

  // Forget the indices after a completed soft reset or a reset
  task automatic clear_monitor();
    aw_count = 0;
    written = 0;
    bursts_written = 0;
    b_count = 0;
    prod_model = 0;
    error_model = 1'b0;
    b_last_due = 0;
    burst_lengths.delete();
  endtask

  // Forget the records too
  task automatic clear_records();
    clear_monitor();
    expected.delete();
    inject_resp.delete();
    drop_pulses = 0;
    skipped = 0;
    matched = 0;
    emitted = 0;
  endtask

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
    clear_records();
    b_stall = 1'b0;
    aw_ready_percent = 100;
    w_ready_percent = 100;
    b_min_delay = 1;
    b_max_delay = 4;
    rst_n = 1'b1;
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

  // Wait until every emitted record has been written or dropped and answered
  task automatic wait_settled();
    int unsigned waited = 0;
    wait_offered();
    while ((written + drop_pulses != emitted || b_queue.size() != 0 ||
            aw_queue.size() != 0) && waited < TIMEOUT_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    repeat (4) @(negedge clk);
    check(waited < TIMEOUT_CYCLES, $sformatf(
          "timeout: %0d written, %0d dropped, %0d emitted", written, drop_pulses, emitted));
  endtask

  // Offer records one per slot and let them reach the burst buffer
  task automatic offer_queued(input int unsigned count);
    offer(count, 100, 100, 0, 0);
    wait_offered();
    repeat (40) @(negedge clk);
  endtask

  // Hold W low from the next cycle on, or let it run at a given rate
  task automatic set_wready(input int unsigned percent);
    @(negedge clk);
    w_ready_percent = percent;
    @(negedge clk);
  endtask

  task automatic expect_counts(input string name, input int unsigned written_want,
                               input int unsigned dropped);
    check(written == written_want, $sformatf(
          "%s: %0d records written, expected %0d", name, written, written_want));
    check(drop_pulses == dropped, $sformatf(
          "%s: %0d records dropped, expected %0d", name, drop_pulses, dropped));
    check(expected.size() + skipped == dropped, $sformatf(
          "%s: %0d records left unmatched, expected %0d", name, expected.size() + skipped, dropped
          ));
  endtask

  // Length of the burst that holds record index, or 0 when it starts no burst boundary
  function automatic int unsigned burst_ending_at(input int unsigned index);
    int unsigned end_index = 0;
    foreach (burst_lengths[i]) begin
      end_index += burst_lengths[i];
      if (end_index == index + 1) begin
        return burst_lengths[i];
      end
    end
    return 0;
  endfunction

  function automatic string lengths_text();
    string text = "";
    foreach (burst_lengths[i]) begin
      text = {text, $sformatf(" %0d", burst_lengths[i])};
    end
    return text;
  endfunction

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
    check(value == prod_model, $sformatf(
          "random: PROD_INDEX %0d, %0d records answered", value, prod_model));
    check(prod_model == written, "random: not every written record completed");
    reg_read(DROP_COUNT, value);
    check(value == drop_pulses, $sformatf("random: DROP_COUNT %0d, %0d drops", value, drop_pulses));
    $display("event random: %0d written in %0d bursts, %0d dropped, %0d hold cycles", written,
             bursts_written, drop_pulses, hold_seen);
  endtask

  // PROD_INDEX moves only when a response returns, by its burst's records
  task automatic test_prod_after_response();
    int unsigned waited;
    int unsigned bursts;
    $display("event prod: PROD_INDEX waits for each B response");
    reset_all();
    configure(48'h0000_0010_0000, 16, 1'b1);
    b_stall = 1'b1;
    set_wready(0);
    offer_queued(1);
    offer_queued(5);
    set_wready(100);
    waited = 0;
    while (written != 6 && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    check(written == 6, "prod: six records not written");
    repeat (50) @(negedge clk);
    reg_expect(PROD_INDEX, 0);
    reg_expect(EVT_STATUS, STATUS_OUTSTANDING);
    bursts = bursts_written;
    $display("event prod: six records in %0d bursts:%s", bursts, lengths_text());
    check(bursts == 2 && burst_lengths[1] == 5, "prod: five queued records not in one burst");
    for (int unsigned i = 1; i <= bursts; i++) begin
      @(negedge clk);
      b_stall = 1'b0;
      while (b_count != i) begin
        @(negedge clk);
        b_stall = 1'b1;
      end
      b_stall = 1'b1;
      repeat (3) @(negedge clk);
      reg_expect(PROD_INDEX, prod_model);
    end
    reg_expect(PROD_INDEX, 6);
    reg_expect(EVT_STATUS, 0);
    b_stall = 1'b0;
    expect_counts("prod", 6, 0);
  endtask

  // Every burst length from 1 to 8, built while W is held
  task automatic test_lengths();
    int unsigned last;
    $display("event lengths: bursts of 1 to 8 records");
    reset_all();
    configure(48'h0000_0006_0000, 256, 1'b1);
    for (int unsigned length = 1; length <= 8; length++) begin
      set_wready(0);
      offer_queued(1);
      offer_queued(length);
      set_wready(100);
      wait_settled();
      last = burst_lengths.size();
      check(last >= 2 && burst_lengths[last-2] == 1 && burst_lengths[last-1] == length, $sformatf(
            "lengths: %0d queued records gave bursts%s", length, lengths_text()));
    end
    $display("event lengths: bursts%s", lengths_text());
    expect_counts("lengths", 44, 0);
    reg_expect(PROD_INDEX, 44);

    // A lone record on an idle bus leaves at once as a two-beat burst
    offer(1, 100, 100, 0, 0);
    wait_settled();
    check(burst_lengths[burst_lengths.size()-1] == 1, "lengths: lone record not sent alone");
    expect_counts("lone record", 45, 0);
  endtask

  // A burst stops at a 4 KB page
  task automatic test_page_cut();
    $display("event page cut: a burst stops at a 4 KB boundary");
    reset_all();
    configure(48'h0000_0007_0000, 256, 1'b1);
    offer(123, 100, 100, 0, 0);
    wait_settled();
    set_wready(0);
    offer_queued(1);
    offer_queued(8);
    set_wready(50);
    wait_settled();
    $display("event page cut: bursts%s", lengths_text());
    check(burst_ending_at(127) == 4, "page cut: records 124 to 127 not one burst");
    check(burst_ending_at(131) != 0, "page cut: record 131 not the end of a burst");
    expect_counts("page cut", 132, 0);
    reg_expect(PROD_INDEX, 132);
    w_ready_percent = 100;
  endtask

  // A burst stops at the wrap of a four-record ring
  task automatic test_wrap_cut();
    $display("event wrap cut: a burst stops at the wrap of a 4-record ring");
    reset_all();
    configure(48'h0000_0008_0000, 4, 1'b1);
    offer(2, 100, 100, 0, 0);
    wait_settled();
    reg_write(CONS_INDEX, 2);
    set_wready(0);
    offer_queued(1);
    offer_queued(4);
    set_wready(50);
    wait_settled();
    $display("event wrap cut: bursts%s", lengths_text());
    check(burst_ending_at(2) == 1, "wrap cut: record 2 not alone");
    check(burst_ending_at(3) == 1, "wrap cut: record 3 in the ring's last slot not cut");
    check(burst_ending_at(5) != 0, "wrap cut: record 5 not the end of a burst");
    expect_counts("wrap cut", 6, 1);
    reg_expect(PROD_INDEX, 6);
    reg_expect(DROP_COUNT, 1);
    w_ready_percent = 100;
  endtask

  // A burst stops where the ring fills
  task automatic test_ring_space();
    $display("event ring space: the ring fills in the middle of a burst");
    reset_all();
    configure(48'h0000_0009_0000, 16, 1'b1);
    offer(15, 100, 100, 0, 0);
    wait_settled();
    reg_write(CONS_INDEX, 3);
    set_wready(0);
    offer_queued(1);
    offer_queued(6);
    set_wready(100);
    wait_settled();
    $display("event ring space: bursts%s", lengths_text());
    check(burst_ending_at(18) == 3, "ring space: records 16 to 18 not one burst");
    expect_counts("ring space", 19, 3);
    reg_expect(PROD_INDEX, 19);
    reg_expect(DROP_COUNT, 3);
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

  // An error on a long burst with others outstanding stops the engine
  task automatic test_error_response(input logic [1:0] resp, input string name);
    int unsigned aw_before;
    int unsigned waited;
    $display("event %s: error on an 8-record burst, later bursts drain without completing", name);
    reset_all();
    configure(48'h0000_0002_0000, 256, 1'b1);
    inject_resp[1] = resp;

    // Write a lone record, an 8-record burst and six more with every response held
    b_stall = 1'b1;
    set_wready(0);
    offer_queued(1);
    offer_queued(14);
    set_wready(100);
    waited = 0;
    while (written != 15 && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    check(written == 15 && !error, $sformatf(
          "%s: %0d records written before the responses", name, written));
    check(bursts_written >= 3 && burst_lengths[1] == 8, $sformatf(
          "%s: bursts%s", name, lengths_text()));
    reg_expect(EVT_STATUS, STATUS_OUTSTANDING);

    // The second response fails; PROD_INDEX keeps the first burst only
    b_stall = 1'b0;
    wait_settled();
    $display("event %s: bursts%s, PROD_INDEX model %0d", name, lengths_text(), prod_model);
    check(error, $sformatf("%s: error output low", name));
    check(prod_model == 1, $sformatf("%s: model completed %0d records", name, prod_model));
    reg_expect(EVT_STATUS, STATUS_ERROR);
    reg_expect(PROD_INDEX, 1);
    check(b_count == bursts_written, $sformatf(
          "%s: %0d responses for %0d bursts", name, b_count, bursts_written));

    // Stopped: later records are dropped and nothing is issued
    aw_before = aw_count;
    offer(10, 50, 100, 0, 0);
    wait_settled();
    check(aw_count == aw_before, $sformatf("%s: bursts issued while stopped", name));
    expect_counts(name, 15, 10);
    reg_expect(DROP_COUNT, 10);
    reg_expect(PROD_INDEX, 1);
    check(error, $sformatf("%s: error not sticky", name));

    // Recover with a soft reset
    reg_write(EVT_CTRL, CTRL_ENABLE | CTRL_SOFT_RESET);
    repeat (10) @(negedge clk);
    reg_expect(EVT_STATUS, STATUS_RESET_DONE);
    reg_expect(EVT_CTRL, CTRL_ENABLE);
    reg_expect(PROD_INDEX, 0);
    check(!error, $sformatf("%s: error output still high after soft reset", name));
    clear_records();
    offer(6, 50, 100, 0, 0);
    wait_settled();
    expect_counts({name, " recovery"}, 6, 0);
    reg_expect(PROD_INDEX, 6);
  endtask

  // Present a read in the first cycle after the soft reset acknowledges
  task automatic read_after_drain(input logic [11:0] addr, input logic [31:0] want);
    int unsigned waited = 0;
    while (!u_dut.u_regs.finish_drain && waited < TIMEOUT_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    check(waited < TIMEOUT_CYCLES, "soft reset: drain never ended");
    @(negedge clk);
    regs.req_valid = 1'b1;
    regs.req_write = 1'b0;
    regs.req_addr  = addr;
    regs.req_wstrb = '1;
    check(regs.req_ready, "soft reset: register access refused in the first cycle after");
    @(negedge clk);
    regs.req_valid = 1'b0;
    while (!regs.rsp_valid) begin
      @(negedge clk);
    end
    check(!regs.rsp_error && regs.rsp_rdata == want, $sformatf(
          "soft reset: first read of %h gave %h, expected %h", addr, regs.rsp_rdata, want));
  endtask

  // Soft reset with long bursts outstanding drains, then acknowledges
  task automatic test_soft_reset();
    int unsigned aw_at_reset;
    int unsigned waited;
    int unsigned longest;
    logic [31:0] value;
    $display("event soft reset: drain with long bursts outstanding, then acknowledge");
    reset_all();
    configure(48'h0000_0003_0000, 64, 1'b1);
    aw_ready_percent = 50;
    b_stall = 1'b1;
    set_wready(0);
    offer(40, 100, 100, 100, 100);
    repeat (80) @(negedge clk);
    set_wready(40);
    waited = 0;
    while (aw_count < 2 && waited < 2000) begin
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
    check(bursts_written == aw_count && w_beat == 0, "soft reset: owed W beats not finished");
    check(b_count == 0, "soft reset: responses while stalled");
    longest = 0;
    foreach (burst_lengths[i]) begin
      longest = (burst_lengths[i] > longest) ? burst_lengths[i] : longest;
    end
    check(longest == 8, $sformatf("soft reset: no 8-record burst outstanding:%s", lengths_text()));
    $display("event soft reset: bursts%s outstanding, %0d records dropped while draining",
             lengths_text(), drop_pulses);
    b_stall = 1'b0;
    read_after_drain(EVT_STATUS, STATUS_RESET_DONE);
    wait_settled();
    reg_expect(EVT_STATUS, STATUS_RESET_DONE);
    reg_expect(EVT_CTRL, CTRL_ENABLE);
    reg_expect(PROD_INDEX, 0);
    reg_expect(CONS_INDEX, 0);
    check(b_count == aw_count, "soft reset: acknowledged before every response");
    expect_counts("soft reset", written, emitted - written);

    // The ring starts again at its base
    clear_records();
    aw_ready_percent = 100;
    w_ready_percent  = 100;
    offer(5, 50, 100, 0, 0);
    wait_settled();
    expect_counts("after soft reset", 5, 0);
    reg_expect(PROD_INDEX, 5);
  endtask

  // Reset with a long burst half sent, then an access in the first cycle after it
  task automatic test_reset();
    logic [31:0] rdata;
    bit err;
    int unsigned waited;
    $display("event reset: long burst half sent, register access in the first cycle after");
    reset_all();
    configure(48'h0000_0004_0000, 32, 1'b1);
    b_stall = 1'b1;
    set_wready(0);
    offer(30, 100, 100, 100, 0);
    repeat (80) @(negedge clk);
    set_wready(30);
    waited = 0;
    while (!(bursts_written >= 1 && w_beat >= 5) && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    check(bursts_written >= 1 && w_beat >= 5, "reset: no long burst half sent");
    $display("event reset: %0d beats of a burst sent, %0d bursts outstanding at reset", w_beat,
             aw_count);

    // Hold reset and watch the manager outputs
    rst_n = 1'b0;
    offer_enable = 1'b0;
    @(negedge clk);
    for (int unsigned i = 0; i < 3; i++) begin
      @(negedge clk);
      check(!axi.awvalid && !axi.wvalid && !axi.bready, "reset: manager outputs active in reset");
    end

    // Release reset with a read already presented
    clear_records();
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

  // Denial storm: three records per slot, W must stay busy every cycle
  task automatic test_burst();
    longint unsigned start_cycle;
    int unsigned start_accepted;
    int unsigned burst_cycles;
    int unsigned slots;
    int unsigned span;
    int unsigned full_bursts;
    $display("event burst: three records per slot, reservations hold intake, W never idles");
    reset_all();
    configure(48'h0000_0100_0000, 4096, 1'b1);
    consumer_period = 50;
    consumer_enable = 1'b1;
    start_cycle = cycle;
    start_accepted = accepted;
    hold_seen = 0;
    slots = 600;
    w_measured_beats = 0;
    w_measure = 1'b1;
    offer(slots, 100, 100, 100, 100);
    wait_offered();
    burst_cycles = int'(cycle - start_cycle);
    $display("event burst: %0d slots in %0d cycles (%0d%% intake), hold high %0d cycles",
             accepted - start_accepted, burst_cycles,
             100 * (accepted - start_accepted) / burst_cycles, hold_seen);
    check(hold_seen != 0, "burst: hold never rose");
    wait_settled();
    w_measure = 1'b0;
    consumer_enable = 1'b0;
    span = int'(w_last_cycle - w_first_cycle) + 1;
    full_bursts = 0;
    foreach (burst_lengths[i]) begin
      full_bursts += int'(burst_lengths[i] == 8);
    end
    $display("event burst: %0d W beats in %0d cycles, %0d bursts, %0d of 8 records",
             w_measured_beats, span, bursts_written, full_bursts);
    check(w_measured_beats == span, $sformatf(
          "burst: W idle for %0d cycles while records were queued", span - w_measured_beats));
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
    if (test_name == "all" || test_name == "lengths") test_lengths();
    if (test_name == "all" || test_name == "page_cut") test_page_cut();
    if (test_name == "all" || test_name == "wrap_cut") test_wrap_cut();
    if (test_name == "all" || test_name == "ring_space") test_ring_space();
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
