// Statistics checker

module ldn_stats_checker #(
    parameter int unsigned NUM_TIERS = 3,
    parameter int unsigned INIT_ROWS = 256,
    parameter int unsigned NUM_COUNTS = 4,
    parameter int unsigned STAT_W = 64
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              accept,
    input logic                                              hold,
    input logic                                              slot_valid,
    input logic                                              request_in,
    input logic                                              stat_request,
    input logic                                              stat_valid,
    input logic                                              init_busy,
    input logic [ NUM_TIERS-1:0]                             tier_done,
    input logic [ NUM_TIERS-1:0]                             tier_ready,
    input logic                                              sum_low,
    input logic [ NUM_TIERS-1:0][NUM_COUNTS-1:0][STAT_W-1:0] tier_totals,
    input logic [NUM_COUNTS-1:0][    STAT_W-1:0]             partial_sum,
    input logic [NUM_COUNTS-1:0][    STAT_W-2:0]             partial_carry
);

  `include "ldn_checks_off.svh"

  localparam int unsigned RESULT_LATENCY = 8;

  int unsigned in_flight;
  int unsigned slots_pending;
  int unsigned init_cycles;
  logic [NUM_COUNTS-1:0][STAT_W-1:0] tier_sum;
  logic [NUM_COUNTS-1:0][STAT_W-1:0] partial_total;

  // Requests not yet answered, and accepted slots not yet seen
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= 0;
      slots_pending <= 0;
      init_cycles <= 0;
    end else begin
      in_flight <= in_flight + 32'(stat_request) - 32'(stat_valid);
      slots_pending <= slots_pending + 32'(accept) - 32'(slot_valid);
      if (init_busy) begin
        init_cycles <= init_cycles + 1;
      end
    end
  end

  a_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {hold, stat_valid, init_busy, tier_done}
  ));

  // Results answer requests, one at a time
  a_result_requested :
  assert property (@(posedge clk) disable iff (checks_off) stat_valid |-> in_flight != 0);
  a_result_latency :
  assert property (@(posedge clk) disable iff (checks_off) request_in |-> ##RESULT_LATENCY stat_valid);
  a_one_request :
  assert property (@(posedge clk) disable iff (checks_off) stat_request |-> in_flight == 0);
  a_tier_once :
  assert property (@(posedge clk) disable iff (checks_off) (tier_done & tier_ready) == '0);

  // Every slot was accepted first, and none arrive during initialization
  a_slot_accepted :
  assert property (@(posedge clk) disable iff (checks_off) slot_valid |-> slots_pending != 0 || accept);
  a_no_slot_in_init :
  assert property (@(posedge clk) disable iff (checks_off) init_busy |-> !accept && !slot_valid);

  // Initialization takes one cycle per row
  a_init_length :
  assert property (@(posedge clk) disable iff (checks_off) $fell(
      init_busy
  ) |-> init_cycles == INIT_ROWS);
  a_init_after_reset :
  assert property (@(posedge clk) !rst_n |=> init_busy);

  c_result :
  cover property (@(posedge clk) disable iff (checks_off) stat_valid);
  c_hold :
  cover property (@(posedge clk) disable iff (checks_off) hold);

  // Sum and carry words add up to the tier values when the sum starts
  always_comb begin
    tier_sum = '0;
    for (int i = 0; i < NUM_COUNTS; i++) begin
      for (int t = 0; t < NUM_TIERS; t++) begin
        tier_sum[i] = tier_sum[i] + tier_totals[t][i];
      end
      partial_total[i] = partial_sum[i] + {partial_carry[i], 1'b0};
    end
  end

  a_partial_words :
  assert property (@(posedge clk) disable iff (checks_off) sum_low |-> partial_total == tier_sum);

endmodule

bind ldn_stats ldn_stats_checker #(
    .NUM_TIERS(NUM_TIERS),
    .INIT_ROWS(INIT_ROWS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .accept(resv.accept),
    .hold(resv.hold),
    .slot_valid(updates.valid),
    .request_in  (updates.valid && (updates.op == ldn_pkg::OP_STAT_READ ||
                                    updates.op == ldn_pkg::OP_STAT_CLEAR)),
    .stat_request(stat_request),
    .stat_valid(result.stat_valid),
    .init_busy(init_busy),
    .tier_done(tier_done),
    .tier_ready(tier_ready),
    .sum_low(sum_low),
    .tier_totals(tier_totals),
    .partial_sum(partial_sum),
    .partial_carry(partial_carry)
);
