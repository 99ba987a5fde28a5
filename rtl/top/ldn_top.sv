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

  // Reset copies, one per unit
  localparam int unsigned RST_CSR = 0;
  localparam int unsigned RST_INGRESS = 1;
  localparam int unsigned RST_CLASSIFY = 2;
  localparam int unsigned RST_POLICY = 3;
  localparam int unsigned RST_PATH = 4;
  localparam int unsigned RST_EGRESS = 5;
  localparam int unsigned RST_BANK = 6;
  localparam int unsigned RST_STATS = RST_BANK + NUM_TIERS;
  localparam int unsigned RST_EVENT = RST_STATS + 32'(HAS_STATS);
  localparam int unsigned RST_COPIES = RST_EVENT + 32'(HAS_EVENT);

  // Port groups, each closed by its own register
  localparam int unsigned PORT_REQ = 0;
  localparam int unsigned PORT_DEC = 1;
  localparam int unsigned PORT_AXIL = 2;
  localparam int unsigned PORT_AXI = 3;
  localparam int unsigned PORT_IRQ = 4;
  localparam int unsigned PORT_GROUPS = 5;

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

  logic [            RST_COPIES-1:0] unit_rst_n;
  logic [           PORT_GROUPS-1:0] port_open;
  logic [           PORT_GROUPS-1:0] port_take;
  logic                              s_req_valid;
  logic                              s_req_ready;
  logic                              enable;
  logic                              init_done;
  logic                              classify_init_busy;
  logic                              policy_init_busy;
  logic                              stats_init_busy;
  logic [             NUM_TIERS-1:0] bank_init_busy;
  logic [             NUM_TIERS-1:0] bank_hold;
  logic                              csr_irq;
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

  // Reset distribution. Each port group is driven through its open register only, so that no
  // input reaches an output. The block takes a transfer only while rst_n is high as well, so a
  // handshake at the edge that samples rst_n low is made on neither side.
  ldn_reset #(
      .COPIES     (RST_COPIES),
      .PORT_GROUPS(PORT_GROUPS)
  ) u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(unit_rst_n),
      .port_open (port_open)
  );

  assign port_take = port_open & {PORT_GROUPS{rst_n}};

  // Register port
  assign axil.awvalid   = port_take[PORT_AXIL] && s_axil_awvalid;
  assign s_axil_awready = port_open[PORT_AXIL] && axil.awready;
  assign axil.awaddr    = s_axil_awaddr;
  assign axil.awprot    = s_axil_awprot;
  assign axil.wvalid    = port_take[PORT_AXIL] && s_axil_wvalid;
  assign s_axil_wready  = port_open[PORT_AXIL] && axil.wready;
  assign axil.wdata     = s_axil_wdata;
  assign axil.wstrb     = s_axil_wstrb;
  assign s_axil_bvalid  = port_open[PORT_AXIL] && axil.bvalid;
  assign axil.bready    = port_take[PORT_AXIL] && s_axil_bready;
  assign s_axil_bresp   = axil.bresp;
  assign axil.arvalid   = port_take[PORT_AXIL] && s_axil_arvalid;
  assign s_axil_arready = port_open[PORT_AXIL] && axil.arready;
  assign axil.araddr    = s_axil_araddr;
  assign axil.arprot    = s_axil_arprot;
  assign s_axil_rvalid  = port_open[PORT_AXIL] && axil.rvalid;
  assign axil.rready    = port_take[PORT_AXIL] && s_axil_rready;
  assign s_axil_rdata   = axil.rdata;
  assign s_axil_rresp   = axil.rresp;

  ldn_csr #(
      .NUM_TIERS  (NUM_TIERS),
      .CTR_ENTRIES(CTR_ENTRIES),
      .HAS_EVENT  (HAS_EVENT),
      .HAS_STATS  (HAS_STATS)
  ) u_csr (
      .clk        (clk),
      .rst_n      (unit_rst_n[RST_CSR]),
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
      .irq        (csr_irq)
  );

  // Hold the interrupt low while the ports are closed
  assign irq = port_open[PORT_IRQ] && csr_irq;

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
      .rst_n       (unit_rst_n[RST_INGRESS]),
      .s_req_tvalid(s_req_valid),
      .s_req_tready(s_req_ready),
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

  assign s_req_valid  = port_take[PORT_REQ] && s_req_tvalid;
  assign s_req_tready = port_open[PORT_REQ] && s_req_ready;

  ldn_classify u_classify (
      .clk      (clk),
      .rst_n    (unit_rst_n[RST_CLASSIFY]),
      .cls      (classify_lookup.classify),
      .regs     (classify_regs.target),
      .steal    (classify_steal.requester),
      .init_busy(classify_init_busy)
  );

  ldn_policy #(
      .NUM_TIERS(NUM_TIERS)
  ) u_policy (
      .clk      (clk),
      .rst_n    (unit_rst_n[RST_POLICY]),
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
        .rst_n    (unit_rst_n[RST_BANK+t]),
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
      .rst_n  (unit_rst_n[RST_PATH]),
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
  assign m_dec_tvalid = port_open[PORT_DEC] && !dec_empty;
  assign dec_pop = port_take[PORT_DEC] && !dec_empty && m_dec_tready;

  ldn_fifo #(
      .WIDTH(DEC_BEAT_W),
      .DEPTH(EGRESS_DEPTH)
  ) u_egress (
      .clk      (clk),
      .rst_n    (unit_rst_n[RST_EGRESS]),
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
        .rst_n    (unit_rst_n[RST_STATS]),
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
        .rst_n  (unit_rst_n[RST_EVENT]),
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
  assign m_axi_awvalid = port_open[PORT_AXI] && host.awvalid;
  assign host.awready  = port_take[PORT_AXI] && m_axi_awready;
  assign m_axi_awaddr  = host.awaddr;
  assign m_axi_awlen   = host.awlen;
  assign m_axi_awsize  = host.awsize;
  assign m_axi_awburst = host.awburst;
  assign m_axi_awcache = host.awcache;
  assign m_axi_awprot  = host.awprot;
  assign m_axi_awid    = host.awid;
  assign m_axi_wvalid  = port_open[PORT_AXI] && host.wvalid;
  assign host.wready   = port_take[PORT_AXI] && m_axi_wready;
  assign m_axi_wdata   = host.wdata;
  assign m_axi_wstrb   = host.wstrb;
  assign m_axi_wlast   = host.wlast;
  assign host.bvalid   = port_take[PORT_AXI] && m_axi_bvalid;
  assign m_axi_bready  = port_open[PORT_AXI] && host.bready;
  assign host.bresp    = m_axi_bresp;
  assign host.bid      = m_axi_bid;

endmodule
