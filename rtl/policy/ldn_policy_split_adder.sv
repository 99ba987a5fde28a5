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

  logic [LOW_W:0] low_q;
  logic [HIGH_W-1:0] a_high_q;
  logic [HIGH_W-1:0] b_high_q;

  // Add the low part and keep its carry
  always_ff @(posedge clk) begin
    low_q    <= {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]} + (LOW_W + 1)'(carry_in);
    a_high_q <= a[WIDTH-1:LOW_W];
    b_high_q <= b[WIDTH-1:LOW_W];
  end

  // Add the high part with the registered carry
  always_ff @(posedge clk) begin
    sum <= {a_high_q + b_high_q + HIGH_W'(low_q[LOW_W]), low_q[LOW_W-1:0]};
  end

endmodule
