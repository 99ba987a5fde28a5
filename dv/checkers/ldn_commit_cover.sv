// Policy type cover points across tiers

module ldn_commit_cover
  import ldn_pkg::*;
#(
    parameter int unsigned NUM_TIERS = MAX_TIERS
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      fe_valid,
    input op_e                       fe_op,
    input tier_req_t [NUM_TIERS-1:0] tiers
);

  `include "ldn_checks_off.svh"

  logic [3:0] types_seen;
  logic       sliding_with_bucket;
  logic       token_with_gcra;

  // Collect the types of the enabled tiers of a request
  always_comb begin
    types_seen = '0;
    for (int t = 0; t < NUM_TIERS; t++) begin
      if (tiers[t].en) types_seen[tiers[t].pol.cfg.ptype] = 1'b1;
    end
  end

  assign sliding_with_bucket = types_seen[PTYPE_SLIDING] &&
      (types_seen[PTYPE_TOKEN] || types_seen[PTYPE_GCRA]);
  assign token_with_gcra = types_seen[PTYPE_TOKEN] && types_seen[PTYPE_GCRA];

  c_mixed_sliding_bucket :
  cover property (@(posedge clk) disable iff (checks_off)
      fe_valid && fe_op == OP_REQUEST && sliding_with_bucket);
  c_mixed_token_gcra :
  cover property (@(posedge clk) disable iff (checks_off)
      fe_valid && fe_op == OP_REQUEST && token_with_gcra);

endmodule

bind ldn_commit ldn_commit_cover #(
    .NUM_TIERS(NUM_TIERS)
) u_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .fe_valid(fe.valid),
    .fe_op   (fe.slot.op),
    .tiers   (fe.tier)
);
