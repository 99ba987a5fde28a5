// Statistics updates and in-order statistics reads from the commit stage

interface ldn_stat_if #(
    parameter int unsigned NUM_TIERS = ldn_pkg::MAX_TIERS
);
  import ldn_pkg::*;

  logic                            valid;
  op_e                             op;
  logic         [POLICY_IDX_W-1:0] read_policy;
  logic         [   NUM_TIERS-1:0] update_en;
  stat_update_t [   NUM_TIERS-1:0] update;

  modport source(output valid, output op, output read_policy, output update_en, output update);
  modport sink(input valid, input op, input read_policy, input update_en, input update);
endinterface
