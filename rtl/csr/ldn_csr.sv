// Register file and AXI4-Lite port

module ldn_csr
  import ldn_pkg::*;
  import ldn_csr_pkg::*;
#(
    parameter int unsigned NUM_TIERS = MAX_TIERS,
    parameter int unsigned CTR_ENTRIES = CTR_ENTRIES_DEFAULT,
    parameter bit HAS_EVENT = 1'b1,
    parameter bit HAS_STATS = 1'b1
) (
    input logic clk,
    input logic rst_n,

    ldn_axil_if.subordinate s_axil,

    // Windows of the other units
    ldn_reg_if.host ingress_reg,
    ldn_reg_if.host cls_reg,
    ldn_reg_if.host pol_reg,
    ldn_reg_if.host evt_reg,

    ldn_ctl_if.requester ctl,
    ldn_ctl_rsp_if.sink  ctl_rsp,

    output logic enable,
    input  logic init_done,
    input  logic gate_busy,
    input  logic event_error,
    input  logic event_drop,
    output logic irq
);

  localparam logic [NUM_WINDOWS-1:0] WINDOW_BUILT = ~(NUM_WINDOWS'(!HAS_EVENT) << WINDOW_EVENT) &
      ~(NUM_WINDOWS'(!HAS_STATS) << WINDOW_STATS);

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

  logic                                     counter_valid;
  logic                                     counter_ready;
  logic                                     counter_clear;
  logic [     DIGEST_W-1:0]                 key_digest;
  logic [     TENANT_W-1:0]                 key_tenant;
  logic [      ROUTE_W-1:0]                 key_route;
  logic [     METHOD_W-1:0]                 key_method;
  logic                                     stats_valid;
  logic                                     stats_ready;
  logic                                     stats_clear;
  logic [ POLICY_IDX_W-1:0]                 stats_policy;

  logic [              5:0]                 unused_prot;

  ldn_reg_if global_reg ();
  ldn_reg_if counter_reg ();

  // The protection bits carry no meaning here
  assign unused_prot = {s_axil.awprot, s_axil.arprot};

  // Ordered-response decoder
  ldn_csr_decoder #(
      .DEPTH    (ORDER_DEPTH),
      .HAS_EVENT(HAS_EVENT),
      .HAS_STATS(HAS_STATS)
  ) u_decoder (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_awvalid    (s_axil.awvalid),
      .s_awready    (s_axil.awready),
      .s_awaddr     (s_axil.awaddr),
      .s_wvalid     (s_axil.wvalid),
      .s_wready     (s_axil.wready),
      .s_wdata      (s_axil.wdata),
      .s_wstrb      (s_axil.wstrb),
      .s_bvalid     (s_axil.bvalid),
      .s_bready     (s_axil.bready),
      .s_bresp      (s_axil.bresp),
      .s_arvalid    (s_axil.arvalid),
      .s_arready    (s_axil.arready),
      .s_araddr     (s_axil.araddr),
      .s_rvalid     (s_axil.rvalid),
      .s_rready     (s_axil.rready),
      .s_rdata      (s_axil.rdata),
      .s_rresp      (s_axil.rresp),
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

  // Ties of windows left out
  for (genvar i = 0; i < NUM_WINDOWS; i++) begin : g_window
    if (!WINDOW_BUILT[i]) begin : g_absent
      logic [4:0] unused_requests;
      assign unused_requests = {
        child_awvalid[i], child_wvalid[i], child_bready[i], child_arvalid[i], child_rready[i]
      };
      assign child_awready[i] = 1'b0;
      assign child_wready[i] = 1'b0;
      assign child_bvalid[i] = 1'b0;
      assign child_bresp[i] = RESP_DECERR;
      assign child_arready[i] = 1'b0;
      assign child_rvalid[i] = 1'b0;
      assign child_rdata[i] = '0;
      assign child_rresp[i] = RESP_DECERR;
    end
  end

  // Bridges of the other units' windows
  ldn_csr_bridge u_ingress_bridge (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(child_awvalid[WINDOW_INGRESS]),
      .awready(child_awready[WINDOW_INGRESS]),
      .awaddr (child_awaddr),
      .wvalid (child_wvalid[WINDOW_INGRESS]),
      .wready (child_wready[WINDOW_INGRESS]),
      .wdata  (child_wdata),
      .wstrb  (child_wstrb),
      .bvalid (child_bvalid[WINDOW_INGRESS]),
      .bready (child_bready[WINDOW_INGRESS]),
      .bresp  (child_bresp[WINDOW_INGRESS]),
      .arvalid(child_arvalid[WINDOW_INGRESS]),
      .arready(child_arready[WINDOW_INGRESS]),
      .araddr (child_araddr),
      .rvalid (child_rvalid[WINDOW_INGRESS]),
      .rready (child_rready[WINDOW_INGRESS]),
      .rdata  (child_rdata[WINDOW_INGRESS]),
      .rresp  (child_rresp[WINDOW_INGRESS]),
      .target (ingress_reg)
  );

  ldn_csr_bridge u_cls_bridge (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(child_awvalid[WINDOW_CLASSIFY]),
      .awready(child_awready[WINDOW_CLASSIFY]),
      .awaddr (child_awaddr),
      .wvalid (child_wvalid[WINDOW_CLASSIFY]),
      .wready (child_wready[WINDOW_CLASSIFY]),
      .wdata  (child_wdata),
      .wstrb  (child_wstrb),
      .bvalid (child_bvalid[WINDOW_CLASSIFY]),
      .bready (child_bready[WINDOW_CLASSIFY]),
      .bresp  (child_bresp[WINDOW_CLASSIFY]),
      .arvalid(child_arvalid[WINDOW_CLASSIFY]),
      .arready(child_arready[WINDOW_CLASSIFY]),
      .araddr (child_araddr),
      .rvalid (child_rvalid[WINDOW_CLASSIFY]),
      .rready (child_rready[WINDOW_CLASSIFY]),
      .rdata  (child_rdata[WINDOW_CLASSIFY]),
      .rresp  (child_rresp[WINDOW_CLASSIFY]),
      .target (cls_reg)
  );

  ldn_csr_bridge u_pol_bridge (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(child_awvalid[WINDOW_POLICY]),
      .awready(child_awready[WINDOW_POLICY]),
      .awaddr (child_awaddr),
      .wvalid (child_wvalid[WINDOW_POLICY]),
      .wready (child_wready[WINDOW_POLICY]),
      .wdata  (child_wdata),
      .wstrb  (child_wstrb),
      .bvalid (child_bvalid[WINDOW_POLICY]),
      .bready (child_bready[WINDOW_POLICY]),
      .bresp  (child_bresp[WINDOW_POLICY]),
      .arvalid(child_arvalid[WINDOW_POLICY]),
      .arready(child_arready[WINDOW_POLICY]),
      .araddr (child_araddr),
      .rvalid (child_rvalid[WINDOW_POLICY]),
      .rready (child_rready[WINDOW_POLICY]),
      .rdata  (child_rdata[WINDOW_POLICY]),
      .rresp  (child_rresp[WINDOW_POLICY]),
      .target (pol_reg)
  );

  if (HAS_EVENT) begin : g_event
    ldn_csr_bridge u_evt_bridge (
        .clk    (clk),
        .rst_n  (rst_n),
        .awvalid(child_awvalid[WINDOW_EVENT]),
        .awready(child_awready[WINDOW_EVENT]),
        .awaddr (child_awaddr),
        .wvalid (child_wvalid[WINDOW_EVENT]),
        .wready (child_wready[WINDOW_EVENT]),
        .wdata  (child_wdata),
        .wstrb  (child_wstrb),
        .bvalid (child_bvalid[WINDOW_EVENT]),
        .bready (child_bready[WINDOW_EVENT]),
        .bresp  (child_bresp[WINDOW_EVENT]),
        .arvalid(child_arvalid[WINDOW_EVENT]),
        .arready(child_arready[WINDOW_EVENT]),
        .araddr (child_araddr),
        .rvalid (child_rvalid[WINDOW_EVENT]),
        .rready (child_rready[WINDOW_EVENT]),
        .rdata  (child_rdata[WINDOW_EVENT]),
        .rresp  (child_rresp[WINDOW_EVENT]),
        .target (evt_reg)
    );
  end else begin : g_no_event
    assign evt_reg.req_valid = 1'b0;
    assign evt_reg.req_write = 1'b0;
    assign evt_reg.req_addr  = '0;
    assign evt_reg.req_wdata = '0;
    assign evt_reg.req_wstrb = '0;
  end

  // Windows held here, each behind its bridge
  ldn_csr_bridge u_global_bridge (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(child_awvalid[WINDOW_GLOBAL]),
      .awready(child_awready[WINDOW_GLOBAL]),
      .awaddr (child_awaddr),
      .wvalid (child_wvalid[WINDOW_GLOBAL]),
      .wready (child_wready[WINDOW_GLOBAL]),
      .wdata  (child_wdata),
      .wstrb  (child_wstrb),
      .bvalid (child_bvalid[WINDOW_GLOBAL]),
      .bready (child_bready[WINDOW_GLOBAL]),
      .bresp  (child_bresp[WINDOW_GLOBAL]),
      .arvalid(child_arvalid[WINDOW_GLOBAL]),
      .arready(child_arready[WINDOW_GLOBAL]),
      .araddr (child_araddr),
      .rvalid (child_rvalid[WINDOW_GLOBAL]),
      .rready (child_rready[WINDOW_GLOBAL]),
      .rdata  (child_rdata[WINDOW_GLOBAL]),
      .rresp  (child_rresp[WINDOW_GLOBAL]),
      .target (global_reg)
  );

  ldn_csr_global #(
      .NUM_TIERS  (NUM_TIERS),
      .CTR_ENTRIES(CTR_ENTRIES),
      .HAS_EVENT  (HAS_EVENT),
      .HAS_STATS  (HAS_STATS)
  ) u_global (
      .clk        (clk),
      .rst_n      (rst_n),
      .regs       (global_reg),
      .enable     (enable),
      .init_done  (init_done),
      .gate_busy  (gate_busy),
      .event_error(event_error),
      .event_drop (event_drop),
      .irq        (irq)
  );

  ldn_csr_bridge u_counter_bridge (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(child_awvalid[WINDOW_COUNTER]),
      .awready(child_awready[WINDOW_COUNTER]),
      .awaddr (child_awaddr),
      .wvalid (child_wvalid[WINDOW_COUNTER]),
      .wready (child_wready[WINDOW_COUNTER]),
      .wdata  (child_wdata),
      .wstrb  (child_wstrb),
      .bvalid (child_bvalid[WINDOW_COUNTER]),
      .bready (child_bready[WINDOW_COUNTER]),
      .bresp  (child_bresp[WINDOW_COUNTER]),
      .arvalid(child_arvalid[WINDOW_COUNTER]),
      .arready(child_arready[WINDOW_COUNTER]),
      .araddr (child_araddr),
      .rvalid (child_rvalid[WINDOW_COUNTER]),
      .rready (child_rready[WINDOW_COUNTER]),
      .rdata  (child_rdata[WINDOW_COUNTER]),
      .rresp  (child_rresp[WINDOW_COUNTER]),
      .target (counter_reg)
  );

  ldn_csr_counter #(
      .NUM_TIERS(NUM_TIERS)
  ) u_counter (
      .clk       (clk),
      .rst_n     (rst_n),
      .regs      (counter_reg),
      .cmd_valid (counter_valid),
      .cmd_ready (counter_ready),
      .cmd_clear (counter_clear),
      .key_digest(key_digest),
      .key_tenant(key_tenant),
      .key_route (key_route),
      .key_method(key_method),
      .results   (ctl_rsp)
  );

  if (HAS_STATS) begin : g_stats
    ldn_reg_if stats_reg ();

    ldn_csr_bridge u_stats_bridge (
        .clk    (clk),
        .rst_n  (rst_n),
        .awvalid(child_awvalid[WINDOW_STATS]),
        .awready(child_awready[WINDOW_STATS]),
        .awaddr (child_awaddr),
        .wvalid (child_wvalid[WINDOW_STATS]),
        .wready (child_wready[WINDOW_STATS]),
        .wdata  (child_wdata),
        .wstrb  (child_wstrb),
        .bvalid (child_bvalid[WINDOW_STATS]),
        .bready (child_bready[WINDOW_STATS]),
        .bresp  (child_bresp[WINDOW_STATS]),
        .arvalid(child_arvalid[WINDOW_STATS]),
        .arready(child_arready[WINDOW_STATS]),
        .araddr (child_araddr),
        .rvalid (child_rvalid[WINDOW_STATS]),
        .rready (child_rready[WINDOW_STATS]),
        .rdata  (child_rdata[WINDOW_STATS]),
        .rresp  (child_rresp[WINDOW_STATS]),
        .target (stats_reg)
    );

    ldn_csr_stats u_stats (
        .clk      (clk),
        .rst_n    (rst_n),
        .regs     (stats_reg),
        .cmd_valid(stats_valid),
        .cmd_ready(stats_ready),
        .cmd_clear(stats_clear),
        .policy   (stats_policy),
        .results  (ctl_rsp)
    );
  end else begin : g_no_stats
    logic unused_results;
    assign unused_results = ^{stats_ready, ctl_rsp.stat_valid, ctl_rsp.stat};
    assign stats_valid = 1'b0;
    assign stats_clear = 1'b0;
    assign stats_policy = '0;
  end

  // Control requests into the pipeline
  ldn_csr_ctl u_ctl (
      .clk          (clk),
      .rst_n        (rst_n),
      .counter_valid(counter_valid),
      .counter_ready(counter_ready),
      .counter_clear(counter_clear),
      .key_digest   (key_digest),
      .key_tenant   (key_tenant),
      .key_route    (key_route),
      .key_method   (key_method),
      .stats_valid  (stats_valid),
      .stats_ready  (stats_ready),
      .stats_clear  (stats_clear),
      .stats_policy (stats_policy),
      .ctl          (ctl),
      .results      (ctl_rsp)
  );

endmodule
