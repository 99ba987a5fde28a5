../../rtl/common/ldn_credit.sv
../checkers/ldn_credit_checker.sv
ldn_credit_tb.sv
