../../rtl/pkg/ldn_pkg.sv
../../rtl/if/ldn_ctr_rd_if.sv
../../rtl/if/ldn_ctr_wr_if.sv
../../rtl/if/ldn_resv_if.sv
../../rtl/if/ldn_scrub_if.sv
../../rtl/common/ldn_sram.sv
../../rtl/ctr/ldn_ctr_wb_pool.sv
../../rtl/ctr/ldn_ctr_bank.sv
ldn_sram_words.sv
ldn_ctr_wb_pool_entries.sv
ldn_ctr_bank_formal.sv
