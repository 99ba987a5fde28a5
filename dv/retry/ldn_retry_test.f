../../rtl/pkg/ldn_pkg.sv
../../rtl/retry/ldn_retry_pkg.sv
../../rtl/if/ldn_rt_if.sv
../../rtl/if/ldn_dec_if.sv
../../rtl/retry/ldn_retry_seed_table.sv
../../rtl/retry/ldn_retry_recip.sv
../../rtl/retry/ldn_retry_lane.sv
../../rtl/retry/ldn_retry_encode.sv
../../rtl/retry/ldn_retry.sv
../model/ldn_ref_pkg.sv
../common/ldn_tb_check_pkg.sv
ldn_retry_ref_pkg.sv
ldn_retry_tb.sv
