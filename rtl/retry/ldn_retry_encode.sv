// Retry field encoding

module ldn_retry_encode
  import ldn_pkg::*;
#(
    parameter int unsigned VALUE_W  = TS_W + 1,
    parameter bit          ROUND_UP = 1'b1,
    parameter int unsigned LATENCY  = 1
) (
    input  logic               clk,
    input  logic [VALUE_W-1:0] value,
    output logic [RETRY_W-1:0] code
);

  localparam int unsigned STAGES = 1;
  localparam int unsigned MANTISSA_W = RETRY_FRAC_W + 1;
  localparam int unsigned ZEROS_W = $clog2(VALUE_W + 1);
  localparam int unsigned TAIL_W = VALUE_W - MANTISSA_W;
  localparam int unsigned EXP_BASE = RETRY_FRAC_W - 1;
  localparam int unsigned GROUP_W = 8;
  localparam int unsigned GROUP_ZEROS_W = $clog2(GROUP_W);
  localparam int unsigned GROUPS = (VALUE_W + GROUP_W - 1) / GROUP_W;
  localparam int unsigned PADDED_W = GROUPS * GROUP_W;

  if (LATENCY != STAGES) begin : g_latency
    $error("ldn_retry_encode: LATENCY must equal the %0d pipeline stage", STAGES);
  end

  // A value of VALUE_W bits reaches exponent VALUE_W - 9 after rounding. Below 63 the
  // field cannot reach all ones, so no saturation is built.
  if (VALUE_W + 1 - RETRY_FRAC_W >= 2 ** RETRY_EXP_W - 1) begin : g_value_w
    $error("ldn_retry_encode: values of %0d bits need a saturating exponent", VALUE_W);
  end

  if (PADDED_W >= 2 ** ZEROS_W) begin : g_zeros_w
    $error("ldn_retry_encode: %0d padded bits do not fit the count of leading zeros", PADDED_W);
  end

  logic [     PADDED_W-1:0] padded;
  logic [       GROUPS-1:0] group_any;
  logic [GROUP_ZEROS_W-1:0] group_lead[GROUPS];
  logic [      ZEROS_W-1:0] lead;
  logic [      ZEROS_W-1:0] lead_q;
  logic [      VALUE_W-1:0] value_q;
  logic                     exact;
  logic [      VALUE_W-2:0] below;
  logic [  RETRY_EXP_W-1:0] exponent;
  logic                     sticky;

  // Count leading zeros in groups of eight bits, the value padded with zeros below. Values
  // below 2,048 are their own code, so a zero value leaves the count unread.
  assign padded = PADDED_W'(value) << (PADDED_W - VALUE_W);

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g]  = |padded[g*GROUP_W+:GROUP_W];
      group_lead[g] = '0;
      for (int i = 0; i < GROUP_W; i++) begin
        if (padded[g*GROUP_W+i]) group_lead[g] = GROUP_ZEROS_W'(GROUP_W - 1 - i);
      end
    end
  end

  // Take the highest group that holds a one
  always_comb begin
    lead = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (group_any[g]) lead = ZEROS_W'((GROUPS - 1 - g) * GROUP_W) + ZEROS_W'(group_lead[g]);
    end
  end

  // Register the count, and normalize in the next stage
  always_ff @(posedge clk) begin
    lead_q  <= lead;
    value_q <= value;
  end

  // Drop the leading one, then round the fraction. A carry out of the fraction moves the
  // exponent up and leaves the fraction zero.
  assign exact = (value_q >> MANTISSA_W) == '0;
  assign below = (VALUE_W - 1)'(value_q << lead_q);
  assign exponent = RETRY_EXP_W'(VALUE_W - 1 - EXP_BASE) - RETRY_EXP_W'(lead_q);
  assign sticky = ROUND_UP && |below[TAIL_W-1:0];

  always_comb begin
    if (exact) begin
      code = RETRY_W'(value_q);
    end else begin
      code = {exponent, below[VALUE_W-2-:RETRY_FRAC_W]} + RETRY_W'(sticky);
    end
  end

endmodule
