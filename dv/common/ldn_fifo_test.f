../../rtl/common/ldn_fifo.sv
+incdir+../checkers
../checkers/ldn_fifo_checker.sv
ldn_tb_check_pkg.sv
ldn_fifo_tb.sv
