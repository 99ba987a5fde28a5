// Top-level testbench on the 1tier build
-F ldn_tb.f
-F ../../rtl/ldn_1tier.f
-F ../../rtl/ldn_sim.f
-F ../checkers/ldn_checkers.f
