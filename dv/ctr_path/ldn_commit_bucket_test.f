+incdir+.
../../rtl/pkg/ldn_pkg.sv
../../rtl/if/ldn_fe_if.sv
../../rtl/if/ldn_ctr_wr_if.sv
../../rtl/if/ldn_dec_if.sv
../../rtl/if/ldn_evt_if.sv
../../rtl/if/ldn_stat_if.sv
../../rtl/if/ldn_ctl_rsp_if.sv
../../rtl/if/ldn_hz_if.sv
../../rtl/if/ldn_ip_if.sv
../../rtl/if/ldn_rt_if.sv
../../rtl/commit/ldn_commit_tier.sv
../../rtl/commit/ldn_commit.sv
+incdir+../checkers
../checkers/ldn_commit_tier_checker.sv
../checkers/ldn_commit_checker.sv
../checkers/ldn_commit_tier_cover.sv
../checkers/ldn_commit_cover.sv
ldn_commit_bucket_tb.sv
