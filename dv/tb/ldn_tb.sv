// Loden-RL top-level testbench

module ldn_tb #(
    parameter int NUM_TIERS   = 3,
    parameter int CTR_ENTRIES = 65536
);
  timeunit 1ns; timeprecision 1ps;

  import ldn_ref_pkg::*;
  import ldn_tb_pkg::*;
  import ldn_test_pkg::*;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  ldn_tb_if pins (.clk(clk));

  ldn_top #(
      .NUM_TIERS  (NUM_TIERS),
      .CTR_ENTRIES(CTR_ENTRIES)
  ) u_dut (
      .clk           (clk),
      .rst_n         (pins.rst_n),
      .s_req_tvalid  (pins.s_req_tvalid),
      .s_req_tready  (pins.s_req_tready),
      .s_req_tdata   (pins.s_req_tdata),
      .m_dec_tvalid  (pins.m_dec_tvalid),
      .m_dec_tready  (pins.m_dec_tready),
      .m_dec_tdata   (pins.m_dec_tdata),
      .s_axil_awvalid(pins.s_axil_awvalid),
      .s_axil_awready(pins.s_axil_awready),
      .s_axil_awaddr (pins.s_axil_awaddr),
      .s_axil_awprot (pins.s_axil_awprot),
      .s_axil_wvalid (pins.s_axil_wvalid),
      .s_axil_wready (pins.s_axil_wready),
      .s_axil_wdata  (pins.s_axil_wdata),
      .s_axil_wstrb  (pins.s_axil_wstrb),
      .s_axil_bvalid (pins.s_axil_bvalid),
      .s_axil_bready (pins.s_axil_bready),
      .s_axil_bresp  (pins.s_axil_bresp),
      .s_axil_arvalid(pins.s_axil_arvalid),
      .s_axil_arready(pins.s_axil_arready),
      .s_axil_araddr (pins.s_axil_araddr),
      .s_axil_arprot (pins.s_axil_arprot),
      .s_axil_rvalid (pins.s_axil_rvalid),
      .s_axil_rready (pins.s_axil_rready),
      .s_axil_rdata  (pins.s_axil_rdata),
      .s_axil_rresp  (pins.s_axil_rresp),
      .m_axi_awvalid (pins.m_axi_awvalid),
      .m_axi_awready (pins.m_axi_awready),
      .m_axi_awaddr  (pins.m_axi_awaddr),
      .m_axi_awlen   (pins.m_axi_awlen),
      .m_axi_awsize  (pins.m_axi_awsize),
      .m_axi_awburst (pins.m_axi_awburst),
      .m_axi_awcache (pins.m_axi_awcache),
      .m_axi_awprot  (pins.m_axi_awprot),
      .m_axi_awid    (pins.m_axi_awid),
      .m_axi_wvalid  (pins.m_axi_wvalid),
      .m_axi_wready  (pins.m_axi_wready),
      .m_axi_wdata   (pins.m_axi_wdata),
      .m_axi_wstrb   (pins.m_axi_wstrb),
      .m_axi_wlast   (pins.m_axi_wlast),
      .m_axi_bvalid  (pins.m_axi_bvalid),
      .m_axi_bready  (pins.m_axi_bready),
      .m_axi_bresp   (pins.m_axi_bresp),
      .m_axi_bid     (pins.m_axi_bid),
      .irq           (pins.irq)
  );

  // Move the scrubbers when a test asks. The position is forced for one clock and released,
  // so that the bank's own register keeps it and walks on from there. A gate-level run
  // has no hierarchy to force and leaves the scrubbers alone.
`ifndef LDN_GATE_CTR_ENTRIES
  for (genvar t = 0; t < NUM_TIERS; t++) begin : g_scrub_move
    localparam int POSITION_W = $clog2(CTR_ENTRIES);

    always @(posedge clk) begin
      if (pins.scrub_move) begin
        force u_dut.g_tier[t].u_bank.scrub_position = pins.scrub_position[t][POSITION_W-1:0];
        pins.scrub_takes[t] <= '0;
        $display("ldn_tb: scrubber of tier %0d moved to way %0d, bank %0d, row %0d", t,
                 pins.scrub_position[t] % 4, (pins.scrub_position[t] / 4) % 8,
                 pins.scrub_position[t] / 32);
      end else begin
        release u_dut.g_tier[t].u_bank.scrub_position;
        if (u_dut.bank_scrub[t].take) pins.scrub_takes[t] <= pins.scrub_takes[t] + 1;
      end
    end
  end
`endif

  // Build options as the model sees them
`ifdef LDN_NO_EVENT
  localparam bit EVENTS_PRESENT = 1'b0;
`else
  localparam bit EVENTS_PRESENT = 1'b1;
`endif
`ifdef LDN_NO_STATS
  localparam bit STATS_PRESENT = 1'b0;
`else
  localparam bit STATS_PRESENT = 1'b1;
`endif

  initial begin
    ldn_env env;
    ldn_tests tests;
    string name;
    longint unsigned max_cycles;

    if (!$value$plusargs("test=%s", name)) name = "smoke";
    env = new(pins, NUM_TIERS, CTR_ENTRIES, EVENTS_PRESENT, STATS_PRESENT);
    if ($value$plusargs("max_cycles=%d", max_cycles)) env.sb.max_cycles = longint'(max_cycles);
    env.test_name = name;
    $display("ldn_tb: test %s, %0d tiers, %0d entries, events %0d, statistics %0d", name,
             NUM_TIERS, CTR_ENTRIES, EVENTS_PRESENT, STATS_PRESENT);
    tests = new(env);
    env.start();
    tests.run(name);
    env.finish();
  end

endmodule
