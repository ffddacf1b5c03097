# CLOCK
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

# PORT CLOCK
# Every port faces a register outside the block on the same clock tree, so the port delays count
# from a virtual clock whose source latency stands for that tree at both corners. It is 150 ps
# unless the layout configuration sets PORT_CLOCK_LATENCY for a unit with a deeper tree. Before
# clock tree synthesis the real clock gets the same latency, so that the ports keep their budget
# against ideal registers.
set clk_insertion 150
if {[info exists ::env(PORT_CLOCK_LATENCY)] && $::env(PORT_CLOCK_LATENCY) ne ""} {
  set clk_insertion $::env(PORT_CLOCK_LATENCY)
}
create_clock -name clk_ports -period $clk_period
set_clock_latency -source $clk_insertion [get_clocks clk_ports]
set_clock_latency $clk_insertion [get_clocks clk]

# PORT BUDGETS
# The outside logic may take a fifth of the period at the slow corner, and at the fast corner a
# flop's clock-to-output at least. The outside register needs no hold time of its own. A
# neighbour can see the clock as late as the block's latest register at the fast corner, so
# after clock tree synthesis the layout flow lowers the minimum output delay below zero by the
# time that register's clock comes after the port clock (syn/clock_tree.tcl).
set data_inputs [all_inputs -no_clocks]
set io_max [expr {0.2 * $clk_period}]
set io_min 20

set_input_delay -clock clk_ports -max $io_max $data_inputs
set_input_delay -clock clk_ports -min $io_min $data_inputs
set_output_delay -clock clk_ports -max $io_max [all_outputs]
set_output_delay -clock clk_ports -min 0 [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# RESET
# rst_n is asserted asynchronously and released synchronously to clk, within the input delays
# above. Synthesis sees the net unbuffered with every register as its load, so its recovery and
# removal are left out there. The layout flow removes this exception after the floorplan
# (syn/reset_release.tcl), then buffers the net and times it like any other input.
set_false_path -from [get_ports rst_n]
