// Exhaustion records, one lane per tier

interface ldn_evt_if #(
    parameter int unsigned NUM_TIERS = ldn_pkg::MAX_TIERS
);
  import ldn_pkg::*;

  logic                    slot;
  logic    [NUM_TIERS-1:0] valid;
  record_t [NUM_TIERS-1:0] record;

  modport source(output slot, output valid, output record);
  modport sink(input slot, input valid, input record);
endinterface
