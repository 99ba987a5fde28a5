// Packages
pkg/ldn_pkg.sv
retry/ldn_retry_pkg.sv
ingress/ldn_hash_pkg.sv
policy/ldn_policy_pkg.sv
csr/ldn_csr_pkg.sv

// Interfaces
if/ldn_axi_wr_if.sv
if/ldn_axil_if.sv
if/ldn_cls_if.sv
if/ldn_ctl_if.sv
if/ldn_ctl_rsp_if.sv
if/ldn_ctr_rd_if.sv
if/ldn_ctr_wr_if.sv
if/ldn_dec_if.sv
if/ldn_evt_if.sv
if/ldn_fe_if.sv
if/ldn_hz_if.sv
if/ldn_ip_if.sv
if/ldn_pol_if.sv
if/ldn_rt_if.sv
if/ldn_reg_if.sv
if/ldn_resv_if.sv
if/ldn_scrub_if.sv
if/ldn_stat_if.sv
if/ldn_steal_if.sv
if/ldn_time_if.sv

// Common cells
common/ldn_sram.sv
common/ldn_sram_macro.sv
common/ldn_fifo.sv
common/ldn_reset.sv
common/ldn_split_adder.sv
common/ldn_staged_adder.sv

// Units
ingress/ldn_ingress.sv
ingress/ldn_ingress_regs.sv
ingress/ldn_gate_compare.sv
ingress/ldn_ingress_slot.sv
ingress/ldn_tier_key.sv
classify/ldn_classify.sv
classify/ldn_cls_regs.sv
classify/ldn_cls_tcam.sv
classify/ldn_cls_match.sv
classify/ldn_cls_prio.sv
policy/ldn_policy.sv
policy/ldn_policy_advance.sv
policy/ldn_policy_divider.sv
policy/ldn_policy_lookup.sv
policy/ldn_policy_regs.sv
policy/ldn_policy_sweeper.sv
ctr/ldn_ctr_bank.sv
ctr/ldn_ctr_path.sv
ctr/ldn_ctr_wb_pool.sv
ctr/ldn_hazard.sv
ctr/ldn_interp.sv
commit/ldn_commit.sv
commit/ldn_commit_tier.sv
retry/ldn_retry_seed_table.sv
retry/ldn_retry_recip.sv
retry/ldn_retry_lane.sv
retry/ldn_retry_encode.sv
retry/ldn_retry.sv
csr/ldn_csr.sv
csr/ldn_csr_bridge.sv
csr/ldn_csr_counter.sv
csr/ldn_csr_ctl.sv
csr/ldn_csr_decoder.sv
csr/ldn_csr_global.sv
csr/ldn_csr_map.sv
csr/ldn_csr_stats.sv
event/ldn_event.sv
event/ldn_event_dma.sv
event/ldn_event_queue.sv
event/ldn_event_regs.sv
stats/ldn_stats.sv
stats/ldn_stats_bank.sv
stats/ldn_stats_tier.sv
