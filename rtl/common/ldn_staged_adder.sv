// Adder over two stages

module ldn_staged_adder #(
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned LOW_W  = WIDTH / 4,
    parameter int unsigned BLOCKS = 4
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
  localparam int unsigned BLOCK_W = HIGH_W / BLOCKS;

  logic [ LOW_W-1:0] low;
  logic              low_carry;
  logic [   LOW_W:0] low_q;
  logic [  BLOCKS:0] carry;
  logic [HIGH_W-1:0] high;
  logic              unused_carry;

  // Sum and carry out of every block of the high part for both carries in. They are kept, because
  // synthesis otherwise joins the blocks into one ripple chain that just meets the clock in its
  // own estimate and misses it in the whole-design layout.
  (* keep *)logic [ BLOCK_W:0] block_sum    [BLOCKS][2];

  if (HIGH_W % BLOCKS != 0) begin : g_bad_blocks
    $error("ldn_staged_adder: the high part must split into equal blocks");
  end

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

  // Add each block of the high part for both carries in, pass the low carry up through the
  // block carries, and pick each block's sum by its carry in
  assign carry[0] = low_q[LOW_W];

  for (genvar i = 0; i < BLOCKS; i++) begin : g_block
    for (genvar c = 0; c < 2; c++) begin : g_carry
      assign block_sum[i][c] = {1'b0, high_a[i*BLOCK_W+:BLOCK_W]}
          + {1'b0, high_b[i*BLOCK_W+:BLOCK_W]} + (BLOCK_W + 1)'(c);
    end

    assign carry[i+1] = block_sum[i][0][BLOCK_W] || (block_sum[i][1][BLOCK_W] && carry[i]);
    assign high[i*BLOCK_W+:BLOCK_W] = block_sum[i][carry[i]][BLOCK_W-1:0];
  end

  assign unused_carry = carry[BLOCKS];

  always_ff @(posedge clk) begin
    sum <= {high, low_q[LOW_W-1:0]};
  end

endmodule
