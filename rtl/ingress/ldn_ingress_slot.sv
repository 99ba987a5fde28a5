// Slot arbitration and request stream flow control

module ldn_ingress_slot
  import ldn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Request stream handshake
    input  logic            s_req_tvalid,
    output logic            s_req_tready,
    input  logic [TS_W-1:0] s_req_ts,

    // Slot requesters
    input  logic ctl_valid,
    output logic ctl_ready,
    input  logic cls_req,
    output logic cls_gnt,
    input  logic pol_req,
    output logic pol_gnt,

    // Holds
    input logic resv_hold,
    input logic dec_pop,
    input logic enable,
    input logic init_done,

    // Time gate
    input logic [TS_W-1:0] t_done,
    input logic            gate_busy,

    // The slot taken in this cycle, and the gate flag of the last one
    output logic slot_valid,
    output logic beat_slot,
    output logic gate_flag,
    output logic ctl_slot,
    output logic scrub_slot,

    // A beat or control request may take this cycle
    output logic slot_pending
);

  localparam int unsigned CREDIT_W = $clog2(EGRESS_DEPTH + 1);
  localparam int unsigned SCRUB_COUNT_W = $clog2(SCRUB_FORCE_INTERVAL + 1);
  localparam logic [SCRUB_COUNT_W-1:0] SCRUB_IDLE = SCRUB_COUNT_W'(SCRUB_IDLE_INTERVAL);
  localparam logic [SCRUB_COUNT_W-1:0] SCRUB_FORCE = SCRUB_COUNT_W'(SCRUB_FORCE_INTERVAL);

  // Decisions registered for this cycle
  logic                     tready_base_q;
  logic                     tready_port_q;
  logic                     gate_beat_q;
  logic                     tready;
  logic                     withdrawn;
  logic                     cls_gnt_q;
  logic                     pol_gnt_q;
  logic                     ctl_ready_q;
  logic                     force_scrub_q;
  logic                     idle_scrub_q;
  logic                     cls_granted;
  logic                     pol_granted;

  // Decisions for the next cycle
  logic                     cls_pending;
  logic                     pol_pending;
  logic                     ctl_pending;
  logic                     grant_ok;
  logic                     cls_gnt_d;
  logic                     pol_gnt_d;
  logic                     ctl_ready_d;
  logic                     force_scrub_d;
  logic                     idle_scrub_d;
  logic                     tready_d;
  logic                     tready_port_d;
  logic                     stolen_d;

  // Decision credits
  logic [     CREDIT_W-1:0] credits;
  logic [     CREDIT_W-1:0] credits_next;
  logic                     credit_ok;

  // Scrub cadence
  logic [SCRUB_COUNT_W-1:0] since_scrub;
  logic [SCRUB_COUNT_W-1:0] since_scrub_next;
  logic                     force_due;

  // Time gate
  logic [         TS_W-1:0] gate_limit;
  logic                     gate_beat;
  logic                     past_limit;
  logic                     gate_wait;
  logic                     gate_wait_q;
  logic                     gate_busy_q;
  logic                     gate_hold;

  // Withdraw the grants, control request and scrub decided in a gate beat's cycle, because the
  // gate compare reaches only the registers beside the port. Later in the hold none is decided.
  assign withdrawn    = gate_beat_q;

  // Form this cycle's handshake and slot. The port has its own copy of TREADY, so that the
  // compare and the port stay together, away from the loads of the internal copy.
  assign s_req_tready = tready_port_q;
  assign tready       = tready_base_q && !gate_beat_q;
  assign beat_slot    = s_req_tvalid && tready;
  assign ctl_ready    = rst_n && ctl_ready_q && !withdrawn;
  assign ctl_slot     = ctl_ready && ctl_valid;
  assign cls_gnt      = rst_n && cls_gnt_q && !withdrawn;
  assign pol_gnt      = rst_n && pol_gnt_q && !withdrawn;
  assign scrub_slot   = rst_n && !withdrawn && (force_scrub_q || (idle_scrub_q && !beat_slot));
  assign slot_valid   = beat_slot || ctl_slot || scrub_slot;

  // Compare the beat taken at the port with the gate limit
  assign gate_beat    = s_req_tvalid && s_req_tready && past_limit;
  assign gate_flag    = gate_beat_q;

  // Hold beats from the cycle after a gate beat until its pass ends
  assign gate_wait    = gate_wait_q || (gate_beat_q && !gate_busy_q);
  assign gate_hold    = gate_wait || gate_busy;

  // Credits for the next cycle, counting this cycle's beat and pop
  assign credits_next = credits - CREDIT_W'(beat_slot) + CREDIT_W'(dec_pop);
  assign credit_ok    = (credits_next != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits <= CREDIT_W'(EGRESS_DEPTH);
    end else begin
      credits <= credits_next;
    end
  end

  // Count cycles since the last scrub slot
  always_comb begin
    if (scrub_slot) begin
      since_scrub_next = SCRUB_COUNT_W'(1);
    end else if (since_scrub == SCRUB_FORCE) begin
      since_scrub_next = since_scrub;
    end else begin
      since_scrub_next = since_scrub + 1'b1;
    end
  end

  assign force_due = (since_scrub_next == SCRUB_FORCE);

  // Pick the next cycle's slot: classification, policy, control, forced scrub, beats
  assign cls_pending = cls_req && !cls_granted && !cls_gnt;
  assign pol_pending = pol_req && !pol_granted && !pol_gnt;
  assign ctl_pending = ctl_valid && !ctl_ready;
  assign grant_ok = rst_n && init_done && !gate_wait && !gate_busy;

  assign cls_gnt_d = grant_ok && cls_pending;
  assign pol_gnt_d = grant_ok && pol_pending && !cls_gnt_d;
  assign ctl_ready_d = grant_ok && ctl_pending && !resv_hold && !cls_gnt_d && !pol_gnt_d;
  assign force_scrub_d = grant_ok && force_due && !resv_hold && !cls_gnt_d && !pol_gnt_d &&
      !ctl_ready_d;
  assign stolen_d = cls_gnt_d || pol_gnt_d || ctl_ready_d || force_scrub_d;

  assign tready_d = rst_n && init_done && enable && credit_ok && !resv_hold && !gate_hold &&
      !cls_req && !pol_req && !ctl_pending && !force_due && !stolen_d;
  assign tready_port_d = tready_d && !gate_beat;

  assign idle_scrub_d = rst_n && init_done && !resv_hold && !gate_wait && !gate_busy &&
      !stolen_d && !force_due && (since_scrub_next >= SCRUB_IDLE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tready_base_q <= 1'b0;
      cls_gnt_q     <= 1'b0;
      pol_gnt_q     <= 1'b0;
      ctl_ready_q   <= 1'b0;
      force_scrub_q <= 1'b0;
      idle_scrub_q  <= 1'b0;
      cls_granted   <= 1'b0;
      pol_granted   <= 1'b0;
      since_scrub   <= '0;
    end else begin
      tready_base_q <= tready_d;
      cls_gnt_q     <= cls_gnt_d;
      pol_gnt_q     <= pol_gnt_d;
      ctl_ready_q   <= ctl_ready_d;
      force_scrub_q <= force_scrub_d;
      idle_scrub_q  <= idle_scrub_d;
      cls_granted   <= cls_req && (cls_granted || cls_gnt);
      pol_granted   <= pol_req && (pol_granted || pol_gnt);
      since_scrub   <= since_scrub_next;
    end
  end

  // Register the gate compare beside the port, into the gate flag and the port copy of TREADY
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gate_beat_q   <= 1'b0;
      tready_port_q <= 1'b0;
    end else begin
      gate_beat_q   <= gate_beat;
      tready_port_q <= tready_port_d;
    end
  end

  // Bridge the cycles until the policy unit shows the gate pass as busy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gate_limit  <= GATE_MARGIN;
      gate_wait_q <= 1'b0;
      gate_busy_q <= 1'b0;
    end else begin
      gate_limit  <= t_done + GATE_MARGIN;
      gate_wait_q <= gate_wait && !gate_busy;
      gate_busy_q <= gate_busy;
    end
  end

  assign slot_pending = tready || (ctl_ready_q && !withdrawn);

  ldn_gate_compare #(
      .WIDTH(TS_W)
  ) u_gate_compare (
      .value   (s_req_ts),
      .limit   (gate_limit),
      .at_limit(past_limit)
  );

endmodule
