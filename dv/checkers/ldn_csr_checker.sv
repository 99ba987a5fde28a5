// Register decoder checker

module ldn_csr_checker
  import ldn_pkg::*;
  import ldn_csr_pkg::*;
#(
    parameter int unsigned DEPTH = ORDER_DEPTH,
    parameter bit HAS_EVENT = 1'b1,
    parameter bit HAS_STATS = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic                  s_awvalid,
    input logic                  s_awready,
    input logic [CSR_ADDR_W-1:0] s_awaddr,
    input logic                  s_wvalid,
    input logic                  s_wready,
    input logic                  s_bvalid,
    input logic                  s_bready,
    input logic [           1:0] s_bresp,
    input logic                  s_arvalid,
    input logic                  s_arready,
    input logic [CSR_ADDR_W-1:0] s_araddr,
    input logic                  s_rvalid,
    input logic                  s_rready,
    input logic [CSR_DATA_W-1:0] s_rdata,
    input logic [           1:0] s_rresp,

    input logic [  NUM_WINDOWS-1:0]                 child_awvalid,
    input logic [  NUM_WINDOWS-1:0]                 child_awready,
    input logic [WINDOW_ADDR_W-1:0]                 child_awaddr,
    input logic [  NUM_WINDOWS-1:0]                 child_wvalid,
    input logic [  NUM_WINDOWS-1:0]                 child_wready,
    input logic [   CSR_DATA_W-1:0]                 child_wdata,
    input logic [   CSR_STRB_W-1:0]                 child_wstrb,
    input logic [  NUM_WINDOWS-1:0]                 child_bvalid,
    input logic [  NUM_WINDOWS-1:0]                 child_bready,
    input logic [  NUM_WINDOWS-1:0][           1:0] child_bresp,
    input logic [  NUM_WINDOWS-1:0]                 child_arvalid,
    input logic [  NUM_WINDOWS-1:0]                 child_arready,
    input logic [WINDOW_ADDR_W-1:0]                 child_araddr,
    input logic [  NUM_WINDOWS-1:0]                 child_rvalid,
    input logic [  NUM_WINDOWS-1:0]                 child_rready,
    input logic [  NUM_WINDOWS-1:0][CSR_DATA_W-1:0] child_rdata,
    input logic [  NUM_WINDOWS-1:0][           1:0] child_rresp
);

  `include "ldn_checks_off.svh"

  int unsigned                    aw_count;
  int unsigned                    w_count;
  int unsigned                    b_count;
  int unsigned                    ar_count;
  int unsigned                    r_count;
  int unsigned                    write_order        [$];
  int unsigned                    read_order         [$];
  logic                           write_order_known;
  int unsigned                    write_oldest;
  logic                           read_order_known;
  int unsigned                    read_oldest;
  logic                           b_child_in_order;
  logic                           r_child_in_order;
  logic                           b_child_taken;
  logic                           r_child_taken;

  // Window of every accepted access in acceptance order, NUM_WINDOWS when unmapped
  logic                           aw_mapped;
  logic                           ar_mapped;
  logic        [WINDOW_IDX_W-1:0] aw_window;
  logic        [WINDOW_IDX_W-1:0] ar_window;
  int unsigned                    write_expect       [$];
  int unsigned                    read_expect        [$];
  logic                           write_expect_known;
  int unsigned                    write_expect_front;
  logic                           read_expect_known;
  int unsigned                    read_expect_front;

  ldn_csr_map #(
      .HAS_EVENT(HAS_EVENT),
      .HAS_STATS(HAS_STATS)
  ) u_aw_map (
      .addr  (s_awaddr),
      .mapped(aw_mapped),
      .window(aw_window)
  );

  ldn_csr_map #(
      .HAS_EVENT(HAS_EVENT),
      .HAS_STATS(HAS_STATS)
  ) u_ar_map (
      .addr  (s_araddr),
      .mapped(ar_mapped),
      .window(ar_window)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      write_expect.delete();
      read_expect.delete();
    end else begin
      if (s_bvalid && s_bready && write_expect.size() != 0) void'(write_expect.pop_front());
      if (s_rvalid && s_rready && read_expect.size() != 0) void'(read_expect.pop_front());
      if (s_awvalid && s_awready) write_expect.push_back(aw_mapped ? aw_window : NUM_WINDOWS);
      if (s_arvalid && s_arready) read_expect.push_back(ar_mapped ? ar_window : NUM_WINDOWS);
    end
    write_expect_known <= write_expect.size() != 0;
    write_expect_front <= (write_expect.size() != 0) ? write_expect[0] : NUM_WINDOWS;
    read_expect_known  <= read_expect.size() != 0;
    read_expect_front  <= (read_expect.size() != 0) ? read_expect[0] : NUM_WINDOWS;
  end

  // Index of the one set bit, or NUM_WINDOWS when none
  function automatic int unsigned first_set(input logic [NUM_WINDOWS-1:0] bits);
    for (int unsigned i = 0; i < NUM_WINDOWS; i++) begin
      if (bits[i]) begin
        return i;
      end
    end
    return NUM_WINDOWS;
  endfunction

  // Count upstream handshakes and record the order in which children were issued
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
      write_order.delete();
      read_order.delete();
    end else begin
      aw_count <= aw_count + 32'(s_awvalid && s_awready);
      w_count  <= w_count + 32'(s_wvalid && s_wready);
      b_count  <= b_count + 32'(s_bvalid && s_bready);
      ar_count <= ar_count + 32'(s_arvalid && s_arready);
      r_count  <= r_count + 32'(s_rvalid && s_rready);
      if (b_child_taken && write_order.size() != 0) begin
        void'(write_order.pop_front());
      end
      if (r_child_taken && read_order.size() != 0) begin
        void'(read_order.pop_front());
      end
      if (|(child_awvalid & child_awready)) begin
        write_order.push_back(first_set(child_awvalid & child_awready));
      end
      if (|(child_arvalid & child_arready)) begin
        read_order.push_back(first_set(child_arvalid & child_arready));
      end
    end
    write_order_known <= write_order.size() != 0;
    write_oldest <= (write_order.size() != 0) ? write_order[0] : NUM_WINDOWS;
    read_order_known <= read_order.size() != 0;
    read_oldest <= (read_order.size() != 0) ? read_order[0] : NUM_WINDOWS;
  end

  // A child response is taken only from the oldest child issued in that direction
  assign b_child_taken = |(child_bvalid & child_bready);
  assign r_child_taken = |(child_rvalid & child_rready);
  assign b_child_in_order = write_order_known && first_set(
      child_bvalid & child_bready
  ) == write_oldest;
  assign r_child_in_order = read_order_known && first_set(
      child_rvalid & child_rready
  ) == read_oldest;

  // Nothing is accepted or answered in reset. The top level closes the ports, so the decoder's
  // own ready and valid outputs may be high while it is in reset.
  a_quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> !(s_awvalid && s_awready) && !(s_wvalid && s_wready) && !(s_arvalid && s_arready)
      && !(s_bvalid && s_bready) && !(s_rvalid && s_rready));

  // Upstream responses hold until taken
  a_b_stable :
  assert property (@(posedge clk) disable iff (checks_off)
    s_bvalid && !s_bready |=> s_bvalid && $stable(
      s_bresp
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (checks_off)
    s_rvalid && !s_rready |=> s_rvalid && $stable(
      {s_rdata, s_rresp}
  ));

  // Accepted accesses stay within the queue depth
  a_write_depth :
  assert property (@(posedge clk) disable iff (checks_off)
    aw_count - b_count <= DEPTH && w_count - b_count <= DEPTH);
  a_read_depth :
  assert property (@(posedge clk) disable iff (checks_off) ar_count - r_count <= DEPTH);
  a_b_outstanding :
  assert property (@(posedge clk) disable iff (checks_off)
    s_bvalid |-> b_count < aw_count && b_count < w_count);
  a_r_outstanding :
  assert property (@(posedge clk) disable iff (checks_off) s_rvalid |-> r_count < ar_count);

  // Child requests hold until taken, to one child at a time
  a_child_one_aw :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(child_awvalid));
  a_child_one_w :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(child_wvalid));
  a_child_one_ar :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(child_arvalid));
  a_child_aw_stable :
  assert property (@(posedge clk) disable iff (checks_off)
    |(child_awvalid & ~child_awready) |=> $stable(
      child_awvalid
  ) && $stable(
      child_awaddr
  ));
  a_child_w_stable :
  assert property (@(posedge clk) disable iff (checks_off) |(child_wvalid & ~child_wready) |=> $stable(
      child_wvalid
  ) && $stable(
      {child_wdata, child_wstrb}
  ));
  a_child_ar_stable :
  assert property (@(posedge clk) disable iff (checks_off)
    |(child_arvalid & ~child_arready) |=> $stable(
      child_arvalid
  ) && $stable(
      child_araddr
  ));

  // Children hold their responses, as the decoder relies on
  for (genvar i = 0; i < NUM_WINDOWS; i++) begin : g_child
    a_child_b_stable :
    assert property (@(posedge clk) disable iff (checks_off)
      child_bvalid[i] && !child_bready[i] |=> child_bvalid[i] && $stable(
        child_bresp[i]
    ));
    a_child_r_stable :
    assert property (@(posedge clk) disable iff (checks_off)
      child_rvalid[i] && !child_rready[i] |=> child_rvalid[i] &&
        $stable(
        {child_rdata[i], child_rresp[i]}
    ));
  end

  // Response READY goes to the head child only, and with the upstream handshake
  a_one_bready :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(child_bready));
  a_one_rready :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(child_rready));
  a_b_child_order :
  assert property (@(posedge clk) disable iff (checks_off) b_child_taken |-> b_child_in_order);
  a_r_child_order :
  assert property (@(posedge clk) disable iff (checks_off) r_child_taken |-> r_child_in_order);
  a_b_child_upstream :
  assert property (@(posedge clk) disable iff (checks_off)
    b_child_taken |-> s_bvalid && s_bready && s_bresp != RESP_DECERR);
  a_r_child_upstream :
  assert property (@(posedge clk) disable iff (checks_off)
    r_child_taken |-> s_rvalid && s_rready && s_rresp != RESP_DECERR);
  a_b_decerr_local :
  assert property (@(posedge clk) disable iff (checks_off)
    s_bvalid && s_bready && s_bresp == RESP_DECERR |-> !b_child_taken);
  a_r_decerr_local :
  assert property (@(posedge clk) disable iff (checks_off)
    s_rvalid && s_rready && s_rresp == RESP_DECERR |-> !r_child_taken);

  // Each response answers the oldest access of its direction, from that access's
  // own child, or DECERR with zero data in its place when it is unmapped
  a_b_in_place :
  assert property (@(posedge clk) disable iff (checks_off)
    s_bvalid && s_bready |-> write_expect_known && (write_expect_front == NUM_WINDOWS ?
      s_bresp == RESP_DECERR && !b_child_taken :
      b_child_taken && first_set(
      child_bvalid & child_bready
  ) == write_expect_front));
  a_r_in_place :
  assert property (@(posedge clk) disable iff (checks_off)
    s_rvalid && s_rready |-> read_expect_known && (read_expect_front == NUM_WINDOWS ?
      s_rresp == RESP_DECERR && s_rdata == '0 && !r_child_taken :
      r_child_taken && first_set(
      child_rvalid & child_rready
  ) == read_expect_front));

  // Corner cases the tests must reach
  c_write_full :
  cover property (@(posedge clk) disable iff (checks_off) aw_count - b_count == DEPTH && s_awvalid);
  c_read_full :
  cover property (@(posedge clk) disable iff (checks_off) ar_count - r_count == DEPTH && s_arvalid);
  c_b_backpressure :
  cover property (@(posedge clk) disable iff (checks_off) s_bvalid && !s_bready);
  c_r_backpressure :
  cover property (@(posedge clk) disable iff (checks_off) s_rvalid && !s_rready);
  c_child_waits :
  cover property (@(posedge clk) disable iff (checks_off) |(child_bvalid & ~child_bready));
  c_decerr_write :
  cover property (@(posedge clk) disable iff (checks_off) s_bvalid && s_bresp == RESP_DECERR);
  c_decerr_read :
  cover property (@(posedge clk) disable iff (checks_off) s_rvalid && s_rresp == RESP_DECERR);

endmodule

bind ldn_csr_decoder ldn_csr_checker #(
    .DEPTH    (DEPTH),
    .HAS_EVENT(HAS_EVENT),
    .HAS_STATS(HAS_STATS)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_awvalid    (s_awvalid),
    .s_awready    (s_awready),
    .s_awaddr     (s_awaddr),
    .s_wvalid     (s_wvalid),
    .s_wready     (s_wready),
    .s_bvalid     (s_bvalid),
    .s_bready     (s_bready),
    .s_bresp      (s_bresp),
    .s_arvalid    (s_arvalid),
    .s_arready    (s_arready),
    .s_araddr     (s_araddr),
    .s_rvalid     (s_rvalid),
    .s_rready     (s_rready),
    .s_rdata      (s_rdata),
    .s_rresp      (s_rresp),
    .child_awvalid(child_awvalid),
    .child_awready(child_awready),
    .child_awaddr (child_awaddr),
    .child_wvalid (child_wvalid),
    .child_wready (child_wready),
    .child_wdata  (child_wdata),
    .child_wstrb  (child_wstrb),
    .child_bvalid (child_bvalid),
    .child_bready (child_bready),
    .child_bresp  (child_bresp),
    .child_arvalid(child_arvalid),
    .child_arready(child_arready),
    .child_araddr (child_araddr),
    .child_rvalid (child_rvalid),
    .child_rready (child_rready),
    .child_rdata  (child_rdata),
    .child_rresp  (child_rresp)
);
