../../rtl/pkg/ldn_pkg.sv
../../rtl/ingress/ldn_hash_pkg.sv
../../rtl/if/ldn_reg_if.sv
../../rtl/if/ldn_steal_if.sv
../../rtl/if/ldn_cls_if.sv
-F ../../rtl/ldn_sim.f
../../rtl/common/ldn_sram.sv
../../rtl/common/ldn_sram_macro.sv
../../rtl/classify/ldn_cls_regs.sv
../../rtl/classify/ldn_cls_tcam.sv
../../rtl/classify/ldn_cls_match.sv
../../rtl/classify/ldn_cls_prio.sv
../../rtl/classify/ldn_classify.sv
+incdir+../checkers
../checkers/ldn_classify_checker.sv
../ingress/ldn_fe_tb_clk_if.sv
../ingress/ldn_fe_model_pkg.sv
../common/ldn_tb_check_pkg.sv
ldn_classify_tb.sv
