// Write-back pool checker

module ldn_ctr_wb_pool_checker
  import ldn_pkg::*;
#(
    parameter int unsigned POOL_ENTRIES = 64,
    parameter int unsigned ADDR_W = 16,
    parameter int unsigned WB_PORTS = 2,
    parameter int unsigned POOL_COUNT_W = 7
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      init_busy,
    input logic                                      accept,
    input logic                                      hold,
    input logic                                      commit_valid,
    input logic                                      commit_en,
    input logic [      ADDR_W-1:0]                   commit_addr,
    input logic [POOL_ENTRIES-1:0]                   commit_match,
    input logic                                      commit_hit,
    input logic [POOL_ENTRIES-1:0]                   live,
    input logic [POOL_ENTRIES-1:0]                   pending,
    input logic [      ADDR_W-1:0]                   addr        [POOL_ENTRIES],
    input logic [POOL_COUNT_W-1:0]                   reserved,
    input logic [POOL_COUNT_W-1:0]                   used,
    input logic [POOL_COUNT_W-1:0]                   avail,
    input logic [    WB_PORTS-1:0]                   wb_staged,
    input logic [    WB_PORTS-1:0]                   wb_write,
    input logic [    WB_PORTS-1:0][POOL_ENTRIES-1:0] wb_entry,
    input logic [    WB_PORTS-1:0][POOL_ENTRIES-1:0] candidates,
    input logic [    WB_PORTS-1:0][POOL_ENTRIES-1:0] pick,
    input logic [    NUM_WAYS-1:0][POOL_ENTRIES-1:0] fwd_match,
    input logic [    NUM_WAYS-1:0]                   fwd_hit
);

  `include "ldn_checks_off.svh"

  int unsigned                    in_use;
  int unsigned                    passed_over    [WB_PORTS][POOL_ENTRIES];
  logic        [POOL_ENTRIES-1:0] same_way;
  logic        [POOL_ENTRIES-1:0] same_as_commit;

  assign in_use = int'(used) + int'(reserved);

  // Compare entries directly
  always_comb begin
    same_way = '0;
    same_as_commit = '0;
    for (int i = 0; i < POOL_ENTRIES; i++) begin
      same_as_commit[i] = live[i] && (addr[i] == commit_addr);
      for (int j = i + 1; j < POOL_ENTRIES; j++) begin
        if (live[i] && live[j] && (addr[i] == addr[j])) begin
          same_way[j] = 1'b1;
        end
      end
    end
  end

  // Count picks that pass over a waiting entry
  always_ff @(posedge clk) begin
    for (int p = 0; p < WB_PORTS; p++) begin
      for (int i = 0; i < POOL_ENTRIES; i++) begin
        if (!rst_n || !candidates[p][i] || pick[p][i]) begin
          passed_over[p][i] <= 0;
        end else begin
          passed_over[p][i] <= passed_over[p][i] + 1;
        end
      end
    end
  end

  // Pool never overflows
  a_no_overflow :
  assert property (@(posedge clk) disable iff (checks_off) in_use <= POOL_ENTRIES);
  a_accept_room :
  assert property (@(posedge clk) disable iff (checks_off) accept |-> in_use < POOL_ENTRIES);
  a_alloc_room :
  assert property (@(posedge clk) disable iff (checks_off)
      commit_valid && commit_en && !commit_hit |-> live != '1);

  // Reservation count never negative
  a_resv_held :
  assert property (@(posedge clk) disable iff (checks_off) commit_valid |-> reserved != '0);

  // Counters agree with the entries
  a_used_count :
  assert property (@(posedge clk) disable iff (checks_off) int'(used) == $countones(live));
  a_avail_count :
  assert property (@(posedge clk) disable iff (checks_off) int'(avail) + in_use == POOL_ENTRIES);

  // Hold while fewer than the margin are free
  a_hold_margin :
  assert property (@(posedge clk) disable iff (checks_off)
      !init_busy && (int'(avail) < RESV_HOLD_MARGIN) |-> hold);

  // Registered commit match equals a direct compare
  a_commit_match :
  assert property (@(posedge clk) disable iff (checks_off)
      commit_valid && commit_en |-> commit_match == same_as_commit && commit_hit == (same_as_commit != '0));

  // One live entry per way
  a_one_entry_per_way :
  assert property (@(posedge clk) disable iff (checks_off) same_way == '0);

  a_pending_live :
  assert property (@(posedge clk) disable iff (checks_off) (pending & ~live) == '0);

  // Registered forward hit equals the OR of its match
  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
    a_fwd_hit :
    assert property (@(posedge clk) disable iff (checks_off) fwd_hit[w] == (fwd_match[w] != '0));
  end

  for (genvar p = 0; p < WB_PORTS; p++) begin : g_port
    for (genvar i = 0; i < POOL_ENTRIES; i++) begin : g_entry
      a_fair_pick :
      assert property (@(posedge clk) disable iff (checks_off) passed_over[p][i] < POOL_ENTRIES);
    end

    a_staged_live :
    assert property (@(posedge clk) disable iff (checks_off) wb_staged[p] |-> $onehot(
        wb_entry[p]
    ) && ((wb_entry[p] & live) != '0));
    a_write_staged :
    assert property (@(posedge clk) disable iff (checks_off) wb_write[p] |-> wb_staged[p]);

    c_blocked :
    cover property (@(posedge clk) disable iff (checks_off) wb_staged[p] && !wb_write[p]);
  end

  c_hold :
  cover property (@(posedge clk) disable iff (checks_off) !init_busy && hold);
  c_pool_full :
  cover property (@(posedge clk) disable iff (checks_off) in_use == POOL_ENTRIES);
  c_all_live :
  cover property (@(posedge clk) disable iff (checks_off) live == '1);
  c_merge_written :
  cover property (@(posedge clk) disable iff (checks_off)
      commit_valid && commit_en && commit_hit && ((wb_entry[0] & commit_match) != '0));

endmodule

bind ldn_ctr_wb_pool ldn_ctr_wb_pool_checker #(
    .POOL_ENTRIES(POOL_ENTRIES),
    .ADDR_W      (BANK_W + ROW_W + WAY_IDX_W),
    .WB_PORTS    (WB_PORTS),
    .POOL_COUNT_W(POOL_COUNT_W)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .init_busy   (init_busy),
    .accept      (accept),
    .hold        (hold),
    .commit_valid(commit_valid),
    .commit_en   (commit_en),
    .commit_addr (commit_addr),
    .commit_match(commit_match),
    .commit_hit  (commit_hit),
    .live        (live),
    .pending     (pending),
    .addr        (addr),
    .reserved    (reserved),
    .used        (used),
    .avail       (avail),
    .wb_staged   (wb_staged),
    .wb_write    (wb_write),
    .wb_entry    (wb_entry),
    .candidates  (candidates),
    .pick        (pick),
    .fwd_match   (fwd_match),
    .fwd_hit     (fwd_hit)
);
