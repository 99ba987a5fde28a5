-F ldn_ctr_path_test.f
ldn_ctr_path_1tier_tb.sv
