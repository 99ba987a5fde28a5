// Policy unit checker

module ldn_policy_checker
  import ldn_pkg::*;
  import ldn_policy_pkg::*;
#(
    parameter int unsigned NUM_TIERS = MAX_TIERS
) (
    input logic clk,
    input logic rst_n,
    input logic init_busy,

    // Lookup side
    input logic                                          lookup_valid,
    input logic                                          lookup_gate,
    input logic    [   NUM_TIERS-1:0][ POLICY_IDX_W-1:0] lookup_policy,
    input logic    [   NUM_TIERS-1:0][      EPOCH_W-1:0] result_label,
    input logic    [   NUM_TIERS-1:0][         TS_W-1:0] result_win_start,
    input logic    [   NUM_TIERS-1:0][ANCHOR_COPIES-1:0] anchor_read,
    input logic    [POLICY_IDX_W-1:0]                    tier0_policy,
    input anchor_t                                       tier0_anchor,

    // Anchor writes
    input logic        [ANCHOR_COPIES-1:0] anchor_we,
    input logic        [ ANCHOR_ROW_W-1:0] anchor_row,
    input anchor_row_t                     anchor_wdata,
    input logic                            cmd_static_we,

    // Time base
    input logic [TS_W-1:0] t_done,
    input logic            gate_req,
    input logic            gate_busy,
    input logic            gate_running,
    input logic [TS_W-1:0] gate_time,

    // Sweeper
    input logic                    visit,
    input logic [ANCHOR_ROW_W-1:0] visit_row,
    input logic                    pause_req,
    input logic                    paused,
    input logic                    ext_read,
    input logic                    cmd_table_write,

    // Stolen slot and register response
    input logic steal_req,
    input logic steal_gnt,
    input logic rsp_valid
);

  `include "ldn_checks_off.svh"

  localparam longint unsigned SWEEP_PERIOD = 64'(NUM_POLICIES);

  // The gate pass's first read follows the gate request, and the gate beat's lookup, by
  // fixed numbers of cycles
  localparam int unsigned GATE_REQ_TO_PASS = STAGE_TIER + 1;
  localparam int unsigned GATE_LOOKUP_TO_PASS = STAGE_TIER - 2;
  localparam int unsigned LOOKUP_CYCLES = STAGE_TIER - STAGE_POLICY_LOOKUP;

  // The gate beat's policies and the windows its lookups chose
  logic [NUM_TIERS-1:0][POLICY_IDX_W-1:0] gate_policy;
  anchor_t [NUM_TIERS-1:0] gate_anchor;

  // Newest anchor row as written to copy 0
  anchor_row_t shadow[ANCHOR_ROWS];
  anchor_t expected_c6;
  anchor_t expected_c7;
  logic check_c6;
  logic check_c7;

  // Cycles in which the sweeper may run, and the last such cycle each row was read
  longint unsigned active_cycles;
  longint unsigned last_visit[ANCHOR_ROWS];
  longint unsigned visit_gap;
  logic visit_late;
  logic [ANCHOR_ROW_W-1:0] previous_row;
  logic visited_before;
  logic [1:0] resumed;
  logic granted;

  always_ff @(posedge clk) begin
    if (anchor_we[0]) begin
      shadow[anchor_row] <= anchor_wdata;
    end
  end

  // Expected anchor of a tier 0 read, including the write of the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_c6 <= 1'b0;
      check_c7 <= 1'b0;
    end else begin
      check_c6 <= (anchor_read[0] != '0);
      check_c7 <= check_c6;
    end
    if (anchor_we[0] && anchor_row == tier0_policy[POLICY_IDX_W-1:1]) begin
      expected_c6 <= anchor_wdata[tier0_policy[0]];
    end else begin
      expected_c6 <= shadow[tier0_policy[POLICY_IDX_W-1:1]][tier0_policy[0]];
    end
    expected_c7 <= expected_c6;
  end

  // Grant seen for the current request
  always_ff @(posedge clk) begin
    if (!rst_n || !steal_req) begin
      granted <= 1'b0;
    end else if (steal_gnt) begin
      granted <= 1'b1;
    end
  end

  // Track visits against the cycles the sweeper was free to run
  always_ff @(posedge clk) begin
    if (!rst_n || init_busy) begin
      active_cycles <= 0;
      visited_before <= 1'b0;
      resumed <= '0;
      for (int row = 0; row < ANCHOR_ROWS; row++) begin
        last_visit[row] <= 0;
      end
    end else begin
      // Reads wait up to two cycles after a pause for their phase
      resumed <= {resumed[0], pause_req};
      if (!pause_req && (resumed == '0) && !(gate_busy && !gate_running)) begin
        active_cycles <= active_cycles + 1;
      end
      if ($rose(gate_running)) begin
        for (int row = 0; row < ANCHOR_ROWS; row++) begin
          last_visit[row] <= active_cycles;
        end
      end
      if (visit) begin
        last_visit[visit_row] <= active_cycles;
        previous_row <= visit_row;
        visited_before <= 1'b1;
      end
    end
  end

  assign visit_gap  = active_cycles - last_visit[visit_row];
  assign visit_late = visit && (visit_gap > SWEEP_PERIOD);

  // Anchor copies
  a_one_copy_written :
  assert property (@(posedge clk) disable iff (checks_off) !init_busy |-> !(&anchor_we));
  a_copy_pair :
  assert property (@(posedge clk) disable iff (checks_off)
      !init_busy && anchor_we[0] |=> anchor_we[1] && anchor_row == $past(
      anchor_row
  ) && anchor_wdata == $past(
      anchor_wdata
  ));
  a_copy_one_follows :
  assert property (@(posedge clk) disable iff (checks_off) !init_busy && anchor_we[1] |-> $past(
      anchor_we[0]
  ));

  for (genvar t = 0; t < NUM_TIERS; t++) begin : g_tier
    for (genvar c = 0; c < ANCHOR_COPIES; c++) begin : g_copy
      a_read_not_written :
      assert property (@(posedge clk) disable iff (checks_off) anchor_read[t][c] |-> !anchor_we[c]);
    end
    a_one_copy_read :
    assert property (@(posedge clk) disable iff (checks_off) $onehot0(anchor_read[t]));
  end

  a_newest_anchor :
  assert property (@(posedge clk) disable iff (checks_off) check_c7 |-> tier0_anchor == expected_c7);

  // Lookups only when the tables are stable
  a_no_lookup_in_init :
  assert property (@(posedge clk) disable iff (checks_off) init_busy |-> !lookup_valid);
  a_no_lookup_in_gate_pass :
  assert property (@(posedge clk) disable iff (checks_off) gate_running |-> !lookup_valid);
  a_no_slot_in_gate :
  assert property (@(posedge clk) disable iff (checks_off) gate_busy |-> !steal_gnt);

  // The gate pass starts once the gate beat has read its policies
  a_gate_pass_start :
  assert property (@(posedge clk) disable iff (checks_off) gate_req |-> ##GATE_REQ_TO_PASS $rose(
      gate_running
  ));
  a_gate_pass_after_lookup :
  assert property (@(posedge clk) disable iff (checks_off) $rose(
      gate_running
  ) |-> $past(
      lookup_valid && lookup_gate, GATE_LOOKUP_TO_PASS
  ));

  // Keep the gate beat's lookup results
  always_ff @(posedge clk) begin
    if (lookup_valid && lookup_gate) begin
      gate_policy <= lookup_policy;
    end
    if ($past(lookup_valid && lookup_gate, LOOKUP_CYCLES)) begin
      for (int t = 0; t < NUM_TIERS; t++) begin
        gate_anchor[t] <= '{start: result_win_start[t], label: result_label[t]};
      end
    end
  end

  // The gate pass leaves every policy that the gate beat read on the window it chose
  for (genvar t = 0; t < NUM_TIERS; t++) begin : g_gate_tier
    a_gate_beat_window :
    assert property (@(posedge clk) disable iff (checks_off) $fell(
        gate_busy
    ) && $past(
        rst_n
    ) |-> shadow[gate_policy[t][POLICY_IDX_W-1:1]][gate_policy[t][0]] == gate_anchor[t]);
  end

  // Time base
  a_t_done_monotonic :
  assert property (@(posedge clk) disable iff (checks_off) $past(
      rst_n
  ) |-> t_done >= $past(
      t_done
  ));
  a_gate_ends_at_gate_time :
  assert property (@(posedge clk) disable iff (checks_off) $fell(
      gate_busy
  ) |-> t_done == gate_time);
  a_gate_pass_inside_busy :
  assert property (@(posedge clk) disable iff (checks_off) gate_running |-> gate_busy);

  // Sweeper order and period
  a_visit_in_order :
  assert property (@(posedge clk) disable iff (checks_off)
      visit && visited_before && visit_row != '0 |-> visit_row == previous_row + 1'b1);
  a_visit_period :
  assert property (@(posedge clk) disable iff (checks_off) !visit_late);
  a_table_access_paused :
  assert property (@(posedge clk) disable iff (checks_off)
      ext_read || cmd_table_write |-> paused || init_busy);

  // Stolen slot protocol
  a_response_after_grant :
  assert property (@(posedge clk) disable iff (checks_off) steal_req && rsp_valid |-> granted);
  a_one_grant :
  assert property (@(posedge clk) disable iff (checks_off) steal_gnt |-> !granted);
  a_steal_until_response :
  assert property (@(posedge clk) disable iff (checks_off)
      steal_req && !rsp_valid && (granted || steal_gnt || !gate_busy) |=> steal_req);
  a_withdraw_only_for_gate :
  assert property (@(posedge clk) disable iff (checks_off)
      steal_req && !rsp_valid ##1 !steal_req |-> $past(
      gate_busy
  ) && !$past(
      granted
  ));
  a_steal_drop_after_response :
  assert property (@(posedge clk) disable iff (checks_off) steal_req && rsp_valid |=> !steal_req);
  a_grant_needs_request :
  assert property (@(posedge clk) disable iff (checks_off) steal_gnt |-> steal_req);
  a_static_write_in_slot :
  assert property (@(posedge clk) disable iff (checks_off) cmd_static_we |-> $past(
      steal_gnt, STAGE_POLICY_LOOKUP
  ));
  a_slot_is_bubble :
  assert property (@(posedge clk) disable iff (checks_off) $past(
      steal_gnt, STAGE_POLICY_LOOKUP
  ) |-> !lookup_valid);
  a_no_write_start_in_gate :
  assert property (@(posedge clk) disable iff (checks_off) $rose(pause_req) |-> !$past(gate_busy));

  c_gate_pass :
  cover property (@(posedge clk) disable iff (checks_off) $fell(gate_busy));
  c_forward :
  cover property (@(posedge clk) disable iff (checks_off)
      anchor_we[0] && (anchor_read[0] != '0)
          && anchor_row == tier0_policy[POLICY_IDX_W-1:1]);
  c_paused :
  cover property (@(posedge clk) disable iff (checks_off) paused);

endmodule

bind ldn_policy ldn_policy_checker #(
    .NUM_TIERS(NUM_TIERS)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .init_busy       (init_busy),
    .lookup_valid    (lookup.lookup_valid),
    .lookup_gate     (lookup.lookup_gate),
    .lookup_policy   (lookup.lookup_policy),
    .result_label    (lookup.result_label),
    .result_win_start(lookup.result_win_start),
    .anchor_read     (anchor_read),
    .tier0_policy    (u_lookup.g_tier[0].tier_policy),
    .tier0_anchor    (reg_anchor),
    .anchor_we       (anchor_we),
    .anchor_row      (anchor_row),
    .anchor_wdata    (anchor_wdata),
    .cmd_static_we   (cmd_static_we),
    .t_done          (time_base.t_done),
    .gate_req        (time_base.gate_req),
    .gate_busy       (time_base.gate_busy),
    .gate_running    (gate_running),
    .gate_time       (u_sweeper.gate_time),
    .visit           (visit),
    .visit_row       (visit_row),
    .pause_req       (pause_req),
    .paused          (paused),
    .ext_read        (ext_read),
    .cmd_table_write (cmd_table_write),
    .steal_req       (steal.req),
    .steal_gnt       (steal.gnt),
    .rsp_valid       (regs.rsp_valid)
);
