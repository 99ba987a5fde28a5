// AXI4-Lite channels

interface ldn_axil_if #(
    parameter int unsigned ADDR_W = ldn_pkg::CSR_ADDR_W,
    parameter int unsigned DATA_W = ldn_pkg::CSR_DATA_W
);
  logic                awvalid;
  logic                awready;
  logic [  ADDR_W-1:0] awaddr;
  logic [         2:0] awprot;
  logic                wvalid;
  logic                wready;
  logic [  DATA_W-1:0] wdata;
  logic [DATA_W/8-1:0] wstrb;
  logic                bvalid;
  logic                bready;
  logic [         1:0] bresp;
  logic                arvalid;
  logic                arready;
  logic [  ADDR_W-1:0] araddr;
  logic [         2:0] arprot;
  logic                rvalid;
  logic                rready;
  logic [  DATA_W-1:0] rdata;
  logic [         1:0] rresp;

  modport manager(
      output awvalid,
      input awready,
      output awaddr,
      output awprot,
      output wvalid,
      input wready,
      output wdata,
      output wstrb,
      input bvalid,
      output bready,
      input bresp,
      output arvalid,
      input arready,
      output araddr,
      output arprot,
      input rvalid,
      output rready,
      input rdata,
      input rresp
  );

  modport subordinate(
      input awvalid,
      output awready,
      input awaddr,
      input awprot,
      input wvalid,
      output wready,
      input wdata,
      input wstrb,
      output bvalid,
      input bready,
      output bresp,
      input arvalid,
      output arready,
      input araddr,
      input arprot,
      output rvalid,
      input rready,
      output rdata,
      output rresp
  );
endinterface
