../../rtl/pkg/ldn_pkg.sv
../../rtl/retry/ldn_retry_recip.sv
../common/ldn_tb_check_pkg.sv
ldn_retry_ref_pkg.sv
ldn_retry_recip_tb.sv
