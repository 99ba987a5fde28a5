../../rtl/pkg/ldn_pkg.sv
../../rtl/retry/ldn_retry_pkg.sv
../../rtl/if/ldn_rt_if.sv
../../rtl/if/ldn_dec_if.sv
ldn_retry_lane_free.sv
../../rtl/retry/ldn_retry_encode.sv
../../rtl/retry/ldn_retry.sv
ldn_retry_beat_formal.sv
