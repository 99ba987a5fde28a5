../../rtl/pkg/ldn_pkg.sv
../../rtl/retry/ldn_retry_recip.sv
ldn_retry_recip_formal.sv
