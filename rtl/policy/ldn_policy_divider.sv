// Window reciprocal divider

module ldn_policy_divider
  import ldn_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    start,
    input  logic [    WINDOW_W-1:0] window,
    output logic                    done,
    output logic [     RECIP_W-1:0] recip,
    output logic [NORM_SHIFT_W-1:0] norm_shift
);

  localparam int unsigned STEP_COUNT_W = $clog2(RECIP_W);
  localparam int unsigned TRIAL_W = WINDOW_W + 2;
  localparam int unsigned LOW_W = TRIAL_W / 2;
  localparam int unsigned HIGH_W = TRIAL_W - LOW_W;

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

endmodule
