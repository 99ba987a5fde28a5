// AXI4-Lite manager for the register tests

module ldn_csr_tb_manager
  import ldn_csr_tb_pkg::*;
  import ldn_tb_check_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ldn_axil_if.manager axil,

    // Which child answered the response in this cycle, -1 when unknown
    input int b_child_id,
    input int r_child_id
);

  logic        aw_busy;
  logic        w_busy;
  logic        ar_busy;
  logic        in_reset;
  logic        b_waiting;
  logic [ 1:0] b_last;
  logic        r_waiting;
  logic [33:0] r_last;

  // Sample handshakes and check what the port shows
  always @(posedge clk) begin
    if (!rst_n) begin
      if (!in_reset) begin
        flush();
      end
      in_reset  <= 1'b1;
      b_waiting <= 1'b0;
      r_waiting <= 1'b0;

      // The port shows its state before the first edge of reset, and is closed from the next
      if (in_reset) begin
        check(!axil.awready && !axil.wready && !axil.arready && !axil.bvalid && !axil.rvalid,
              "port active in reset");
      end
    end else begin
      in_reset <= 1'b0;

      // Responses hold until taken
      if (b_waiting) begin
        check(axil.bvalid && axil.bresp == b_last, "B response changed before it was taken");
      end
      if (r_waiting) begin
        check(axil.rvalid && {axil.rresp, axil.rdata} == r_last,
              "R response changed before it was taken");
      end
      b_waiting <= axil.bvalid && !axil.bready;
      b_last <= axil.bresp;
      r_waiting <= axil.rvalid && !axil.rready;
      r_last <= {axil.rresp, axil.rdata};

      // Requests enter the expected order
      if (axil.awvalid && axil.awready) begin
        accept_aw();
      end
      if (axil.wvalid && axil.wready) begin
        accept_w();
      end
      if (axil.arvalid && axil.arready) begin
        accept_ar();
      end
      if (axil.bvalid && axil.bready) begin
        upstream_b(axil.bresp, b_child_id);
      end
      if (axil.rvalid && axil.rready) begin
        upstream_r(axil.rresp, axil.rdata, r_child_id);
      end
    end
  end

  // Drive the next cycle; a request stays until it is taken
  always @(negedge clk) begin
    if (!rst_n) begin
      axil.awvalid <= 1'b0;
      axil.wvalid  <= 1'b0;
      axil.arvalid <= 1'b0;
      axil.bready  <= 1'b0;
      axil.rready  <= 1'b0;
      aw_busy = 1'b0;
      w_busy  = 1'b0;
      ar_busy = 1'b0;
    end else begin
      aw_busy = axil.awvalid && !axil.awready;
      w_busy  = axil.wvalid && !axil.wready;
      ar_busy = axil.arvalid && !axil.arready;
      if (!aw_busy) begin
        axil.awvalid <= 1'b0;
        if (aw_stimulus.size() > 0 && $urandom_range(99) < aw_rate) begin
          axil.awvalid <= 1'b1;
          axil.awaddr  <= aw_stimulus[0].addr;
          axil.awprot  <= 3'($urandom);
        end
      end
      if (!w_busy) begin
        axil.wvalid <= 1'b0;
        if (w_stimulus.size() > 0 && $urandom_range(99) < w_rate) begin
          axil.wvalid <= 1'b1;
          axil.wdata  <= w_stimulus[0].data;
          axil.wstrb  <= w_stimulus[0].strb;
        end
      end
      if (!ar_busy) begin
        axil.arvalid <= 1'b0;
        if (ar_stimulus.size() > 0 && $urandom_range(99) < ar_rate) begin
          axil.arvalid <= 1'b1;
          axil.araddr  <= ar_stimulus[0].addr;
          axil.arprot  <= 3'($urandom);
        end
      end
      axil.bready <= $urandom_range(99) < b_ready_rate;
      axil.rready <= $urandom_range(99) < r_ready_rate;
    end
  end

  initial begin
    in_reset = 1'b0;
    axil.awvalid = 1'b0;
    axil.wvalid = 1'b0;
    axil.arvalid = 1'b0;
    axil.bready = 1'b0;
    axil.rready = 1'b0;
    axil.awaddr = '0;
    axil.wdata = '0;
    axil.wstrb = '0;
    axil.araddr = '0;
    axil.awprot = '0;
    axil.arprot = '0;
  end

endmodule
