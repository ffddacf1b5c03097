# CLOCK
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

# PORT BUDGETS
# Every port faces a register outside the block. That logic may take a fifth of the
# period at the slow corner, and at the fast corner a flop's clock-to-output at least.
set data_inputs [all_inputs -no_clocks]
set io_max [expr {0.2 * $clk_period}]
set io_min 20

set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# RESET
# The reset net is not buffered until placement, so its recovery and removal paths are left
# out here and only data pins are timed.
set_false_path -from [get_ports rst_n]
