// Retry-after field of the decision beat

module ldn_retry
  import ldn_pkg::*;
#(
    parameter int unsigned NUM_TIERS = MAX_TIERS
) (
    input logic             clk,
    input logic             rst_n,
          ldn_rt_if.retry   rt,
          ldn_dec_if.sink   verdict,
          ldn_dec_if.source dec
);

  // Stage plan from the lane registers to the beat
  localparam int unsigned LANE_LATENCY = 14;
  localparam int unsigned ENCODE_LATENCY = 1;
  localparam int unsigned STAGE_WAIT = STAGE_LANE + LANE_LATENCY;
  localparam int unsigned STAGE_JOIN = STAGE_WAIT + 1;
  localparam int unsigned STAGE_SUM = STAGE_JOIN + 1;
  localparam int unsigned STAGE_CODE = STAGE_SUM + ENCODE_LATENCY;
  localparam int unsigned VERDICT_STAGES = STAGE_BEAT - STAGE_DECISION - 1;
  localparam int unsigned LATE_STAGES = STAGE_JOIN - STAGE_LANE;
  localparam int unsigned NO_TIME_STAGES = STAGE_CODE - STAGE_WAIT;

  localparam int unsigned WAIT_W = EXPIRY_W + EXPIRY_SHIFT;
  localparam int unsigned VALUE_W = TS_W + 1;

  if (STAGE_CODE + 1 != STAGE_BEAT) begin : g_stage_plan
    $error(
        "ldn_retry: lanes, join, sum and encoding end at %0d, the beat is at %0d",
        STAGE_CODE + 1,
        STAGE_BEAT
    );
  end

  if (STAGE_DECISION >= STAGE_BEAT - 1) begin : g_verdict_delay
    $error("ldn_retry: the verdict must arrive at least two stages ahead of the beat");
  end

  if (NUM_TIERS < 1 || NUM_TIERS > MAX_TIERS) begin : g_num_tiers
    $error("ldn_retry: NUM_TIERS must be 1 to %0d", MAX_TIERS);
  end

  logic      [   NUM_TIERS-1:0][WAIT_W-1:0] lane_wait;
  logic      [   NUM_TIERS-1:0]             lane_no_time;

  logic      [      WAIT_W-1:0]             longest;
  logic      [      WAIT_W-1:0]             longest_q;
  logic      [NO_TIME_STAGES:1]             no_time_q;
  logic      [        TS_W-1:0]             late_q          [   1:LATE_STAGES];
  logic      [     VALUE_W-1:0]             value_q;
  logic      [     RETRY_W-1:0]             code;

  logic      [VERDICT_STAGES:1]             verdict_valid_q;
  dec_beat_t                                verdict_beat_q  [1:VERDICT_STAGES];
  logic                                     denied;
  logic                                     dec_valid_q;
  dec_beat_t                                dec_beat_q;

  // One lane per tier
  for (genvar t = 0; t < NUM_TIERS; t++) begin : g_lane
    ldn_retry_lane #(
        .LATENCY(LANE_LATENCY)
    ) u_lane (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (rt.valid),
        .lane   (rt.lane[t]),
        .ts_fine(rt.ts_fine),
        .wait_ns(lane_wait[t]),
        .no_time(lane_no_time[t])
    );
  end

  // Join the tiers by the longest wait
  always_comb begin
    longest = lane_wait[0];
    for (int t = 1; t < NUM_TIERS; t++) begin
      if (lane_wait[t] > longest) longest = lane_wait[t];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      no_time_q <= '0;
    end else begin
      no_time_q <= {no_time_q[NO_TIME_STAGES-1:1], |lane_no_time};
    end
  end

  always_ff @(posedge clk) begin
    longest_q <= longest;
  end

  // Carry the late time to the join
  always_ff @(posedge clk) begin
    late_q[1] <= rt.late_ns;
    for (int s = 2; s <= LATE_STAGES; s++) begin
      late_q[s] <= late_q[s-1];
    end
  end

  // Add the late time
  always_ff @(posedge clk) begin
    value_q <= VALUE_W'(late_q[LATE_STAGES]) + VALUE_W'(longest_q);
  end

  ldn_retry_encode #(
      .VALUE_W(VALUE_W),
      .LATENCY(ENCODE_LATENCY)
  ) u_encode (
      .clk  (clk),
      .value(value_q),
      .code (code)
  );

  // Delay the verdict to the beat stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_valid_q <= '0;
    end else begin
      verdict_valid_q <= {verdict_valid_q[VERDICT_STAGES-1:1], verdict.valid};
    end
  end

  always_ff @(posedge clk) begin
    verdict_beat_q[1] <= verdict.beat;
    for (int s = 2; s <= VERDICT_STAGES; s++) begin
      verdict_beat_q[s] <= verdict_beat_q[s-1];
    end
  end

  // Fill the field of a denied decision
  assign denied = verdict_beat_q[VERDICT_STAGES].verdict == VERDICT_DENY;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_valid_q <= 1'b0;
    end else begin
      dec_valid_q <= verdict_valid_q[VERDICT_STAGES];
    end
  end

  always_ff @(posedge clk) begin
    dec_beat_q <= verdict_beat_q[VERDICT_STAGES];
    if (!denied) begin
      dec_beat_q.retry <= '0;
    end else if (no_time_q[NO_TIME_STAGES]) begin
      dec_beat_q.retry <= RETRY_NO_TIME;
    end else begin
      dec_beat_q.retry <= code;
    end
  end

  assign dec.valid = dec_valid_q;
  assign dec.beat  = dec_beat_q;

endmodule
