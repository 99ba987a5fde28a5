../../rtl/pkg/ldn_pkg.sv
../../rtl/if/ldn_pol_if.sv
../../rtl/if/ldn_time_if.sv
../../rtl/if/ldn_reg_if.sv
../../rtl/if/ldn_steal_if.sv
-F ../../rtl/ldn_sim.f
../../rtl/common/ldn_sram.sv
../../rtl/common/ldn_sram_macro.sv
../../rtl/policy/ldn_policy_pkg.sv
../../rtl/policy/ldn_policy_divider.sv
../../rtl/policy/ldn_policy_advance.sv
../../rtl/common/ldn_split_adder.sv
../../rtl/common/ldn_staged_adder.sv
../../rtl/policy/ldn_policy_lookup.sv
../../rtl/policy/ldn_policy_sweeper.sv
../../rtl/policy/ldn_policy_regs.sv
../../rtl/policy/ldn_policy.sv
+incdir+../checkers
../checkers/ldn_policy_checker.sv
../checkers/ldn_policy_divider_checker.sv
ldn_policy_model_pkg.sv
ldn_policy_tb.sv
