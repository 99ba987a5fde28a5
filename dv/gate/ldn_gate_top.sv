// Gate-level stand-in for the top level

module ldn_top
  import ldn_pkg::*;
#(
    parameter int unsigned NUM_TIERS   = 3,
    parameter int unsigned CTR_ENTRIES = CTR_ENTRIES_DEFAULT
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  s_req_tvalid,
    output logic                  s_req_tready,
    input  logic [REQ_BEAT_W-1:0] s_req_tdata,
    output logic                  m_dec_tvalid,
    input  logic                  m_dec_tready,
    output logic [DEC_BEAT_W-1:0] m_dec_tdata,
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
    output logic                  irq
);

  // Refuse a testbench whose build differs from the netlist's
  initial begin
    if (NUM_TIERS != 3 || CTR_ENTRIES != `LDN_GATE_CTR_ENTRIES) begin
      $fatal(1, "ldn_top: the netlist holds 3 tiers of %0d entries, not %0d of %0d",
             `LDN_GATE_CTR_ENTRIES, NUM_TIERS, CTR_ENTRIES);
    end
  end

  ldn_top_netlist u_netlist (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_req_tvalid  (s_req_tvalid),
      .s_req_tready  (s_req_tready),
      .s_req_tdata   (s_req_tdata),
      .m_dec_tvalid  (m_dec_tvalid),
      .m_dec_tready  (m_dec_tready),
      .m_dec_tdata   (m_dec_tdata),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awid    (m_axi_awid),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bid     (m_axi_bid),
      .irq           (irq)
  );

endmodule
