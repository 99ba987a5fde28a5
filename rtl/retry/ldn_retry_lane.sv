// Retry wait of one tier

module ldn_retry_lane
  import ldn_pkg::*;
  import ldn_retry_pkg::*;
#(
    parameter int unsigned LATENCY = 14
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        valid,
    input  rt_lane_t                    lane,
    input  logic     [EXPIRY_SHIFT-1:0] ts_fine,
    output logic     [      WAIT_W-1:0] wait_ns,
    output logic                        no_time
);

  // Stages after the lane registers
  localparam int unsigned AT_INPUT = 1;
  localparam int unsigned AT_HEAD = 2;
  localparam int unsigned AT_SELECT = 3;
  localparam int unsigned RECIP_LATENCY = 9;
  localparam int unsigned AT_RECIP = AT_INPUT + RECIP_LATENCY - 1;
  localparam int unsigned AT_WINDOW_PARTS = AT_RECIP - 1;
  localparam int unsigned AT_PARTS = AT_RECIP + 1;
  localparam int unsigned AT_ROWS = AT_PARTS + 1;
  localparam int unsigned AT_SUM = AT_ROWS + 1;
  localparam int unsigned AT_LANE = AT_SUM + 1;
  localparam int unsigned STAGES = AT_LANE + 1;
  localparam int unsigned AT_DRAIN = AT_SELECT + 3;
  localparam int unsigned AT_OTHER = AT_DRAIN + 1;

  // Headroom and the two numerators
  localparam int unsigned HEADROOM_W = COUNT_W + 2;
  localparam int unsigned NUMERATOR_W = COUNT_W + 3;
  localparam int unsigned TWICE_W = WINDOW_W + 1;
  localparam int unsigned LANE_W = WINDOW_W + 1;

  // W x (32a + 1) in six 14 x 15 parts
  localparam int unsigned K_W = COUNT_W + 5;
  localparam int unsigned WK_W = WINDOW_W + K_W;
  localparam int unsigned W_PARTS = 3;
  localparam int unsigned W_PART_W = WINDOW_W / W_PARTS;
  localparam int unsigned K_LOW_W = 15;
  localparam int unsigned K_HIGH_W = K_W - K_LOW_W;
  localparam int unsigned WK_PART_W = W_PART_W + K_LOW_W;

  // W x (32a + 1) x Y in eighteen 12 x 12 parts
  localparam int unsigned WK_PARTS = 6;
  localparam int unsigned WK_SLICE_W = 12;
  localparam int unsigned Y_PARTS = 3;
  localparam int unsigned Y_SLICE_W = 12;
  localparam int unsigned LANE_PART_W = WK_SLICE_W + Y_SLICE_W;
  localparam int unsigned LANE_ROW_W = WK_SLICE_W + RECIPROCAL_W;
  localparam int unsigned LANE_PRODUCT_W = WK_W + RECIPROCAL_W;
  localparam int unsigned LANE_ONE = 62;
  localparam int unsigned LANE_SHIFT_W = $clog2(LANE_ONE + 1);

  // Bucket drain Nq x T in nine 12 x 11 parts. The policy's rate shift already holds z + 10,
  // the shift of a level in units of 2^-10, as in the reset time.
  localparam int unsigned NEED_W = BKT_W + 2;
  localparam int unsigned NEED_POSITIVE_W = BKT_W + 1;
  localparam int unsigned PARTS = 3;
  localparam int unsigned NEED_PART_W = 12;
  localparam int unsigned RATE_PART_W = 11;
  localparam int unsigned DRAIN_PART_W = NEED_PART_W + RATE_PART_W;
  localparam int unsigned DRAIN_ROW_W = NEED_PART_W + RATE_W;
  localparam int unsigned DRAIN_SUM_W = NEED_POSITIVE_W + RATE_W + 1;

  typedef logic signed [HEADROOM_W-1:0] headroom_t;
  typedef logic signed [NUMERATOR_W-1:0] numerator_t;
  typedef logic signed [NEED_W-1:0] need_t;

  if (LATENCY != STAGES) begin : g_latency
    $error("ldn_retry_lane: LATENCY must equal the %0d pipeline stages", STAGES);
  end

  // Check that the parts cover their operands
  if (W_PARTS * W_PART_W != WINDOW_W || K_LOW_W >= K_W) begin : g_window_parts
    $error("ldn_retry_lane: the parts of W x (32a + 1) do not cover W and K");
  end

  if (WK_PARTS * WK_SLICE_W < WK_W || Y_PARTS * Y_SLICE_W < RECIPROCAL_W) begin : g_lane_parts
    $error("ldn_retry_lane: the parts of W x (32a + 1) x Y do not cover the operands");
  end

  if (PARTS * NEED_PART_W < NEED_POSITIVE_W || PARTS * RATE_PART_W < RATE_W) begin : g_drain_parts
    $error("ldn_retry_lane: the parts of Nq x T do not cover the operands");
  end

  // Lane registers, and the kind of wait
  rt_lane_t                         in_q;
  logic       [   EXPIRY_SHIFT-1:0] ts_fine_q;
  logic                             valid_q;
  logic       [    AT_LANE:AT_HEAD] active_q;
  logic       [     STAGES:AT_HEAD] no_time_q;
  logic       [    AT_LANE:AT_HEAD] sliding_q;
  logic       [   AT_DRAIN:AT_HEAD] bucket_way_q;
  logic       [   AT_DRAIN:AT_HEAD] full_deny_q;
  logic                             bucket;
  logic                             deny;
  logic                             over;

  // Window and elapsed time
  logic       [       WINDOW_W-1:0] window_q      [             AT_HEAD:AT_SUM];
  logic       [       WINDOW_W-1:0] elapsed_q     [             AT_HEAD:AT_SUM];
  logic       [       WINDOW_W-1:0] left_q;
  logic       [        TWICE_W-1:0] left_next_q;

  // Sliding window headroom and numerator
  headroom_t                        headroom_q;
  numerator_t                       within_q;
  logic       [        COUNT_W-1:0] next_q;
  logic                             into_next;
  logic       [        COUNT_W-1:0] numerator;
  logic       [        COUNT_W-1:0] numerator_q   [AT_SELECT:AT_WINDOW_PARTS-1];
  logic       [  AT_LANE:AT_SELECT] next_window_q;
  logic       [  AT_LANE:AT_SELECT] clear_q;

  // Reciprocal of the divisor
  logic       [   RECIPROCAL_W-1:0] reciprocal;
  logic       [        ZEROS_W-1:0] zeros;

  // Products of the sliding window lane
  logic       [            K_W-1:0] k;
  logic       [      WK_PART_W-1:0] wk_part_q     [                    W_PARTS] [      2];
  logic       [           WK_W-1:0] wk_sum;
  logic       [           WK_W-1:0] wk_q;
  logic       [        ZEROS_W-1:0] zeros_q       [           AT_PARTS:AT_ROWS];
  logic       [    LANE_PART_W-1:0] lane_part_q   [                   WK_PARTS] [Y_PARTS];
  logic       [     LANE_ROW_W-1:0] lane_row      [                   WK_PARTS];
  logic       [     LANE_ROW_W-1:0] lane_row_q    [                   WK_PARTS];
  logic       [ LANE_PRODUCT_W-1:0] lane_round_q;
  logic       [ LANE_PRODUCT_W-1:0] lane_sum;
  logic       [ LANE_PRODUCT_W-1:0] lane_sum_q;
  logic       [   LANE_SHIFT_W-1:0] lane_shift_q;
  logic       [ LANE_PRODUCT_W-1:0] lane_full;
  logic       [       WINDOW_W-1:0] lane_time;
  logic                             reached;
  logic       [         LANE_W-1:0] lane_left_q;
  logic       [       WINDOW_W-1:0] capped_q;
  logic                             ahead_q;
  logic       [         LANE_W-1:0] addend_q;
  logic       [         LANE_W-1:0] lane_end;
  logic       [         WAIT_W-1:0] lane_wait;

  // Bucket drain
  need_t                            need_q;
  logic       [         RATE_W-1:0] rate_q;
  logic       [   RATE_SHIFT_W-1:0] rate_shift_q;
  logic       [NEED_POSITIVE_W-1:0] need_positive;
  logic       [   DRAIN_PART_W-1:0] drain_part_q  [                      PARTS] [  PARTS];
  logic       [    DRAIN_ROW_W-1:0] drain_row     [                      PARTS];
  logic       [    DRAIN_ROW_W-1:0] drain_row_q   [                      PARTS];
  logic       [   RATE_SHIFT_W-1:0] drain_shift_q [      AT_SELECT:AT_SELECT+2];
  logic       [    DRAIN_SUM_W-1:0] drain_round_q;
  logic       [    DRAIN_SUM_W-1:0] drain_sum;
  logic       [    DRAIN_SUM_W-1:0] drain_sum_q;
  logic       [    DRAIN_SUM_W-1:0] drain_full;
  logic       [        TWICE_W-1:0] drain_q;
  logic                             drain_over_q;
  logic       [        TWICE_W-1:0] twice;
  logic       [        TWICE_W-1:0] drain_wait;

  // Full set
  logic       [         WAIT_W-1:0] coarse_q;
  logic                             own_same_q;
  logic                             own_next_q;
  logic       [         WAIT_W-1:0] free_q        [         AT_SELECT:AT_DRAIN];

  logic       [         WAIT_W-1:0] other_q       [           AT_OTHER:AT_LANE];
  logic       [         WAIT_W-1:0] wait_q;

  // Register the lane fields again before the wide adds of the headroom and the window ends.
  // The reciprocal normalizes its divisors straight from the commit, because a further stage
  // would move the beat past stage 39.
  always_ff @(posedge clk) begin
    in_q <= lane;
    ts_fine_q <= ts_fine;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q   <= 1'b0;
      active_q  <= '0;
      no_time_q <= '0;
    end else begin
      valid_q   <= valid;
      active_q  <= {active_q[AT_LANE-1:AT_HEAD], valid_q && in_q.active};
      no_time_q <= {no_time_q[STAGES-1:AT_HEAD], valid_q && in_q.active && over};
    end
  end

  // Classify the tier
  assign bucket = in_q.ptype inside {PTYPE_TOKEN, PTYPE_GCRA};
  assign deny   = !(in_q.action inside {ACTION_ALLOW, ACTION_MARK});
  assign over   = bucket ? (COUNT_W'(in_q.cost) > in_q.burst) : (COUNT_W'(in_q.cost) > in_q.limit);

  always_ff @(posedge clk) begin
    sliding_q <= {sliding_q[AT_LANE-1:AT_HEAD], in_q.has_way && !bucket};
    bucket_way_q <= {bucket_way_q[AT_DRAIN-1:AT_HEAD], in_q.has_way && bucket};
    full_deny_q <= {full_deny_q[AT_DRAIN-1:AT_HEAD], !in_q.has_way && in_q.full && deny};
  end

  // Carry the window and the elapsed time, and take the time left for a full set
  always_ff @(posedge clk) begin
    window_q[AT_HEAD] <= in_q.window;
    elapsed_q[AT_HEAD] <= in_q.elapsed;
    left_q <= in_q.window - in_q.elapsed;
    left_next_q <= {in_q.window, 1'b0} - TWICE_W'(in_q.elapsed);
    for (int s = AT_HEAD + 1; s <= AT_SUM; s++) begin
      window_q[s]  <= window_q[s-1];
      elapsed_q[s] <= elapsed_q[s-1];
    end
  end

  // Form the headroom and both numerators
  always_ff @(posedge clk) begin
    headroom_q <= headroom_t'(in_q.limit) - headroom_t'(in_q.cost) - headroom_t'(in_q.curr);
    within_q <= numerator_t'(in_q.prev) + numerator_t'(in_q.curr) + numerator_t'(in_q.cost) -
        numerator_t'(in_q.limit);
    next_q <= in_q.curr + COUNT_W'(in_q.cost) - in_q.limit;
  end

  // Pick the numerator. A negative headroom waits for the next window, where curr' decays.
  assign into_next = headroom_q < 0;
  assign numerator = into_next ? next_q : COUNT_W'(within_q);

  always_ff @(posedge clk) begin
    numerator_q[AT_SELECT] <= numerator;
    for (int s = AT_SELECT + 1; s < AT_WINDOW_PARTS; s++) begin
      numerator_q[s] <= numerator_q[s-1];
    end
    clear_q[AT_SELECT] <= (within_q <= 0);
    next_window_q[AT_SELECT] <= into_next;
    for (int s = AT_SELECT + 1; s <= AT_LANE; s++) begin
      next_window_q[s] <= next_window_q[s-1];
      clear_q[s] <= clear_q[s-1];
    end
  end

  // Invert both divisors, keeping one once the headroom's sign is known
  ldn_retry_recip #(
      .LATENCY(RECIP_LATENCY)
  ) u_recip (
      .clk       (clk),
      .divisor   ({lane.curr, lane.prev}),
      .pick      (into_next),
      .reciprocal(reciprocal),
      .zeros     (zeros)
  );

  // Multiply W by 32a + 1 in parts, late enough that only the numerator waits for the
  // reciprocal
  assign k = {numerator_q[AT_WINDOW_PARTS-1], 5'b00001};

  always_ff @(posedge clk) begin
    for (int i = 0; i < W_PARTS; i++) begin
      wk_part_q[i][0] <= WK_PART_W'(window_q[AT_WINDOW_PARTS-1][i*W_PART_W+:W_PART_W]) *
          WK_PART_W'(k[K_LOW_W-1:0]);
      wk_part_q[i][1] <= WK_PART_W'(window_q[AT_WINDOW_PARTS-1][i*W_PART_W+:W_PART_W]) *
          WK_PART_W'(k[K_LOW_W+:K_HIGH_W]);
    end
  end

  always_comb begin
    wk_sum = '0;
    for (int i = 0; i < W_PARTS; i++) begin
      wk_sum += (WK_W'(wk_part_q[i][0]) << (i * W_PART_W)) +
          (WK_W'(wk_part_q[i][1]) << (i * W_PART_W + K_LOW_W));
    end
  end

  always_ff @(posedge clk) begin
    wk_q <= wk_sum;
  end

  // Multiply by the reciprocal in parts
  always_ff @(posedge clk) begin
    for (int i = 0; i < WK_PARTS; i++) begin
      for (int j = 0; j < Y_PARTS; j++) begin
        lane_part_q[i][j] <= LANE_PART_W'(WK_SLICE_W'(wk_q >> (i * WK_SLICE_W))) *
            LANE_PART_W'(Y_SLICE_W'(reciprocal >> (j * Y_SLICE_W)));
      end
    end
    zeros_q[AT_PARTS] <= zeros;
    zeros_q[AT_ROWS]  <= zeros_q[AT_PARTS];
  end

  // Add the parts of each slice, and form the round-up mask of the shift
  always_comb begin
    for (int i = 0; i < WK_PARTS; i++) begin
      lane_row[i] = '0;
      for (int j = 0; j < Y_PARTS; j++) begin
        lane_row[i] += LANE_ROW_W'(lane_part_q[i][j]) << (j * Y_SLICE_W);
      end
    end
  end

  always_ff @(posedge clk) begin
    lane_row_q <= lane_row;
    lane_round_q <= ~(LANE_PRODUCT_W'('1) << (LANE_SHIFT_W'(LANE_ONE) -
        LANE_SHIFT_W'(zeros_q[AT_PARTS])));
  end

  // Add the rows and the mask, so that the shift below rounds up
  always_comb begin
    lane_sum = lane_round_q;
    for (int i = 0; i < WK_PARTS; i++) begin
      lane_sum += LANE_PRODUCT_W'(lane_row_q[i]) << (i * WK_SLICE_W);
    end
  end

  always_ff @(posedge clk) begin
    lane_sum_q   <= lane_sum;
    lane_shift_q <= LANE_SHIFT_W'(LANE_ONE) - LANE_SHIFT_W'(zeros_q[AT_ROWS]);
    lane_left_q  <= LANE_W'(window_q[AT_ROWS] - elapsed_q[AT_ROWS]);
  end

  // Shift to nanoseconds and stop at W. Bits above W's range count as reaching W, so that
  // the min with W holds for every input.
  assign lane_full = lane_sum_q >> lane_shift_q;
  assign lane_time = WINDOW_W'(lane_full);
  assign reached   = |(lane_full >> WINDOW_W) || lane_time >= window_q[AT_SUM];

  // Keep the time within the window, and the part of the wait that does not depend on it.
  // The add waits for the next stage to keep the compare and the add apart.
  always_ff @(posedge clk) begin
    capped_q <= reached ? window_q[AT_SUM] : lane_time;
    ahead_q  <= reached || lane_time > elapsed_q[AT_SUM];
    if (next_window_q[AT_SUM]) begin
      addend_q <= lane_left_q;
    end else begin
      addend_q <= ~LANE_W'(elapsed_q[AT_SUM]);
    end
  end

  // Wait into the next window, or within this one. The second adds the complement of the
  // elapsed time and one.
  assign lane_end = LANE_W'(capped_q) + addend_q + LANE_W'(!next_window_q[AT_LANE]);

  always_comb begin
    if (clear_q[AT_LANE] || (!next_window_q[AT_LANE] && !ahead_q)) begin
      lane_wait = '0;
    end else begin
      lane_wait = WAIT_W'(lane_end);
    end
  end

  // Take the drain the bucket still needs
  always_ff @(posedge clk) begin
    need_q <= need_t'(in_q.level) + (need_t'(in_q.cost) <<< BKT_FRAC_W) -
        (need_t'(in_q.burst) <<< BKT_FRAC_W);
    rate_q <= in_q.rate;
    rate_shift_q <= in_q.rate_shift;
  end

  // Multiply a positive drain by the rate in parts
  assign need_positive = (need_q < 0) ? '0 : NEED_POSITIVE_W'(need_q);

  always_ff @(posedge clk) begin
    for (int i = 0; i < PARTS; i++) begin
      for (int j = 0; j < PARTS; j++) begin
        drain_part_q[i][j] <= DRAIN_PART_W'(NEED_PART_W'(need_positive >> (i * NEED_PART_W))) *
            DRAIN_PART_W'(RATE_PART_W'(rate_q >> (j * RATE_PART_W)));
      end
    end
    drain_shift_q[AT_SELECT] <= rate_shift_q;
    for (int s = AT_SELECT + 1; s <= AT_SELECT + 2; s++) begin
      drain_shift_q[s] <= drain_shift_q[s-1];
    end
  end

  always_comb begin
    for (int i = 0; i < PARTS; i++) begin
      drain_row[i] = '0;
      for (int j = 0; j < PARTS; j++) begin
        drain_row[i] += DRAIN_ROW_W'(drain_part_q[i][j]) << (j * RATE_PART_W);
      end
    end
  end

  always_ff @(posedge clk) begin
    drain_row_q   <= drain_row;
    drain_round_q <= ~(DRAIN_SUM_W'('1) << drain_shift_q[AT_SELECT]);
  end

  always_comb begin
    drain_sum = drain_round_q;
    for (int i = 0; i < PARTS; i++) begin
      drain_sum += DRAIN_SUM_W'(drain_row_q[i]) << (i * NEED_PART_W);
    end
  end

  always_ff @(posedge clk) begin
    drain_sum_q <= drain_sum;
  end

  // Shift to nanoseconds, keeping the bits above 2W as one flag
  assign drain_full = drain_sum_q >> drain_shift_q[AT_SELECT+2];

  always_ff @(posedge clk) begin
    drain_q <= TWICE_W'(drain_full);
    drain_over_q <= |(drain_full >> TWICE_W);
  end

  // Stop at 2W, then take the elapsed time off
  assign twice = {window_q[AT_DRAIN], 1'b0};

  always_comb begin
    if (drain_over_q || drain_q >= twice) begin
      drain_wait = twice - TWICE_W'(elapsed_q[AT_DRAIN]);
    end else if (drain_q > TWICE_W'(elapsed_q[AT_DRAIN])) begin
      drain_wait = drain_q - TWICE_W'(elapsed_q[AT_DRAIN]);
    end else begin
      drain_wait = '0;
    end
  end

  // Take the time until a way of the full set frees
  always_ff @(posedge clk) begin
    coarse_q   <= {in_q.free_dc, EXPIRY_SHIFT'(0)} - WAIT_W'(ts_fine_q);
    own_same_q <= in_q.own_same;
    own_next_q <= in_q.own_next;
  end

  always_ff @(posedge clk) begin
    if (own_next_q && WAIT_W'(left_q) < coarse_q) begin
      free_q[AT_SELECT] <= WAIT_W'(left_q);
    end else if (own_same_q && WAIT_W'(left_next_q) < coarse_q) begin
      free_q[AT_SELECT] <= WAIT_W'(left_next_q);
    end else begin
      free_q[AT_SELECT] <= coarse_q;
    end
    for (int s = AT_SELECT + 1; s <= AT_DRAIN; s++) begin
      free_q[s] <= free_q[s-1];
    end
  end

  // Pick the bucket or full set wait
  always_ff @(posedge clk) begin
    if (bucket_way_q[AT_DRAIN]) begin
      other_q[AT_OTHER] <= WAIT_W'(drain_wait);
    end else if (full_deny_q[AT_DRAIN]) begin
      other_q[AT_OTHER] <= free_q[AT_DRAIN];
    end else begin
      other_q[AT_OTHER] <= '0;
    end
    for (int s = AT_OTHER + 1; s <= AT_LANE; s++) begin
      other_q[s] <= other_q[s-1];
    end
  end

  // Pick the tier's wait
  always_ff @(posedge clk) begin
    if (!active_q[AT_LANE]) begin
      wait_q <= '0;
    end else if (sliding_q[AT_LANE]) begin
      wait_q <= lane_wait;
    end else begin
      wait_q <= other_q[AT_LANE];
    end
  end

  assign wait_ns = wait_q;
  assign no_time = no_time_q[STAGES];

endmodule
