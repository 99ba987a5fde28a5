../../rtl/pkg/ldn_pkg.sv
../../rtl/if/ldn_evt_if.sv
../../rtl/if/ldn_resv_if.sv
../../rtl/if/ldn_reg_if.sv
../../rtl/if/ldn_axi_wr_if.sv
../../rtl/sim/fakeram7_128x64.sv
../../rtl/sim/fakeram7_2048x39.sv
../../rtl/sim/fakeram7_256x256.sv
../../rtl/sim/fakeram7_64x256.sv
../../rtl/common/ldn_sram_macro.sv
../../rtl/common/ldn_sram.sv
../../rtl/common/ldn_fifo.sv
../../rtl/event/ldn_event_queue.sv
../../rtl/event/ldn_event_dma.sv
../../rtl/event/ldn_event_regs.sv
../../rtl/event/ldn_event.sv
+incdir+../checkers
../checkers/ldn_fifo_checker.sv
../checkers/ldn_event_queue_checker.sv
../checkers/ldn_event_checker.sv
../common/ldn_tb_check_pkg.sv
ldn_event_tb.sv
