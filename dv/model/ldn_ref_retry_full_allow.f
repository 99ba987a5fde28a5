ldn_ref_pkg.sv
../common/ldn_tb_check_pkg.sv
ldn_ref_retry_full_allow_tb.sv
