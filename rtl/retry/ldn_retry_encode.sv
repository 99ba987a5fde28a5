// Retry field encoding

module ldn_retry_encode
  import ldn_pkg::*;
#(
    parameter int unsigned VALUE_W = TS_W + 1,
    parameter int unsigned LATENCY = 1
) (
    input  logic               clk,
    input  logic [VALUE_W-1:0] value,
    output logic [RETRY_W-1:0] code
);

  localparam int unsigned STAGES = 1;
  localparam int unsigned MANT_W = RETRY_FRAC_W + 1;
  localparam int unsigned ZEROS_W = $clog2(VALUE_W + 1);
  localparam int unsigned TAIL_W = VALUE_W - MANT_W;
  localparam int unsigned EXP_BASE = RETRY_FRAC_W - 1;

  if (LATENCY != STAGES) begin : g_latency
    $error("ldn_retry_encode: LATENCY must equal the %0d pipeline stage", STAGES);
  end

  // A value of VALUE_W bits reaches exponent VALUE_W - 9 after rounding. Below 63 the
  // field cannot reach all ones, so no saturation is built.
  if (VALUE_W + 1 - RETRY_FRAC_W >= 2 ** RETRY_EXP_W - 1) begin : g_value_w
    $error("ldn_retry_encode: values of %0d bits need a saturating exponent", VALUE_W);
  end

  logic [     ZEROS_W-1:0] lead;
  logic [     VALUE_W-2:0] below;
  logic                    small_q;
  logic [      MANT_W-1:0] small_value_q;
  logic [ RETRY_EXP_W-1:0] exp_q;
  logic [RETRY_FRAC_W-1:0] frac_q;
  logic                    sticky_q;

  // Count leading zeros
  always_comb begin
    lead = ZEROS_W'(VALUE_W);
    for (int i = 0; i < VALUE_W; i++) begin
      if (value[i]) lead = ZEROS_W'(VALUE_W - 1 - i);
    end
  end

  // Normalize, dropping the leading one
  assign below = (VALUE_W - 1)'(value << lead);

  always_ff @(posedge clk) begin
    small_q <= (value >> MANT_W) == '0;
    small_value_q <= MANT_W'(value);
    exp_q <= RETRY_EXP_W'(VALUE_W - 1 - EXP_BASE) - RETRY_EXP_W'(lead);
    frac_q <= below[VALUE_W-2-:RETRY_FRAC_W];
    sticky_q <= |below[TAIL_W-1:0];
  end

  // Round up. A carry out of the fraction moves the exponent up and leaves the fraction zero.
  assign code = small_q ? RETRY_W'(small_value_q) : {exp_q, frac_q} + RETRY_W'(sticky_q);

endmodule
