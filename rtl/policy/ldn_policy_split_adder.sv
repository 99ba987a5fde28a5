// Two-stage split adder

module ldn_policy_split_adder #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned LOW_W = WIDTH / 2
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    input  logic             carry_in,
    output logic [WIDTH-1:0] sum
);

  localparam int unsigned HIGH_W = WIDTH - LOW_W;
  localparam int unsigned PART_W = LOW_W / 2;
  localparam int unsigned UPPER_W = LOW_W - PART_W;

  logic [  PART_W:0] part_sum;
  logic [ UPPER_W:0] upper_sum[2];
  logic [   LOW_W:0] low_q;
  logic [HIGH_W-1:0] a_high_q;
  logic [HIGH_W-1:0] b_high_q;

  // Add the upper half of the low part for both carries into it and pick one with the lower
  // half. Synthesis otherwise builds the low part as one ripple chain that misses the clock.
  assign part_sum = {1'b0, a[PART_W-1:0]} + {1'b0, b[PART_W-1:0]} + (PART_W + 1)'(carry_in);
  assign upper_sum[0] = {1'b0, a[LOW_W-1:PART_W]} + {1'b0, b[LOW_W-1:PART_W]};
  assign upper_sum[1] = {1'b0, a[LOW_W-1:PART_W]} + {1'b0, b[LOW_W-1:PART_W]} + (UPPER_W + 1)'(1);

  // Add the low part and keep its carry
  always_ff @(posedge clk) begin
    low_q    <= {upper_sum[part_sum[PART_W]], part_sum[PART_W-1:0]};
    a_high_q <= a[WIDTH-1:LOW_W];
    b_high_q <= b[WIDTH-1:LOW_W];
  end

  // Add the high part with the registered carry
  always_ff @(posedge clk) begin
    sum <= {a_high_q + b_high_q + HIGH_W'(low_q[LOW_W]), low_q[LOW_W-1:0]};
  end

endmodule
