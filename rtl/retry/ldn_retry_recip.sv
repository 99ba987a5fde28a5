// Pipelined divisor reciprocal

module ldn_retry_recip
  import ldn_pkg::*;
  import ldn_retry_pkg::*;
#(
    parameter int unsigned LATENCY = 9
) (
    input  logic                                 clk,
    input  logic [             1:0][COUNT_W-1:0] divisor,
    input  logic                                 pick,
    output logic [RECIPROCAL_W-1:0]              reciprocal,
    output logic [     ZEROS_W-1:0]              zeros
);

  localparam int unsigned STAGES = 9;
  localparam int unsigned AT_PICK = 3;
  localparam int unsigned INDEX_W = 8;
  localparam int unsigned INDEX_LSB = COUNT_W - 1 - INDEX_W;
  localparam int unsigned HALF_W = COUNT_W / 2;

  // First step. The seed times 2^33 is near one, so 2^33 - divisor x seed is held in 26
  // signed bits, which is exact over every divisor.
  localparam int unsigned Y0_W = 10;
  localparam int unsigned Y0_PART_W = HALF_W + Y0_W;
  localparam int unsigned Y0_ONE = 33;
  localparam int unsigned ERROR0_W = 26;
  localparam int unsigned STEP0_W = Y0_ONE + Y0_W + 1;
  localparam int unsigned STEP0_SHIFT = 23;

  // Second step. y1 times 2^43 is near one, and 2^43 - divisor x y1 lies in [0, 2^27).
  localparam int unsigned Y1_W = 20;
  localparam int unsigned Y1_HALF_W = Y1_W / 2;
  localparam int unsigned Y1_PART_W = HALF_W + Y1_HALF_W;
  localparam int unsigned Y1_ONE = 43;
  localparam int unsigned ERROR1_W = 27;
  localparam int unsigned ERROR1_PARTS = 3;
  localparam int unsigned ERROR1_PART_W = ERROR1_W / ERROR1_PARTS;
  localparam int unsigned FIX_PART_W = Y1_HALF_W + ERROR1_PART_W;
  localparam int unsigned STEP1_SHIFT = 29;
  localparam int unsigned STEP1_W = Y1_ONE + Y1_W;
  localparam int unsigned AT_Y1 = AT_PICK + 2;

  if (LATENCY != STAGES) begin : g_latency
    $error("ldn_retry_recip: LATENCY must equal the %0d pipeline stages", STAGES);
  end

  // Check that the halves and parts cover their operands
  if (2 * HALF_W != COUNT_W || ERROR1_PARTS * ERROR1_PART_W != ERROR1_W) begin : g_parts
    $error("ldn_retry_recip: the halves of the divisor or the parts of the error do not fit");
  end

  // Both divisors up to the pick
  logic        [             1:0][ZEROS_W-1:0] lead;
  logic        [             1:0][ZEROS_W-1:0] lead_q;
  logic        [             1:0][ZEROS_W-1:0] seed_lead_q;
  logic        [             1:0][COUNT_W-1:0] normalized_q;
  logic        [             1:0][COUNT_W-1:0] seed_normalized_q;
  logic        [             1:0][   Y0_W-1:0] seed;
  logic        [             1:0][   Y0_W-1:0] seeds_q;
  logic        [   Y0_PART_W-1:0]              seed_parts        [                2] [2];

  // The picked divisor
  logic        [     ZEROS_W-1:0]              zeros_q           [   AT_PICK:STAGES];
  logic        [     COUNT_W-1:0]              picked_q          [    AT_PICK:AT_Y1];
  logic        [        Y0_W-1:0]              seed_q            [AT_PICK:AT_PICK+1];
  logic        [   Y0_PART_W-1:0]              seed_part_q       [                2];
  logic signed [    ERROR0_W-1:0]              error0_q;
  logic        [        Y1_W-1:0]              y1_q              [    AT_Y1:AT_Y1+3];
  logic        [   Y1_PART_W-1:0]              y1_part_q         [                2] [2];
  logic        [    ERROR1_W-1:0]              error1_q;
  logic        [  FIX_PART_W-1:0]              fix_part_q        [     ERROR1_PARTS] [2];
  logic        [RECIPROCAL_W-1:0]              reciprocal_q;

  logic        [        Y0_ONE:0]              seed_product;
  logic signed [     STEP0_W-1:0]              step0;
  logic        [        Y1_ONE:0]              y1_product;
  logic        [     STEP1_W-1:0]              step1;

  // Count leading zeros of both divisors
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      lead[k] = ZEROS_W'(COUNT_W - 1);
      for (int i = 0; i < COUNT_W; i++) begin
        if (divisor[k][i]) lead[k] = ZEROS_W'(COUNT_W - 1 - i);
      end
    end
  end

  // Normalize both divisors
  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      lead_q[k] <= lead[k];
      normalized_q[k] <= divisor[k] << lead[k];
    end
  end

  // Look up both seeds
  for (genvar k = 0; k < 2; k++) begin : g_seed
    ldn_retry_seed_table u_table (
        .index(normalized_q[k][INDEX_LSB+:INDEX_W]),
        .seed (seed[k])
    );
  end

  always_ff @(posedge clk) begin
    seeds_q <= seed;
    seed_lead_q <= lead_q;
    seed_normalized_q <= normalized_q;
  end

  // Multiply both divisors by their seeds in halves, then keep the picked one. The pick
  // comes last because the headroom's sign reaches it with a wide fanout.
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < 2; i++) begin
        seed_parts[k][i] = Y0_PART_W'(seed_normalized_q[k][i*HALF_W+:HALF_W]) *
            Y0_PART_W'(seeds_q[k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      seed_part_q[i] <= seed_parts[pick][i];
    end
  end

  // Take the seed's error
  assign seed_product = (Y0_ONE + 1)'(seed_part_q[0]) + ((Y0_ONE + 1)'(seed_part_q[1]) << HALF_W);

  always_ff @(posedge clk) begin
    error0_q <= ERROR0_W'(((Y0_ONE + 1)'(1) << Y0_ONE) - seed_product);
  end

  // Newton step to 20 fraction bits, as floor((seed x 2^33 + seed x error) / 2^23)
  assign step0 = $signed(
      {1'b0, seed_q[AT_PICK+1], Y0_ONE'(0)}
  ) + $signed(
      {1'b0, seed_q[AT_PICK+1]}
  ) * STEP0_W'(error0_q);

  always_ff @(posedge clk) begin
    y1_q[AT_Y1] <= Y1_W'(step0 >>> STEP0_SHIFT);
    for (int s = AT_Y1 + 1; s <= AT_Y1 + 3; s++) begin
      y1_q[s] <= y1_q[s-1];
    end
  end

  // Multiply the divisor by y1 in four parts
  always_ff @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        y1_part_q[i][j] <= Y1_PART_W'(picked_q[AT_Y1][i*HALF_W+:HALF_W]) *
            Y1_PART_W'(y1_q[AT_Y1][j*Y1_HALF_W+:Y1_HALF_W]);
      end
    end
  end

  // Take the error of y1
  always_comb begin
    y1_product = '0;
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        y1_product += (Y1_ONE + 1)'(y1_part_q[i][j]) << (i * HALF_W + j * Y1_HALF_W);
      end
    end
  end

  always_ff @(posedge clk) begin
    error1_q <= ERROR1_W'(((Y1_ONE + 1)'(1) << Y1_ONE) - y1_product);
  end

  // Multiply y1 by its error in six parts
  always_ff @(posedge clk) begin
    for (int k = 0; k < ERROR1_PARTS; k++) begin
      for (int h = 0; h < 2; h++) begin
        fix_part_q[k][h] <= FIX_PART_W'(y1_q[AT_Y1+2][h*Y1_HALF_W+:Y1_HALF_W]) *
            FIX_PART_W'(error1_q[k*ERROR1_PART_W+:ERROR1_PART_W]);
      end
    end
  end

  // Newton step to 34 fraction bits, as floor((y1 x 2^43 + y1 x error) / 2^29)
  always_comb begin
    step1 = STEP1_W'(y1_q[AT_Y1+3]) << Y1_ONE;
    for (int k = 0; k < ERROR1_PARTS; k++) begin
      for (int h = 0; h < 2; h++) begin
        step1 += STEP1_W'(fix_part_q[k][h]) << (k * ERROR1_PART_W + h * Y1_HALF_W);
      end
    end
  end

  always_ff @(posedge clk) begin
    reciprocal_q <= RECIPROCAL_W'(step1 >> STEP1_SHIFT);
  end

  // Carry the picked divisor, its seed and the leading zeros
  always_ff @(posedge clk) begin
    picked_q[AT_PICK] <= seed_normalized_q[pick];
    seed_q[AT_PICK]   <= seeds_q[pick];
    zeros_q[AT_PICK]  <= seed_lead_q[pick];
    for (int s = AT_PICK + 1; s <= AT_Y1; s++) begin
      picked_q[s] <= picked_q[s-1];
    end
    seed_q[AT_PICK+1] <= seed_q[AT_PICK];
    for (int s = AT_PICK + 1; s <= STAGES; s++) begin
      zeros_q[s] <= zeros_q[s-1];
    end
  end

  assign reciprocal = reciprocal_q;
  assign zeros = zeros_q[STAGES];

endmodule
