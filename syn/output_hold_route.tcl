# Output hold around the repair after global routing
# Detailed routing brings the BC tree earlier than global routing estimates it, and an output of
# an early register then loses hold that the repair had met (24 ps short in receive placement,
# and still 11 ps short with 50 ps more padding).
# Sourced before the step, this lowers every output's minimum delay by PORT_HOLD_ROUTE_SHIFT for
# the repair. Sourced again after it, it sets the delay back, so that the sign-off checks the
# real requirement.
source [file join [file dirname [info script]] port_clock.tcl]

lassign [port_constraints] port_latency min_delays
set delays [lsort -unique -real [dict values $min_delays]]
if {[dict size $min_delays] != [llength [all_outputs]] || [llength $delays] != 1} {
  error "outputs do not share one minimum output delay before global routing"
}

if {![info exists ::output_hold_lowered]} {
  set ::output_hold_lowered 1
  set shift [expr {-$::env(PORT_HOLD_ROUTE_SHIFT)}]
} else {
  unset ::output_hold_lowered
  set shift $::env(PORT_HOLD_ROUTE_SHIFT)
}
set_output_delay -clock clk_ports -min [expr {[lindex $delays 0] + $shift}] [all_outputs]
