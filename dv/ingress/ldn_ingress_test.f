../../rtl/pkg/ldn_pkg.sv
../../rtl/ingress/ldn_hash_pkg.sv
../../rtl/if/ldn_reg_if.sv
../../rtl/if/ldn_ctl_if.sv
../../rtl/if/ldn_steal_if.sv
../../rtl/if/ldn_resv_if.sv
../../rtl/if/ldn_time_if.sv
../../rtl/if/ldn_pol_if.sv
../../rtl/if/ldn_cls_if.sv
../../rtl/if/ldn_fe_if.sv
-F ../../rtl/ldn_sim.f
../../rtl/common/ldn_sram.sv
../../rtl/common/ldn_sram_macro.sv
../../rtl/classify/ldn_cls_regs.sv
../../rtl/classify/ldn_cls_tcam.sv
../../rtl/classify/ldn_cls_match.sv
../../rtl/classify/ldn_cls_prio.sv
../../rtl/classify/ldn_classify.sv
../../rtl/ingress/ldn_ingress_regs.sv
../../rtl/ingress/ldn_gate_compare.sv
../../rtl/ingress/ldn_ingress_slot.sv
../../rtl/ingress/ldn_tier_key.sv
../../rtl/ingress/ldn_ingress.sv
+incdir+../checkers
../checkers/ldn_classify_checker.sv
../checkers/ldn_ingress_checker.sv
../common/ldn_tb_port_reset.sv
ldn_fe_tb_clk_if.sv
ldn_fe_model_pkg.sv
ldn_ingress_tb.sv
