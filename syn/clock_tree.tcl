# Clock tree after clock tree synthesis, by corner, and the outputs' hold against it
source [file join [file dirname [info script]] port_clock.tcl]

set tree_report $::env(REPORTS_DIR)/4_clock_tree.rpt

sta::redirect_file_begin $tree_report
foreach corner $::env(CORNERS) {
  puts "corner $corner"
  report_clock_latency -clock clk -scenes $corner
}
sta::redirect_file_end

report_cts -out_file $::env(REPORTS_DIR)/4_cts_summary.rpt

# OUTPUT HOLD
# A neighbour's register on the balanced chip tree can see the clock as late as the latest of the
# unit's own registers at BC. The outputs are therefore held against that arrival plus
# PORT_HOLD_MARGIN, which covers the tree's shift in routing, through a negative minimum output
# delay. The hold repair after global routing then pads them.
lassign [port_constraints] port_latency min_delays
set tree_latest [latest_clock_arrival BC]
set hold_skew [expr {max(0, int(ceil($tree_latest + $::env(PORT_HOLD_MARGIN) - $port_latency)))}]
set_output_delay -clock clk_ports -min [expr {-$hold_skew}] [all_outputs]

set tree_channel [open $tree_report a]
puts $tree_channel "output hold: port latency $port_latency, latest BC register $tree_latest, minimum output delay [expr {-$hold_skew}]"
close $tree_channel
