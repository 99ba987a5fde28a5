// Gate-level testbench, after the netlist and the cell models
-F ../../rtl/ldn_sim.f
../../rtl/pkg/ldn_pkg.sv
../../rtl/ingress/ldn_hash_pkg.sv
../../rtl/policy/ldn_policy_pkg.sv
../../rtl/csr/ldn_csr_pkg.sv
ldn_gate_top.sv
ldn_gate_xcheck.sv
-F ../tb/ldn_tb.f
