// Every bound checker, for the top-level testbench
+incdir+.
ldn_fifo_checker.sv
ldn_ingress_checker.sv
ldn_classify_checker.sv
ldn_policy_checker.sv
ldn_policy_divider_checker.sv
ldn_ctr_bank_checker.sv
ldn_ctr_wb_pool_checker.sv
ldn_hazard_checker.sv
ldn_commit_tier_checker.sv
ldn_commit_checker.sv
ldn_csr_checker.sv
ldn_event_queue_checker.sv
ldn_event_checker.sv
ldn_stats_tier_checker.sv
ldn_stats_checker.sv
ldn_top_checker.sv
ldn_top_cover.sv
ldn_ctr_cover.sv
ldn_event_cover.sv
ldn_policy_cover.sv
ldn_commit_tier_cover.sv
ldn_commit_cover.sv
