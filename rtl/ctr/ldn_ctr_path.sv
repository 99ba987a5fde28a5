// Counter path of every tier

module ldn_ctr_path
  import ldn_pkg::*;
#(
    parameter int unsigned NUM_TIERS = MAX_TIERS
) (
    input logic                     clk,
    input logic                     rst_n,
          ldn_fe_if.sink            fe,
          ldn_ctr_rd_if.requester   rd     [NUM_TIERS],
          ldn_ctr_wr_if.committer   wr     [NUM_TIERS],
          ldn_scrub_if.path_side    scrub  [NUM_TIERS],
          ldn_dec_if.source         dec,
          ldn_evt_if.source         records,
          ldn_stat_if.source        stats,
          ldn_ctl_rsp_if.ctr_source ctl_rsp
);

  // The hazard window, the product pipeline and the retry lanes are laid out for these stages
  if (NUM_TIERS < 1 || NUM_TIERS > MAX_TIERS) begin : g_bad_tiers
    $error("ldn_ctr_path: NUM_TIERS must be 1 to MAX_TIERS");
  end
  if (STAGE_COMMIT - STAGE_TIER != 8 || STAGE_DECISION - STAGE_COMMIT != 7 ||
      STAGE_LANE - STAGE_COMMIT != 1 || STAGE_BEAT - STAGE_DECISION != 12 ||
      DECISION_LATENCY != STAGE_BEAT + 1 || CTR_RD_LATENCY != 3) begin : g_bad_stages
    $error("ldn_ctr_path: needs commit, lanes, decision, beat 8, 9, 15, 27 in, row latency 3");
  end

  ldn_hz_if hz[NUM_TIERS] ();
  ldn_ip_if ip[NUM_TIERS] ();
  ldn_rt_if #(.NUM_TIERS(NUM_TIERS)) rt ();
  ldn_dec_if verdict ();

  for (genvar t = 0; t < NUM_TIERS; t++) begin : g_tier
    ldn_hazard #(
        .TIER(t)
    ) u_hazard (
        .clk  (clk),
        .rst_n(rst_n),
        .fe   (fe),
        .rd   (rd[t]),
        .scrub(scrub[t]),
        .hz   (hz[t])
    );

    ldn_interp #(
        .TIER(t)
    ) u_interp (
        .clk  (clk),
        .rst_n(rst_n),
        .fe   (fe),
        .hz   (hz[t]),
        .ip   (ip[t])
    );
  end

  ldn_commit #(
      .NUM_TIERS(NUM_TIERS)
  ) u_commit (
      .clk    (clk),
      .rst_n  (rst_n),
      .fe     (fe),
      .hz     (hz),
      .ip     (ip),
      .wr     (wr),
      .dec    (verdict),
      .rt     (rt),
      .records(records),
      .stats  (stats),
      .ctl_rsp(ctl_rsp)
  );

  ldn_retry #(
      .NUM_TIERS(NUM_TIERS)
  ) u_retry (
      .clk    (clk),
      .rst_n  (rst_n),
      .rt     (rt),
      .verdict(verdict),
      .dec    (dec)
  );

endmodule
