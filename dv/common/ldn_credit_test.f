../../rtl/common/ldn_credit.sv
+incdir+../checkers
../checkers/ldn_credit_checker.sv
ldn_tb_check_pkg.sv
ldn_credit_tb.sv
