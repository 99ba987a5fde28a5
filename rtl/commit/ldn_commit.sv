// Commit and decision across tiers

module ldn_commit
  import ldn_pkg::*;
#(
    parameter int unsigned NUM_TIERS = MAX_TIERS
) (
    input logic                     clk,
    input logic                     rst_n,
          ldn_fe_if.sink            fe,
          ldn_hz_if.commit          hz     [NUM_TIERS],
          ldn_ip_if.commit          ip     [NUM_TIERS],
          ldn_ctr_wr_if.committer   wr     [NUM_TIERS],
          ldn_dec_if.source         dec,
          ldn_rt_if.commit          rt,
          ldn_evt_if.source         records,
          ldn_stat_if.source        stats,
          ldn_ctl_rsp_if.ctr_source ctl_rsp
);

  localparam int unsigned STAGE_LAST = STAGE_DECISION - 1;
  localparam int unsigned STAGES = STAGE_LAST - STAGE_TIER;
  localparam int unsigned AT_LAST = STAGES - 1;
  localparam int unsigned AT_LANE = STAGE_LANE - STAGE_TIER - 1;
  localparam logic [TIER_IDX_W-1:0] NO_TIER = '1;

  typedef struct packed {
    op_e                     op;
    logic [REQ_TAG_W-1:0]    tag;
    logic [TS_W-1:0]         ts_eff;
    logic                    late_ts;
    logic [TS_W-1:0]         late_ns;
    logic [POLICY_IDX_W-1:0] stat_policy;
  } slot_pipe_t;

  logic         [      STAGES-1:0]                   valid_q;
  slot_pipe_t   [      STAGES-1:0]                   slot_q;
  slot_pipe_t                                        slot_in;

  // Per-tier results
  logic         [   NUM_TIERS-1:0]                   tier_ok;
  logic                                              allow;
  logic         [   NUM_TIERS-1:0]                   ranked;
  logic         [   NUM_TIERS-1:0]                   denied;
  logic         [   NUM_TIERS-1:0]                   marked;
  logic         [   NUM_TIERS-1:0]                   full;
  logic         [   NUM_TIERS-1:0][     COUNT_W-1:0] remaining;
  logic         [   NUM_TIERS-1:0]                   record_valid;
  record_t      [   NUM_TIERS-1:0]                   record;
  logic         [   NUM_TIERS-1:0]                   update_en;
  logic         [   NUM_TIERS-1:0][POLICY_IDX_W-1:0] policy;
  logic         [   NUM_TIERS-1:0][RESET_TIME_W-1:0] reset_left;
  ctr_result_t  [   NUM_TIERS-1:0]                   ctr;
  rt_lane_t     [   NUM_TIERS-1:0]                   lane;
  logic                                              lane_valid_q;

  // Tiers joined after commit
  logic         [   NUM_TIERS-1:0]                   lowest;
  logic         [   NUM_TIERS-1:0]                   first_denied;
  logic         [     COUNT_W-1:0]                   least;
  logic         [   NUM_TIERS-1:0]                   lowest_q;
  logic         [   NUM_TIERS-1:0]                   first_denied_q;
  logic         [     COUNT_W-1:0]                   least_q;
  logic         [   NUM_TIERS-1:0]                   full_q;
  logic                                              any_denied_q;
  logic                                              any_marked_q;
  logic                                              any_ranked_q;
  logic         [   NUM_TIERS-1:0]                   reported;
  logic         [  TIER_IDX_W-1:0]                   reported_tier;
  logic         [RESET_TIME_W-1:0]                   reset_ns;
  verdict_e                                          verdict;

  logic                                              dec_valid_q;
  dec_beat_t                                         dec_beat_q;
  logic                                              slot_out_q;
  op_e                                               op_out_q;
  logic         [POLICY_IDX_W-1:0]                   read_policy_q;
  logic         [   NUM_TIERS-1:0]                   record_valid_q;
  record_t      [   NUM_TIERS-1:0]                   record_q;
  logic         [   NUM_TIERS-1:0]                   update_en_q;
  stat_update_t [   NUM_TIERS-1:0]                   update_q;
  logic                                              ctr_valid_q;
  ctr_result_t  [   NUM_TIERS-1:0]                   ctr_q;

  // Carry the slot fields to the decision
  always_comb begin
    slot_in.op = fe.slot.op;
    slot_in.tag = fe.slot.tag;
    slot_in.ts_eff = fe.slot.ts_eff;
    slot_in.late_ts = fe.slot.late_ts;
    slot_in.late_ns = fe.slot.late_ns;
    slot_in.stat_policy = fe.slot.stat_policy;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], fe.valid};
    end
  end

  always_ff @(posedge clk) begin
    slot_q <= {slot_q[STAGES-2:0], slot_in};
  end

  for (genvar t = 0; t < NUM_TIERS; t++) begin : g_tier
    ldn_commit_tier #(
        .TIER(t)
    ) u_tier (
        .clk         (clk),
        .rst_n       (rst_n),
        .fe          (fe),
        .hz          (hz[t]),
        .ip          (ip[t]),
        .wr          (wr[t]),
        .allow       (allow),
        .tier_ok     (tier_ok[t]),
        .ranked      (ranked[t]),
        .denied      (denied[t]),
        .marked      (marked[t]),
        .full        (full[t]),
        .remaining   (remaining[t]),
        .record_valid(record_valid[t]),
        .record      (record[t]),
        .update_en   (update_en[t]),
        .policy      (policy[t]),
        .reset_left  (reset_left[t]),
        .ctr         (ctr[t]),
        .lane        (lane[t])
    );
  end

  // Admit only when every enabled tier allows
  assign allow = &tier_ok;

  // Rank tiers by remaining quota, lowest tier first on a tie
  always_comb begin
    logic beaten;
    logic denied_below;
    denied_below = 1'b0;
    least = COUNT_MAX;
    for (int t = 0; t < NUM_TIERS; t++) begin
      beaten = 1'b0;
      for (int j = 0; j < NUM_TIERS; j++) begin
        if (j < t && ranked[j] && (remaining[j] <= remaining[t])) begin
          beaten = 1'b1;
        end
        if (j > t && ranked[j] && (remaining[j] < remaining[t])) begin
          beaten = 1'b1;
        end
      end
      lowest[t] = ranked[t] && !beaten;
      if (lowest[t]) begin
        least = remaining[t];
      end
      first_denied[t] = denied[t] && !denied_below;
      denied_below = denied_below || denied[t];
    end
  end

  always_ff @(posedge clk) begin
    lowest_q <= lowest;
    least_q <= least;
    first_denied_q <= first_denied;
    full_q <= full;
    any_denied_q <= |denied;
    any_marked_q <= |marked;
    any_ranked_q <= |ranked;
  end

  // Report the denying tier, or else the tier with the least quota left
  always_comb begin
    reported = any_denied_q ? first_denied_q : lowest_q;
    reported_tier = NO_TIER;
    reset_ns = '0;
    for (int t = NUM_TIERS - 1; t >= 0; t--) begin
      if (reported[t]) begin
        reported_tier = TIER_IDX_W'(t);
        reset_ns = reset_left[t];
      end
    end
    if (any_denied_q) begin
      verdict = VERDICT_DENY;
    end else if (any_marked_q) begin
      verdict = VERDICT_MARK;
    end else begin
      verdict = VERDICT_ALLOW;
    end
  end

  // Register every output at the decision stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_valid_q <= 1'b0;
      slot_out_q <= 1'b0;
      ctr_valid_q <= 1'b0;
      record_valid_q <= '0;
      update_en_q <= '0;
    end else begin
      dec_valid_q <= valid_q[AT_LAST] && (slot_q[AT_LAST].op == OP_REQUEST);
      slot_out_q <= valid_q[AT_LAST];
      ctr_valid_q <= valid_q[AT_LAST] && (slot_q[AT_LAST].op inside {OP_CTR_READ, OP_CTR_CLEAR});
      record_valid_q <= record_valid;
      update_en_q <= update_en;
    end
  end

  always_ff @(posedge clk) begin
    dec_beat_q.retry <= '0;
    dec_beat_q.reset_ns <= reset_ns;
    dec_beat_q.remaining <= any_ranked_q ? least_q : COUNT_MAX;
    dec_beat_q.flags.reserved <= '0;
    dec_beat_q.flags.late_ts <= slot_q[AT_LAST].late_ts;
    dec_beat_q.flags.table_full <= |full_q;
    dec_beat_q.tier <= reported_tier;
    dec_beat_q.verdict <= verdict;
    dec_beat_q.tag <= slot_q[AT_LAST].tag;
    op_out_q <= slot_q[AT_LAST].op;
    read_policy_q <= slot_q[AT_LAST].stat_policy;
    for (int t = 0; t < NUM_TIERS; t++) begin
      record_q[t] <= record[t];
      record_q[t].req_tag <= slot_q[AT_LAST].tag;
      record_q[t].ts <= slot_q[AT_LAST].ts_eff;
      update_q[t].policy <= policy[t];
      update_q[t].allowed <= (verdict == VERDICT_ALLOW);
      update_q[t].marked <= (verdict == VERDICT_MARK);
      update_q[t].denied <= (verdict == VERDICT_DENY);
      update_q[t].table_full <= full_q[t];
    end
    ctr_q <= ctr;
  end

  assign dec.valid = dec_valid_q;
  assign dec.beat  = dec_beat_q;

  // Hand the request's lanes to the retry unit a stage after the commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_valid_q <= 1'b0;
    end else begin
      lane_valid_q <= valid_q[AT_LANE-1] && (slot_q[AT_LANE-1].op == OP_REQUEST);
    end
  end

  always_comb begin
    rt.valid   = lane_valid_q;
    rt.late_ns = slot_q[AT_LANE].late_ns;
    rt.ts_eff  = slot_q[AT_LANE].ts_eff;
    for (int t = 0; t < NUM_TIERS; t++) begin
      rt.lane[t] = lane[t];
      rt.lane[t].active = lane[t].active && lane_valid_q;
    end
  end

  assign records.slot = slot_out_q;
  assign records.valid = record_valid_q;
  assign records.record = record_q;

  assign stats.valid = slot_out_q;
  assign stats.op = op_out_q;
  assign stats.read_policy = read_policy_q;
  assign stats.update_en = update_en_q;
  assign stats.update = update_q;

  assign ctl_rsp.ctr_valid = ctr_valid_q;
  assign ctl_rsp.ctr = ctr_q;

endmodule
