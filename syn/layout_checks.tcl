# Routing and slack by corner after the final report, for scripts/pnr_check.py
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
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $checks "slack $corner $check none"
    } else {
      puts $checks "slack $corner $check [get_property [lindex $paths 0] slack]"
    }
  }
}
close $checks
