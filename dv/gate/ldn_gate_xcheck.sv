// Known control outputs of the netlist

module ldn_gate_xcheck
  import ldn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic s_req_tready,
    input logic m_dec_tvalid,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic m_axi_awvalid,
    input logic m_axi_wvalid,
    input logic m_axi_bready,
    input logic irq
);

  logic            seen_reset = 1'b0;
  logic            checking;
  longint unsigned cycles = 0;
  longint unsigned low_edges = 0;

  // Check from the first edge that samples rst_n high after it was seen low.
  // An unknown rst_n counts as neither, so an X start never opens the check.
  assign checking = seen_reset && rst_n === 1'b1;

  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      seen_reset <= 1'b1;
      low_edges  <= low_edges + 1;
    end
    if (checking) begin
      cycles <= cycles + 1;
    end
  end

  // The reset pipeline starts unknown and is filled only by enough edges with rst_n low
  a_reset_length :
  assert property (@(posedge clk) checking && cycles == 0 |-> low_edges >= RESET_STAGES);

  // Every control output known
  a_req_tready :
  assert property (@(posedge clk) checking |-> !$isunknown(s_req_tready));
  a_dec_tvalid :
  assert property (@(posedge clk) checking |-> !$isunknown(m_dec_tvalid));
  a_axil_awready :
  assert property (@(posedge clk) checking |-> !$isunknown(s_axil_awready));
  a_axil_wready :
  assert property (@(posedge clk) checking |-> !$isunknown(s_axil_wready));
  a_axil_bvalid :
  assert property (@(posedge clk) checking |-> !$isunknown(s_axil_bvalid));
  a_axil_arready :
  assert property (@(posedge clk) checking |-> !$isunknown(s_axil_arready));
  a_axil_rvalid :
  assert property (@(posedge clk) checking |-> !$isunknown(s_axil_rvalid));
  a_axi_awvalid :
  assert property (@(posedge clk) checking |-> !$isunknown(m_axi_awvalid));
  a_axi_wvalid :
  assert property (@(posedge clk) checking |-> !$isunknown(m_axi_wvalid));
  a_axi_bready :
  assert property (@(posedge clk) checking |-> !$isunknown(m_axi_bready));
  a_irq :
  assert property (@(posedge clk) checking |-> !$isunknown(irq));

  // Report the cycles checked, failing a run that checked none
  final begin
    $display("ldn_gate_xcheck: control outputs checked in %0d cycles after reset", cycles);
    if (cycles == 0) begin
      $error("ldn_gate_xcheck: reset never ended, so nothing was checked");
    end
  end

endmodule

bind ldn_top ldn_gate_xcheck u_xcheck (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_req_tready  (s_req_tready),
    .m_dec_tvalid  (m_dec_tvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_bready  (m_axi_bready),
    .irq           (irq)
);
