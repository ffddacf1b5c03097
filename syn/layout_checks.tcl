# Routing and slack by corner after the final report, for scripts/pnr_check.py
source [file join [file dirname [info script]] port_clock.tcl]

set checks [open $::env(REPORTS_DIR)/6_layout_checks.rpt w]

# UNROUTED NETS
# A signal net with two or more pins and no wire is counted.
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $checks "signal_nets $signal_nets"
puts $checks "unrouted_nets $unrouted"
puts $checks "routed [design_is_routed]"

# SLACK BY CORNER
# Setup and hold take every path group, the reset's included. Recovery and removal take the
# paths to asynchronous register pins alone.
set async_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  foreach {check delay endpoints} {setup max all hold min all recovery max async removal min async} {
    set to_args {}
    if {$endpoints eq "async"} {
      set to_args [list -to $async_pins]
    }
    set paths {}
    if {$endpoints eq "all" || [llength $async_pins] > 0} {
      set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
        -sort_by_slack {*}$to_args]
    }
    if {[llength $paths] == 0} {
      puts $checks "slack $corner $check none"
    } else {
      puts $checks "slack $corner $check [get_property [lindex $paths 0] slack]"
    }
  }
}

# OUTPUT HOLD AGAINST THE BC TREE
# The outputs must be held against the latest register of the routed BC tree. The loosest
# output sets the skew that the constraints cover.
lassign [port_constraints] port_latency min_delays
set unheld 0
set loosest ""
foreach port [all_outputs] {
  set name [get_property $port full_name]
  if {![dict exists $min_delays $name]} {
    incr unheld
  } elseif {$loosest eq "" || [dict get $min_delays $name] > $loosest} {
    set loosest [dict get $min_delays $name]
  }
}
puts $checks "port_clock_latency $port_latency"
puts $checks "outputs_without_min_delay $unheld"
if {$loosest eq ""} {
  puts $checks "output_hold_skew none"
} else {
  puts $checks "output_hold_skew [expr {-$loosest}]"
}
puts $checks "tree_BC_latest [latest_clock_arrival BC]"
close $checks
