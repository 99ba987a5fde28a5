+incdir+.
../../rtl/pkg/ldn_pkg.sv
../../rtl/retry/ldn_retry_pkg.sv
../../rtl/if/ldn_fe_if.sv
../../rtl/if/ldn_ctr_rd_if.sv
../../rtl/if/ldn_ctr_wr_if.sv
../../rtl/if/ldn_scrub_if.sv
../../rtl/if/ldn_dec_if.sv
../../rtl/if/ldn_evt_if.sv
../../rtl/if/ldn_stat_if.sv
../../rtl/if/ldn_ctl_rsp_if.sv
../../rtl/if/ldn_resv_if.sv
../../rtl/if/ldn_hz_if.sv
../../rtl/if/ldn_ip_if.sv
../../rtl/if/ldn_rt_if.sv
../../rtl/ctr/ldn_hazard.sv
../../rtl/ctr/ldn_interp.sv
../../rtl/commit/ldn_commit_tier.sv
../../rtl/commit/ldn_commit.sv
../../rtl/retry/ldn_retry_seed_table.sv
../../rtl/retry/ldn_retry_recip.sv
../../rtl/retry/ldn_retry_lane.sv
../../rtl/retry/ldn_retry_encode.sv
../../rtl/retry/ldn_retry.sv
../../rtl/ctr/ldn_ctr_path.sv
+incdir+../checkers
../checkers/ldn_hazard_checker.sv
../checkers/ldn_commit_tier_checker.sv
../checkers/ldn_commit_checker.sv
../checkers/ldn_commit_tier_cover.sv
../checkers/ldn_commit_cover.sv
../policy/ldn_policy_model_pkg.sv
ldn_ctr_path_model_pkg.sv
ldn_ctr_path_tb.sv
