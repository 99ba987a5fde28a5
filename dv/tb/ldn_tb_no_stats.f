// Top-level testbench on the no_stats build
-F ldn_tb.f
-F ../../rtl/ldn_no_stats.f
-F ../../rtl/ldn_sim.f
-F ../checkers/ldn_checkers.f
