// Request ingress and key build

module ldn_ingress
  import ldn_pkg::*;
#(
    parameter int unsigned NUM_TIERS   = MAX_TIERS,
    parameter int unsigned CTR_ENTRIES = CTR_ENTRIES_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Request stream
    input  logic                  s_req_tvalid,
    output logic                  s_req_tready,
    input  logic [REQ_BEAT_W-1:0] s_req_tdata,

    ldn_reg_if.target    regs,
    ldn_ctl_if.ingress   ctl,
    ldn_steal_if.ingress cls_steal,
    ldn_steal_if.ingress pol_steal,
    ldn_resv_if.ingress  resv,

    input logic dec_pop,
    input logic enable,
    input logic init_done,

    ldn_time_if.ingress time_base,
    ldn_pol_if.front    pol,
    ldn_cls_if.ingress  cls,
    ldn_fe_if.source    fe
);

  localparam int unsigned ROW_BITS = $clog2(CTR_ENTRIES) - $clog2(NUM_BANKS * NUM_WAYS);
  localparam int unsigned ROW_LSB = BANK_W;
  localparam int unsigned TAG_LSB = HASH_W - KEY_TAG_W;
  localparam int unsigned FRONT_LAST = STAGE_POLICY_LOOKUP;
  localparam int unsigned BACK_FIRST = STAGE_POLICY_LOOKUP + 1;

  typedef struct packed {
    op_e                     op;
    logic                    beat;
    logic [TEMPLATE_W-1:0]   key;
    logic [COST_W-1:0]       cost;
    logic [TS_W-1:0]         ts;
    logic [REQ_TAG_W-1:0]    tag;
    logic [POLICY_IDX_W-1:0] stat_policy;
  } input_slot_t;

  // The reserved bits of the beat are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  req_beat_t                                         beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                              slot_valid;
  logic                                              beat_slot;
  logic                                              ctl_slot;
  logic                                              scrub_slot;
  logic                                              slot_pending;
  logic                                              seed_hold;

  // Stage 1
  logic                                              s1_valid;
  logic                                              s1_gate;
  input_slot_t                                       s1;
  logic        [         TS_W-1:0]                   now;
  logic                                              s1_newer;
  logic                                              s1_late;
  logic        [         TS_W-1:0]                   s1_ts_eff;
  logic        [         TS_W-1:0]                   s1_late_ns;

  // Gate beat's times for the sweeper and the lookup
  logic                                              gate_req_q;
  logic        [         TS_W-1:0]                   gate_ts_q;
  logic        [         TS_W-1:0]                   gate_now_q;

  // Stages 2 to 5
  logic                                              front_valid  [         2:FRONT_LAST];
  logic                                              front_gate   [         2:FRONT_LAST];
  slot_t                                             front_slot   [         2:FRONT_LAST];
  logic        [   TEMPLATE_W-1:0]                   front_key    [         2:FRONT_LAST];
  slot_t                                             s5_slot;
  profile_t                                          s5_profile;
  logic        [    NUM_TIERS-1:0]                   s5_en;

  // Stages 6 to 12
  logic                                              back_valid   [BACK_FIRST:STAGE_TIER];
  slot_t                                             back_slot    [BACK_FIRST:STAGE_TIER];
  logic        [    NUM_TIERS-1:0]                   back_en      [BACK_FIRST:STAGE_TIER];
  logic        [    NUM_TIERS-1:0][POLICY_IDX_W-1:0] back_policy  [BACK_FIRST:STAGE_TIER];
  logic        [    NUM_TIERS-1:0][      HASH_W-1:0] tier_digest;

  // Register window contents
  logic        [       SEED_W-1:0]                   cls_seed;
  logic        [    NUM_TIERS-1:0][      SEED_W-1:0] tier_seed;
  logic        [NUM_TEMPLATES-1:0][  TEMPLATE_W-1:0] templates;

  assign beat = s_req_tdata;

  ldn_ingress_regs #(
      .NUM_TIERS(NUM_TIERS)
  ) u_regs (
      .clk      (clk),
      .rst_n    (rst_n),
      .regs     (regs),
      .enable   (enable),
      .seed_hold(seed_hold),
      .now      (now),
      .t_done   (time_base.t_done),
      .cls_seed (cls_seed),
      .tier_seed(tier_seed),
      .templates(templates)
  );

  ldn_ingress_slot u_slot (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_req_tvalid(s_req_tvalid),
      .s_req_tready(s_req_tready),
      .s_req_ts    (beat.ts),
      .ctl_valid   (ctl.valid),
      .ctl_ready   (ctl.ready),
      .cls_req     (cls_steal.req),
      .cls_gnt     (cls_steal.gnt),
      .pol_req     (pol_steal.req),
      .pol_gnt     (pol_steal.gnt),
      .resv_hold   (resv.hold),
      .dec_pop     (dec_pop),
      .enable      (enable),
      .init_done   (init_done),
      .t_done      (time_base.t_done),
      .gate_busy   (time_base.gate_busy),
      .slot_valid  (slot_valid),
      .beat_slot   (beat_slot),
      .gate_flag   (s1_gate),
      .ctl_slot    (ctl_slot),
      .scrub_slot  (scrub_slot),
      .slot_pending(slot_pending)
  );

  assign resv.accept = slot_valid;

  // Hold seed and template writes until no slot up to stage 5 can still hash with the old value
  always_comb begin
    seed_hold = slot_pending || s1_valid;
    for (int k = 2; k <= FRONT_LAST; k++) begin
      seed_hold = seed_hold || front_valid[k];
    end
  end

  // Register the slot and its kind. The gate flag of stage 1 is the slot unit's own register.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= slot_valid;
    end
  end

  // Load the data fields on registered selects
  always_ff @(posedge clk) begin
    if (ctl.ready) begin
      s1.key <= {ctl.method, ctl.route, ctl.tenant, ctl.digest};
      s1.stat_policy <= ctl.policy;
    end else begin
      s1.key <= {beat.method, beat.route, beat.tenant, beat.digest};
      s1.stat_policy <= '0;
    end
    s1.cost <= ctl.ready ? '0 : beat.cost;
    s1.ts   <= beat.ts;
    s1.beat <= beat_slot;
    s1.tag  <= beat_slot ? beat.tag : '0;
    if (beat_slot) begin
      s1.op <= OP_REQUEST;
    end else if (ctl_slot) begin
      s1.op <= ctl.op;
    end else if (scrub_slot) begin
      s1.op <= OP_SCRUB;
    end
  end

  // Clamp the timestamp to now and advance now
  assign s1_newer = (s1.ts > now);
  assign s1_late = s1.beat && (s1.ts < now);
  assign s1_ts_eff = (s1.beat && s1_newer) ? s1.ts : now;
  assign s1_late_ns = s1_late ? now - s1.ts : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else if (s1_valid) begin
      now <= s1_ts_eff;
    end
  end

  assign time_base.now = now;

  // Hand the gate beat's time and the now before it to the sweeper and the lookup
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gate_req_q <= 1'b0;
      gate_ts_q  <= '0;
      gate_now_q <= '0;
    end else begin
      gate_req_q <= s1_gate;
      if (s1_gate) begin
        gate_ts_q  <= s1_ts_eff;
        gate_now_q <= now;
      end
    end
  end

  assign time_base.gate_req = gate_req_q;
  assign time_base.gate_ts  = gate_ts_q;
  assign time_base.gate_now = gate_now_q;

  // Send the key to the classification table
  assign cls.req_valid      = s1_valid;
  assign cls.req_tenant     = s1.key[DIGEST_W+:TENANT_W];
  assign cls.req_route      = s1.key[DIGEST_W+TENANT_W+:ROUTE_W];
  assign cls.req_method     = s1.key[DIGEST_W+TENANT_W+ROUTE_W+:METHOD_W];
  assign cls.seed           = cls_seed;

  // Carry the slot while it is classified
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 2; k <= FRONT_LAST; k++) begin
        front_valid[k] <= 1'b0;
      end
    end else begin
      front_valid[2] <= s1_valid;
      for (int k = 3; k <= FRONT_LAST; k++) begin
        front_valid[k] <= front_valid[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 2; k <= FRONT_LAST; k++) begin
        front_gate[k] <= 1'b0;
      end
    end else begin
      front_gate[2] <= s1_gate;
      for (int k = 3; k <= FRONT_LAST; k++) begin
        front_gate[k] <= front_gate[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    front_slot[2] <= '{
        op: s1.op,
        tag: s1.tag,
        ts_eff: s1_ts_eff,
        late_ts: s1_late,
        late_ns: s1_late_ns,
        cost: s1.cost,
        stat_policy: s1.stat_policy
    };
    front_key[2] <= s1.key;
    for (int k = 3; k <= FRONT_LAST; k++) begin
      front_slot[k] <= front_slot[k-1];
      front_key[k]  <= front_key[k-1];
    end
  end

  // Apply the profile and look up the policies
  assign s5_profile = cls.profile;

  always_comb begin
    s5_slot = front_slot[FRONT_LAST];
    if (s5_profile.cost_per_call) begin
      s5_slot.cost = COST_W'(1);
    end
  end

  for (genvar t = 0; t < NUM_TIERS; t++) begin : g_enable
    always_comb begin
      case (s5_slot.op)
        OP_SCRUB:                    s5_en[t] = 1'b1;
        OP_STAT_READ, OP_STAT_CLEAR: s5_en[t] = 1'b0;
        default:                     s5_en[t] = s5_profile.tier_en[t];
      endcase
    end
  end

  assign pol.lookup_valid = front_valid[FRONT_LAST];
  assign pol.lookup_op    = s5_slot.op;
  assign pol.lookup_ts    = s5_slot.ts_eff;
  assign pol.lookup_gate  = front_gate[FRONT_LAST];
  assign pol.lookup_now   = gate_now_q;
  for (genvar t = 0; t < NUM_TIERS; t++) begin : g_lookup
    assign pol.lookup_policy[t] = s5_profile.policy[t];
  end

  // Carry the slot beside the tier hashes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = BACK_FIRST; k <= STAGE_TIER; k++) begin
        back_valid[k] <= 1'b0;
      end
    end else begin
      back_valid[BACK_FIRST] <= front_valid[FRONT_LAST];
      for (int k = BACK_FIRST + 1; k <= STAGE_TIER; k++) begin
        back_valid[k] <= back_valid[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    back_slot[BACK_FIRST] <= s5_slot;
    back_en[BACK_FIRST]   <= s5_en;
    for (int t = 0; t < NUM_TIERS; t++) begin
      back_policy[BACK_FIRST][t] <= s5_profile.policy[t];
    end
    for (int k = BACK_FIRST + 1; k <= STAGE_TIER; k++) begin
      back_slot[k]   <= back_slot[k-1];
      back_en[k]     <= back_en[k-1];
      back_policy[k] <= back_policy[k-1];
    end
  end

  for (genvar t = 0; t < NUM_TIERS; t++) begin : g_tier
    ldn_tier_key u_key (
        .clk         (clk),
        .key         (front_key[FRONT_LAST]),
        .template_idx(s5_profile.template_idx[t]),
        .templates   (templates),
        .seed        (tier_seed[t]),
        .digest      (tier_digest[t])
    );

    // Assemble the tier's share of the slot
    always_comb begin
      fe.tier[t].en         = back_en[STAGE_TIER][t];
      fe.tier[t].policy     = back_policy[STAGE_TIER][t];
      fe.tier[t].key_tag    = tier_digest[t][TAG_LSB+:KEY_TAG_W];
      fe.tier[t].bank       = tier_digest[t][BANK_W-1:0];
      fe.tier[t].row        = ROW_W_MAX'(tier_digest[t][ROW_LSB+:ROW_BITS]);
      fe.tier[t].pol        = pol.result_pol[t];
      fe.tier[t].label      = pol.result_label[t];
      fe.tier[t].elapsed    = pol.result_elapsed[t];
      fe.tier[t].win_start  = pol.result_win_start[t];
      fe.tier[t].expiry     = pol.result_expiry[t];
      fe.tier[t].now_coarse = pol.result_now_coarse;
    end
  end

  assign fe.valid = back_valid[STAGE_TIER];
  assign fe.slot  = back_slot[STAGE_TIER];

endmodule
