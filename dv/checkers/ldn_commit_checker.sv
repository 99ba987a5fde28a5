// Commit output checker

module ldn_commit_checker
  import ldn_pkg::*;
#(
    parameter int unsigned NUM_TIERS = MAX_TIERS
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      fe_valid,
    input op_e                       fe_op,
    input logic      [REQ_TAG_W-1:0] fe_tag,
    input logic                      dec_valid,
    input dec_beat_t                 dec_beat,
    input logic                      records_slot,
    input logic      [NUM_TIERS-1:0] records_valid,
    input logic                      stats_valid,
    input logic      [NUM_TIERS-1:0] stats_update_en,
    input logic                      ctr_valid,
    input logic                      lane_valid,
    input rt_lane_t  [NUM_TIERS-1:0] lanes
);

  `include "ldn_checks_off.svh"

  localparam int unsigned LATENCY = STAGE_DECISION - STAGE_TIER;
  localparam int unsigned LANE_LATENCY = STAGE_LANE - STAGE_TIER;

  logic        [NUM_TIERS-1:0] lane_active;
  logic        [REQ_TAG_W-1:0] tags        [$];
  logic        [REQ_TAG_W-1:0] oldest_tag;
  logic                        tag_known;
  int unsigned                 since_reset;
  logic                        settled;

  // Track request tags in acceptance order
  always @(posedge clk) begin
    if (!rst_n) begin
      tags.delete();
      since_reset <= 0;
    end else begin
      if (dec_valid && tags.size() != 0) void'(tags.pop_front());
      if (fe_valid && (fe_op == OP_REQUEST)) tags.push_back(fe_tag);
      if (since_reset < LATENCY) since_reset <= since_reset + 1;
    end
    tag_known  <= (tags.size() != 0);
    oldest_tag <= (tags.size() != 0) ? tags[0] : '0;
  end

  assign settled = (since_reset >= LATENCY);

  // Every slot leaves after the same number of cycles
  a_decision_latency :
  assert property (@(posedge clk) disable iff (checks_off || !settled) dec_valid == $past(
      fe_valid && (fe_op == OP_REQUEST), LATENCY
  ));
  a_slot_latency :
  assert property (@(posedge clk) disable iff (checks_off || !settled) records_slot == $past(
      fe_valid, LATENCY
  ) && stats_valid == $past(
      fe_valid, LATENCY
  ));
  a_counter_latency :
  assert property (@(posedge clk) disable iff (checks_off || !settled) ctr_valid == $past(
      fe_valid && (fe_op inside {OP_CTR_READ, OP_CTR_CLEAR}), LATENCY
  ));

  always_comb begin
    for (int t = 0; t < NUM_TIERS; t++) lane_active[t] = lanes[t].active;
  end

  // Every request hands its lanes to the retry unit a stage after the commit
  a_lane_latency :
  assert property (@(posedge clk) disable iff (checks_off || !settled) lane_valid == $past(
      fe_valid && (fe_op == OP_REQUEST), LANE_LATENCY
  ));
  a_lane_in_slot :
  assert property (@(posedge clk) disable iff (checks_off) (lane_active != '0) |-> lane_valid);

  // The retry unit fills the retry field, so the commit leaves it zero
  a_retry_zero :
  assert property (@(posedge clk) disable iff (checks_off) dec_valid |-> dec_beat.retry == '0);

  // Decisions leave in slot order
  a_decision_order :
  assert property (@(posedge clk) disable iff (checks_off)
      dec_valid |-> tag_known && dec_beat.tag == oldest_tag);

  // Only decided requests carry records and updates
  a_record_in_slot :
  assert property (@(posedge clk) disable iff (checks_off) (records_valid != '0) |-> dec_valid);
  a_update_in_slot :
  assert property (@(posedge clk) disable iff (checks_off) (stats_update_en != '0) |-> dec_valid);

  // A bucket refills in at most two windows, a sliding window in one
  a_reset_time_bound :
  assert property (@(posedge clk) disable iff (checks_off)
      dec_valid |-> dec_beat.reset_ns < RESET_TIME_W'(3) * RESET_TIME_W'(WINDOW_MAX));

  a_verdict_known :
  assert property (@(posedge clk) disable iff (checks_off)
      dec_valid |-> dec_beat.verdict inside {VERDICT_ALLOW, VERDICT_MARK, VERDICT_DENY});

  c_deny :
  cover property (@(posedge clk) disable iff (checks_off)
      dec_valid && dec_beat.verdict == VERDICT_DENY);
  c_mark :
  cover property (@(posedge clk) disable iff (checks_off)
      dec_valid && dec_beat.verdict == VERDICT_MARK);
  c_record :
  cover property (@(posedge clk) disable iff (checks_off) records_valid != '0);

endmodule

bind ldn_commit ldn_commit_checker #(
    .NUM_TIERS(NUM_TIERS)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .fe_valid       (fe.valid),
    .fe_op          (fe.slot.op),
    .fe_tag         (fe.slot.tag),
    .dec_valid      (dec.valid),
    .dec_beat       (dec.beat),
    .records_slot   (records.slot),
    .records_valid  (records.valid),
    .stats_valid    (stats.valid),
    .stats_update_en(stats.update_en),
    .ctr_valid      (ctl_rsp.ctr_valid),
    .lane_valid     (rt.valid),
    .lanes          (rt.lane)
);
