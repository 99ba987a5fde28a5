// Loden-RL testbench pins

interface ldn_tb_if (
    input logic clk
);

  logic         rst_n;

  // Request stream
  logic         s_req_tvalid;
  logic         s_req_tready;
  logic [319:0] s_req_tdata;

  // Decision stream
  logic         m_dec_tvalid;
  logic         m_dec_tready;
  logic [127:0] m_dec_tdata;

  // Register port
  logic         s_axil_awvalid;
  logic         s_axil_awready;
  logic [ 15:0] s_axil_awaddr;
  logic [  2:0] s_axil_awprot;
  logic         s_axil_wvalid;
  logic         s_axil_wready;
  logic [ 31:0] s_axil_wdata;
  logic [  3:0] s_axil_wstrb;
  logic         s_axil_bvalid;
  logic         s_axil_bready;
  logic [  1:0] s_axil_bresp;
  logic         s_axil_arvalid;
  logic         s_axil_arready;
  logic [ 15:0] s_axil_araddr;
  logic [  2:0] s_axil_arprot;
  logic         s_axil_rvalid;
  logic         s_axil_rready;
  logic [ 31:0] s_axil_rdata;
  logic [  1:0] s_axil_rresp;

  // Host memory port
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [ 47:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic [  3:0] m_axi_awid;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [127:0] m_axi_wdata;
  logic [ 15:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [  1:0] m_axi_bresp;
  logic [  3:0] m_axi_bid;

  logic         irq;

  // Scrubber placement, testbench only. A test sets scrub_move for one clock to move every
  // tier's scrubber to the way that scrub_position names in that tier, and reads scrub_takes
  // to see how many scrubs each tier has taken since.
  logic         scrub_move = 1'b0;
  logic [ 31:0] scrub_position    [3];
  logic [ 31:0] scrub_takes       [3];

endinterface
