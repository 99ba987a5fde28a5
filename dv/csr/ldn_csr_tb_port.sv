// Register port of the top level

module ldn_csr_tb_port (
    input logic open,
    input logic take,

    ldn_axil_if.subordinate outer,
    ldn_axil_if.manager     unit
);

  // Show the unit's valid and ready only while open
  assign outer.awready = open && unit.awready;
  assign outer.wready  = open && unit.wready;
  assign outer.bvalid  = open && unit.bvalid;
  assign outer.bresp   = unit.bresp;
  assign outer.arready = open && unit.arready;
  assign outer.rvalid  = open && unit.rvalid;
  assign outer.rdata   = unit.rdata;
  assign outer.rresp   = unit.rresp;

  // Pass the manager's valid and ready only while taking
  assign unit.awvalid  = take && outer.awvalid;
  assign unit.awaddr   = outer.awaddr;
  assign unit.awprot   = outer.awprot;
  assign unit.wvalid   = take && outer.wvalid;
  assign unit.wdata    = outer.wdata;
  assign unit.wstrb    = outer.wstrb;
  assign unit.bready   = take && outer.bready;
  assign unit.arvalid  = take && outer.arvalid;
  assign unit.araddr   = outer.araddr;
  assign unit.arprot   = outer.arprot;
  assign unit.rready   = take && outer.rready;

endmodule
