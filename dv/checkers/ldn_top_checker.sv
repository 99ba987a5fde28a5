// Top-level port checker

module ldn_top_checker
  import ldn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Request and decision streams
    input logic                  s_req_tvalid,
    input logic                  s_req_tready,
    input logic [REQ_BEAT_W-1:0] s_req_tdata,
    input logic                  m_dec_tvalid,
    input logic                  m_dec_tready,

    // Register port
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic s_axil_rready,

    // Host port
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_bvalid,
    input logic m_axi_bready,

    input logic irq,

    // Time gate and decision beats inside
    input logic            ingress_tready,
    input logic [TS_W-1:0] t_done,
    input logic            gate_busy,
    input logic            dec_push
);

  // The ports open at the edge RESET_STAGES after the first edge that samples rst_n high
  localparam int unsigned OPEN_EDGE = RESET_STAGES;
  localparam int unsigned EDGE_W = $clog2(OPEN_EDGE + 2);

  // Cycles from a gate beat's handshake to the last cycle of its hold
  localparam int unsigned GATE_HOLD_CYCLES = 4120;
  localparam int unsigned HOLD_COUNT_W = $clog2(GATE_HOLD_CYCLES + 1);

  logic      [      EDGE_W-1:0] high_edges;
  logic      [RESET_STAGES-1:0] low_history;
  logic                         low_before = 1'b0;
  logic                         closed;
  logic                         bready_closed;
  req_beat_t                    beat;
  logic                         beat_taken;
  logic      [        TS_W-1:0] gate_limit;
  logic                         gate_seen;
  logic      [        TS_W-1:0] gate_time;
  logic      [HOLD_COUNT_W-1:0] hold_count;

  // Count edges with rst_n high since it rose, up to the one after the ports open
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_edges <= '0;
    end else if (high_edges <= EDGE_W'(OPEN_EDGE)) begin
      high_edges <= high_edges + 1'b1;
    end
  end

  // Keep rst_n of the last few edges. A shift, unlike a counter, becomes known from X.
  always_ff @(posedge clk) begin
    low_history <= {low_history[RESET_STAGES-2:0], !rst_n};
  end

  // Note rst_n low at the edge before. It starts clear, because the outputs at the first edge
  // of a power-up come from no known state.
  always_ff @(posedge clk) begin
    low_before <= !rst_n;
  end

  // The first edge that samples rst_n low still shows the outputs from before it
  assign closed        = rst_n ? high_edges < EDGE_W'(OPEN_EDGE) : low_before;
  assign bready_closed = rst_n ? high_edges <= EDGE_W'(OPEN_EDGE) : low_before;

  // Reset held for the minimum
  a_reset_length :
  assert property (@(posedge clk) $rose(rst_n) |-> &low_history);

  // No handshake while closed
  a_closed_req :
  assert property (@(posedge clk) closed |-> !(s_req_tvalid && s_req_tready));
  a_closed_dec :
  assert property (@(posedge clk) closed |-> !(m_dec_tvalid && m_dec_tready));
  a_closed_axil_aw :
  assert property (@(posedge clk) closed |-> !(s_axil_awvalid && s_axil_awready));
  a_closed_axil_w :
  assert property (@(posedge clk) closed |-> !(s_axil_wvalid && s_axil_wready));
  a_closed_axil_b :
  assert property (@(posedge clk) closed |-> !(s_axil_bvalid && s_axil_bready));
  a_closed_axil_ar :
  assert property (@(posedge clk) closed |-> !(s_axil_arvalid && s_axil_arready));
  a_closed_axil_r :
  assert property (@(posedge clk) closed |-> !(s_axil_rvalid && s_axil_rready));
  a_closed_axi_aw :
  assert property (@(posedge clk) closed |-> !(m_axi_awvalid && m_axi_awready));
  a_closed_axi_w :
  assert property (@(posedge clk) closed |-> !(m_axi_wvalid && m_axi_wready));
  a_closed_axi_b :
  assert property (@(posedge clk) closed |-> !(m_axi_bvalid && m_axi_bready));

  // Manager rules on the request stream, at the port because the ingress unit leaves reset
  // two edges after the port has closed and sees TVALID fall in between
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_req_tvalid && !s_req_tready |=> s_req_tvalid && $stable(
      s_req_tdata
  ));

  // TREADY is a register behind the open-port term
  a_tready_registered :
  assert property (@(posedge clk) disable iff (!rst_n) s_req_tready == (!closed && ingress_tready));

  // Every beat's decision is pushed a fixed number of cycles after its handshake
  assign beat = s_req_tdata;
  assign beat_taken = s_req_tvalid && s_req_tready;

  a_beat_latency :
  assert property (@(posedge clk) disable iff (!rst_n) beat_taken |-> ##STAGE_BEAT dec_push);
  a_push_has_beat :
  assert property (@(posedge clk) disable iff (!rst_n) dec_push && $past(
      rst_n, STAGE_BEAT
  ) |-> $past(
      beat_taken, STAGE_BEAT
  ));

  // Count a gate beat's hold, which ends with its pass after a fixed number of cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gate_limit <= GATE_MARGIN;
    end else begin
      gate_limit <= t_done + GATE_MARGIN;
    end
  end

  assign gate_seen = beat_taken && (beat.ts >= gate_limit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_count <= '0;
    end else if (gate_seen) begin
      hold_count <= HOLD_COUNT_W'(1);
    end else if (hold_count == HOLD_COUNT_W'(GATE_HOLD_CYCLES)) begin
      hold_count <= '0;
    end else if (hold_count != '0) begin
      hold_count <= hold_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (gate_seen) begin
      gate_time <= beat.ts;
    end
  end

  a_gate_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hold_count != '0 |-> !s_req_tready);
  a_gate_pass_runs :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_count == HOLD_COUNT_W'(GATE_HOLD_CYCLES - 1) |-> gate_busy);
  a_gate_pass_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_count == HOLD_COUNT_W'(GATE_HOLD_CYCLES) |-> !gate_busy && t_done == gate_time);

  // Outputs low while closed
  a_low_req_tready :
  assert property (@(posedge clk) closed |-> !s_req_tready);
  a_low_dec_tvalid :
  assert property (@(posedge clk) closed |-> !m_dec_tvalid);
  a_low_axil_awready :
  assert property (@(posedge clk) closed |-> !s_axil_awready);
  a_low_axil_wready :
  assert property (@(posedge clk) closed |-> !s_axil_wready);
  a_low_axil_bvalid :
  assert property (@(posedge clk) closed |-> !s_axil_bvalid);
  a_low_axil_arready :
  assert property (@(posedge clk) closed |-> !s_axil_arready);
  a_low_axil_rvalid :
  assert property (@(posedge clk) closed |-> !s_axil_rvalid);
  a_low_axi_awvalid :
  assert property (@(posedge clk) closed |-> !m_axi_awvalid);
  a_low_axi_wvalid :
  assert property (@(posedge clk) closed |-> !m_axi_wvalid);
  a_low_irq :
  assert property (@(posedge clk) closed |-> !irq);

  // The event engine registers bready, so it also stays low at the first open edge.
  // A build without events holds it high once the ports are open.
`ifdef LDN_NO_EVENT
  a_low_axi_bready :
  assert property (@(posedge clk) closed |-> !m_axi_bready);
`else
  a_low_axi_bready :
  assert property (@(posedge clk) bready_closed |-> !m_axi_bready);
`endif

endmodule

bind ldn_top ldn_top_checker u_port_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_req_tvalid  (s_req_tvalid),
    .s_req_tready  (s_req_tready),
    .s_req_tdata   (s_req_tdata),
    .m_dec_tvalid  (m_dec_tvalid),
    .m_dec_tready  (m_dec_tready),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .irq           (irq),
    .ingress_tready(u_ingress.u_slot.tready_port_q),
    .t_done        (time_base.t_done),
    .gate_busy     (time_base.gate_busy),
    .dec_push      (dec_push)
);
