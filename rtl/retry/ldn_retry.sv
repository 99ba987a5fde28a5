// Retry-after field of the decision beat

module ldn_retry
  import ldn_pkg::*;
  import ldn_retry_pkg::*;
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
  localparam int unsigned STAGE_ROOM = STAGE_LANE + 1;
  localparam int unsigned STAGE_ROOM_CODE = STAGE_ROOM + ENCODE_LATENCY + 1;
  localparam int unsigned VERDICT_STAGES = STAGE_BEAT - STAGE_DECISION - 1;
  localparam int unsigned LATE_STAGES = STAGE_JOIN - STAGE_LANE;
  localparam int unsigned NO_TIME_STAGES = STAGE_CODE - STAGE_WAIT;

  localparam int unsigned VALUE_W = TS_W + 1;
  localparam int unsigned KEPT_W = $bits(dec_beat_t) - RETRY_W;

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
  logic      [        TS_W-1:0]             late_q          [             1:LATE_STAGES];
  logic      [     VALUE_W-1:0]             value_q;
  logic      [     RETRY_W-1:0]             code;

  // Room left after the request's timestamp
  logic      [        TS_W-1:0]             room_q;
  logic      [     RETRY_W-1:0]             room_code;
  logic      [     RETRY_W-1:0]             room_code_q     [STAGE_ROOM_CODE:STAGE_CODE];
  logic                                     past;

  logic      [VERDICT_STAGES:1]             verdict_valid_q;
  logic      [      KEPT_W-1:0]             verdict_kept_q  [          1:VERDICT_STAGES];
  dec_beat_t                                held;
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
        .ts_fine(rt.ts_eff[EXPIRY_SHIFT-1:0]),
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
      .VALUE_W (VALUE_W),
      .ROUND_UP(1'b1),
      .LATENCY (ENCODE_LATENCY)
  ) u_encode (
      .clk  (clk),
      .value(value_q),
      .code (code)
  );

  // Take 2^64 - 1 - ts, which is ~ts_eff + late and never wraps, and encode it rounded down
  always_ff @(posedge clk) begin
    room_q <= ~rt.ts_eff + rt.late_ns;
  end

  ldn_retry_encode #(
      .VALUE_W (TS_W),
      .ROUND_UP(1'b0),
      .LATENCY (ENCODE_LATENCY)
  ) u_room_encode (
      .clk  (clk),
      .value(room_q),
      .code (room_code)
  );

  // Carry the room's code to the beat
  always_ff @(posedge clk) begin
    room_code_q[STAGE_ROOM_CODE] <= room_code;
    for (int s = STAGE_ROOM_CODE + 1; s <= STAGE_CODE; s++) begin
      room_code_q[s] <= room_code_q[s-1];
    end
  end

  // A code above the room decodes past 2^64 - 1 when added to ts
  assign past = code > room_code_q[STAGE_CODE];

  // Delay the verdict to the beat stage, without its zero field
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_valid_q <= '0;
    end else begin
      verdict_valid_q <= {verdict_valid_q[VERDICT_STAGES-1:1], verdict.valid};
    end
  end

  always_ff @(posedge clk) begin
    verdict_kept_q[1] <= KEPT_W'(verdict.beat);
    for (int s = 2; s <= VERDICT_STAGES; s++) begin
      verdict_kept_q[s] <= verdict_kept_q[s-1];
    end
  end

  // Fill the field of a denied decision
  assign held   = dec_beat_t'({RETRY_W'(0), verdict_kept_q[VERDICT_STAGES]});
  assign denied = held.verdict == VERDICT_DENY;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_valid_q <= 1'b0;
    end else begin
      dec_valid_q <= verdict_valid_q[VERDICT_STAGES];
    end
  end

  always_ff @(posedge clk) begin
    dec_beat_q <= held;
    if (!denied) begin
      dec_beat_q.retry <= '0;
    end else if (no_time_q[NO_TIME_STAGES] || past) begin
      dec_beat_q.retry <= RETRY_NO_TIME;
    end else begin
      dec_beat_q.retry <= code;
    end
  end

  assign dec.valid = dec_valid_q;
  assign dec.beat  = dec_beat_q;

endmodule
