ldn_ref_pkg.sv
../common/ldn_tb_check_pkg.sv
ldn_ref_selftest_tb.sv
