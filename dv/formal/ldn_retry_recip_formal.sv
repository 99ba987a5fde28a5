// Reciprocal never-early proof

module ldn_retry_recip_formal
  import ldn_pkg::*;
#(
    parameter int unsigned INDEX_LOW  = 0,
    parameter int unsigned INDEX_HIGH = 255
) (
    input logic               clk,
    input logic [COUNT_W-1:0] divisor,
    input logic [COUNT_W-1:0] other
);

  localparam int unsigned LATENCY = 9;
  localparam int unsigned INDEX_W = 8;
  localparam int unsigned INDEX_LSB = COUNT_W - 1 - INDEX_W;
  localparam int unsigned ZEROS_W = $clog2(COUNT_W);
  localparam int unsigned INV_W = 35;
  localparam int unsigned PRODUCT_W = INV_W + COUNT_W;
  localparam int unsigned LIMIT_SHIFT = 57;

  logic [  INV_W-1:0] recip;
  logic [ZEROS_W-1:0] zeros;
  logic [COUNT_W-1:0] divisor_q[LATENCY];
  logic [LATENCY-1:0] filled_q;

  initial filled_q = '0;

  // Keep the proof to normalized divisors of the chosen seed intervals
  always_comb begin
    assume (divisor[COUNT_W-1]);
    assume (divisor[INDEX_LSB+:INDEX_W] >= INDEX_LOW);
    assume (divisor[INDEX_LSB+:INDEX_W] <= INDEX_HIGH);
  end

  ldn_retry_recip #(
      .LATENCY(LATENCY)
  ) u_dut (
      .clk       (clk),
      .divisor   ({other, divisor}),
      .pick      (1'b0),
      .reciprocal(recip),
      .zeros     (zeros)
  );

  // Follow each divisor to its reciprocal
  always_ff @(posedge clk) begin
    divisor_q[0] <= divisor;
    for (int s = 1; s < LATENCY; s++) begin
      divisor_q[s] <= divisor_q[s-1];
    end
    filled_q <= {filled_q[LATENCY-2:0], 1'b1};
  end

  // Check Y x dn <= 2^57 once the pipeline holds real divisors
  always_comb begin
    if (filled_q[LATENCY-1]) begin
      assert (PRODUCT_W'(recip) * PRODUCT_W'(divisor_q[LATENCY-1]) <= (PRODUCT_W'(1) << LIMIT_SHIFT));
      assert (zeros == '0);
    end
  end

endmodule
