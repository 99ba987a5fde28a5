../../rtl/common/ldn_credit.sv
+incdir+../checkers
../checkers/ldn_credit_checker.sv
ldn_credit_tb.sv
