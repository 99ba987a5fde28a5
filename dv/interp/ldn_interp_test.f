../../rtl/pkg/ldn_pkg.sv
../../rtl/if/ldn_fe_if.sv
../../rtl/if/ldn_hz_if.sv
../../rtl/if/ldn_ip_if.sv
../../rtl/ctr/ldn_interp.sv
../common/ldn_tb_check_pkg.sv
ldn_interp_tb.sv
