ldn_ref_pkg.sv
ldn_ref_selftest_tb.sv
