// AXI4 write channels

interface ldn_axi_wr_if #(
    parameter int unsigned ADDR_W = ldn_pkg::AXI_ADDR_W,
    parameter int unsigned DATA_W = ldn_pkg::AXI_DATA_W,
    parameter int unsigned LEN_W  = ldn_pkg::AXI_LEN_W,
    parameter int unsigned ID_W   = 4
);
  logic                awvalid;
  logic                awready;
  logic [  ADDR_W-1:0] awaddr;
  logic [   LEN_W-1:0] awlen;
  logic [         2:0] awsize;
  logic [         1:0] awburst;
  logic [         3:0] awcache;
  logic [         2:0] awprot;
  logic [    ID_W-1:0] awid;
  logic                wvalid;
  logic                wready;
  logic [  DATA_W-1:0] wdata;
  logic [DATA_W/8-1:0] wstrb;
  logic                wlast;
  logic                bvalid;
  logic                bready;
  logic [         1:0] bresp;
  logic [    ID_W-1:0] bid;

  modport manager(
      output awvalid,
      input awready,
      output awaddr,
      output awlen,
      output awsize,
      output awburst,
      output awcache,
      output awprot,
      output awid,
      output wvalid,
      input wready,
      output wdata,
      output wstrb,
      output wlast,
      input bvalid,
      output bready,
      input bresp,
      input bid
  );

  modport subordinate(
      input awvalid,
      output awready,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input awcache,
      input awprot,
      input awid,
      input wvalid,
      output wready,
      input wdata,
      input wstrb,
      input wlast,
      output bvalid,
      input bready,
      output bresp,
      output bid
  );

  modport monitor(
      input awvalid,
      input awready,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input awcache,
      input awprot,
      input awid,
      input wvalid,
      input wready,
      input wdata,
      input wstrb,
      input wlast,
      input bvalid,
      input bready,
      input bresp,
      input bid
  );
endinterface
