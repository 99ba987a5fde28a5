// Results of counter and statistics control requests

interface ldn_ctl_rsp_if #(
    parameter int unsigned NUM_TIERS = ldn_pkg::MAX_TIERS
);
  import ldn_pkg::*;

  logic                         ctr_valid;
  ctr_result_t  [NUM_TIERS-1:0] ctr;
  logic                         stat_valid;
  stat_counts_t                 stat;

  modport ctr_source(output ctr_valid, output ctr);
  modport stat_source(output stat_valid, output stat);
  modport sink(input ctr_valid, input ctr, input stat_valid, input stat);
endinterface
