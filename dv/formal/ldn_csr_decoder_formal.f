../../rtl/pkg/ldn_pkg.sv
../../rtl/csr/ldn_csr_pkg.sv
../../rtl/csr/ldn_csr_map.sv
../../rtl/csr/ldn_csr_decoder.sv
ldn_csr_decoder_formal.sv
