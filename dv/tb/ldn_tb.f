// Testbench sources, after the design's file list
+incdir+.
+incdir+../tests
ldn_regs_pkg.sv
../model/ldn_ref_pkg.sv
ldn_tb_if.sv
ldn_tb_pkg.sv
../tests/ldn_test_pkg.sv
ldn_tb.sv
