// Register window access, one request at a time

interface ldn_reg_if;
  import ldn_pkg::*;

  localparam int unsigned WINDOW_ADDR_W = 12;

  logic                     req_valid;
  logic                     req_ready;
  logic                     req_write;
  logic [WINDOW_ADDR_W-1:0] req_addr;
  logic [   CSR_DATA_W-1:0] req_wdata;
  logic [   CSR_STRB_W-1:0] req_wstrb;
  logic                     rsp_valid;
  logic [   CSR_DATA_W-1:0] rsp_rdata;
  logic                     rsp_error;

  modport host(
      output req_valid,
      input req_ready,
      output req_write,
      output req_addr,
      output req_wdata,
      output req_wstrb,
      input rsp_valid,
      input rsp_rdata,
      input rsp_error
  );

  modport target(
      input req_valid,
      output req_ready,
      input req_write,
      input req_addr,
      input req_wdata,
      input req_wstrb,
      output rsp_valid,
      output rsp_rdata,
      output rsp_error
  );
endinterface
