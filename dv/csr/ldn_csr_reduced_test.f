-F ldn_csr_test.f
ldn_csr_reduced_tb.sv
