../../rtl/pkg/ldn_pkg.sv
../../rtl/if/ldn_axil_if.sv
../../rtl/if/ldn_reg_if.sv
../../rtl/if/ldn_ctl_if.sv
../../rtl/if/ldn_ctl_rsp_if.sv
../../rtl/csr/ldn_csr_pkg.sv
../../rtl/csr/ldn_csr_map.sv
../../rtl/csr/ldn_csr_decoder.sv
../../rtl/csr/ldn_csr_bridge.sv
../../rtl/csr/ldn_csr_global.sv
../../rtl/csr/ldn_csr_counter.sv
../../rtl/csr/ldn_csr_stats.sv
../../rtl/csr/ldn_csr_ctl.sv
../../rtl/csr/ldn_csr.sv
+incdir+../checkers
../checkers/ldn_csr_checker.sv
../common/ldn_tb_check_pkg.sv
../common/ldn_tb_port_reset.sv
ldn_csr_tb_pkg.sv
ldn_csr_tb_port.sv
ldn_csr_tb_manager.sv
ldn_csr_tb_target.sv
ldn_csr_tb.sv
