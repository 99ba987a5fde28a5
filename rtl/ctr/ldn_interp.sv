// Weight and headroom of one tier

module ldn_interp
  import ldn_pkg::*;
#(
    parameter int unsigned TIER = 0
) (
    input logic            clk,
    input logic            rst_n,
          ldn_fe_if.sink   fe,
          ldn_hz_if.interp hz,
          ldn_ip_if.interp ip
);

  localparam int unsigned PEND = 4;
  localparam int unsigned HEAD_W = 28;
  localparam int unsigned ACC_W = HEAD_W + FRAC_W;
  localparam int unsigned Q_SHIFT = WINDOW_W - 1;
  localparam int unsigned HALF = 16;
  localparam int unsigned BYTE = 8;
  localparam int unsigned PROD_W = HALF + BYTE;
  localparam int unsigned WEIGHT_W = FRAC_W + 2;
  localparam int unsigned WIDE_W = BYTE + 1 + WEIGHT_W;
  localparam int unsigned BASE_BYTES = COUNT_W / BYTE;
  localparam int unsigned COST_BYTES = COST_W / BYTE;
  localparam int unsigned TOP_W = WINDOW_W - 2 * HALF;
  localparam int unsigned SUM_W = 2 * HALF + 1;
  localparam int unsigned FULL_W = Q_SHIFT + FRAC_W;
  localparam int unsigned PREV_SUM_W = COUNT_W + 3;
  localparam int unsigned LEFT_W = COUNT_W + 3;
  localparam int unsigned TERM_W = COST_W + FRAC_W + 2;
  localparam int unsigned COST_STAGES = 2 * PEND + 1;
  localparam int unsigned LIMIT_BYTES = COUNT_W / BYTE;
  localparam int unsigned RATE_BYTES = DRAIN_RATE_W / BYTE;
  localparam int unsigned RATE_ROW_W = HALF + RATE_BYTES * BYTE;
  localparam int unsigned RATE_FULL_W = WINDOW_W + DRAIN_RATE_W;
  localparam int unsigned CHECK_W = WINDOW_W + 2;
  localparam int unsigned BKT_INT_CMP_W = BKT_CMP_W - BKT_FRAC_W;
  localparam int unsigned WINDOW_STAGES = 4;
  localparam int unsigned BUCKET_STAGES = 6;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic [PREV_SUM_W-1:0] prev_sum_t;
  typedef logic signed [WEIGHT_W-1:0] weight_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic [CHECK_W-1:0] check_t;
  typedef logic signed [BKT_INT_CMP_W-1:0] bkt_int_t;
  typedef logic signed [BKT_CMP_W-1:0] bkt_cmp_t;

  localparam weight_t WHOLE = weight_t'({1'b1, FRAC_W'(0)});

  // Products of elapsed and the reciprocal
  logic        [      WINDOW_W-1:0]             scaled_q;
  logic        [       RECIP_W-1:0]             recip_q;
  logic        [        PROD_W-1:0]             prod_q             [            3] [           4];
  logic        [        2*HALF-1:0]             part00;
  logic        [        2*HALF-1:0]             part01;
  logic        [        2*HALF-1:0]             part10;
  logic        [        2*HALF-1:0]             part11;
  logic        [    HALF+TOP_W-1:0]             part20;
  logic        [    HALF+TOP_W-1:0]             part21;
  logic        [        2*HALF-1:0]             sum0_q;
  logic        [         SUM_W-1:0]             sum16_q;
  logic        [         SUM_W-1:0]             sum32_q;
  logic        [    HALF+TOP_W-1:0]             sum48_q;
  logic        [        FRAC_W-1:0]             frac;
  logic        [       Q_SHIFT-1:0]             frac_low;
  logic        [        FRAC_W-1:0]             frac_early_q;
  logic        [        FRAC_W-1:0]             frac_q;
  weight_t                                      early_minus_weight;
  weight_t                                      minus_weight;

  // Limit less cost, carried to the products
  logic        [       COUNT_W-1:0]             limit_q;
  logic signed [        LEFT_W-1:0]             left_q             [            5];
  logic        [        COST_W-1:0]             cost_q             [  COST_STAGES];

  // Products of prev and of each pending cost with minus the weight
  logic        [          PEND-1:0]             pend_q;
  logic signed [        LEFT_W-1:0]             left_max_q;
  wide_t                                        base_prod_q        [   BASE_BYTES];
  logic        [COUNT_W+FRAC_W-1:0]             max_frac_q;
  logic        [          PEND-1:1][COST_W-1:0] ahead_cost_q;
  wide_t                                        cost_prod_q        [       1:PEND] [  COST_BYTES];

  // Sums as increments of the slots ahead become known
  term_t       [            PEND:1]             term;
  term_t       [          PEND-1:1]             term_q;
  term_t                                        term4_q;
  prev_sum_t                                    prev_base_q;
  logic                                         fold4;
  logic                                         fold3;
  logic                                         fold2;
  acc_t                                         acc_base;
  acc_t                                         acc_q;
  term_t                                        term2_q;
  term_t                                        term1_q;
  logic signed [        HEAD_W-1:0]             head_max_q;
  prev_sum_t                                    prev_sum_q;
  logic        [        COST_W-1:0]             cost2_q;
  logic        [        COST_W-1:0]             cost1_q;
  logic                                         pend2_q;

  logic signed [        HEAD_W-1:0]             head_cand          [            4];
  logic        [       COUNT_W-1:0]             prev_cand          [            4];
  logic signed [        HEAD_W-1:0]             head_a_q;
  logic signed [        HEAD_W-1:0]             head_b_q;
  logic        [       COUNT_W-1:0]             prev_a_q;
  logic        [       COUNT_W-1:0]             prev_b_q;

  // Drain candidate Dc from the products of elapsed and the drain rate
  logic        [  DRAIN_RATE_W-1:0]             rate_q;
  logic        [          HALF-1:0]             scaled_part        [            3];
  logic        [          BYTE-1:0]             rate_part          [ RATE_BYTES+1];
  logic        [        PROD_W-1:0]             rate_prod_q        [            3] [RATE_BYTES+1];
  logic        [    RATE_ROW_W-1:0]             rate_row           [            4];
  logic        [    RATE_ROW_W-1:0]             rate_row_q         [            4];
  logic        [  DRAIN_RATE_W-1:0]             cand;
  logic        [      WINDOW_W-1:0]             cand_low;
  logic        [  DRAIN_RATE_W-1:0]             cand_q;
  logic        [  DRAIN_RATE_W-1:0]             cand_dly_q;
  logic        [  DRAIN_RATE_W-1:0]             drain_cand_q;

  // Elapsed x limit x 2^G less W, modulo 2^44
  logic        [      WINDOW_W-1:0]             elapsed_q;
  logic        [      WINDOW_W-1:0]             window_dly_q       [WINDOW_STAGES];
  logic        [          HALF-1:0]             elapsed_part       [            3];
  logic        [        PROD_W-1:0]             exact_prod_q       [            2] [ LIMIT_BYTES];
  logic        [        PROD_W-1:0]             exact_top_q        [            2];
  check_t                                       exact_row          [            3];
  check_t                                       exact_row_q        [            3];
  check_t                                       exact;
  check_t                                       exact_q;
  check_t                                       target_q           [            2];

  // Dc x W modulo 2^44, and the pick between Dc and Dc + 1
  logic        [          HALF-1:0]             window_part        [            3];
  logic        [          BYTE-1:0]             cand_part          [ RATE_BYTES+1];
  logic        [        PROD_W-1:0]             check_prod_q       [            2] [  RATE_BYTES];
  logic        [        PROD_W-1:0]             check_top_q        [            3];
  check_t                                       check_row          [            3];
  check_t                                       check_row_q        [            3];
  check_t                                       difference;
  logic        [         BKT_W-1:0]             drain_base_q;
  logic                                         drain_pick;
  logic                                         drain_round;
  logic                                         drain_step_q;
  logic                                         drain_carry_q;
  logic        [    BKT_FRAC_W-1:0]             drain_frac;
  logic        [     BKT_INT_W-1:0]             drain_int;

  // Bucket constants carried to the last stage
  logic        [       COUNT_W-1:0]             limit_dly_q        [BUCKET_STAGES];
  logic        [       COUNT_W-1:0]             burst_dly_q        [BUCKET_STAGES];
  logic        [ BUCKET_STAGES-1:0]             gcra_dly_q;
  logic        [ BUCKET_STAGES-1:0]             own_label_dly_q;
  bkt_int_t                                     slack_q            [            2];
  logic        [       COUNT_W-1:0]             offset_q           [            2];
  logic        [       COUNT_W-1:0]             restart_cost_q;
  logic        [       COUNT_W-1:0]             burst_q;
  logic                                         cost_fits_q;

  // Bucket outputs
  bkt_cmp_t    [               1:0]             bkt_bound_q;
  bkt_cmp_t    [               1:0]             bkt_drain_q;
  logic        [         BKT_W-1:0]             bkt_restart_q;
  logic        [         BKT_W-1:0]             bkt_full_q;
  logic        [         BKT_W-1:0]             bkt_floor_q;
  logic                                         bkt_cost_fits_q;

  logic                                         unused;

  // Normalise elapsed so that the product keeps 32 fraction bits
  always_ff @(posedge clk) begin
    scaled_q <= fe.tier[TIER].elapsed << fe.tier[TIER].pol.norm_shift;
    recip_q  <= fe.tier[TIER].pol.recip;
  end

  // Split the 42 x 32 product into 16 x 8 partial products
  always_ff @(posedge clk) begin
    for (int j = 0; j < 4; j++) begin
      for (int i = 0; i < 2; i++) begin
        prod_q[i][j] <= PROD_W'(scaled_q[i*HALF+:HALF]) * PROD_W'(recip_q[j*BYTE+:BYTE]);
      end
      prod_q[2][j] <= PROD_W'(scaled_q[WINDOW_W-1:2*HALF]) * PROD_W'(recip_q[j*BYTE+:BYTE]);
    end
  end

  // Join byte pairs into 16 x 16 products
  assign part00 = (2 * HALF)'(prod_q[0][0]) + ((2 * HALF)'(prod_q[0][1]) << BYTE);
  assign part01 = (2 * HALF)'(prod_q[0][2]) + ((2 * HALF)'(prod_q[0][3]) << BYTE);
  assign part10 = (2 * HALF)'(prod_q[1][0]) + ((2 * HALF)'(prod_q[1][1]) << BYTE);
  assign part11 = (2 * HALF)'(prod_q[1][2]) + ((2 * HALF)'(prod_q[1][3]) << BYTE);
  assign part20 = (HALF + TOP_W)'(prod_q[2][0]) + ((HALF + TOP_W)'(prod_q[2][1]) << BYTE);
  assign part21 = (HALF + TOP_W)'(prod_q[2][2]) + ((HALF + TOP_W)'(prod_q[2][3]) << BYTE);

  // Add partial products of equal weight
  always_ff @(posedge clk) begin
    sum0_q  <= part00;
    sum16_q <= SUM_W'(part01) + SUM_W'(part10);
    sum32_q <= SUM_W'(part11) + SUM_W'(part20);
    sum48_q <= part21;
  end

  // Add the four sums and keep the fraction
  assign {frac, frac_low} = FULL_W'(sum0_q) + (FULL_W'(sum16_q) << HALF) +
      (FULL_W'(sum32_q) << (2 * HALF)) + (FULL_W'(sum48_q) << (3 * HALF));

  always_ff @(posedge clk) begin
    frac_early_q <= frac;
    frac_q <= frac_early_q;
  end

  // Carry limit less cost and the costs of the slots ahead
  always_ff @(posedge clk) begin
    limit_q   <= fe.tier[TIER].pol.cfg.limit;
    left_q[0] <= LEFT_W'(limit_q) - LEFT_W'(cost_q[0]);
    for (int i = 1; i < 5; i++) begin
      left_q[i] <= left_q[i-1];
    end
    cost_q[0] <= fe.slot.cost;
    for (int i = 1; i < COST_STAGES; i++) begin
      cost_q[i] <= cost_q[i-1];
    end
  end

  // Negate the weight
  assign early_minus_weight = weight_t'(frac_early_q) - WHOLE;
  assign minus_weight = weight_t'(frac_q) - WHOLE;

  // Multiply prev by minus the weight, a byte at a time. This takes prev off the
  // headroom inside the products and leaves fewer operands for the sum.
  always_ff @(posedge clk) begin
    pend_q <= hz.prev_pend;
    left_max_q <= left_q[3] - LEFT_W'(COUNT_MAX);
    for (int b = 0; b < BASE_BYTES; b++) begin
      base_prod_q[b] <= $signed({1'b0, hz.prev_base[b*BYTE+:BYTE]}) * minus_weight;
    end
    max_frac_q <= {frac_q, COUNT_W'(0)} - (COUNT_W + FRAC_W)'(frac_q);
    for (int k = 1; k < PEND; k++) begin
      ahead_cost_q[k] <= cost_q[PEND+k];
    end
  end

  // Multiply the pending costs a stage ahead of prev
  always_ff @(posedge clk) begin
    for (int k = 1; k <= PEND; k++) begin
      for (int b = 0; b < COST_BYTES; b++) begin
        cost_prod_q[k][b] <= $signed({1'b0, cost_q[PEND-1+k][b*BYTE+:BYTE]}) * early_minus_weight;
      end
    end
  end

  // Join the byte products of each pending cost
  always_comb begin
    for (int k = 1; k <= PEND; k++) begin
      term[k] = TERM_W'(cost_prod_q[k][0]) + (TERM_W'(cost_prod_q[k][1]) <<< BYTE);
    end
  end

  // Apply the slot four ahead here, since its increment is known a stage early. The
  // registered mask keeps the select off the accumulate.
  assign fold4 = hz.prev_pend[PEND-1] && ip.done_inc;

  always_ff @(posedge clk) begin
    term_q <= term[PEND-1:1];
    term4_q <= fold4 ? term[PEND] : '0;
    prev_base_q <= PREV_SUM_W'(hz.prev_base) + (fold4 ? PREV_SUM_W'(cost_q[2*PEND]) : '0);
  end

  // Sum limit less cost with the products
  always_comb begin
    acc_base = (ACC_W'(left_q[4]) <<< FRAC_W) + ACC_W'(term4_q);
    for (int b = 0; b < BASE_BYTES; b++) begin
      acc_base += ACC_W'(base_prod_q[b]) <<< (b * BYTE);
    end
  end

  // Select the slot three ahead late, because its increment arrives with the stage
  assign fold3 = pend_q[2] && ip.done_inc;

  always_ff @(posedge clk) begin
    acc_q <= fold3 ? acc_base + ACC_W'(term_q[3]) : acc_base;
    prev_sum_q <= fold3 ? prev_base_q + PREV_SUM_W'(ahead_cost_q[3]) : prev_base_q;
    term2_q <= term_q[2];
    term1_q <= term_q[1];
    head_max_q <= HEAD_W'(left_max_q) + HEAD_W'(max_frac_q[COUNT_W+FRAC_W-1:FRAC_W]);
    cost2_q <= ahead_cost_q[2];
    cost1_q <= ahead_cost_q[1];
    pend2_q <= pend_q[1];
  end

  // Round once for each candidate, with and without the slots two and one ahead
  always_comb begin
    acc_t      acc_sum [4];
    prev_sum_t prev_sum[4];
    for (int i = 0; i < 4; i++) begin
      acc_sum[i] = acc_q + (i[0] ? ACC_W'(term2_q) : '0) + (i[1] ? ACC_W'(term1_q) : '0);
      prev_sum[i] = prev_sum_q + (i[0] ? PREV_SUM_W'(cost2_q) : '0) +
          (i[1] ? PREV_SUM_W'(cost1_q) : '0);
      if (prev_sum[i] > PREV_SUM_W'(COUNT_MAX)) begin
        head_cand[i] = head_max_q;
        prev_cand[i] = COUNT_MAX;
      end else begin
        head_cand[i] = acc_sum[i][ACC_W-1:FRAC_W];
        prev_cand[i] = prev_sum[i][COUNT_W-1:0];
      end
    end
  end

  // Select the slot two ahead late as well
  assign fold2 = pend2_q && ip.done_inc;

  always_ff @(posedge clk) begin
    head_a_q <= fold2 ? head_cand[1] : head_cand[0];
    prev_a_q <= fold2 ? prev_cand[1] : prev_cand[0];
    head_b_q <= fold2 ? head_cand[3] : head_cand[2];
    prev_b_q <= fold2 ? prev_cand[3] : prev_cand[2];
  end

  assign ip.head_a = head_a_q;
  assign ip.head_b = head_b_q;
  assign ip.prev_a = prev_a_q;
  assign ip.prev_b = prev_b_q;

  // Take the drain rate and the operands of the exact check
  always_ff @(posedge clk) begin
    rate_q <= fe.tier[TIER].pol.drain_rate;
    elapsed_q <= fe.tier[TIER].elapsed;
    window_dly_q[0] <= fe.tier[TIER].pol.cfg.window;
    for (int i = 1; i < WINDOW_STAGES; i++) begin
      window_dly_q[i] <= window_dly_q[i-1];
    end
  end

  // Carry limit, burst, type and label bit of the slot
  always_ff @(posedge clk) begin
    limit_dly_q[0] <= fe.tier[TIER].pol.cfg.limit;
    burst_dly_q[0] <= fe.tier[TIER].pol.cfg.burst;
    gcra_dly_q[0] <= fe.tier[TIER].pol.cfg.ptype == PTYPE_GCRA;
    own_label_dly_q[0] <= fe.tier[TIER].label[0];
    for (int i = 1; i < BUCKET_STAGES; i++) begin
      limit_dly_q[i] <= limit_dly_q[i-1];
      burst_dly_q[i] <= burst_dly_q[i-1];
      gcra_dly_q[i] <= gcra_dly_q[i-1];
      own_label_dly_q[i] <= own_label_dly_q[i-1];
    end
  end

  // Split (elapsed << s) x rate into 16 x 8 partial products, the top three bits of the
  // rate as a fifth byte
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      scaled_part[i] = scaled_q[i*HALF+:HALF];
    end
    scaled_part[2] = HALF'(scaled_q[WINDOW_W-1:2*HALF]);
    for (int j = 0; j < RATE_BYTES; j++) begin
      rate_part[j] = rate_q[j*BYTE+:BYTE];
    end
    rate_part[RATE_BYTES] = BYTE'(rate_q[DRAIN_RATE_W-1:RATE_BYTES*BYTE]);
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j <= RATE_BYTES; j++) begin
        rate_prod_q[i][j] <= PROD_W'(scaled_part[i]) * PROD_W'(rate_part[j]);
      end
    end
  end

  // Add the byte products of each row, and those of the top bits as a fourth row
  always_comb begin
    for (int i = 0; i < 3; i++) begin
      rate_row[i] = '0;
      for (int j = 0; j < RATE_BYTES; j++) begin
        rate_row[i] += RATE_ROW_W'(rate_prod_q[i][j]) << (j * BYTE);
      end
    end
    rate_row[3] = '0;
    for (int i = 0; i < 3; i++) begin
      rate_row[3] += RATE_ROW_W'(rate_prod_q[i][RATE_BYTES]) << (i * HALF);
    end
  end

  always_ff @(posedge clk) begin
    rate_row_q <= rate_row;
  end

  // Sum the rows and keep the bits above 2^42 as Dc
  assign {cand, cand_low} = RATE_FULL_W'(rate_row_q[0]) + (RATE_FULL_W'(rate_row_q[1]) << HALF) +
      (RATE_FULL_W'(rate_row_q[2]) << (2 * HALF)) + (RATE_FULL_W'(rate_row_q[3]) << (2 * HALF));

  always_ff @(posedge clk) begin
    cand_q <= cand;
    cand_dly_q <= cand_q;
    drain_cand_q <= cand_dly_q;
  end

  // Split elapsed x limit into 16 x 8 partial products, leaving out those above 2^44
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      elapsed_part[i] = elapsed_q[i*HALF+:HALF];
    end
    elapsed_part[2] = HALF'(elapsed_q[WINDOW_W-1:2*HALF]);
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < LIMIT_BYTES; j++) begin
        exact_prod_q[i][j] <= PROD_W'(elapsed_part[i]) * PROD_W'(limit_dly_q[0][j*BYTE+:BYTE]);
      end
    end
    for (int j = 0; j < 2; j++) begin
      exact_top_q[j] <= PROD_W'(elapsed_part[2]) * PROD_W'(limit_dly_q[0][j*BYTE+:BYTE]);
    end
  end

  // Add the rows, place the product on the grid of the type and take W off it
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      exact_row[i] = '0;
      for (int j = 0; j < LIMIT_BYTES; j++) begin
        exact_row[i] += check_t'(exact_prod_q[i][j]) << (j * BYTE);
      end
    end
    exact_row[2] = check_t'(exact_top_q[0]) + (check_t'(exact_top_q[1]) << BYTE);
  end

  assign exact = exact_row_q[0] + (exact_row_q[1] << HALF) + (exact_row_q[2] << (2 * HALF));

  always_ff @(posedge clk) begin
    exact_row_q <= exact_row;
    exact_q <= gcra_dly_q[2] ? exact << BKT_FRAC_W : exact;
    target_q[0] <= exact_q - check_t'(window_dly_q[3]);
    target_q[1] <= target_q[0];
  end

  // Split Dc x W into 16 x 8 partial products, leaving out those above 2^44
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      window_part[i] = window_dly_q[WINDOW_STAGES-1][i*HALF+:HALF];
    end
    window_part[2] = HALF'(window_dly_q[WINDOW_STAGES-1][WINDOW_W-1:2*HALF]);
    for (int j = 0; j < RATE_BYTES; j++) begin
      cand_part[j] = cand_q[j*BYTE+:BYTE];
    end
    cand_part[RATE_BYTES] = BYTE'(cand_q[DRAIN_RATE_W-1:RATE_BYTES*BYTE]);
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < RATE_BYTES; j++) begin
        check_prod_q[i][j] <= PROD_W'(window_part[i]) * PROD_W'(cand_part[j]);
      end
    end
    check_top_q[0] <= PROD_W'(window_part[0]) * PROD_W'(cand_part[RATE_BYTES]);
    check_top_q[1] <= PROD_W'(window_part[2]) * PROD_W'(cand_part[0]);
    check_top_q[2] <= PROD_W'(window_part[2]) * PROD_W'(cand_part[1]);
  end

  // Add the rows of Dc x W
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      check_row[i] = '0;
      for (int j = 0; j < RATE_BYTES; j++) begin
        check_row[i] += check_t'(check_prod_q[i][j]) << (j * BYTE);
      end
    end
    check_row[2] = check_t'(check_top_q[0]) + check_t'(check_top_q[1]) +
        (check_t'(check_top_q[2]) << BYTE);
  end

  always_ff @(posedge clk) begin
    check_row_q <= check_row;
  end

  // Pick Dc + 1 when e x limit x 2^G - (Dc + 1) x W is not negative. That difference lies
  // in [-W, W), so its sign is bit 43 of the sum modulo 2^44.
  assign difference = target_q[1] - check_row_q[0] - (check_row_q[1] << HALF) -
      (check_row_q[2] << (2 * HALF));

  assign drain_pick = !difference[CHECK_W-1];

  // Place Dc on the grid of the type, and split the pick into a step of the fraction bits
  // (GCRA) and a carry into the whole calls. The adds of the next stage then take the carry
  // straight from its register.
  assign drain_round = !gcra_dly_q[BUCKET_STAGES-1] || &drain_cand_q[BKT_FRAC_W-1:0];

  always_ff @(posedge clk) begin
    drain_base_q  <= gcra_dly_q[BUCKET_STAGES-1] ? drain_cand_q : drain_cand_q << BKT_FRAC_W;
    drain_step_q  <= drain_pick && gcra_dly_q[BUCKET_STAGES-1];
    drain_carry_q <= drain_pick && drain_round;
  end

  // Form burst less cost and the previous-window offset, placed by label bit
  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (b[0] == own_label_dly_q[5]) begin
        slack_q[b]  <= bkt_int_t'(burst_dly_q[5]) - bkt_int_t'(cost_q[5]);
        offset_q[b] <= '0;
      end else begin
        slack_q[b] <= bkt_int_t'(burst_dly_q[5]) - bkt_int_t'(cost_q[5]) +
            bkt_int_t'(limit_dly_q[5]);
        offset_q[b] <= limit_dly_q[5];
      end
    end
    restart_cost_q <= COUNT_W'(cost_q[5]) < burst_dly_q[5] ? COUNT_W'(cost_q[5]) : burst_dly_q[5];
    burst_q <= burst_dly_q[5];
    cost_fits_q <= COUNT_W'(cost_q[5]) <= burst_dly_q[5];
  end

  // Add the pick to Dc, at bit 0 for GCRA and at bit 10 for a token bucket
  assign drain_frac = drain_base_q[BKT_FRAC_W-1:0] + BKT_FRAC_W'(drain_step_q);
  assign drain_int  = drain_base_q[BKT_W-1:BKT_FRAC_W];

  // Add the drain to the integer constants
  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      bkt_bound_q[b] <= {
        bkt_int_t'(drain_int) + slack_q[b] + bkt_int_t'(drain_carry_q), drain_frac
      };
      bkt_drain_q[b] <= {
        bkt_int_t'(drain_int) + bkt_int_t'(offset_q[b]) + bkt_int_t'(drain_carry_q), drain_frac
      };
    end
    bkt_restart_q <= {
      drain_int + BKT_INT_W'(restart_cost_q) + BKT_INT_W'(drain_carry_q), drain_frac
    };
    bkt_full_q <= {drain_int + BKT_INT_W'(burst_q) + BKT_INT_W'(drain_carry_q), drain_frac};
    bkt_floor_q <= {drain_int + BKT_INT_W'(drain_carry_q), drain_frac};
    bkt_cost_fits_q <= cost_fits_q;
  end

  // The cap and the bound are the same value with one drain
  assign ip.bkt_bound = bkt_bound_q;
  assign ip.bkt_drain = bkt_drain_q;
  assign ip.bkt_cap = bkt_bound_q;
  assign ip.bkt_restart = bkt_restart_q;
  assign ip.bkt_full = bkt_full_q;
  assign ip.bkt_floor = bkt_floor_q;
  assign ip.bkt_cost_fits = bkt_cost_fits_q;

  assign unused = ^{
    rst_n,
    pend_q[0],
    pend_q[3],
    max_frac_q[FRAC_W-1:0],
    frac_low,
    cand_low,
    difference[CHECK_W-2:0]
  };

endmodule
