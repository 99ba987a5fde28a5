// Retry unit pass-through proof: the commit's verdict leaves as the decision beat a fixed
// number of cycles later, unchanged but for the retry field, which is zero unless denied

module ldn_retry_beat_formal
  import ldn_pkg::*;
#(
    parameter int unsigned NUM_TIERS = MAX_TIERS
) (
    input logic clk,
    input logic rst_n,

    // Retry lanes from the commit
    input logic                     rt_valid,
    input logic     [     TS_W-1:0] rt_late_ns,
    input logic     [     TS_W-1:0] rt_ts_eff,
    input rt_lane_t [NUM_TIERS-1:0] rt_lane,

    // Verdict from the commit
    input logic      verdict_valid,
    input dec_beat_t verdict_beat
);

  // Cycles from the verdict to the decision beat
  localparam int unsigned BEAT_DELAY = STAGE_BEAT - STAGE_DECISION;

  ldn_rt_if #(.NUM_TIERS(NUM_TIERS)) rt ();
  ldn_dec_if verdict ();
  ldn_dec_if dec ();

  assign rt.valid = rt_valid;
  assign rt.late_ns = rt_late_ns;
  assign rt.ts_eff = rt_ts_eff;
  assign rt.lane = rt_lane;
  assign verdict.valid = verdict_valid;
  assign verdict.beat = verdict_beat;

  ldn_retry #(
      .NUM_TIERS(NUM_TIERS)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .rt     (rt),
      .verdict(verdict),
      .dec    (dec)
  );

  logic                       started = 1'b0;
  logic      [BEAT_DELAY-1:0] valid_q;
  dec_beat_t [BEAT_DELAY-1:0] beat_q;
  dec_beat_t                  beat_kept;
  dec_beat_t                  verdict_kept;

  // Start in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Delay every verdict by the unit's own stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[BEAT_DELAY-2:0], verdict_valid};
    end
  end

  always_ff @(posedge clk) begin
    beat_q <= {beat_q[BEAT_DELAY-2:0], verdict_beat};
  end

  // Compare beats without the retry field
  always_comb begin
    beat_kept = dec.beat;
    beat_kept.retry = '0;
    verdict_kept = beat_q[BEAT_DELAY-1];
    verdict_kept.retry = '0;
  end

  // Reach a denied decision with a time, and one with no time
  c_denied_time :
  cover property (@(posedge clk) started && rst_n && dec.valid &&
      dec.beat.verdict == VERDICT_DENY && dec.beat.retry != '0 && dec.beat.retry != RETRY_NO_TIME);
  c_denied_no_time :
  cover property (@(posedge clk) started && rst_n && dec.valid &&
      dec.beat.verdict == VERDICT_DENY && dec.beat.retry == RETRY_NO_TIME);

  // Every verdict leaves as a decision BEAT_DELAY cycles later, and no other
  a_beat_latency :
  assert property (@(posedge clk) !started || !rst_n || dec.valid == valid_q[BEAT_DELAY-1]);

  // The decision carries the verdict's beat unchanged but for the retry field
  a_beat_kept :
  assert property (@(posedge clk) !started || !rst_n || !dec.valid || beat_kept == verdict_kept);

  // Allowed and marked decisions carry a zero field
  a_retry_zero :
  assert property (@(posedge clk) !started || !rst_n || !dec.valid ||
      dec.beat.verdict == VERDICT_DENY || dec.beat.retry == '0);

endmodule
