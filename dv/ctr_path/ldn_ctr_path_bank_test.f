-F ldn_ctr_path_test.f
-F ../../rtl/ldn_sim.f
../../rtl/common/ldn_sram_macro.sv
../../rtl/common/ldn_sram.sv
../../rtl/ctr/ldn_ctr_wb_pool.sv
../../rtl/ctr/ldn_ctr_bank.sv
+incdir+../checkers
../checkers/ldn_ctr_wb_pool_checker.sv
../checkers/ldn_ctr_bank_checker.sv
ldn_ctr_path_bank_tb.sv
