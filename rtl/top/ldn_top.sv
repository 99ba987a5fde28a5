// Loden-RL top level

module ldn_top
  import ldn_pkg::*;
#(
    parameter int unsigned NUM_TIERS   = 3,
    parameter int unsigned CTR_ENTRIES = CTR_ENTRIES_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Request stream
    input  logic                  s_req_tvalid,
    output logic                  s_req_tready,
    input  logic [REQ_BEAT_W-1:0] s_req_tdata,

    // Decision stream
    output logic                  m_dec_tvalid,
    input  logic                  m_dec_tready,
    output logic [DEC_BEAT_W-1:0] m_dec_tdata,

    // Register port
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [CSR_ADDR_W-1:0] s_axil_awaddr,
    input  logic [           2:0] s_axil_awprot,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    input  logic [CSR_DATA_W-1:0] s_axil_wdata,
    input  logic [CSR_STRB_W-1:0] s_axil_wstrb,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    output logic [           1:0] s_axil_bresp,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    input  logic [CSR_ADDR_W-1:0] s_axil_araddr,
    input  logic [           2:0] s_axil_arprot,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic [CSR_DATA_W-1:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,

    // Record writes to host memory
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awid,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [           1:0] m_axi_bresp,
    input  logic [           3:0] m_axi_bid,

    output logic irq
);

`ifdef LDN_NO_EVENT
  localparam bit HAS_EVENT = 1'b0;
`else
  localparam bit HAS_EVENT = 1'b1;
`endif
`ifdef LDN_NO_STATS
  localparam bit HAS_STATS = 1'b0;
`else
  localparam bit HAS_STATS = 1'b1;
`endif

  // Unit interfaces
  ldn_axil_if axil ();
  ldn_reg_if ingress_regs ();
  ldn_reg_if classify_regs ();
  ldn_reg_if policy_regs ();
  ldn_reg_if event_regs ();
  ldn_ctl_if ctl ();
  ldn_ctl_rsp_if #(.NUM_TIERS(NUM_TIERS)) ctl_rsp ();
  ldn_steal_if classify_steal ();
  ldn_steal_if policy_steal ();
  ldn_time_if time_base ();
  ldn_pol_if #(.NUM_TIERS(NUM_TIERS)) policy_lookup ();
  ldn_cls_if classify_lookup ();
  ldn_fe_if #(.NUM_TIERS(NUM_TIERS)) front ();
  ldn_dec_if decisions ();
  ldn_evt_if #(.NUM_TIERS(NUM_TIERS)) records ();
  ldn_stat_if #(.NUM_TIERS(NUM_TIERS)) stat_updates ();
  ldn_resv_if ingress_resv ();
  ldn_resv_if stats_resv ();
  ldn_resv_if event_resv ();
  ldn_resv_if bank_resv[NUM_TIERS] ();
  ldn_ctr_rd_if bank_rd[NUM_TIERS] ();
  ldn_ctr_wr_if bank_wr[NUM_TIERS] ();
  ldn_scrub_if bank_scrub[NUM_TIERS] ();
  ldn_axi_wr_if host ();

  logic                              enable;
  logic                              init_done;
  logic                              classify_init_busy;
  logic                              policy_init_busy;
  logic                              stats_init_busy;
  logic [             NUM_TIERS-1:0] bank_init_busy;
  logic [             NUM_TIERS-1:0] bank_hold;
  logic                              event_error;
  logic                              event_drop;
  logic                              dec_push;
  // Read only by the bound checker: credits keep the egress queue from overflowing
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              dec_full;
  logic [$clog2(EGRESS_DEPTH+1)-1:0] dec_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              dec_empty;
  logic                              dec_pop;

  // Register port
  assign axil.awvalid   = s_axil_awvalid;
  assign s_axil_awready = axil.awready;
  assign axil.awaddr    = s_axil_awaddr;
  assign axil.awprot    = s_axil_awprot;
  assign axil.wvalid    = s_axil_wvalid;
  assign s_axil_wready  = axil.wready;
  assign axil.wdata     = s_axil_wdata;
  assign axil.wstrb     = s_axil_wstrb;
  assign s_axil_bvalid  = axil.bvalid;
  assign axil.bready    = s_axil_bready;
  assign s_axil_bresp   = axil.bresp;
  assign axil.arvalid   = s_axil_arvalid;
  assign s_axil_arready = axil.arready;
  assign axil.araddr    = s_axil_araddr;
  assign axil.arprot    = s_axil_arprot;
  assign s_axil_rvalid  = axil.rvalid;
  assign axil.rready    = s_axil_rready;
  assign s_axil_rdata   = axil.rdata;
  assign s_axil_rresp   = axil.rresp;

  ldn_csr #(
      .NUM_TIERS  (NUM_TIERS),
      .CTR_ENTRIES(CTR_ENTRIES),
      .HAS_EVENT  (HAS_EVENT),
      .HAS_STATS  (HAS_STATS)
  ) u_csr (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_axil     (axil.subordinate),
      .ingress_reg(ingress_regs.host),
      .cls_reg    (classify_regs.host),
      .pol_reg    (policy_regs.host),
      .evt_reg    (event_regs.host),
      .ctl        (ctl.requester),
      .ctl_rsp    (ctl_rsp.sink),
      .enable     (enable),
      .init_done  (init_done),
      .gate_busy  (time_base.gate_busy),
      .event_error(event_error),
      .event_drop (event_drop),
      .irq        (irq)
  );

  // Initialization of every table
  assign init_done = !(classify_init_busy || policy_init_busy || stats_init_busy ||
                       (|bank_init_busy));

  // Reservations joined for the ingress
  for (genvar t = 0; t < NUM_TIERS; t++) begin : g_bank_resv
    assign bank_resv[t].accept = ingress_resv.accept;
    assign bank_hold[t]        = bank_resv[t].hold;
  end
  assign stats_resv.accept = ingress_resv.accept;
  assign event_resv.accept = ingress_resv.accept;
  assign ingress_resv.hold = (|bank_hold) || stats_resv.hold || event_resv.hold;

  // Front end
  ldn_ingress #(
      .NUM_TIERS  (NUM_TIERS),
      .CTR_ENTRIES(CTR_ENTRIES)
  ) u_ingress (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_req_tvalid(s_req_tvalid),
      .s_req_tready(s_req_tready),
      .s_req_tdata (s_req_tdata),
      .regs        (ingress_regs.target),
      .ctl         (ctl.ingress),
      .cls_steal   (classify_steal.ingress),
      .pol_steal   (policy_steal.ingress),
      .resv        (ingress_resv.ingress),
      .dec_pop     (dec_pop),
      .enable      (enable),
      .init_done   (init_done),
      .time_base   (time_base.ingress),
      .pol         (policy_lookup.front),
      .cls         (classify_lookup.ingress),
      .fe          (front.source)
  );

  ldn_classify u_classify (
      .clk      (clk),
      .rst_n    (rst_n),
      .cls      (classify_lookup.classify),
      .regs     (classify_regs.target),
      .steal    (classify_steal.requester),
      .init_busy(classify_init_busy)
  );

  ldn_policy #(
      .NUM_TIERS(NUM_TIERS)
  ) u_policy (
      .clk      (clk),
      .rst_n    (rst_n),
      .lookup   (policy_lookup.policy),
      .time_base(time_base.policy),
      .regs     (policy_regs.target),
      .steal    (policy_steal.requester),
      .init_busy(policy_init_busy)
  );

  // Counter banks, one per tier
  for (genvar t = 0; t < NUM_TIERS; t++) begin : g_tier
    ldn_ctr_bank #(
        .CTR_ENTRIES(CTR_ENTRIES)
    ) u_bank (
        .clk      (clk),
        .rst_n    (rst_n),
        .rd       (bank_rd[t].bank),
        .wr       (bank_wr[t].bank),
        .resv     (bank_resv[t].owner),
        .scrub    (bank_scrub[t].bank_side),
        .init_busy(bank_init_busy[t])
    );
  end

  // Hazards, interpolation and commit
  ldn_ctr_path #(
      .NUM_TIERS(NUM_TIERS)
  ) u_path (
      .clk    (clk),
      .rst_n  (rst_n),
      .fe     (front.sink),
      .rd     (bank_rd),
      .wr     (bank_wr),
      .scrub  (bank_scrub),
      .dec    (decisions.source),
      .records(records.source),
      .stats  (stat_updates.source),
      .ctl_rsp(ctl_rsp.ctr_source)
  );

  // Egress queue
  assign dec_push = decisions.valid;
  assign dec_pop = m_dec_tvalid && m_dec_tready;
  // Offer nothing while in reset, including its first cycle
  assign m_dec_tvalid = rst_n && !dec_empty;

  ldn_fifo #(
      .WIDTH(DEC_BEAT_W),
      .DEPTH(EGRESS_DEPTH)
  ) u_egress (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (dec_push),
      .push_data(decisions.beat),
      .full     (dec_full),
      .pop      (dec_pop),
      .pop_data (m_dec_tdata),
      .empty    (dec_empty),
      .count    (dec_count)
  );

  // Statistics
  if (HAS_STATS) begin : g_stats
    ldn_stats #(
        .NUM_TIERS(NUM_TIERS)
    ) u_stats (
        .clk      (clk),
        .rst_n    (rst_n),
        .updates  (stat_updates.sink),
        .resv     (stats_resv.owner),
        .result   (ctl_rsp.stat_source),
        .init_busy(stats_init_busy)
    );
  end else begin : g_no_stats
    // Updates have no reader in this build
    /* verilator lint_off UNUSEDSIGNAL */
    logic stat_updates_unused;
    /* verilator lint_on UNUSEDSIGNAL */
    assign stat_updates_unused = ^{stat_updates.valid, stat_updates.op, stat_updates.read_policy,
                                   stat_updates.update_en, stat_updates.update};

    assign stats_resv.hold = 1'b0;
    assign stats_init_busy = 1'b0;
    assign ctl_rsp.stat_valid = 1'b0;
    assign ctl_rsp.stat = '0;
  end

  // Events
  if (HAS_EVENT) begin : g_event
    ldn_event #(
        .NUM_TIERS(NUM_TIERS)
    ) u_event (
        .clk    (clk),
        .rst_n  (rst_n),
        .records(records.sink),
        .resv   (event_resv.owner),
        .regs   (event_regs.target),
        .axi    (host.manager),
        .error  (event_error),
        .drop   (event_drop)
    );
  end else begin : g_no_event
    // Records and the host port's inputs have no reader in this build
    /* verilator lint_off UNUSEDSIGNAL */
    logic event_unused;
    /* verilator lint_on UNUSEDSIGNAL */
    assign event_unused = ^{records.slot, records.valid, records.record, host.awready,
                            host.wready, host.bvalid, host.bresp};

    assign event_resv.hold = 1'b0;
    assign event_error = 1'b0;
    assign event_drop = 1'b0;
    assign event_regs.req_ready = 1'b0;
    assign event_regs.rsp_valid = 1'b0;
    assign event_regs.rsp_rdata = '0;
    assign event_regs.rsp_error = 1'b0;
    assign host.awvalid = 1'b0;
    assign host.awaddr = '0;
    assign host.awlen = '0;
    assign host.awsize = '0;
    assign host.awburst = '0;
    assign host.awcache = '0;
    assign host.awprot = '0;
    assign host.awid = '0;
    assign host.wvalid = 1'b0;
    assign host.wdata = '0;
    assign host.wstrb = '0;
    assign host.wlast = 1'b0;
    assign host.bready = 1'b1;
  end

  // Host port
  assign m_axi_awvalid = rst_n && host.awvalid;
  assign host.awready  = m_axi_awready;
  assign m_axi_awaddr  = host.awaddr;
  assign m_axi_awlen   = host.awlen;
  assign m_axi_awsize  = host.awsize;
  assign m_axi_awburst = host.awburst;
  assign m_axi_awcache = host.awcache;
  assign m_axi_awprot  = host.awprot;
  assign m_axi_awid    = host.awid;
  assign m_axi_wvalid  = rst_n && host.wvalid;
  assign host.wready   = m_axi_wready;
  assign m_axi_wdata   = host.wdata;
  assign m_axi_wstrb   = host.wstrb;
  assign m_axi_wlast   = host.wlast;
  assign host.bvalid   = m_axi_bvalid;
  assign m_axi_bready  = rst_n && host.bready;
  assign host.bresp    = m_axi_bresp;
  assign host.bid      = m_axi_bid;

endmodule
