../../rtl/pkg/ldn_pkg.sv
../../rtl/if/ldn_stat_if.sv
../../rtl/if/ldn_resv_if.sv
../../rtl/if/ldn_ctl_rsp_if.sv
../../rtl/sim/fakeram7_128x64.sv
../../rtl/sim/fakeram7_2048x39.sv
../../rtl/sim/fakeram7_256x256.sv
../../rtl/sim/fakeram7_64x256.sv
../../rtl/common/ldn_sram_macro.sv
../../rtl/common/ldn_sram.sv
../../rtl/common/ldn_split_adder.sv
../../rtl/stats/ldn_stats_bank.sv
../../rtl/stats/ldn_stats_tier.sv
../../rtl/stats/ldn_stats.sv
+incdir+../checkers
../checkers/ldn_stats_tier_checker.sv
../checkers/ldn_stats_checker.sv
../common/ldn_tb_check_pkg.sv
ldn_stats_tb.sv
