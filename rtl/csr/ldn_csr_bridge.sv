// Window bridge, one access at a time

module ldn_csr_bridge
  import ldn_pkg::*;
  import ldn_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite child of the decoder
    input  logic                     awvalid,
    output logic                     awready,
    input  logic [WINDOW_ADDR_W-1:0] awaddr,
    input  logic                     wvalid,
    output logic                     wready,
    input  logic [   CSR_DATA_W-1:0] wdata,
    input  logic [   CSR_STRB_W-1:0] wstrb,
    output logic                     bvalid,
    input  logic                     bready,
    output logic [              1:0] bresp,
    input  logic                     arvalid,
    output logic                     arready,
    input  logic [WINDOW_ADDR_W-1:0] araddr,
    output logic                     rvalid,
    input  logic                     rready,
    output logic [   CSR_DATA_W-1:0] rdata,
    output logic [              1:0] rresp,

    ldn_reg_if.host target
);

  typedef enum logic [1:0] {
    BRIDGE_IDLE,
    BRIDGE_REQUEST,
    BRIDGE_WAIT,
    BRIDGE_RESPOND
  } bridge_state_e;

  bridge_state_e                     state;
  logic                              is_write;
  logic                              prefer_read;
  logic          [WINDOW_ADDR_W-1:0] addr;
  logic          [   CSR_DATA_W-1:0] data;
  logic          [   CSR_STRB_W-1:0] strb;
  logic                              error;

  logic                              idle;
  logic                              take_read;
  logic                              write_offered;
  logic                              take_write;
  logic                              response_fire;

  // Pick one direction when idle, alternating when both wait. A write is taken only with
  // AW and W both offered, which the protocol allows because a manager must not wait for
  // READY before it raises VALID.
  assign idle = (state == BRIDGE_IDLE);
  assign write_offered = awvalid && wvalid;
  assign take_read = idle && arvalid && (!write_offered || prefer_read);
  assign take_write = idle && write_offered && !take_read;

  assign arready = take_read;
  assign awready = take_write;
  assign wready = take_write;

  // Present the access to the window
  assign target.req_valid = (state == BRIDGE_REQUEST);
  assign target.req_write = is_write;
  assign target.req_addr = addr;
  assign target.req_wdata = data;
  assign target.req_wstrb = strb;

  // Hold the answer until the decoder takes it
  assign bvalid = (state == BRIDGE_RESPOND) && is_write;
  assign rvalid = (state == BRIDGE_RESPOND) && !is_write;
  assign bresp = error ? RESP_SLVERR : RESP_OKAY;
  assign rresp = error ? RESP_SLVERR : RESP_OKAY;
  assign rdata = data;
  assign response_fire = (bvalid && bready) || (rvalid && rready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= BRIDGE_IDLE;
      is_write <= 1'b0;
      prefer_read <= 1'b0;
      error <= 1'b0;
    end else begin
      unique case (state)
        BRIDGE_IDLE: begin
          if (take_read || take_write) begin
            is_write <= take_write;
            state <= BRIDGE_REQUEST;
          end
        end
        BRIDGE_REQUEST: begin
          if (target.req_ready && target.rsp_valid) begin
            error <= target.rsp_error;
            state <= BRIDGE_RESPOND;
          end else if (target.req_ready) begin
            state <= BRIDGE_WAIT;
          end
        end
        BRIDGE_WAIT: begin
          if (target.rsp_valid) begin
            error <= target.rsp_error;
            state <= BRIDGE_RESPOND;
          end
        end
        BRIDGE_RESPOND: begin
          if (response_fire) begin
            prefer_read <= is_write;
            state <= BRIDGE_IDLE;
          end
        end
        default: state <= BRIDGE_IDLE;
      endcase
    end
  end

  // Capture the request, then the read data in the same register
  always_ff @(posedge clk) begin
    if (take_read) begin
      addr <= araddr;
    end
    if (take_write) begin
      addr <= awaddr;
      data <= wdata;
      strb <= wstrb;
    end
    if ((state == BRIDGE_REQUEST && target.req_ready && target.rsp_valid) ||
        (state == BRIDGE_WAIT && target.rsp_valid)) begin
      data <= target.rsp_rdata;
    end
  end

endmodule
