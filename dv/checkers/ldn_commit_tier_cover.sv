// Bucket commit cover points, one tier

module ldn_commit_tier_cover
  import ldn_pkg::*;
#(
    parameter int unsigned TIER = 0,
    parameter int unsigned PEND = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              active,
    input logic              has_way,
    input ptype_e            ptype,
    input logic              forward,
    input logic   [PEND-1:0] ahead_pend,
    input logic              prev_frame,
    input logic              drained,
    input logic              over,
    input logic              allow,
    input logic              count_denied
);

  `include "ldn_checks_off.svh"

  logic counted;
  logic bucket;
  logic early_pend_q;
  logic pending_source;

  // Note whether the value came from a slot still in flight
  always @(posedge clk) begin
    early_pend_q <= |ahead_pend[PEND-1:1];
  end

  assign counted = active && has_way;
  assign bucket = ptype inside {PTYPE_TOKEN, PTYPE_GCRA};
  assign pending_source = forward || early_pend_q;

  // Each type in each tier
  if (TIER == 0) begin : g_tier0
    c_tier0_sliding :
    cover property (@(posedge clk) disable iff (checks_off) counted && ptype == PTYPE_SLIDING);
    c_tier0_token :
    cover property (@(posedge clk) disable iff (checks_off) counted && ptype == PTYPE_TOKEN);
    c_tier0_gcra :
    cover property (@(posedge clk) disable iff (checks_off) counted && ptype == PTYPE_GCRA);
  end else if (TIER == 1) begin : g_tier1
    c_tier1_sliding :
    cover property (@(posedge clk) disable iff (checks_off) counted && ptype == PTYPE_SLIDING);
    c_tier1_token :
    cover property (@(posedge clk) disable iff (checks_off) counted && ptype == PTYPE_TOKEN);
    c_tier1_gcra :
    cover property (@(posedge clk) disable iff (checks_off) counted && ptype == PTYPE_GCRA);
  end else begin : g_tier2
    c_tier2_sliding :
    cover property (@(posedge clk) disable iff (checks_off) counted && ptype == PTYPE_SLIDING);
    c_tier2_token :
    cover property (@(posedge clk) disable iff (checks_off) counted && ptype == PTYPE_TOKEN);
    c_tier2_gcra :
    cover property (@(posedge clk) disable iff (checks_off) counted && ptype == PTYPE_GCRA);
  end

  // Branches of the bucket update
  c_bucket_drained :
  cover property (@(posedge clk) disable iff (checks_off) counted && bucket && drained);
  c_bucket_prev_forward :
  cover property (@(posedge clk) disable iff (checks_off)
      counted && bucket && prev_frame && pending_source);
  c_bucket_prev_row :
  cover property (@(posedge clk) disable iff (checks_off)
      counted && bucket && prev_frame && !pending_source);
  c_bucket_denied_cap :
  cover property (@(posedge clk) disable iff (checks_off)
      counted && bucket && !allow && count_denied && !drained && over);
  c_bucket_denied_floor :
  cover property (@(posedge clk) disable iff (checks_off)
      counted && bucket && !allow && !count_denied && drained && prev_frame);

endmodule

bind ldn_commit_tier ldn_commit_tier_cover #(
    .TIER(TIER),
    .PEND(PEND)
) u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .active      (active),
    .has_way     (hz_q[HZ_COMMIT].has_way),
    .ptype       (tier_q[AT_COMMIT].ptype),
    .forward     (forward_q),
    .ahead_pend  (hz_q[HZ_EARLY].curr_pend),
    .prev_frame  (prev_frame),
    .drained     (drained),
    .over        (over),
    .allow       (allow),
    .count_denied(tier_q[AT_COMMIT].count_denied)
);
