// Statistics tier checker

module ldn_stats_tier_checker
  import ldn_pkg::*;
#(
    parameter int unsigned POOL_ENTRIES = 48,
    parameter int unsigned INC_W = 12,
    parameter int unsigned POOL_COUNT_W = 6
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 init,
    input logic                                                 reserve,
    input logic                                                 arrive,
    input logic                                                 update_en,
    input logic [POLICY_IDX_W-1:0]                              update_policy,
    input logic                                                 read_start,
    input logic                                                 read_wait,
    input logic                                                 read_active,
    input logic [POOL_ENTRIES-1:0]                              entry_valid,
    input logic [POOL_ENTRIES-1:0]                              entry_busy,
    input logic [POOL_ENTRIES-1:0]                              entry_dirty,
    input logic [POOL_ENTRIES-1:0][POLICY_IDX_W-1:0]            entry_policy,
    input logic [POOL_ENTRIES-1:0][             3:0][INC_W-1:0] entry_counts,
    input logic [POOL_ENTRIES-1:0]                              match,
    input logic                                                 hit,
    input logic [POOL_ENTRIES-1:0]                              free_first,
    input logic [             3:0][       INC_W-1:0]            step,
    input logic [POOL_ENTRIES-1:0]                              started,
    input logic [POOL_ENTRIES-1:0]                              finished,
    input logic [            15:0]                              bank_start,
    input logic [            15:0]                              bank_ready,
    input logic [POOL_COUNT_W-1:0]                              reserved,
    input logic [POOL_COUNT_W-1:0]                              occupied
);

  `include "ldn_checks_off.svh"

  // Round robin per bank bounds how long a dirty entry waits for its bank
  localparam int unsigned WAIT_LIMIT = 8 * POOL_ENTRIES;

  int unsigned waited[POOL_ENTRIES];
  logic held;
  logic fits;
  logic [POOL_ENTRIES-1:0] overdue;

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < POOL_ENTRIES; e++) begin
      if (!rst_n || !entry_valid[e] || !entry_dirty[e] || entry_busy[e] || started[e]) begin
        waited[e] <= 0;
      end else begin
        waited[e] <= waited[e] + 1;
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < POOL_ENTRIES; e++) begin
      overdue[e] = waited[e] > WAIT_LIMIT;
    end
  end

  // Look the slot's policy up independently of the design
  function automatic bit policy_held(input logic [POLICY_IDX_W-1:0] policy);
    for (int unsigned e = 0; e < POOL_ENTRIES; e++) begin
      if (entry_valid[e] && entry_policy[e] == policy) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A merge never wraps an increment
  function automatic bit merge_fits();
    for (int unsigned e = 0; e < POOL_ENTRIES; e++) begin
      if (match[e] && !started[e]) begin
        for (int unsigned i = 0; i < 4; i++) begin
          if (int'(entry_counts[e][i]) + int'(step[i]) >= (1 << INC_W)) begin
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  // Evaluate the loops here so that the assertions see sampled values
  always_comb begin
    held = policy_held(update_policy);
    fits = merge_fits();
  end

  a_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {reserve, arrive, update_en, read_start, entry_valid, entry_busy, entry_dirty}
  ));
  a_hit_true :
  assert property (@(posedge clk) disable iff (checks_off) update_en |-> hit == held);
  a_one_match :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(match));

  // Reservations cover every allocation
  a_reserved_slot :
  assert property (@(posedge clk) disable iff (checks_off) arrive |-> reserved != '0 || reserve);
  a_pool_fits :
  assert property (@(posedge clk) disable iff (checks_off)
      int'(reserved) + int'(occupied) <= POOL_ENTRIES);
  a_alloc_free :
  assert property (@(posedge clk) disable iff (checks_off) update_en && !hit |-> free_first != '0);
  a_increment_width :
  assert property (@(posedge clk) disable iff (checks_off) update_en |-> fits);

  // Entry life: only idle entries start, only busy entries finish
  a_start_idle :
  assert property (@(posedge clk) disable iff (checks_off)
      (started & (entry_busy | ~entry_valid | ~entry_dirty)) == '0);
  a_finish_busy :
  assert property (@(posedge clk) disable iff (checks_off) (finished & ~entry_busy) == '0);
  // A bank that is not ready drops a start, which would strand the started entry
  a_start_ready :
  assert property (@(posedge clk) disable iff (checks_off) (bank_start & ~bank_ready) == '0);
  a_no_work_in_init :
  assert property (@(posedge clk) disable iff (checks_off) init |-> started == '0);

  a_entry_progress :
  assert property (@(posedge clk) disable iff (checks_off || init) overdue == '0);

  // One read at a time
  a_one_read :
  assert property (@(posedge clk) disable iff (checks_off) read_start |-> !read_wait && !read_active);

  c_merge_busy :
  cover property (@(posedge clk) disable iff (checks_off) update_en && |(match & entry_busy));
  c_pool_half :
  cover property (@(posedge clk) disable iff (checks_off) int'(occupied) >= POOL_ENTRIES / 2);

endmodule

bind ldn_stats_tier ldn_stats_tier_checker #(
    .POOL_ENTRIES(POOL_ENTRIES),
    .INC_W       (INC_W),
    .POOL_COUNT_W(POOL_COUNT_W)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .init         (init),
    .reserve      (reserve),
    .arrive       (arrive),
    .update_en    (update_en),
    .update_policy(update.policy),
    .read_start   (read_start),
    .read_wait    (read_wait),
    .read_active  (read_active),
    .entry_valid  (entry_valid),
    .entry_busy   (entry_busy),
    .entry_dirty  (entry_dirty),
    .entry_policy (entry_policy),
    .entry_counts (entry_counts),
    .match        (match),
    .hit          (hit),
    .free_first   (free_first),
    .step         (step),
    .started      (started),
    .finished     (finished),
    .bank_start   (bank_start),
    .bank_ready   (bank_ready),
    .reserved     (reserved),
    .occupied     (occupied)
);
