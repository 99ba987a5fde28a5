# Test registry
#
# One line a test: TEST.<name> := <file list> <top module> <seeds>
# Every test runs in the simulator and under Verilator, once per seed (seeds from 1 up).

TEST.ldn_fifo := dv/common/ldn_fifo_test.f ldn_fifo_tb 1 2 3
TEST.ldn_policy := dv/policy/ldn_policy_test.f ldn_policy_tb 1 2 3
TEST.ldn_classify := dv/classify/ldn_classify_test.f ldn_classify_tb 1 2 3
TEST.ldn_cls_match := dv/classify/ldn_cls_match_test.f ldn_cls_match_tb 1 2 3
TEST.ldn_ingress := dv/ingress/ldn_ingress_test.f ldn_ingress_tb 1 2 3
TEST.ldn_ingress_1tier := dv/ingress/ldn_ingress_1tier_test.f ldn_ingress_tb 1 2
TEST.ldn_event := dv/event/ldn_event_test.f ldn_event_tb 1 2 3
TEST.ldn_stats := dv/stats/ldn_stats_test.f ldn_stats_tb 1 2
TEST.ldn_ctr_path := dv/ctr_path/ldn_ctr_path_test.f ldn_ctr_path_tb 1 2 3
TEST.ldn_ctr_path_1tier := dv/ctr_path/ldn_ctr_path_1tier_test.f ldn_ctr_path_1tier_tb 1 2
TEST.ldn_interp := dv/interp/ldn_interp_test.f ldn_interp_tb 1 2 3
TEST.ldn_commit_bucket := dv/ctr_path/ldn_commit_bucket_test.f ldn_commit_bucket_tb 1
TEST.ldn_csr_decoder := dv/csr/ldn_csr_decoder_test.f ldn_csr_decoder_tb 1 2 3
TEST.ldn_csr := dv/csr/ldn_csr_test.f ldn_csr_tb 1 2 3
TEST.ldn_csr_reduced := dv/csr/ldn_csr_reduced_test.f ldn_csr_reduced_tb 1 2
TEST.ldn_ctr_path_bank := dv/ctr_path/ldn_ctr_path_bank_test.f ldn_ctr_path_bank_tb 1 2
TEST.ldn_ctr_bank := dv/ctr_bank/ldn_ctr_bank_test.f ldn_ctr_bank_tb 1 2 3
TEST.ldn_ctr_bank_8k := dv/ctr_bank/ldn_ctr_bank_8k_test.f ldn_ctr_bank_tb 1 2
TEST.ldn_ref_selftest := dv/model/ldn_ref_selftest.f ldn_ref_selftest_tb 1 2
TEST.ldn_ref_retry_full_allow := dv/model/ldn_ref_retry_full_allow.f ldn_ref_retry_full_allow_tb 1
TEST.ldn_retry_recip := dv/retry/ldn_retry_recip_test.f ldn_retry_recip_tb 1
TEST.ldn_retry := dv/retry/ldn_retry_test.f ldn_retry_tb 1 2 3
