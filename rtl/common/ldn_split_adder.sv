// Carry-select adder

module ldn_split_adder #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned LOW_W = WIDTH / 2
) (
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    input  logic             carry_in,
    output logic [WIDTH-1:0] sum,
    output logic             carry_out
);

  localparam int unsigned HIGH_W = WIDTH - LOW_W;

  (* keep *)logic [ LOW_W:0] low;
  (* keep *)logic [HIGH_W:0] high[2];

  // Add the upper part for both carries and pick one by the carry of the lower part. The parts
  // are kept, because without them synthesis can build the whole add as one ripple chain that
  // misses the clock once the inputs have a real driver.
  assign low = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]} + (LOW_W + 1)'(carry_in);
  assign high[0] = {1'b0, a[WIDTH-1:LOW_W]} + {1'b0, b[WIDTH-1:LOW_W]};
  assign high[1] = {1'b0, a[WIDTH-1:LOW_W]} + {1'b0, b[WIDTH-1:LOW_W]} + (HIGH_W + 1)'(1);

  assign {carry_out, sum} = {high[low[LOW_W]], low[LOW_W-1:0]};

endmodule
