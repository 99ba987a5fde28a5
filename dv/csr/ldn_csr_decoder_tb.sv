// Register decoder unit test

module ldn_csr_decoder_tb;
  timeunit 1ns; timeprecision 1ps;

  import ldn_pkg::*;
  import ldn_csr_pkg::*;
  import ldn_csr_tb_pkg::*;
  import ldn_tb_check_pkg::*;

  localparam int unsigned RANDOM_ACCESSES = 3000;
  localparam int unsigned IDLE_TIMEOUT = 20000;

  logic                                     clk = 1'b0;
  logic                                     rst_n = 1'b0;
  logic                                     unit_rst_n;
  logic                                     port_open;
  logic                                     port_take;
  int                                       b_child_id;
  int                                       r_child_id;

  logic [  NUM_WINDOWS-1:0]                 child_awvalid;
  logic [  NUM_WINDOWS-1:0]                 child_awready;
  logic [WINDOW_ADDR_W-1:0]                 child_awaddr;
  logic [  NUM_WINDOWS-1:0]                 child_wvalid;
  logic [  NUM_WINDOWS-1:0]                 child_wready;
  logic [   CSR_DATA_W-1:0]                 child_wdata;
  logic [   CSR_STRB_W-1:0]                 child_wstrb;
  logic [  NUM_WINDOWS-1:0]                 child_bvalid;
  logic [  NUM_WINDOWS-1:0]                 child_bready;
  logic [  NUM_WINDOWS-1:0][           1:0] child_bresp;
  logic [  NUM_WINDOWS-1:0]                 child_arvalid;
  logic [  NUM_WINDOWS-1:0]                 child_arready;
  logic [WINDOW_ADDR_W-1:0]                 child_araddr;
  logic [  NUM_WINDOWS-1:0]                 child_rvalid;
  logic [  NUM_WINDOWS-1:0]                 child_rready;
  logic [  NUM_WINDOWS-1:0][CSR_DATA_W-1:0] child_rdata;
  logic [  NUM_WINDOWS-1:0][           1:0] child_rresp;
  int                                       child_b_id    [NUM_WINDOWS];
  int                                       child_r_id    [NUM_WINDOWS];

  ldn_axil_if axil ();
  ldn_axil_if unit_axil ();

  always #1 clk = ~clk;

  // Reset the decoder and close its port as the top level does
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

  ldn_csr_decoder #(
      .DEPTH    (ORDER_DEPTH),
      .HAS_EVENT(1'b1),
      .HAS_STATS(1'b1)
  ) u_dut (
      .clk          (clk),
      .rst_n        (unit_rst_n),
      .s_awvalid    (unit_axil.awvalid),
      .s_awready    (unit_axil.awready),
      .s_awaddr     (unit_axil.awaddr),
      .s_wvalid     (unit_axil.wvalid),
      .s_wready     (unit_axil.wready),
      .s_wdata      (unit_axil.wdata),
      .s_wstrb      (unit_axil.wstrb),
      .s_bvalid     (unit_axil.bvalid),
      .s_bready     (unit_axil.bready),
      .s_bresp      (unit_axil.bresp),
      .s_arvalid    (unit_axil.arvalid),
      .s_arready    (unit_axil.arready),
      .s_araddr     (unit_axil.araddr),
      .s_rvalid     (unit_axil.rvalid),
      .s_rready     (unit_axil.rready),
      .s_rdata      (unit_axil.rdata),
      .s_rresp      (unit_axil.rresp),
      .child_awvalid(child_awvalid),
      .child_awready(child_awready),
      .child_awaddr (child_awaddr),
      .child_wvalid (child_wvalid),
      .child_wready (child_wready),
      .child_wdata  (child_wdata),
      .child_wstrb  (child_wstrb),
      .child_bvalid (child_bvalid),
      .child_bready (child_bready),
      .child_bresp  (child_bresp),
      .child_arvalid(child_arvalid),
      .child_arready(child_arready),
      .child_araddr (child_araddr),
      .child_rvalid (child_rvalid),
      .child_rready (child_rready),
      .child_rdata  (child_rdata),
      .child_rresp  (child_rresp)
  );

  for (genvar i = 0; i < NUM_WINDOWS; i++) begin : g_child
    ldn_csr_tb_child #(
        .WINDOW(i)
    ) u_child (
        .clk    (clk),
        .rst_n  (unit_rst_n),
        .awvalid(child_awvalid[i]),
        .awready(child_awready[i]),
        .awaddr (child_awaddr),
        .wvalid (child_wvalid[i]),
        .wready (child_wready[i]),
        .wdata  (child_wdata),
        .wstrb  (child_wstrb),
        .bvalid (child_bvalid[i]),
        .bready (child_bready[i]),
        .bresp  (child_bresp[i]),
        .arvalid(child_arvalid[i]),
        .arready(child_arready[i]),
        .araddr (child_araddr),
        .rvalid (child_rvalid[i]),
        .rready (child_rready[i]),
        .rdata  (child_rdata[i]),
        .rresp  (child_rresp[i]),
        .b_id   (child_b_id[i]),
        .r_id   (child_r_id[i])
    );
  end

  // Name the child whose response goes upstream in this cycle
  always_comb begin
    b_child_id = -1;
    r_child_id = -1;
    for (int i = 0; i < NUM_WINDOWS; i++) begin
      if (child_bvalid[i] && child_bready[i]) begin
        b_child_id = child_b_id[i];
      end
      if (child_rvalid[i] && child_rready[i]) begin
        r_child_id = child_r_id[i];
      end
    end
  end

  ldn_csr_tb_manager u_manager (
      .clk       (clk),
      .rst_n     (rst_n),
      .axil      (axil.manager),
      .b_child_id(b_child_id),
      .r_child_id(r_child_id)
  );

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
    repeat (5) @(negedge clk);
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

  task automatic reset_cycles(input int unsigned cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Unmapped access ahead of a child that answers at once
  task automatic test_decerr_ahead();
    $display("decoder: DECERR ahead of a fast child");
    set_rates(100, 0, 100);
    child_latency_max = 0;
    child_error_rate  = 0;
    send_write(16'h7000, 32'h1111_0000);
    send_write(16'h1000, 32'h1111_0001);
    send_read(16'h0C00);
    send_read(16'h2000);
    repeat (30) @(negedge clk);
    check(child_bvalid[WINDOW_INGRESS] && child_rvalid[WINDOW_CLASSIFY],
          "children did not answer while the upstream was held");
    b_ready_rate = 100;
    r_ready_rate = 100;
    wait_idle("DECERR ahead");
  endtask

  // W held back: the first write's child must get W before the next write is issued
  task automatic test_late_w();
    $display("decoder: W long after AW, next write to another child");
    set_rates(100, 100, 100);
    w_rate = 0;
    child_latency_max = 2;
    send_write(16'h1004, 32'h2222_0001);
    send_write(16'h2004, 32'h2222_0002);
    send_write(16'h00F0, 32'h2222_0003);
    send_write(16'h1008, 32'h2222_0004);
    repeat (30) @(negedge clk);
    check(child_wvalid == '0 && child_awvalid == '0, "child request without its W");
    w_rate = 100;
    wait_idle("late W");
  endtask

  // Full queues take no fifth access, and the holds do not count as room
  task automatic test_full_queues();
    int unsigned aw_left;
    int unsigned w_left;
    int unsigned ar_left;
    $display("decoder: full queues");
    set_rates(100, 0, 100);
    child_stall = '1;
    for (int unsigned i = 0; i < 6; i++) begin
      send_write(16'h3000 + 16'(4 * i), 32'h3333_0000 + i);
      send_read(16'h5000 + 16'(4 * i));
    end
    repeat (40) @(negedge clk);
    aw_left = aw_stimulus.size();
    w_left  = w_stimulus.size();
    ar_left = ar_stimulus.size();
    check(aw_left == 2 && w_left == 2 && ar_left == 2, $sformatf(
          "full queues took %0d AW, %0d W and %0d AR, expected %0d each",
          6 - aw_left,
          6 - w_left,
          6 - ar_left,
          ORDER_DEPTH
          ));
    check(!axil.awready && !axil.wready && !axil.arready, "ready high with full queues");
    child_stall  = '0;
    b_ready_rate = 100;
    r_ready_rate = 100;
    wait_idle("full queues");
  endtask

  // Mixed random traffic in phases of different pacing
  task automatic test_random(input int unsigned count);
    int unsigned mask;
    $display("decoder: %0d random accesses", count);
    child_error_rate = 20;
    for (int unsigned n = 0; n < count; n++) begin
      if (n % 200 == 0) begin
        set_rates($urandom_range(20, 100), $urandom_range(10, 100), $urandom_range(20, 100));
        child_latency_max = $urandom_range(0, 20);
        w_rate = ($urandom_range(2) == 0) ? $urandom_range(5, 30) : w_rate;
        aw_rate = ($urandom_range(2) == 0) ? $urandom_range(5, 30) : aw_rate;
        mask = ($urandom_range(3) == 0) ? (1 << $urandom_range(NUM_WINDOWS - 1)) : '1;
      end
      if ($urandom_range(1) == 0) begin
        send_write(random_address(mask), $urandom, 4'($urandom));
      end else begin
        send_read(random_address(mask));
      end
      while (aw_stimulus.size() + ar_stimulus.size() > 12) begin
        @(negedge clk);
      end
      if (n % 1000 == 999) begin
        $display("decoder: %0d accesses sent, %0d writes and %0d reads answered", n + 1,
                 writes_done, reads_done);
      end
    end
    wait_idle("random");
  endtask

  // Reset with partial writes and full queues, then an access in the first cycle after it
  task automatic test_reset();
    int unsigned writes_before;
    $display("decoder: reset in mid-traffic");
    set_rates(100, 0, 100);
    child_stall = 7'b0000110;
    for (int unsigned i = 0; i < 3; i++) begin
      send_write(16'h1000 + 16'(4 * i), $urandom);
    end
    for (int unsigned i = 0; i < 6; i++) begin
      send_read(16'h2000 + 16'(4 * i));
    end
    repeat (12) @(negedge clk);
    w_rate = 0;
    send_write(16'h0004, 32'h4444_0001);
    repeat (10) @(negedge clk);
    check(w_stimulus.size() == 1 && aw_stimulus.size() == 0 && ar_stimulus.size() == 2,
          "queues not full with a partial write before reset");
    reset_cycles(3);

    // Queue the first accesses while still in reset
    @(negedge clk);
    check(rst_n == 1'b1, "reset did not end");
    @(negedge clk);
    child_stall = '0;
    set_rates(100, 100, 100);
    writes_before = writes_done;
    repeat (50) @(negedge clk);
    wait_idle("after reset");
    check(writes_done == writes_before, "a write abandoned by reset was answered");

    $display("decoder: access in the first cycle after reset");
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    @(negedge clk);
    send_write(16'h1010, 32'h5555_0001);
    send_read(16'h1010);
    @(posedge clk);
    rst_n <= 1'b1;

    // Expect the access at the first edge with the port open
    @(posedge clk iff port_open);
    check(
        axil.awvalid && axil.awready && axil.wvalid && axil.wready && axil.arvalid && axil.arready,
        "access not taken in the first cycle after reset");
    wait_idle("first cycle after reset");
  endtask

  initial begin
    $display("decoder: reset");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(negedge clk);

    test_decerr_ahead();
    test_late_w();
    test_full_queues();
    test_random(RANDOM_ACCESSES);
    test_reset();
    test_random(RANDOM_ACCESSES / 3);

    check(decerr_seen > 50, $sformatf("only %0d DECERR responses", decerr_seen));
    $display("decoder: %0d writes and %0d reads answered, %0d DECERR", writes_done, reads_done,
             decerr_seen);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #2ms;
    $fatal(1, "timeout");
  end

endmodule
