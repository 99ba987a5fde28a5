../../rtl/pkg/ldn_pkg.sv
../../rtl/if/ldn_axil_if.sv
../../rtl/csr/ldn_csr_pkg.sv
../../rtl/csr/ldn_csr_map.sv
../../rtl/csr/ldn_csr_decoder.sv
+incdir+../checkers
../checkers/ldn_csr_checker.sv
../common/ldn_tb_check_pkg.sv
../common/ldn_tb_port_reset.sv
ldn_csr_tb_pkg.sv
ldn_csr_tb_port.sv
ldn_csr_tb_manager.sv
ldn_csr_tb_child.sv
ldn_csr_decoder_tb.sv
