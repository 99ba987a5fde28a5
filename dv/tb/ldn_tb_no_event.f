// Top-level testbench on the no_event build
-F ldn_tb.f
-F ../../rtl/ldn_no_event.f
-F ../../rtl/ldn_sim.f
-F ../checkers/ldn_checkers.f
