// Policy lookup: indices in at STAGE_POLICY_LOOKUP, fields out at STAGE_TIER

interface ldn_pol_if #(
    parameter int unsigned NUM_TIERS = ldn_pkg::MAX_TIERS
);
  import ldn_pkg::*;

  logic                                      lookup_valid;
  op_e                                       lookup_op;
  logic    [     TS_W-1:0]                   lookup_ts;
  logic                                      lookup_gate;
  logic    [     TS_W-1:0]                   lookup_now;
  logic    [NUM_TIERS-1:0][POLICY_IDX_W-1:0] lookup_policy;

  policy_t [NUM_TIERS-1:0]                   result_pol;
  logic    [NUM_TIERS-1:0][     EPOCH_W-1:0] result_label;
  logic    [NUM_TIERS-1:0][    WINDOW_W-1:0] result_elapsed;
  logic    [NUM_TIERS-1:0][        TS_W-1:0] result_win_start;
  logic    [NUM_TIERS-1:0][    EXPIRY_W-1:0] result_expiry;
  logic    [ EXPIRY_W-1:0]                   result_now_coarse;

  modport front(
      output lookup_valid,
      output lookup_op,
      output lookup_ts,
      output lookup_gate,
      output lookup_now,
      output lookup_policy,
      input result_pol,
      input result_label,
      input result_elapsed,
      input result_win_start,
      input result_expiry,
      input result_now_coarse
  );

  modport policy(
      input lookup_valid,
      input lookup_op,
      input lookup_ts,
      input lookup_gate,
      input lookup_now,
      input lookup_policy,
      output result_pol,
      output result_label,
      output result_elapsed,
      output result_win_start,
      output result_expiry,
      output result_now_coarse
  );
endinterface
