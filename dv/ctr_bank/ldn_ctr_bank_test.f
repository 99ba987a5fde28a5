../../rtl/pkg/ldn_pkg.sv
../../rtl/if/ldn_ctr_rd_if.sv
../../rtl/if/ldn_ctr_wr_if.sv
../../rtl/if/ldn_resv_if.sv
../../rtl/if/ldn_scrub_if.sv
-F ../../rtl/ldn_sim.f
../../rtl/common/ldn_sram_macro.sv
../../rtl/common/ldn_sram.sv
../../rtl/ctr/ldn_ctr_wb_pool.sv
../../rtl/ctr/ldn_ctr_bank.sv
+incdir+../checkers
../checkers/ldn_ctr_wb_pool_checker.sv
../checkers/ldn_ctr_bank_checker.sv
ldn_ctr_bank_tb.sv
