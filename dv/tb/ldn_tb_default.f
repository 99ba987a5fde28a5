// Top-level testbench on the default build
-F ldn_tb.f
-F ../../rtl/ldn.f
-F ../../rtl/ldn_sim.f
-F ../checkers/ldn_checkers.f
