../../rtl/pkg/ldn_pkg.sv
../../rtl/retry/ldn_retry_pkg.sv
../../rtl/retry/ldn_retry_seed_table.sv
../../rtl/retry/ldn_retry_recip.sv
ldn_retry_recip_formal.sv
