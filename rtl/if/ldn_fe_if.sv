// Front end to the counter path, at STAGE_TIER

interface ldn_fe_if #(
    parameter int unsigned NUM_TIERS = ldn_pkg::MAX_TIERS
);
  import ldn_pkg::*;

  logic                      valid;
  slot_t                     slot;
  tier_req_t [NUM_TIERS-1:0] tier;

  modport source(output valid, output slot, output tier);
  modport sink(input valid, input slot, input tier);
endinterface
