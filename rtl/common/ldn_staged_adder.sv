// Adder over two stages

module ldn_staged_adder #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned LOW_W = WIDTH / 4
) (
    input logic clk,

    // Low part, added in the first stage
    input logic [LOW_W-1:0] low_a,
    input logic [LOW_W-1:0] low_b,
    input logic             carry_in,

    // High part, given one cycle later
    input logic [WIDTH-LOW_W-1:0] high_a,
    input logic [WIDTH-LOW_W-1:0] high_b,

    output logic [WIDTH-1:0] sum
);

  localparam int unsigned HIGH_W = WIDTH - LOW_W;

  logic [ LOW_W-1:0] low;
  logic              low_carry;
  logic [   LOW_W:0] low_q;
  logic [HIGH_W-1:0] high;
  logic              unused_carry;

  // Add the low part
  ldn_split_adder #(
      .WIDTH(LOW_W)
  ) u_low (
      .a        (low_a),
      .b        (low_b),
      .carry_in (carry_in),
      .sum      (low),
      .carry_out(low_carry)
  );

  always_ff @(posedge clk) begin
    low_q <= {low_carry, low};
  end

  // Add the high part with the low carry
  ldn_split_adder #(
      .WIDTH(HIGH_W)
  ) u_high (
      .a        (high_a),
      .b        (high_b),
      .carry_in (low_q[LOW_W]),
      .sum      (high),
      .carry_out(unused_carry)
  );

  always_ff @(posedge clk) begin
    sum <= {high, low_q[LOW_W-1:0]};
  end

endmodule
