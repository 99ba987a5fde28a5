// Window reciprocal and rate divider

module ldn_policy_divider
  import ldn_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  logic   [    WINDOW_W-1:0] window,
    input  logic   [     COUNT_W-1:0] limit,
    input  ptype_e                    ptype,
    output logic                      done,
    output logic   [     RECIP_W-1:0] recip,
    output logic   [NORM_SHIFT_W-1:0] norm_shift,
    output logic   [      RATE_W-1:0] rate,
    output logic   [RATE_SHIFT_W-1:0] rate_shift,
    output logic   [DRAIN_RATE_W-1:0] drain_rate
);

  localparam int unsigned STEP_COUNT_W = $clog2(RECIP_W);
  localparam int unsigned TRIAL_W = WINDOW_W + 2;
  localparam int unsigned LOW_W = TRIAL_W / 2;
  localparam int unsigned HIGH_W = TRIAL_W - LOW_W;

  // Rate quotient from the normalized W (top bit 41) and limit (top bit 23)
  localparam int unsigned LIMIT_ZEROS_W = $clog2(COUNT_W);
  localparam int unsigned RATE_Q_W = RATE_W - 1;
  localparam int unsigned RATE_HEAD_W = COUNT_W - 1;
  localparam int unsigned RATE_TAIL_W = RATE_Q_W;
  localparam int unsigned RATE_PAD_W = RATE_TAIL_W - (WINDOW_W - RATE_HEAD_W);
  localparam int unsigned RATE_STEP_W = $clog2(RATE_Q_W);
  localparam logic [RATE_SHIFT_W-1:0] RATE_SHIFT_BASE = RATE_SHIFT_W'(COUNT_W - 1);

  // Drain rate quotient of limit x 2^(42 + G) and the normalized W
  localparam int unsigned DRAIN_TOKEN_SHIFT = WINDOW_W - DRAIN_RATE_W;
  localparam int unsigned DRAIN_GCRA_SHIFT = DRAIN_TOKEN_SHIFT + BKT_FRAC_W;
  localparam int unsigned DRAIN_TRIAL_W = WINDOW_W + 1;
  localparam int unsigned DRAIN_LOW_W = WINDOW_W / 2;
  localparam int unsigned DRAIN_HIGH_W = DRAIN_TRIAL_W - DRAIN_LOW_W;
  localparam int unsigned DRAIN_STEP_W = $clog2(DRAIN_RATE_W);
  localparam logic [DRAIN_STEP_W-1:0] DRAIN_LAST_STEP = DRAIN_STEP_W'(DRAIN_RATE_W - 1);

  typedef enum logic [1:0] {
    DIV_IDLE,
    DIV_SETUP,
    DIV_RUN
  } div_state_e;

  div_state_e                    state;
  logic       [    WINDOW_W-1:0] divisor;
  logic       [    WINDOW_W-1:0] remainder;
  logic       [STEP_COUNT_W-1:0] steps_left;
  logic       [    WINDOW_W-1:0] below_msb;
  logic       [     TRIAL_W-1:0] shifted;
  logic       [     TRIAL_W-1:0] divisor_wide;
  logic                          high_phase;
  logic       [       LOW_W-1:0] trial_low;
  logic                          borrow_low;
  logic       [        HIGH_W:0] trial_high;

  // Rate division state
  typedef enum logic [1:0] {
    RATE_IDLE,
    RATE_NORMALIZE,
    RATE_RUN,
    RATE_ROUND
  } rate_state_e;

  rate_state_e                     rate_state;
  logic        [      COUNT_W-1:0] rate_divisor;
  logic        [LIMIT_ZEROS_W-1:0] limit_zeros;
  logic        [     WINDOW_W-1:0] window_norm;
  logic        [      COUNT_W-1:0] rate_remainder;
  logic        [  RATE_TAIL_W-1:0] rate_tail;
  logic        [     RATE_Q_W-1:0] rate_quotient;
  logic        [  RATE_STEP_W-1:0] rate_steps_left;
  logic        [        COUNT_W:0] rate_partial;
  logic        [        COUNT_W:0] rate_trial;

  // Drain division state
  typedef enum logic [1:0] {
    DRAIN_IDLE,
    DRAIN_NORMALIZE,
    DRAIN_PREPARE,
    DRAIN_RUN
  } drain_state_e;

  drain_state_e                     drain_state;
  logic         [     WINDOW_W-1:0] drain_divisor;
  logic         [     WINDOW_W-1:0] drain_remainder;
  logic         [  DRAIN_LOW_W-1:0] drain_low;
  logic                             drain_borrow;
  logic         [ DRAIN_STEP_W-1:0] drain_steps_left;
  logic         [DRAIN_TRIAL_W-1:0] drain_shifted;
  logic         [   DRAIN_HIGH_W:0] drain_high;
  logic                             drain_fits;
  logic         [    DRAIN_LOW_W:0] drain_first_low;
  logic         [    DRAIN_LOW_W:0] drain_keep_low;
  logic         [    DRAIN_LOW_W:0] drain_take_low;

  // Count leading zeros of the 42-bit window
  function automatic logic [NORM_SHIFT_W-1:0] leading_zeros(input logic [WINDOW_W-1:0] value);
    logic [NORM_SHIFT_W-1:0] count;
    count = '0;
    for (int i = 0; i < WINDOW_W; i++) begin
      if (value[i]) begin
        count = NORM_SHIFT_W'(WINDOW_W - 1 - i);
      end
    end
    return count;
  endfunction

  // Set every bit below the leading one
  function automatic logic [WINDOW_W-1:0] smear_below(input logic [WINDOW_W-1:0] value);
    logic [WINDOW_W-1:0] smeared;
    smeared = value;
    for (int shift = 1; shift < WINDOW_W; shift = shift * 2) begin
      smeared = smeared | (smeared >> shift);
    end
    return smeared >> 1;
  endfunction

  // Count leading zeros of the 24-bit limit
  function automatic logic [LIMIT_ZEROS_W-1:0] limit_leading_zeros(input logic [COUNT_W-1:0] value);
    logic [LIMIT_ZEROS_W-1:0] count;
    count = '0;
    for (int i = 0; i < COUNT_W; i++) begin
      if (value[i]) begin
        count = LIMIT_ZEROS_W'(COUNT_W - 1 - i);
      end
    end
    return count;
  endfunction

  assign below_msb = smear_below(divisor);

  // Shift in the next dividend bit, which is always one
  assign shifted = {1'b0, remainder, 1'b1};
  assign divisor_wide = {2'b00, divisor};

  // Each quotient bit takes two cycles, the low half of the subtraction in the
  // first and the high half with the registered borrow in the second, to keep
  // a full 44-bit carry chain out of one cycle.
  assign trial_high = {1'b0, shifted[TRIAL_W-1:LOW_W]} - {1'b0, divisor_wide[TRIAL_W-1:LOW_W]}
      - (HIGH_W + 1)'(borrow_low);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= DIV_IDLE;
      done <= 1'b0;
      divisor <= '0;
      remainder <= '0;
      steps_left <= '0;
      high_phase <= 1'b0;
      trial_low <= '0;
      borrow_low <= 1'b0;
      recip <= '0;
      norm_shift <= '0;
    end else begin
      done <= 1'b0;
      case (state)
        DIV_IDLE: begin
          if (start) begin
            divisor <= window;
            state   <= DIV_SETUP;
          end
        end

        // Top p dividend bits are all ones and below W, so they leave 2^p - 1
        DIV_SETUP: begin
          remainder <= below_msb;
          norm_shift <= leading_zeros(divisor);
          steps_left <= '1;
          high_phase <= 1'b0;
          state <= DIV_RUN;
        end

        DIV_RUN: begin
          high_phase <= !high_phase;

          // Subtract the low half
          if (!high_phase) begin
            {borrow_low, trial_low} <= {1'b0, shifted[LOW_W-1:0]} - {1'b0, divisor_wide[LOW_W-1:0]};
          end

          // Finish the subtraction and take the quotient bit
          if (high_phase) begin
            if (trial_high[HIGH_W]) begin
              remainder <= {remainder[WINDOW_W-2:0], 1'b1};
              recip <= {recip[RECIP_W-2:0], 1'b0};
            end else begin
              remainder <= WINDOW_W'({trial_high[HIGH_W-1:0], trial_low});
              recip <= {recip[RECIP_W-2:0], 1'b1};
            end
            steps_left <= steps_left - 1'b1;
            if (steps_left == '0) begin
              done  <= 1'b1;
              state <= DIV_IDLE;
            end
          end
        end

        default: state <= DIV_IDLE;
      endcase
    end
  end

  // Normalize W once its leading-zero count is registered
  assign window_norm  = divisor << norm_shift;

  // Try one rate quotient bit. The remainder stays below the normalized limit, so 25 bits
  // hold the trial and its top bit is the borrow.
  assign rate_partial = {rate_remainder, rate_tail[RATE_TAIL_W-1]};
  assign rate_trial   = rate_partial - {1'b0, rate_divisor};

  // The rate holds its result 36 cycles after the start, 30 cycles before the reciprocal
  // is done, so it needs no handshake of its own.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rate_state <= RATE_IDLE;
      rate_divisor <= '0;
      limit_zeros <= '0;
      rate_remainder <= '0;
      rate_tail <= '0;
      rate_quotient <= '0;
      rate_steps_left <= '0;
      rate <= '0;
      rate_shift <= '0;
    end else begin
      case (rate_state)
        RATE_IDLE: begin
          if (state == DIV_IDLE && start) begin
            rate_divisor <= limit;
            rate_state   <= RATE_NORMALIZE;
          end
        end

        // Count the limit's zeros alongside the reciprocal setup
        RATE_NORMALIZE: begin
          if (state == DIV_SETUP) begin
            limit_zeros <= limit_leading_zeros(rate_divisor);
          end else begin
            rate_divisor <= rate_divisor << limit_zeros;
            rate_remainder <= COUNT_W'(window_norm[WINDOW_W-1-:RATE_HEAD_W]);
            rate_tail <= {window_norm[WINDOW_W-RATE_HEAD_W-1:0], RATE_PAD_W'(0)};
            rate_shift <= RATE_SHIFT_BASE - RATE_SHIFT_W'(limit_zeros) + RATE_SHIFT_W'(norm_shift);
            rate_steps_left <= '1;
            rate_state <= RATE_RUN;
          end
        end

        // Take one quotient bit
        RATE_RUN: begin
          if (rate_trial[COUNT_W]) begin
            rate_remainder <= rate_partial[COUNT_W-1:0];
            rate_quotient  <= {rate_quotient[RATE_Q_W-2:0], 1'b0};
          end else begin
            rate_remainder <= rate_trial[COUNT_W-1:0];
            rate_quotient  <= {rate_quotient[RATE_Q_W-2:0], 1'b1};
          end
          rate_tail <= rate_tail << 1;
          rate_steps_left <= rate_steps_left - 1'b1;
          if (rate_steps_left == '0) begin
            rate_state <= RATE_ROUND;
          end
        end

        // Round up when a remainder is left
        RATE_ROUND: begin
          rate <= {1'b0, rate_quotient} + RATE_W'(rate_remainder != '0);
          rate_state <= RATE_IDLE;
        end

        default: rate_state <= RATE_IDLE;
      endcase
    end
  end

  // Double the remainder, since every dividend bit below the first remainder is zero
  assign drain_shifted = {drain_remainder, 1'b0};

  // Finish the trial subtraction with the borrow of its low half from the cycle before
  assign drain_high = {1'b0, drain_shifted[DRAIN_TRIAL_W-1:DRAIN_LOW_W]}
      - {2'b00, drain_divisor[WINDOW_W-1:DRAIN_LOW_W]} - (DRAIN_HIGH_W + 1)'(drain_borrow);
  assign drain_fits = !drain_high[DRAIN_HIGH_W];

  // Subtract the low half of the first step
  assign drain_first_low = {1'b0, drain_shifted[DRAIN_LOW_W-1:0]}
      - {1'b0, drain_divisor[DRAIN_LOW_W-1:0]};

  // The low half of the next step is formed for both outcomes of this one and picked by the
  // quotient bit. A step then takes one cycle, while no subtraction spans all 43 bits.
  assign drain_keep_low = {1'b0, drain_shifted[DRAIN_LOW_W-2:0], 1'b0}
      - {1'b0, drain_divisor[DRAIN_LOW_W-1:0]};
  assign drain_take_low = {1'b0, drain_low[DRAIN_LOW_W-2:0], 1'b0}
      - {1'b0, drain_divisor[DRAIN_LOW_W-1:0]};

  // The drain rate holds its result 39 cycles after the start, 27 cycles before the
  // reciprocal is done, so it needs no handshake of its own.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_state <= DRAIN_IDLE;
      drain_divisor <= '0;
      drain_remainder <= '0;
      drain_low <= '0;
      drain_borrow <= 1'b0;
      drain_steps_left <= '0;
      drain_rate <= '0;
    end else begin
      case (drain_state)
        // Start from the dividend limit x 2^(42 + G) without its 35 low bits, all zero
        DRAIN_IDLE: begin
          if (state == DIV_IDLE && start) begin
            if (ptype == PTYPE_GCRA) begin
              drain_remainder <= WINDOW_W'(limit) << DRAIN_GCRA_SHIFT;
            end else begin
              drain_remainder <= WINDOW_W'(limit) << DRAIN_TOKEN_SHIFT;
            end
            drain_state <= DRAIN_NORMALIZE;
          end
        end

        // Take the normalized W once the reciprocal setup has counted its zeros
        DRAIN_NORMALIZE: begin
          if (state != DIV_SETUP) begin
            drain_divisor <= window_norm;
            drain_state   <= DRAIN_PREPARE;
          end
        end

        DRAIN_PREPARE: begin
          {drain_borrow, drain_low} <= drain_first_low;
          drain_steps_left <= DRAIN_LAST_STEP;
          drain_state <= DRAIN_RUN;
        end

        // Take one quotient bit
        DRAIN_RUN: begin
          if (drain_fits) begin
            drain_remainder <= WINDOW_W'({drain_high[DRAIN_HIGH_W-1:0], drain_low});
            {drain_borrow, drain_low} <= drain_take_low;
          end else begin
            drain_remainder <= drain_shifted[WINDOW_W-1:0];
            {drain_borrow, drain_low} <= drain_keep_low;
          end
          drain_rate <= {drain_rate[DRAIN_RATE_W-2:0], drain_fits};
          drain_steps_left <= drain_steps_left - 1'b1;
          if (drain_steps_left == '0) begin
            drain_state <= DRAIN_IDLE;
          end
        end

        default: drain_state <= DRAIN_IDLE;
      endcase
    end
  end

endmodule
