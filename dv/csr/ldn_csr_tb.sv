// Register file unit test

module ldn_csr_tb #(
    parameter int unsigned NUM_TIERS = 3,
    parameter int unsigned CTR_ENTRIES = 65536,
    parameter bit HAS_EVENT = 1'b1,
    parameter bit HAS_STATS = 1'b1
);
  timeunit 1ns; timeprecision 1ps;

  import ldn_pkg::*;
  import ldn_csr_tb_pkg::*;
  import ldn_tb_check_pkg::*;

  localparam int unsigned RANDOM_ACCESSES = 2000;
  localparam int unsigned IDLE_TIMEOUT = 20000;
  localparam int unsigned EXTERNAL_WINDOWS = 'b0101110;
  localparam int unsigned CTL_LATENCY_MAX = 30;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic unit_rst_n;
  logic port_open;
  logic port_take;
  logic enable;
  logic init_done = 1'b0;
  logic gate_busy = 1'b0;
  logic event_error = 1'b0;
  logic event_drop = 1'b0;
  logic irq;

  ldn_axil_if axil ();
  ldn_axil_if unit_axil ();
  ldn_reg_if ingress_reg ();
  ldn_reg_if cls_reg ();
  ldn_reg_if pol_reg ();
  ldn_reg_if evt_reg ();
  ldn_ctl_if ctl ();
  ldn_ctl_rsp_if #(.NUM_TIERS(NUM_TIERS)) ctl_rsp ();

  // Register contents the test expects
  logic enable_model;
  logic [1:0] irq_status_model;
  logic [1:0] irq_enable_model;
  logic [31:0] key_model[6];
  ctr_result_t [NUM_TIERS-1:0] ctr_model;
  logic [11:0] policy_model;
  stat_counts_t stat_model;

  // Control requests seen by the responder
  int unsigned ctl_requests = 0;
  op_e last_op;
  logic [DIGEST_W-1:0] last_digest;
  logic [TENANT_W-1:0] last_tenant;
  logic [ROUTE_W-1:0] last_route;
  logic [METHOD_W-1:0] last_method;
  logic [POLICY_IDX_W-1:0] last_policy;
  int unsigned ctr_results_given = 0;
  int unsigned stat_results_given = 0;

  // Cycles from the last AR handshake to its R handshake
  longint ar_cycle;
  longint read_latency;
  longint port_cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    port_cycle++;
    if (axil.arvalid && axil.arready) begin
      ar_cycle = port_cycle;
    end
    if (axil.rvalid && axil.rready) begin
      read_latency = port_cycle - ar_cycle;
    end
  end

  // Reset the register file and close its port as the top level does
  ldn_tb_port_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(unit_rst_n),
      .port_open (port_open),
      .port_take (port_take)
  );

  ldn_csr_tb_port u_port (
      .open (port_open),
      .take (port_take),
      .outer(axil.subordinate),
      .unit (unit_axil.manager)
  );

  ldn_csr #(
      .NUM_TIERS  (NUM_TIERS),
      .CTR_ENTRIES(CTR_ENTRIES),
      .HAS_EVENT  (HAS_EVENT),
      .HAS_STATS  (HAS_STATS)
  ) u_dut (
      .clk        (clk),
      .rst_n      (unit_rst_n),
      .s_axil     (unit_axil.subordinate),
      .ingress_reg(ingress_reg.host),
      .cls_reg    (cls_reg.host),
      .pol_reg    (pol_reg.host),
      .evt_reg    (evt_reg.host),
      .ctl        (ctl.requester),
      .ctl_rsp    (ctl_rsp.sink),
      .enable     (enable),
      .init_done  (init_done),
      .gate_busy  (gate_busy),
      .event_error(event_error),
      .event_drop (event_drop),
      .irq        (irq)
  );

  ldn_csr_tb_target #(
      .WINDOW(1)
  ) u_ingress (
      .clk  (clk),
      .rst_n(unit_rst_n),
      .regs (ingress_reg.target)
  );

  ldn_csr_tb_target #(
      .WINDOW(2)
  ) u_classify (
      .clk  (clk),
      .rst_n(unit_rst_n),
      .regs (cls_reg.target)
  );

  ldn_csr_tb_target #(
      .WINDOW(3)
  ) u_policy (
      .clk  (clk),
      .rst_n(unit_rst_n),
      .regs (pol_reg.target)
  );

  // A left-out event window never sees a request
  if (HAS_EVENT) begin : g_event
    ldn_csr_tb_target #(
        .WINDOW(5)
    ) u_event (
        .clk  (clk),
        .rst_n(unit_rst_n),
        .regs (evt_reg.target)
    );
  end else begin : g_no_event
    assign evt_reg.req_ready = 1'b1;
    assign evt_reg.rsp_valid = 1'b0;
    assign evt_reg.rsp_rdata = '0;
    assign evt_reg.rsp_error = 1'b0;
    always @(posedge clk) begin
      if (unit_rst_n && evt_reg.req_valid) begin
        check(1'b0, "request reached the left-out event window");
      end
    end
  end

  ldn_csr_tb_manager u_manager (
      .clk       (clk),
      .rst_n     (rst_n),
      .axil      (axil.manager),
      .b_child_id(-1),
      .r_child_id(-1)
  );

  // Behavioural ingress: takes control requests once initialized, one at a time
  logic   ctl_busy;
  longint ctl_due;
  longint cycle;

  always @(posedge clk) begin
    if (!unit_rst_n) begin
      ctl_busy = 1'b0;
      cycle = 0;
      ctl_rsp.ctr_valid  <= 1'b0;
      ctl_rsp.stat_valid <= 1'b0;
    end else begin
      cycle++;
      ctl_rsp.ctr_valid  <= 1'b0;
      ctl_rsp.stat_valid <= 1'b0;
      if (ctl.valid && ctl.ready) begin
        check(!ctl_busy, "second control request before the first was answered");
        check(init_done, "control request taken before initialization");
        ctl_busy = 1'b1;
        ctl_due  = cycle + longint'($urandom_range(1, CTL_LATENCY_MAX));
        ctl_requests++;
        last_op = ctl.op;
        last_digest = ctl.digest;
        last_tenant = ctl.tenant;
        last_route = ctl.route;
        last_method = ctl.method;
        last_policy = ctl.policy;
      end else if (ctl_busy && cycle >= ctl_due) begin
        ctl_busy = 1'b0;
        if (last_op == OP_CTR_READ || last_op == OP_CTR_CLEAR) begin
          for (int t = 0; t < NUM_TIERS; t++) begin
            ctr_model[t] = $bits(ctr_result_t)'({$urandom, $urandom, $urandom, $urandom});
          end
          ctl_rsp.ctr <= ctr_model;
          ctl_rsp.ctr_valid <= 1'b1;
          ctr_results_given++;
        end else begin
          stat_model = stat_counts_t'({
            $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
          });
          ctl_rsp.stat <= stat_model;
          ctl_rsp.stat_valid <= 1'b1;
          stat_results_given++;
        end
      end
    end
  end

  always @(negedge clk) begin
    ctl.ready <= unit_rst_n && init_done && !ctl_busy && $urandom_range(99) < 60;
  end

  // Expected read value of a register held in the register file
  function automatic logic [31:0] internal_value(input logic [15:0] addr);
    int unsigned offset;
    int unsigned tier;
    int unsigned column;
    offset = int'(addr[11:0]) & ~3;
    case (addr[15:12])
      4'h0: begin
        case (offset)
          'h000: return 32'h4C44_4E52;
          'h004: return 32'h0001_0003;
          'h008:
          return 32'(NUM_TIERS) | (32'(HAS_EVENT) << 8) | (32'(HAS_STATS) << 9) | (32'(1) << 10) |
              (32'(1) << 11) | (32'($clog2(
              CTR_ENTRIES
          )) << 16) | (32'(8) << 24);
          'h010: return 32'(enable_model);
          'h014: return {30'b0, gate_busy, init_done};
          'h018: return 32'(irq_status_model);
          'h01C: return 32'(irq_enable_model);
          default: return '0;
        endcase
      end
      4'h4: begin
        if (offset < 'h018) begin
          return key_model[offset/4];
        end
        if (offset < 'h100) begin
          return '0;
        end
        tier   = (offset - 'h100) / 'h20;
        column = (offset % 'h20) / 4;
        if (tier >= NUM_TIERS) begin
          return '0;
        end
        case (column)
          0:
          return 32'(ctr_model[tier].en) | (32'(ctr_model[tier].hit) << 1) |
              (32'(ctr_model[tier].way) << 2) | (32'(ctr_model[tier].event_sent) << 4) |
              (32'(ctr_model[tier].bank) << 8);
          1: return 32'(ctr_model[tier].row);
          2: return 32'(ctr_model[tier].epoch) | (32'(ctr_model[tier].policy) << 20);
          3: return 32'(ctr_model[tier].curr);
          4: return 32'(ctr_model[tier].prev);
          default: return 32'(ctr_model[tier].label);
        endcase
      end
      default: begin
        case (offset)
          'h000:   return 32'(policy_model);
          'h010:   return stat_model.allowed[31:0];
          'h014:   return stat_model.allowed[63:32];
          'h018:   return stat_model.marked[31:0];
          'h01C:   return stat_model.marked[63:32];
          'h020:   return stat_model.denied[31:0];
          'h024:   return stat_model.denied[63:32];
          'h028:   return stat_model.table_full[31:0];
          'h02C:   return stat_model.table_full[63:32];
          default: return '0;
        endcase
      end
    endcase
  endfunction

  function automatic bit is_internal(input logic [15:0] addr);
    int unsigned window;
    return decode(addr, window) && !EXTERNAL_WINDOWS[window];
  endfunction

  // Clear the register model as reset does
  function automatic void reset_model();
    enable_model = 1'b0;
    irq_status_model = '0;
    irq_enable_model = '0;
    foreach (key_model[i]) key_model[i] = '0;
    ctr_model = '0;
    policy_model = '0;
    stat_model = '0;
  endfunction

  // Let every access finish
  task automatic wait_idle(input string phase);
    int unsigned cycles = 0;
    while (!idle() && cycles < IDLE_TIMEOUT) begin
      @(negedge clk);
      cycles++;
    end
    check(idle(), $sformatf(
          "%s: accesses still open after %0d cycles (%0d writes, %0d reads)",
          phase,
          cycles,
          writes.size(),
          reads.size()
          ));
    repeat (3) @(negedge clk);
  endtask

  // One access at a time to the register file's own windows
  task automatic write_reg(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    send_write(addr, data, strb, 1'b1, OKAY);
    wait_idle($sformatf("write %h", addr));
  endtask

  task automatic read_reg(input logic [15:0] addr);
    send_read(addr, 1'b1, internal_value(addr), OKAY);
    wait_idle($sformatf("read %h", addr));
  endtask

  task automatic set_rates(input int unsigned request, input int unsigned response,
                           input int unsigned child);
    aw_rate = request;
    w_rate = request;
    ar_rate = request;
    b_ready_rate = response;
    r_ready_rate = response;
    child_ready_rate = child;
  endtask

  // Identity, configuration, enable and status
  task automatic test_global();
    $display("csr: global registers");
    set_rates(100, 100, 100);
    for (int unsigned offset = 0; offset < 'h20; offset += 4) begin
      read_reg(16'(offset));
      if (offset == 0) begin
        check(read_latency == 4, $sformatf("global read took %0d cycles, expected 4", read_latency
              ));
      end
    end
    write_reg(16'h0010, 32'h0000_0001);
    enable_model = 1'b1;
    check(enable, "enable low after CTRL.enable was set");
    read_reg(16'h0010);
    write_reg(16'h0010, 32'h0000_0000, 4'h0);
    check(enable, "CTRL written without strobes");
    write_reg(16'h0000, 32'hFFFF_FFFF);
    read_reg(16'h0000);
    init_done = 1'b1;
    gate_busy = 1'b1;
    read_reg(16'h0014);
    gate_busy = 1'b0;
    init_done = 1'b0;
    read_reg(16'h0014);
    write_reg(16'h0010, 32'h0000_0000);
    enable_model = 1'b0;
    check(!enable, "enable high after CTRL.enable was cleared");
  endtask

  // Interrupt status, enable and the level output
  task automatic test_irq();
    $display("csr: interrupts");
    write_reg(16'h001C, 32'h0000_0003);
    irq_enable_model = 2'b11;
    check(!irq, "irq with no status");

    // Set the drop bit with one pulse
    @(negedge clk);
    event_drop = 1'b1;
    @(negedge clk);
    event_drop = 1'b0;
    irq_status_model[1] = 1'b1;
    repeat (2) @(negedge clk);
    check(irq, "irq low after a dropped record");
    read_reg(16'h0018);

    // The error level sets its bit once
    event_error = 1'b1;
    repeat (3) @(negedge clk);
    irq_status_model[0] = 1'b1;
    read_reg(16'h0018);
    write_reg(16'h0018, 32'h0000_0002);
    irq_status_model[1] = 1'b0;
    read_reg(16'h0018);
    check(irq, "irq low with the error bit set");
    write_reg(16'h0018, 32'h0000_0001);
    irq_status_model[0] = 1'b0;
    read_reg(16'h0018);
    repeat (2) @(negedge clk);
    check(!irq, "irq high after every bit was cleared");
    event_error = 1'b0;

    // A masked bit raises no interrupt
    write_reg(16'h001C, 32'h0000_0001);
    irq_enable_model = 2'b01;
    @(negedge clk);
    event_drop = 1'b1;
    @(negedge clk);
    event_drop = 1'b0;
    irq_status_model[1] = 1'b1;
    repeat (3) @(negedge clk);
    check(!irq, "irq from a masked bit");
    read_reg(16'h0018);

    // A drop in the cycle of the clear keeps the bit
    send_write(16'h0018, 32'h0000_0002, 4'hF, 1'b1, OKAY);
    while (!(u_dut.global_reg.req_valid && u_dut.global_reg.req_write)) begin
      @(negedge clk);
    end
    event_drop = 1'b1;
    @(negedge clk);
    event_drop = 1'b0;
    wait_idle("clear with a drop");
    read_reg(16'h0018);
    write_reg(16'h0018, 32'h0000_0003);
    irq_status_model = '0;
    write_reg(16'h001C, 32'h0000_0000);
    irq_enable_model = '0;
    read_reg(16'h0018);
  endtask

  // Wait for a command's write response; it must not come before the result
  task automatic run_command(input logic [15:0] addr, input logic [31:0] data, input op_e op,
                             input bit counter);
    int unsigned given;
    int unsigned cycles = 0;
    given = counter ? ctr_results_given : stat_results_given;
    send_write(addr, data, 4'hF, 1'b1, OKAY);
    while ((counter ? ctr_results_given : stat_results_given) == given && cycles < 2000) begin
      check(writes.size() != 0 || aw_stimulus.size() != 0, $sformatf(
            "command %h answered before its result", addr));
      @(negedge clk);
      cycles++;
    end
    wait_idle($sformatf("command %h", addr));
    check(last_op == op, $sformatf("command %h sent op %0d, expected %0d", addr, last_op, op));
  endtask

  // Counter read and clear by key
  task automatic test_counter();
    int unsigned requests;
    $display("csr: counter window");
    for (int unsigned i = 0; i < 6; i++) begin
      key_model[i] = $urandom;
    end
    key_model[4] &= 32'h000F_FFFF;
    key_model[5] &= 32'h000F_FFFF;
    for (int unsigned i = 0; i < 6; i++) begin
      write_reg(16'h4000 + 16'(4 * i), key_model[i]);
    end

    // Partial strobes merge bytes
    write_reg(16'h4010, 32'hAAAA_AA55, 4'b0001);
    key_model[4][7:0] = 8'h55;
    for (int unsigned i = 0; i < 7; i++) begin
      read_reg(16'h4000 + 16'(4 * i));
    end

    // A command before initialization waits for it
    $display("csr: counter command before initialization");
    init_done = 1'b0;
    requests  = ctl_requests;
    send_write(16'h4018, 32'h0, 4'hF, 1'b1, OKAY);
    repeat (200) @(negedge clk);
    check(writes.size() == 1 && ctl_requests == requests,
          "counter command finished before initialization");
    check(ctl.valid, "counter command not offered to the ingress");
    init_done = 1'b1;
    wait_idle("command after initialization");
    check(ctl_requests == requests + 1 && last_op == OP_CTR_READ, "counter read not sent");
    check(
        last_digest == {key_model[3], key_model[2], key_model[1], key_model[0]} &&
          last_tenant == key_model[4][19:0] && {last_method, last_route} == key_model[5][19:0],
        "counter command carried the wrong key");
    for (int unsigned t = 0; t < MAX_TIERS; t++) begin
      for (int unsigned column = 0; column < 6; column++) begin
        read_reg(16'h4100 + 16'('h20 * t + 4 * column));
      end
    end

    run_command(16'h4018, 32'h1, OP_CTR_CLEAR, 1'b1);
    run_command(16'h4018, 32'h0, OP_CTR_READ, 1'b1);
    for (int unsigned t = 0; t < MAX_TIERS; t++) begin
      for (int unsigned column = 0; column < 6; column++) begin
        read_reg(16'h4100 + 16'('h20 * t + 4 * column));
      end
    end
  endtask

  // Statistics read and read-and-clear by policy
  task automatic test_stats();
    $display("csr: statistics window");
    policy_model = 12'($urandom);
    write_reg(16'h6000, {20'hFFFFF, policy_model});
    read_reg(16'h6000);
    read_reg(16'h6004);
    run_command(16'h6004, 32'h0, OP_STAT_READ, 1'b0);
    check(last_policy == policy_model, "statistics command carried the wrong policy");
    for (int unsigned offset = 'h10; offset < 'h30; offset += 4) begin
      read_reg(16'h6000 + 16'(offset));
    end
    run_command(16'h6004, 32'h1, OP_STAT_CLEAR, 1'b0);
    for (int unsigned offset = 'h10; offset < 'h30; offset += 4) begin
      read_reg(16'h6000 + 16'(offset));
    end
  endtask

  // Both commands at once still go one at a time
  task automatic test_both_commands();
    int unsigned requests;
    $display("csr: counter and statistics commands together");
    requests = ctl_requests;
    for (int unsigned i = 0; i < 4; i++) begin
      send_write(16'h4018, 32'(i % 2), 4'hF, 1'b1, OKAY);
      send_write(16'h6004, 32'(i % 2), 4'hF, 1'b1, OKAY);
    end
    wait_idle("both commands");
    check(ctl_requests == requests + 8, $sformatf(
          "%0d control requests, expected 8", ctl_requests - requests));
  endtask

  // Windows left out of the build answer DECERR
  task automatic test_absent_windows();
    $display("csr: windows of left-out units");
    set_rates(100, 100, 100);
    if (!HAS_EVENT) begin
      send_write(16'h5000, 32'h1);
      send_read(16'h5004);
    end
    if (!HAS_STATS) begin
      send_write(16'h6004, 32'h0);
      send_read(16'h6010);
    end
    wait_idle("absent windows");
  endtask

  // Random traffic to the other units' windows, holes and fixed registers
  task automatic test_random(input int unsigned count);
    logic [15:0] addr;
    int unsigned mask;
    $display("csr: %0d random accesses", count);
    child_error_rate = 15;
    for (int unsigned n = 0; n < count; n++) begin
      if (n % 200 == 0) begin
        set_rates($urandom_range(20, 100), $urandom_range(10, 100), $urandom_range(20, 100));
        child_latency_max = $urandom_range(0, 12);
        w_rate = ($urandom_range(2) == 0) ? $urandom_range(5, 30) : w_rate;
        mask = ($urandom_range(3) == 0) ? (1 << $urandom_range(6)) : '1;
      end
      addr = random_address(mask);
      if (is_internal(addr)) begin
        send_read(addr, 1'b1, internal_value(addr), OKAY);
      end else if ($urandom_range(1) == 0) begin
        send_write(addr, $urandom, 4'($urandom));
      end else begin
        send_read(addr);
      end
      while (aw_stimulus.size() + ar_stimulus.size() > 12) begin
        @(negedge clk);
      end
      if (n % 500 == 499) begin
        $display("csr: %0d accesses sent, %0d writes and %0d reads answered", n + 1, writes_done,
                 reads_done);
      end
    end
    wait_idle("random");
  endtask

  // Reads to a window that is busy with a stream of writes still get their turn
  task automatic test_read_turn();
    int unsigned reads_before;
    int unsigned cycles = 0;
    $display("csr: read between back-to-back writes to one window");
    set_rates(100, 100, 100);
    child_latency_max = 2;
    for (int unsigned i = 0; i < 40; i++) begin
      send_write(16'h1000 + 16'(4 * (i % 16)), $urandom);
    end
    repeat (6) @(negedge clk);
    reads_before = reads_done;
    send_read(16'h1004);
    while (reads_done == reads_before && cycles < 2000) begin
      @(negedge clk);
      cycles++;
    end
    check(writes.size() + aw_stimulus.size() > 20, $sformatf(
          "read waited %0d cycles, behind most of the writes", cycles));
    wait_idle("read between writes");
  endtask

  // Full queues stop the port at four accesses of each direction
  task automatic test_full_queues();
    $display("csr: full queues");
    set_rates(100, 100, 100);
    child_stall = '1;
    for (int unsigned i = 0; i < 6; i++) begin
      send_write(16'h1000 + 16'(4 * i), $urandom);
      send_read(16'h2000 + 16'(4 * i));
    end
    repeat (40) @(negedge clk);
    check(aw_stimulus.size() == 2 && w_stimulus.size() == 2 && ar_stimulus.size() == 2, $sformatf(
          "full queues took %0d AW, %0d W and %0d AR",
          6 - aw_stimulus.size(),
          6 - w_stimulus.size(),
          6 - ar_stimulus.size()
          ));
    child_stall = '0;
    wait_idle("full queues");
  endtask

  // Reset with partial writes, full queues and a command in flight
  task automatic test_reset();
    $display("csr: reset in mid-traffic");
    set_rates(100, 100, 100);
    write_reg(16'h0010, 32'h1);
    write_reg(16'h001C, 32'h3);
    enable_model = 1'b1;
    irq_enable_model = 2'b11;
    init_done = 1'b0;
    b_ready_rate = 0;
    r_ready_rate = 0;
    child_stall = 7'b0001100;
    send_write(16'h4018, 32'h0, 4'hF, 1'b1, OKAY);
    for (int unsigned i = 0; i < 2; i++) begin
      send_write(16'h2000 + 16'(4 * i), $urandom);
    end
    for (int unsigned i = 0; i < 6; i++) begin
      send_read(16'h3000 + 16'(4 * i));
    end
    repeat (15) @(negedge clk);
    w_rate = 0;
    send_write(16'h1000, 32'h6666_0001);
    event_drop = 1'b1;
    @(negedge clk);
    event_drop = 1'b0;
    repeat (10) @(negedge clk);
    check(w_stimulus.size() == 1 && aw_stimulus.size() == 0 && ar_stimulus.size() == 2,
          "queues not full with a partial write before reset");
    check(ctl.valid, "counter command not waiting at reset");

    // Hold reset for a few cycles; queue an access for the first cycle after it
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    reset_model();
    child_stall = '0;
    set_rates(100, 100, 100);
    @(negedge clk);
    send_write(16'h001C, 32'h2, 4'hF, 1'b1, OKAY);
    send_read(16'h0010, 1'b1, 32'h0, OKAY);
    @(posedge clk);
    rst_n <= 1'b1;

    // Expect the access at the first edge with the port open
    @(posedge clk iff port_open);
    check(
        axil.awvalid && axil.awready && axil.wvalid && axil.wready && axil.arvalid && axil.arready,
        "access not taken in the first cycle after reset");
    check(!enable && !irq, "enable or irq set after reset");
    irq_enable_model = 2'b10;
    wait_idle("first cycle after reset");
    repeat (50) @(negedge clk);
    check(idle(), "response from before reset");

    // Everything reads its reset value
    for (int unsigned offset = 0; offset < 'h20; offset += 4) begin
      read_reg(16'(offset));
    end
    for (int unsigned i = 0; i < 7; i++) begin
      read_reg(16'h4000 + 16'(4 * i));
    end
    read_reg(16'h4100);
    read_reg(16'h410C);
    write_reg(16'h001C, 32'h0);
    irq_enable_model = '0;
  endtask

  initial begin
    has_event = HAS_EVENT;
    has_stats = HAS_STATS;
    visible_windows = WINDOWS'(EXTERNAL_WINDOWS);
    global_issue_order = 1'b0;
    reset_model();
    ctl_rsp.ctr  = '0;
    ctl_rsp.stat = '0;
    $display("csr: reset (%0d tiers, events %0d, statistics %0d)", NUM_TIERS, HAS_EVENT, HAS_STATS);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(negedge clk);

    test_global();
    test_irq();
    init_done = 1'b1;
    test_counter();
    if (HAS_STATS) begin
      test_stats();
      test_both_commands();
    end
    test_absent_windows();
    test_full_queues();
    test_read_turn();
    test_random(RANDOM_ACCESSES);
    test_reset();
    init_done = 1'b1;
    test_random(RANDOM_ACCESSES / 2);

    $display("csr: %0d writes and %0d reads answered, %0d DECERR, %0d control requests",
             writes_done, reads_done, decerr_seen, ctl_requests);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #4ms;
    $fatal(1, "timeout");
  end

endmodule
