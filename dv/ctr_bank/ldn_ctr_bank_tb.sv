// Counter bank unit test

module ldn_ctr_bank_tb;
  timeunit 1ns; timeprecision 1ps;
  import ldn_pkg::*;

  parameter int unsigned CTR_ENTRIES = CTR_ENTRIES_DEFAULT;
  parameter int unsigned POOL_ENTRIES = WB_POOL_ENTRIES;
  parameter int unsigned WB_PORTS = 2;

  localparam int unsigned ROWS = CTR_ENTRIES / (NUM_BANKS * NUM_WAYS);
  localparam int unsigned WAYS_PER_BANK = ROWS * NUM_WAYS;

  // Stages of a slot as the counter path places them
  localparam int READ_STAGE = STAGE_TIER;
  localparam int WRITE_STAGE = 21;

  localparam int RANDOM_CYCLES = 20000;
  localparam int NARROW_CYCLES = 20000;
  localparam int HOT_CYCLES = 4000;
  localparam int ONE_BANK_SLOTS = 12000;

  typedef enum int {
    KEYS_RANDOM,
    KEYS_NARROW,
    KEYS_HOT,
    KEYS_ONE_BANK
  } key_mode_e;

  typedef struct packed {
    logic [BANK_W-1:0]    bank;
    logic [ROW_W_MAX-1:0] row;
  } read_op_t;

  typedef struct packed {
    logic       en;
    ctr_write_t wr;
  } write_op_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_busy;

  ldn_ctr_rd_if rd_if ();
  ldn_ctr_wr_if wr_if ();
  ldn_resv_if resv_if ();
  ldn_scrub_if scrub_if ();

  ldn_ctr_bank #(
      .CTR_ENTRIES (CTR_ENTRIES),
      .POOL_ENTRIES(POOL_ENTRIES),
      .WB_PORTS    (WB_PORTS)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .rd       (rd_if),
      .wr       (wr_if),
      .resv     (resv_if),
      .scrub    (scrub_if),
      .init_busy(init_busy)
  );

  always #1 clk = ~clk;

  int unsigned passed = 0;
  int unsigned failed = 0;
  int cycle = 0;

  // Traffic schedule, by cycle
  read_op_t read_plan[int];
  write_op_t write_plan[int];
  bit accept_plan[int];

  // Reference state and expected returns
  ctr_way_t model[int];
  ctr_row_t expected[int];
  read_op_t issued[int];
  ctr_row_t returned[int];

  // Ingress stand-in
  logic tready;
  int reserved;
  int accepted;
  int hold_cycles;
  bit traffic_on;
  key_mode_e key_mode;
  int accept_percent;
  int write_percent;
  int key_counter;
  logic [BANK_W-1:0] hot_bank;
  logic [ROW_W_MAX-1:0] hot_row;
  logic [WAY_IDX_W-1:0] hot_way;

  // Compare one value and keep the tally
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic int way_key(input logic [BANK_W-1:0] bank, input logic [ROW_W_MAX-1:0] row,
                                 input logic [WAY_IDX_W-1:0] way);
    return (int'(bank) * ROWS + int'(row)) * NUM_WAYS + int'(way);
  endfunction

  function automatic ctr_way_t model_way(input int key);
    return model.exists(key) ? model[key] : '0;
  endfunction

  function automatic ctr_row_t model_row(input logic [BANK_W-1:0] bank,
                                         input logic [ROW_W_MAX-1:0] row);
    ctr_row_t row_data;
    for (int w = 0; w < NUM_WAYS; w++) begin
      row_data[w] = model_way(way_key(bank, row, WAY_IDX_W'(w)));
    end
    return row_data;
  endfunction

  function automatic ctr_way_t random_way();
    logic [CTR_WAY_W-1:0] bits;
    for (int chunk = 0; chunk < CTR_WAY_W; chunk += 32) begin
      bits = (bits << 32) | CTR_WAY_W'($urandom);
    end
    return ctr_way_t'(bits);
  endfunction

  function automatic logic [ROW_W_MAX-1:0] random_row();
    return ROW_W_MAX'($urandom_range(ROWS - 1));
  endfunction

  // Plan one read, one write or one accept
  function automatic void plan_read(input int at, input logic [BANK_W-1:0] bank,
                                    input logic [ROW_W_MAX-1:0] row);
    if (read_plan.exists(at)) begin
      $fatal(1, "testbench: two reads planned in cycle %0d", at);
    end
    read_plan[at] = '{bank: bank, row: row};
  endfunction

  function automatic void plan_write(input int at, input logic en, input logic [BANK_W-1:0] bank,
                                     input logic [ROW_W_MAX-1:0] row,
                                     input logic [WAY_IDX_W-1:0] way, input ctr_way_t data);
    if (write_plan.exists(at)) begin
      $fatal(1, "testbench: two writes planned in cycle %0d", at);
    end
    write_plan[at] = '{en: en, wr: '{bank: bank, row: row, way: way, data: data}};
  endfunction

  // A slot reserves at least one cycle before its write
  function automatic void plan_slot_write(
      input int at, input logic en, input logic [BANK_W-1:0] bank, input logic [ROW_W_MAX-1:0] row,
      input logic [WAY_IDX_W-1:0] way, input ctr_way_t data);
    int accept_at;
    accept_at = at - 1;
    while (accept_plan.exists(
        accept_at
    )) begin
      accept_at--;
    end
    accept_plan[accept_at] = 1'b1;
    plan_write(at, en, bank, row, way, data);
  endfunction

  // Key of the next slot under the current mode
  task automatic next_key(output logic [BANK_W-1:0] bank, output logic [ROW_W_MAX-1:0] row,
                          output logic [WAY_IDX_W-1:0] way);
    case (key_mode)
      KEYS_RANDOM: begin
        bank = BANK_W'($urandom);
        row  = random_row();
        way  = WAY_IDX_W'($urandom);
      end
      KEYS_NARROW: begin
        bank = BANK_W'($urandom_range(1));
        row  = ROW_W_MAX'($urandom_range(1));
        way  = WAY_IDX_W'($urandom);
      end
      KEYS_HOT: begin
        bank = hot_bank;
        row  = hot_row;
        way  = hot_way;
      end
      default: begin
        bank = hot_bank;
        row  = ROW_W_MAX'((key_counter / NUM_WAYS) % ROWS);
        way  = WAY_IDX_W'(key_counter % NUM_WAYS);
        key_counter++;
      end
    endcase
  endtask

  // Start a slot as the counter path would run it
  task automatic start_slot();
    logic [BANK_W-1:0] bank;
    logic [ROW_W_MAX-1:0] row;
    logic [WAY_IDX_W-1:0] way;
    logic en;
    next_key(bank, row, way);
    en = ($urandom_range(99) < write_percent);
    plan_read(cycle + READ_STAGE, bank, row);
    plan_write(cycle + WRITE_STAGE, en, bank, row, way, random_way());
  endtask

  // Run one cycle: check the return, accept, drive and update the model
  task automatic step();
    logic accept;
    logic hold_now;
    logic busy_now;

    hold_now = resv_if.hold;
    busy_now = init_busy;

    // Read return
    if (rd_if.rd_data_valid === 1'b1) begin
      returned[cycle-CTR_RD_LATENCY] = rd_if.rd_data;
    end
    if (expected.exists(cycle)) begin
      check(rd_if.rd_data_valid === 1'b1, "read did not return after three cycles");
      for (int w = 0; w < NUM_WAYS; w++) begin
        check(rd_if.rd_data[w] === expected[cycle][w], $sformatf(
              "bank %0d row %0d way %0d: read %h, expected %h",
              issued[cycle-CTR_RD_LATENCY].bank,
              issued[cycle-CTR_RD_LATENCY].row,
              w,
              rd_if.rd_data[w],
              expected[cycle][w]
              ));
      end
      expected.delete(cycle);
      issued.delete(cycle - CTR_RD_LATENCY);
    end else if (rd_if.rd_data_valid !== 1'b0 && rst_n === 1'b1) begin
      check(1'b0, "unexpected read return");
    end

    // Accept a slot when ready
    accept = 1'b0;
    if (accept_plan.exists(cycle)) begin
      check(tready === 1'b1, "planned slot while held");
      accept = 1'b1;
      accept_plan.delete(cycle);
    end else if (traffic_on && tready && ($urandom_range(99) < accept_percent)) begin
      accept = 1'b1;
      start_slot();
    end
    resv_if.accept = accept;
    if (accept) begin
      reserved++;
      accepted++;
    end

    // Drive the read
    if (read_plan.exists(cycle)) begin
      rd_if.rd_valid = 1'b1;
      rd_if.rd_bank  = read_plan[cycle].bank;
      rd_if.rd_row   = read_plan[cycle].row;
      issued[cycle]  = read_plan[cycle];
      read_plan.delete(cycle);
    end else begin
      rd_if.rd_valid = 1'b0;
      rd_if.rd_bank  = BANK_W'($urandom);
      rd_if.rd_row   = ROW_W_MAX'($urandom);
    end

    // Drive the write and apply it to the model
    if (write_plan.exists(cycle)) begin
      wr_if.wr_valid = 1'b1;
      wr_if.wr_en    = write_plan[cycle].en;
      wr_if.wr       = write_plan[cycle].wr;
      if (write_plan[cycle].en) begin
        model[way_key(wr_if.wr.bank, wr_if.wr.row, wr_if.wr.way)] = wr_if.wr.data;
      end
      check(reserved > 0, "write without a reservation");
      reserved--;
      write_plan.delete(cycle);
    end else begin
      wr_if.wr_valid = 1'b0;
      wr_if.wr_en = 1'($urandom);
      wr_if.wr = '{
          bank: BANK_W'($urandom),
          row: random_row(),
          way: WAY_IDX_W'($urandom),
          data: random_way()
      };
    end

    // Take the expected row of the read two cycles back
    if (issued.exists(cycle - 2)) begin
      expected[cycle+1] = model_row(issued[cycle-2].bank, issued[cycle-2].row);
    end

    if (hold_now === 1'b1) begin
      hold_cycles++;
    end
    tready = !hold_now && !busy_now;

    @(negedge clk);
    cycle++;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  // Let every planned operation finish
  task automatic drain();
    traffic_on = 1'b0;
    while (read_plan.size() != 0 || write_plan.size() != 0 || accept_plan.size() != 0 ||
           expected.size() != 0) begin
      step();
    end
    run(4);
    check(reserved == 0, $sformatf("%0d reservations left after drain", reserved));
  endtask

  task automatic clear_plan();
    read_plan.delete();
    write_plan.delete();
    accept_plan.delete();
    expected.delete();
    issued.delete();
    returned.delete();
    model.delete();
    reserved = 0;
  endtask

  // Reset and wait for the initialization pass
  task automatic reset_and_init(input int reset_cycles);
    int init_cycles;
    rst_n = 1'b0;
    for (int i = 0; i < reset_cycles; i++) begin
      clear_plan();
      step();
      if (i > 0) begin
        check(rd_if.rd_data_valid === 1'b0, "read return during reset");
        check(resv_if.hold === 1'b1, "hold low during reset");
      end
    end
    rst_n = 1'b1;
    init_cycles = 0;
    while (init_busy !== 1'b0) begin
      check(resv_if.hold === 1'b1, "hold low during initialization");
      step();
      init_cycles++;
      if (init_cycles > ROWS + 10) begin
        $fatal(1, "initialization did not end");
      end
    end
    check(init_cycles == ROWS, $sformatf(
          "initialization took %0d cycles, expected %0d", init_cycles, ROWS));
  endtask

  // Read every row of every bank
  task automatic read_all();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int row = 0; row < ROWS; row++) begin
        plan_read(cycle + 1 + bank * ROWS + row, BANK_W'(bank), ROW_W_MAX'(row));
      end
    end
    drain();
  endtask

  task automatic traffic(input key_mode_e mode, input int cycles, input int accept_pct,
                         input int write_pct);
    key_mode = mode;
    accept_percent = accept_pct;
    write_percent = write_pct;
    traffic_on = 1'b1;
    run(cycles);
    drain();
  endtask

  // Writes at every offset around one read
  task automatic test_bypass_window();
    int r;
    logic [ROW_W_MAX-1:0] row;
    ctr_way_t data;
    ctr_way_t old_way;
    $display("ctr_bank: write at r-6 .. r+4 around a read at r");
    for (int offset = -6; offset <= 4; offset++) begin
      r = cycle + 10;
      row = ROW_W_MAX'(100 + offset + 6);
      old_way = model_way(way_key(3'd5, row, 2'd1));
      data = random_way();
      plan_slot_write(r + offset, 1'b1, 3'd5, row, 2'd1, data);
      plan_read(r, 3'd5, row);
      drain();
      check(returned.exists(r), "bypass window read missing");
      if (offset <= 2) begin
        check(returned[r][1] === data, $sformatf("write at offset %0d not seen", offset));
      end else begin
        check(returned[r][1] === old_way, $sformatf("write at offset %0d seen too early", offset));
      end
    end
  endtask

  // Back-to-back writes to one way with reads all around them
  task automatic test_merge();
    int start;
    $display("ctr_bank: back-to-back writes to one way");
    for (int run_index = 0; run_index < 8; run_index++) begin
      start = cycle + 8;
      for (int i = 0; i < 6; i++) begin
        plan_slot_write(start + i, 1'b1, 3'd2, 13'd7, WAY_IDX_W'(run_index), random_way());
      end
      for (int i = -4; i < 14; i++) begin
        if ((i + run_index) % (1 + run_index % 3) == 0) begin
          plan_read(start + i, 3'd2, 13'd7);
        end
      end
      drain();
    end
  endtask

  // Two keys of one row commit back to back around a write-back
  task automatic test_two_keys_one_row();
    int start;
    int final_read;
    ctr_way_t last_a;
    ctr_way_t last_b;
    $display("ctr_bank: two keys in one row around write-backs");
    for (int spacing = 1; spacing <= 4; spacing++) begin
      start = cycle + 8;
      for (int k = 0; k < 24; k++) begin
        last_a = random_way();
        last_b = random_way();
        plan_slot_write(start + 2 * spacing * k, 1'b1, 3'd6, 13'd33, 2'd0, last_a);
        plan_slot_write(start + 2 * spacing * k + spacing, 1'b1, 3'd6, 13'd33, 2'd1, last_b);
        plan_read(start + 2 * spacing * k + 1, 3'd6, 13'd33);
        if (spacing > 1) begin
          plan_read(start + 2 * spacing * k + spacing + 1, 3'd6, 13'd33);
        end
      end
      drain();
      final_read = cycle + 1;
      plan_read(final_read, 3'd6, 13'd33);
      drain();
      check(returned[final_read][0] === last_a && returned[final_read][1] === last_b,
            "two keys: final row lost a way");
    end
  endtask

  // Fill the pool with reservations, then with entries pinned by reads
  task automatic test_full_pool();
    int start;
    int count;
    int held_at;
    $display("ctr_bank: full pool with hold");

    // Reserve until the hold stops intake
    count = 0;
    start = cycle;
    while (cycle - start < 3 * POOL_ENTRIES) begin
      if (tready) begin
        accept_plan[cycle] = 1'b1;
        count++;
      end
      step();
    end
    check(count == POOL_ENTRIES, $sformatf(
          "reserved %0d before the hold, expected %0d", count, POOL_ENTRIES));
    check(resv_if.hold === 1'b1, "hold low with every entry reserved");

    // Turn reservations into entries while their bank is read every cycle
    start = cycle + 2;
    for (int i = 0; i < POOL_ENTRIES + 60; i++) begin
      plan_read(start + i, 3'd3, ROW_W_MAX'(i % 16));
    end
    for (int i = 0; i < POOL_ENTRIES; i++) begin
      if (i < POOL_ENTRIES - 8) begin
        plan_write(start + i, 1'b1, 3'd3, ROW_W_MAX'(i / NUM_WAYS), WAY_IDX_W'(i), random_way());
      end else begin
        plan_write(start + i, 1'b1, 3'd3, ROW_W_MAX'(i % 4), WAY_IDX_W'(i), random_way());
      end
    end
    held_at = -1;
    while (read_plan.size() != 0) begin
      if (cycle > start + POOL_ENTRIES + 2 && tready !== 1'b1) begin
        held_at = cycle;
      end
      step();
    end
    check(held_at == -1, "hold stayed high after merges released entries");
    drain();

    // Pin a full pool of entries and check the hold stays up
    count = 0;
    while (count < POOL_ENTRIES) begin
      if (tready) begin
        accept_plan[cycle] = 1'b1;
        plan_write(cycle + 2, 1'b1, 3'd4, ROW_W_MAX'(200 + count / NUM_WAYS), WAY_IDX_W'(count),
                   random_way());
        count++;
      end
      plan_read(cycle + 1, 3'd4, ROW_W_MAX'(count % 5));
      step();
    end
    for (int i = 0; i < 40; i++) begin
      check(resv_if.hold === 1'b1, "hold low with the pool full of pinned entries");
      plan_read(cycle + 1, 3'd4, ROW_W_MAX'(200 + i % 16));
      step();
    end
    check(resv_if.hold === 1'b1, "hold low with the pool full of pinned entries");

    // Release the bank and expect write-backs to end the hold at once
    step();
    count = 0;
    while (resv_if.hold === 1'b1 && count < POOL_ENTRIES) begin
      step();
      count++;
    end
    $display("ctr_bank: hold ended %0d cycles after the last read", count + 1);
    check(count <= RESV_HOLD_MARGIN + 3, "pinned pool did not drain");
    drain();
    start = cycle + 1;
    for (int i = 0; i < POOL_ENTRIES / NUM_WAYS; i++) begin
      plan_read(start + i, 3'd4, ROW_W_MAX'(200 + i));
    end
    drain();
  endtask

  // Distinct keys in one bank, measured against half a slot per cycle
  task automatic test_one_bank();
    int  first;
    int  last;
    int  half_count;
    int  half_cycle;
    real rate;
    real late_rate;
    $display("ctr_bank: distinct keys in one bank");
    key_mode = KEYS_ONE_BANK;
    hot_bank = 3'd1;
    key_counter = 0;
    accept_percent = 100;
    write_percent = 100;
    accepted = 0;
    hold_cycles = 0;
    traffic_on = 1'b1;
    first = -1;
    half_cycle = 0;
    half_count = 0;
    while (accepted < ONE_BANK_SLOTS) begin
      if (first < 0 && tready) begin
        first = cycle;
      end
      if (accepted == ONE_BANK_SLOTS / 2 && half_cycle == 0) begin
        half_cycle = cycle;
        half_count = accepted;
      end
      last = cycle;
      step();
    end
    traffic_on = 1'b0;
    rate = real'(accepted) / real'(last - first + 1);
    late_rate = real'(accepted - half_count) / real'(last - half_cycle + 1);
    $display(
        "ctr_bank: one bank: %0d slots in %0d cycles, %0.4f per cycle (%0.4f in the second half), hold in %0d cycles",
        accepted, last - first + 1, rate, late_rate, hold_cycles);
    check(rate >= 0.5, $sformatf("one-bank throughput %0.4f below 0.5", rate));
    check(hold_cycles > 0, "one-bank traffic never held");
    drain();
  endtask

  // Full-rate traffic that must never hold
  task automatic test_no_hold(input key_mode_e mode, input int cycles, input string name);
    $display("ctr_bank: %s keys at one slot per cycle", name);
    accepted = 0;
    hold_cycles = 0;
    traffic(mode, cycles, 100, 90);
    $display("ctr_bank: %s: %0d slots in %0d cycles, hold in %0d cycles", name, accepted, cycles,
             hold_cycles);
    check(accepted == cycles, $sformatf("%s keys: %0d slots in %0d cycles", name, accepted, cycles
          ));
    check(hold_cycles == 0, $sformatf("%s keys: hold in %0d cycles", name, hold_cycles));
  endtask

  // Walk the scrubber over every way and past the wrap
  task automatic test_scrub_walk();
    int position;
    int takes;
    $display("ctr_bank: scrubber walk over %0d ways", NUM_BANKS * WAYS_PER_BANK);
    position = int'(scrub_if.row) * NUM_BANKS * NUM_WAYS + int'(scrub_if.bank) * NUM_WAYS +
        int'(scrub_if.way);
    check(position == 0, "scrubber not at zero after reset");
    takes = 0;
    while (takes < NUM_BANKS * WAYS_PER_BANK + 40) begin
      scrub_if.take = ($urandom_range(3) != 0);
      if (scrub_if.take) begin
        takes++;
        position = (position + 1) % (NUM_BANKS * WAYS_PER_BANK);
      end
      step();
      if ((scrub_if.way !== WAY_IDX_W'(position % NUM_WAYS)) ||
          (scrub_if.bank !== BANK_W'((position / NUM_WAYS) % NUM_BANKS)) ||
          (scrub_if.row !== ROW_W_MAX'(position / (NUM_WAYS * NUM_BANKS)))) begin
        check(1'b0, $sformatf(
              "scrubber at bank %0d row %0d way %0d, expected position %0d",
              scrub_if.bank,
              scrub_if.row,
              scrub_if.way,
              position
              ));
      end
    end
    scrub_if.take = 1'b0;
    check(position == takes % (NUM_BANKS * WAYS_PER_BANK), "scrubber walk count");
  endtask

  // Reset with slots in flight, then read in the first cycle after init
  task automatic test_reset_mid_traffic();
    int first_read;
    $display("ctr_bank: reset in mid-traffic");
    key_mode = KEYS_NARROW;
    accept_percent = 80;
    write_percent = 90;
    traffic_on = 1'b1;
    run(300);
    check(model.size() != 0 && reserved != 0, "no traffic in flight at reset");
    traffic_on = 1'b0;
    reset_and_init(3);
    first_read = cycle;
    for (int i = 0; i < 4; i++) begin
      plan_read(first_read + i, BANK_W'(i / 2), ROW_W_MAX'(i % 2));
    end
    drain();
    for (int i = 0; i < 4; i++) begin
      check(returned.exists(first_read + i) && returned[first_read+i] === '0,
            "row written before reset not cleared");
    end
    traffic(KEYS_NARROW, 2000, 80, 90);
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    $display("ctr_bank: %0d entries, %0d rows per bank, pool %0d, %0d write-back ports",
             CTR_ENTRIES, ROWS, POOL_ENTRIES, WB_PORTS);

    rd_if.rd_valid = 1'b0;
    rd_if.rd_bank = '0;
    rd_if.rd_row = '0;
    wr_if.wr_valid = 1'b0;
    wr_if.wr_en = 1'b0;
    wr_if.wr = '0;
    resv_if.accept = 1'b0;
    scrub_if.take = 1'b0;
    tready = 1'b0;
    traffic_on = 1'b0;
    hot_bank = '0;
    hot_row = '0;
    hot_way = '0;
    key_counter = 0;
    reserved = 0;
    @(negedge clk);

    $display("ctr_bank: reset and initialization");
    reset_and_init(4);
    $display("ctr_bank: initialization cleared every way");
    read_all();

    test_bypass_window();
    test_merge();
    test_two_keys_one_row();

    test_no_hold(KEYS_RANDOM, RANDOM_CYCLES, "random");
    hot_bank = 3'd3;
    hot_row  = ROW_W_MAX'(ROWS - 1);
    hot_way  = 2'd2;
    test_no_hold(KEYS_HOT, HOT_CYCLES, "hot");

    $display("ctr_bank: random traffic on two rows of two banks");
    traffic(KEYS_NARROW, NARROW_CYCLES, 70, 80);

    test_one_bank();
    test_full_pool();
    test_scrub_walk();
    test_reset_mid_traffic();

    $display("ctr_bank: final sweep");
    read_all();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "ctr_bank: %0d checks failed", failed);
    end
    $finish;
  end

endmodule
