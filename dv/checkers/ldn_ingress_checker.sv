// Ingress checker

module ldn_ingress_checker
  import ldn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Request stream
    input logic                  s_req_tvalid,
    input logic                  s_req_tready,
    input logic [REQ_BEAT_W-1:0] s_req_tdata,

    // Slots and their requesters
    input logic beat_slot,
    input logic tready_port_q,
    input logic tready_base_q,
    input logic ctl_slot,
    input logic scrub_slot,
    input logic slot_valid,
    input logic ctl_valid,
    input logic ctl_ready,
    input logic cls_req,
    input logic cls_gnt,
    input logic pol_req,
    input logic pol_gnt,
    input logic resv_accept,
    input logic resv_hold,
    input logic init_done,
    input logic enable,
    input logic seed_write,

    // Decision credits
    input logic                              dec_pop,
    input logic [$clog2(EGRESS_DEPTH+1)-1:0] credits,

    // Time gate
    input logic            gate_req,
    input logic            gate_busy,
    input logic [TS_W-1:0] t_done,
    input logic [TS_W-1:0] gate_limit,
    input logic            gate_beat_q,
    input logic            gate_wait,
    input logic            gate_flag,

    // Later stages
    input logic cls_req_valid,
    input logic lookup_valid,
    input logic fe_valid
);

  `include "ldn_checks_off.svh"

  localparam logic [$clog2(EGRESS_DEPTH+1)-1:0] CREDITS_FULL = EGRESS_DEPTH;

  req_beat_t beat;
  logic      gate_seen;
  logic      holding;
  logic      busy_seen;
  logic      hold_last;

  assign beat = s_req_tdata;

  // No transfer while in reset. The top level closes the port, so the unit's own TREADY may be
  // high while it is in reset.
  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(s_req_tvalid && s_req_tready));

  // TREADY comes from its register alone
  a_tready_registered :
  assert property (@(posedge clk) disable iff (checks_off) s_req_tready == (rst_n && tready_port_q));

  // The port copy of TREADY equals the internal TREADY, which alone forms the beat slot
  a_tready_copy :
  assert property (@(posedge clk) disable iff (checks_off)
      tready_port_q == (tready_base_q && !gate_beat_q));
  a_beat_is_handshake :
  assert property (@(posedge clk) disable iff (checks_off)
      beat_slot == (s_req_tvalid && s_req_tready));

  // At most one slot or grant a cycle
  a_one_slot :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      {beat_slot, ctl_slot, scrub_slot, cls_gnt, pol_gnt}
  ));
  a_accept_is_slot :
  assert property (@(posedge clk) disable iff (checks_off) resv_accept == slot_valid);

  // Stolen slots and table writes keep TREADY low
  a_gnt_no_beat :
  assert property (@(posedge clk) disable iff (checks_off)
      cls_gnt || pol_gnt || ctl_ready |-> !s_req_tready);
  a_cls_req_holds :
  assert property (@(posedge clk) disable iff (checks_off) $past(cls_req) |-> !s_req_tready);
  a_pol_req_holds :
  assert property (@(posedge clk) disable iff (checks_off) $past(pol_req) |-> !s_req_tready);
  a_gnt_needs_req :
  assert property (@(posedge clk) disable iff (checks_off)
      (cls_gnt |-> cls_req) and (pol_gnt |-> pol_req));
  a_ctl_valid_held :
  assert property (@(posedge clk) disable iff (checks_off) ctl_valid && !ctl_ready |=> ctl_valid);
  a_ctl_ready_pulse :
  assert property (@(posedge clk) disable iff (checks_off) ctl_ready |=> !ctl_ready);

  // Holds decided a cycle ahead
  a_resv_hold :
  assert property (@(posedge clk) disable iff (checks_off) $past(resv_hold) |-> !resv_accept);
  a_init_hold :
  assert property (@(posedge clk) disable iff (checks_off) !$past(
      init_done
  ) |-> !resv_accept && !cls_gnt && !pol_gnt);
  a_disable_hold :
  assert property (@(posedge clk) disable iff (checks_off) !$past(enable) |-> !s_req_tready);

  // Credits never run out
  a_credit_bound :
  assert property (@(posedge clk) disable iff (checks_off) credits <= CREDITS_FULL);
  a_credit_taken :
  assert property (@(posedge clk) disable iff (checks_off) beat_slot |-> credits != '0);
  a_credit_returned :
  assert property (@(posedge clk) disable iff (checks_off)
      dec_pop && !beat_slot |-> credits != CREDITS_FULL);

  // Time gate
  a_gate_limit :
  assert property (@(posedge clk) disable iff (checks_off) $past(
      rst_n
  ) |-> gate_limit == $past(
      t_done
  ) + GATE_MARGIN);
  a_gate_req_idle :
  assert property (@(posedge clk) disable iff (checks_off) gate_req |-> !gate_busy);
  a_gate_pulse :
  assert property (@(posedge clk) disable iff (checks_off) gate_req |=> !gate_req);
  a_gate_req_beat :
  assert property (@(posedge clk) disable iff (checks_off) gate_req |-> $past(gate_seen, 2));
  a_gate_beat_req :
  assert property (@(posedge clk) disable iff (checks_off) gate_seen |-> ##2 gate_req);

  // Follow a gate beat's hold from the next cycle to the end of its pass
  assign gate_seen = s_req_tvalid && s_req_tready && (beat.ts >= gate_limit);
  assign hold_last = holding && busy_seen && !gate_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holding   <= 1'b0;
      busy_seen <= 1'b0;
    end else if (gate_seen) begin
      holding   <= 1'b1;
      busy_seen <= 1'b0;
    end else if (holding) begin
      holding   <= !hold_last;
      busy_seen <= busy_seen || gate_busy;
    end
  end

  // Gate registers equal the compare of the cycle before, and the hold its rule
  a_gate_beat_copy :
  assert property (@(posedge clk) disable iff (checks_off) gate_beat_q == $past(
      rst_n && gate_seen
  ));
  a_gate_flag_copy :
  assert property (@(posedge clk) disable iff (checks_off) gate_flag == $past(rst_n && gate_seen));
  a_gate_wait_rule :
  assert property (@(posedge clk) disable iff (checks_off) gate_wait == $past(
      rst_n && (gate_wait || gate_seen) && !gate_busy
  ));

  // No beat and no stolen slot from a gate beat until its pass ends
  a_gate_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      holding |-> !s_req_tready && !ctl_slot && !scrub_slot && !cls_gnt && !pol_gnt);
  a_gate_busy_follows :
  assert property (@(posedge clk) disable iff (checks_off) gate_req |-> ##[1:2] gate_busy);

  // Seeds and templates stay put until slots pass stage 5
  a_seed_after_slot :
  assert property (@(posedge clk) disable iff (checks_off)
      beat_slot || ctl_slot |-> !seed_write ##1 !seed_write [* STAGE_POLICY_LOOKUP]);

  a_gate_quiet :
  assert property (@(posedge clk) disable iff (checks_off) $past(
      gate_busy
  ) |-> !ctl_ready && !cls_gnt && !pol_gnt);

  // Fixed stages of a slot
  a_stage_classify :
  assert property (@(posedge clk) disable iff (checks_off) slot_valid |=> cls_req_valid);
  a_stage_lookup :
  assert property (@(posedge clk) disable iff (checks_off)
      slot_valid |-> ##STAGE_POLICY_LOOKUP lookup_valid);
  a_stage_tier :
  assert property (@(posedge clk) disable iff (checks_off) slot_valid |-> ##STAGE_TIER fe_valid);
  a_tier_has_slot :
  assert property (@(posedge clk) disable iff (checks_off) fe_valid && $past(
      rst_n, STAGE_TIER
  ) |-> $past(
      slot_valid, STAGE_TIER
  ));

  c_credits_out :
  cover property (@(posedge clk) disable iff (checks_off) credits == '0);
  c_gate_beat_at_limit :
  cover property (@(posedge clk) disable iff (checks_off) gate_seen && beat.ts == gate_limit);
  c_beat_below_limit :
  cover property (@(posedge clk) disable iff (checks_off)
      beat_slot && beat.ts == gate_limit - 1'b1);
  c_gate_beat_disabled :
  cover property (@(posedge clk) disable iff (checks_off) holding && !enable);
  c_forced_scrub :
  cover property (@(posedge clk) disable iff (checks_off) scrub_slot && s_req_tvalid);
  c_ctl_disabled :
  cover property (@(posedge clk) disable iff (checks_off) ctl_slot && !enable);

endmodule

bind ldn_ingress ldn_ingress_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_req_tvalid (s_req_tvalid),
    .s_req_tready (s_req_tready),
    .s_req_tdata  (s_req_tdata),
    .beat_slot    (beat_slot),
    .tready_port_q(u_slot.tready_port_q),
    .tready_base_q(u_slot.tready_base_q),
    .ctl_slot     (ctl_slot),
    .scrub_slot   (scrub_slot),
    .slot_valid   (slot_valid),
    .ctl_valid    (ctl.valid),
    .ctl_ready    (ctl.ready),
    .cls_req      (cls_steal.req),
    .cls_gnt      (cls_steal.gnt),
    .pol_req      (pol_steal.req),
    .pol_gnt      (pol_steal.gnt),
    .resv_accept  (resv.accept),
    .resv_hold    (resv.hold),
    .init_done    (init_done),
    .enable       (enable),
    .seed_write   (u_regs.accept && regs.req_write && u_regs.writable && !enable),
    .dec_pop      (dec_pop),
    .credits      (u_slot.credits),
    .gate_req     (time_base.gate_req),
    .gate_busy    (time_base.gate_busy),
    .t_done       (time_base.t_done),
    .gate_limit   (u_slot.gate_limit),
    .gate_beat_q  (u_slot.gate_beat_q),
    .gate_wait    (u_slot.gate_wait),
    .gate_flag    (s1_gate),
    .cls_req_valid(cls.req_valid),
    .lookup_valid (pol.lookup_valid),
    .fe_valid     (fe.valid)
);
