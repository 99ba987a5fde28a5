// Retry lane interface

interface ldn_rt_if #(
    parameter int unsigned NUM_TIERS = ldn_pkg::MAX_TIERS
);
  import ldn_pkg::*;

  // Lanes of one slot, registered at STAGE_LANE
  logic                     valid;
  logic     [     TS_W-1:0] late_ns;
  logic     [     TS_W-1:0] ts_eff;
  rt_lane_t [NUM_TIERS-1:0] lane;

  modport commit(output valid, output late_ns, output ts_eff, output lane);

  modport retry(input valid, input late_ns, input ts_eff, input lane);
endinterface
