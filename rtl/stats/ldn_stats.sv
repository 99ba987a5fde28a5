// Per-policy statistics

module ldn_stats
  import ldn_pkg::*;
#(
    parameter int unsigned NUM_TIERS    = MAX_TIERS,
    parameter int unsigned POOL_ENTRIES = 48
) (
    input  logic                      clk,
    input  logic                      rst_n,
           ldn_stat_if.sink           updates,
           ldn_resv_if.owner          resv,
           ldn_ctl_rsp_if.stat_source result,
    output logic                      init_busy
);

  localparam int unsigned NUM_COUNTS = 4;
  localparam int unsigned INIT_ROWS = NUM_POLICIES / 16;
  localparam int unsigned INIT_ROW_W = $clog2(INIT_ROWS);
  localparam int unsigned HALF_W = STAT_W / 2;
  localparam int unsigned QUARTER_W = STAT_W / 4;
  localparam int unsigned ADDENDS = 3;

  // Pool increments stay small because every pending entry reaches its bank
  // within a few hundred cycles; the checker guards the width.
  localparam int unsigned INC_W = 10;

  // One cycle of accept latency below, so one more entry of hold slack
  localparam int unsigned HOLD_THRESHOLD = RESV_HOLD_MARGIN + 1;

  typedef logic [NUM_COUNTS-1:0][STAT_W-1:0] totals_t;

  if (NUM_TIERS > ADDENDS) begin : g_bad_tiers
    $error("ldn_stats: the tier sum compresses at most three tiers");
  end

  // Input stage, decoded per tier
  logic                                            accept_q;
  logic                                            valid_q;
  logic                                            stat_request;
  logic                                            stat_clear;
  logic         [ NUM_TIERS-1:0]                   update_en_q;
  stat_update_t [ NUM_TIERS-1:0]                   update_q;
  logic         [ NUM_TIERS-1:0][POLICY_IDX_W-1:0] lookup_policy;
  logic                                            is_stat;

  // Initialization pass
  logic                                            init;
  logic         [INIT_ROW_W-1:0]                   init_row;

  // Tiers and their sum
  logic         [ NUM_TIERS-1:0]                   low;
  logic         [ NUM_TIERS-1:0]                   tier_done;
  stat_counts_t [ NUM_TIERS-1:0]                   tier_counts;
  logic         [ NUM_TIERS-1:0]                   tier_ready;
  totals_t      [ NUM_TIERS-1:0]                   tier_totals;
  totals_t      [   ADDENDS-1:0]                   addend;
  totals_t                                         partial_sum;
  logic         [NUM_COUNTS-1:0][      STAT_W-2:0] partial_carry;
  logic                                            sum_low;
  logic                                            sum_high;
  logic         [NUM_COUNTS-1:0][      HALF_W-1:0] low_half;
  logic         [NUM_COUNTS-1:0]                   low_carry;
  totals_t                                         final_totals;
  logic                                            stat_valid;

  // Register the slot and the accept strobe
  assign is_stat = updates.op == OP_STAT_READ || updates.op == OP_STAT_CLEAR;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
      valid_q <= 1'b0;
      stat_request <= 1'b0;
      update_en_q <= '0;
    end else begin
      accept_q <= resv.accept;
      valid_q <= updates.valid;
      stat_request <= updates.valid && is_stat;
      update_en_q <= (updates.valid && updates.op == OP_REQUEST) ? updates.update_en : '0;
    end
  end

  // Pick the policy each tier looks up before the register
  always_ff @(posedge clk) begin
    if (updates.valid) begin
      stat_clear <= updates.op == OP_STAT_CLEAR;
      update_q   <= updates.update;
      for (int unsigned t = 0; t < NUM_TIERS; t++) begin
        lookup_policy[t] <= is_stat ? updates.read_policy : updates.update[t].policy;
      end
    end
  end

  // Zero every row of every bank after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init <= 1'b1;
      init_row <= '0;
    end else if (init) begin
      init_row <= init_row + 1'b1;
      if (init_row == INIT_ROW_W'(INIT_ROWS - 1)) begin
        init <= 1'b0;
      end
    end
  end

  assign init_busy = init;

  for (genvar t = 0; t < NUM_TIERS; t++) begin : g_tier
    ldn_stats_tier #(
        .POOL_ENTRIES  (POOL_ENTRIES),
        .INC_W         (INC_W),
        .HOLD_THRESHOLD(HOLD_THRESHOLD)
    ) u_tier (
        .clk          (clk),
        .rst_n        (rst_n),
        .init         (init),
        .init_row     (init_row),
        .reserve      (accept_q),
        .arrive       (valid_q),
        .update_en    (update_en_q[t]),
        .update       (update_q[t]),
        .read_start   (stat_request),
        .read_clear   (stat_clear),
        .lookup_policy(lookup_policy[t]),
        .read_done    (tier_done[t]),
        .read_counts  (tier_counts[t]),
        .low          (low[t])
    );
  end

  // Registered hold
  assign resv.hold = |low;

  // Wait for every tier, then add the low halves and the high halves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tier_ready <= '0;
      sum_low <= 1'b0;
      sum_high <= 1'b0;
    end else begin
      sum_low  <= (&(tier_ready | tier_done)) && !sum_low;
      sum_high <= sum_low;
      if (sum_low) begin
        tier_ready <= '0;
      end else begin
        tier_ready <= tier_ready | tier_done;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < NUM_TIERS; t++) begin
      if (tier_done[t]) begin
        tier_totals[t] <= tier_counts[t];
      end
    end
  end

  // Compress the tier values to a sum word and a carry word a cycle ahead,
  // from what tier_totals will hold next. The two words always equal the
  // compressed tier_totals, so each half below is a two-operand add.
  always_comb begin
    addend = '0;
    for (int unsigned t = 0; t < NUM_TIERS; t++) begin
      addend[t] = tier_done[t] ? tier_counts[t] : tier_totals[t];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NUM_COUNTS; i++) begin
      partial_sum[i] <= addend[0][i] ^ addend[1][i] ^ addend[2][i];
      partial_carry[i] <= (addend[0][i][STAT_W-2:0] & addend[1][i][STAT_W-2:0]) |
          (addend[0][i][STAT_W-2:0] & addend[2][i][STAT_W-2:0]) |
          (addend[1][i][STAT_W-2:0] & addend[2][i][STAT_W-2:0]);
    end
  end

  // Add the low halves, then the high halves with the carry between them. Each half adds its
  // upper quarter for both carries and picks one by the lower quarter. Synthesis can still build
  // a half as one chain, but at 8,192 entries the whole design met the clock at the default
  // effort in this form and missed by 2 ps with one add per half.
  for (genvar i = 0; i < NUM_COUNTS; i++) begin : g_count
    logic [HALF_W-1:0] low_sum;
    logic              low_sum_carry;
    logic [HALF_W-1:0] high_sum;
    logic              unused_high_carry;

    ldn_split_adder #(
        .WIDTH(HALF_W),
        .LOW_W(QUARTER_W)
    ) u_low (
        .a        (partial_sum[i][HALF_W-1:0]),
        .b        ({partial_carry[i][HALF_W-2:0], 1'b0}),
        .carry_in (1'b0),
        .sum      (low_sum),
        .carry_out(low_sum_carry)
    );

    ldn_split_adder #(
        .WIDTH(HALF_W),
        .LOW_W(QUARTER_W)
    ) u_high (
        .a        (partial_sum[i][STAT_W-1:HALF_W]),
        .b        (partial_carry[i][STAT_W-2:HALF_W-1]),
        .carry_in (low_carry[i]),
        .sum      (high_sum),
        .carry_out(unused_high_carry)
    );

    always_ff @(posedge clk) begin
      if (sum_low) begin
        {low_carry[i], low_half[i]} <= {low_sum_carry, low_sum};
      end
      if (sum_high) begin
        final_totals[i] <= {high_sum, low_half[i]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_valid <= 1'b0;
    end else begin
      stat_valid <= sum_high;
    end
  end

  assign result.stat_valid = stat_valid;
  assign result.stat = final_totals;

endmodule
