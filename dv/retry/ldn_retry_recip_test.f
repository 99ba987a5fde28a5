../../rtl/pkg/ldn_pkg.sv
../../rtl/retry/ldn_retry_pkg.sv
../../rtl/retry/ldn_retry_seed_table.sv
../../rtl/retry/ldn_retry_recip.sv
../model/ldn_ref_pkg.sv
../common/ldn_tb_check_pkg.sv
ldn_retry_ref_pkg.sv
ldn_retry_recip_tb.sv
