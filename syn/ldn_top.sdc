# Loden-RL timing constraints (ASAP7, times in ps)

set clock_period 1739
set io_max_delay [expr {$clock_period * 0.30}]

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Budget every port but the clock, the synchronous reset included
#
# Port delays count from the clock at one of the block's own registers, so
# after clock tree synthesis they follow the insertion delay as the registers
# of a neighbouring block on the same tree would. Counted from the clk port,
# hold at the inputs needed more buffers than the layout may add.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set reference [lindex [all_registers -clock_pins] 0]
set_input_delay -clock clk -reference_pin $reference -max $io_max_delay $inputs
set_output_delay -clock clk -reference_pin $reference -max $io_max_delay [all_outputs]

# Minimum budgets
#
# An input may change from the clock edge on, and an output holds for 30 ps
# after it, so the clocks of two units may differ by up to 30 ps at their
# boundary before hold fails there.
set_input_delay -clock clk -reference_pin $reference -min 0 $inputs
set_output_delay -clock clk -reference_pin $reference -min -30 [all_outputs]

# Port drive and load (fF)
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3 [all_outputs]

# No input reaches an output without a register between, so the two port
# budgets never meet on one path. The time gate compare runs from s_req_tdata
# into the ingress hold registers within the input budget.
