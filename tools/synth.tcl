# gatesyn script: a design configuration at the slow corner, RAMs as macros.
# Settings come from the flow variables of the configuration and the platform's config.mk.
# Usage: gatesyn tools/synth.tcl OUT_DIR

set out_dir [lindex $argv 0]
file mkdir $out_dir
set top $::env(DESIGN_NAME)

proc env_list {name} {
  if {[info exists ::env($name)]} {
    return [string trim $::env($name)]
  }
  return {}
}

# LIBRARIES
# Standard cells first, as the first Liberty sets the time unit (ps); macros come last.
foreach lib [env_list WC_LIB_FILES] {
  read_liberty $lib
}
set_dont_use [env_list DONT_USE_CELLS]
read_lef [concat [env_list TECH_LEF] [env_list SC_LEF] [env_list ADDITIONAL_LEFS]]
set_tie_cells -high [env_list TIEHI_CELL_AND_PORT] -low [env_list TIELO_CELL_AND_PORT] -per_port
set_port_buffer [lindex [env_list MIN_BUF_CELL_AND_PORTS] 0]
set_thread_count [env_list NUM_CORES]

# DESIGN
read_rtl -top $top -ignore_assertions [env_list VERILOG_FILES]
# A configuration may keep every RAM macro that the RTL places, also one whose data nothing
# reads, so that the equivalence check pairs the macros one to one (SYNTH_KEEP_MACROS).
if {[env_list SYNTH_KEEP_MACROS] eq "1"} {
  set_design_rules -same_polarity -keep_macros
} else {
  set_design_rules -same_polarity
}
read_sdc [env_list SDC_FILE]

# The effort is medium unless the configuration names another (SYNTH_EFFORT).
set effort [env_list SYNTH_EFFORT]
if {$effort eq {}} {
  set effort medium
}

# The stages guide eqcheck and leave the netlist as it is.
set stages [env_list SYNTH_STAGES]
if {$stages ne {}} {
  synthesize -effort $effort -stages $stages
} else {
  synthesize -effort $effort
}
write_netlist $out_dir/$top.v

# REPORTS
report_results > $out_dir/results.txt
report_cell_usage -flat > $out_dir/cell_usage.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_memories > $out_dir/memories.txt
report_checks -path_count 20 > $out_dir/worst_paths.txt

# RAM MACROS
# Bits by the macro's name (fakeregfile_DEPTHxWIDTH), area by its Liberty cell.
set macro_count [dict create]
foreach cell [get_cells -filter {is_memory==true} *] {
  dict incr macro_count [get_property $cell ref_name]
}
set ram [open $out_dir/ram_macros.txt w]
puts $ram [format "%-24s %8s %12s %14s" macro count bits area_um2]
set total_count 0
set total_bits 0
set total_area 0.0
foreach name [lsort [dict keys $macro_count]] {
  set count [dict get $macro_count $name]
  if {![regexp {_(\d+)x(\d+)$} $name -> depth width]} {
    error "macro $name: no shape in its name"
  }
  set area [get_property [lindex [get_lib_cells */$name] 0] area]
  set bits [expr {$count * $depth * $width}]
  puts $ram [format "%-24s %8d %12d %14.1f" $name $count $bits [expr {$count * $area}]]
  incr total_count $count
  incr total_bits $bits
  set total_area [expr {$total_area + $count * $area}]
}
puts $ram [format "%-24s %8d %12d %14.1f" total $total_count $total_bits $total_area]
close $ram

# WORST PATHS BY UNIT
# Every endpoint, one line each, is grouped by the first two levels of its instance path;
# the worst endpoint of each group then gets its full path.
report_checks -path_count 100000000 -format end > $out_dir/endpoints.txt
set groups [dict create]
set endpoints [open $out_dir/endpoints.txt r]
while {[gets $endpoints line] >= 0} {
  if {![regexp {^Endpoint (\S+), slack (\S+)(?:, from (\S+))?} $line -> pin slack start]} {
    continue
  }
  set levels [split [lindex [split $pin /] 0] .]
  if {[string first / $pin] < 0} {
    set unit "(outputs)"
  } elseif {[llength $levels] > 1} {
    set unit [lindex $levels 0]
  } else {
    set unit "(top)"
  }
  set block [expr {[llength $levels] > 2 ? [join [lrange $levels 0 1] .] : $unit}]
  foreach key [list $unit $block] {
    if {![dict exists $groups $key]} {
      dict set groups $key [list $slack $pin $start 0 0]
    }
    lassign [dict get $groups $key] worst worst_pin worst_start failing ends
    incr ends
    if {$slack < 0} {
      incr failing
    }
    if {$slack < $worst} {
      set worst $slack
      set worst_pin $pin
      set worst_start $start
    }
    dict set groups $key [list $worst $worst_pin $worst_start $failing $ends]
  }
}
close $endpoints

set table [open $out_dir/unit_slack.txt w]
puts $table [format "%-40s %10s %9s %9s  %s" group worst_ps failing endpoints "worst path"]
foreach key [lsort [dict keys $groups]] {
  lassign [dict get $groups $key] worst worst_pin worst_start failing ends
  puts $table [format "%-40s %10.1f %9d %9d  %s -> %s" $key $worst $failing $ends $worst_start \
    $worst_pin]
}
close $table

set paths [open $out_dir/unit_paths.txt w]
close $paths
foreach key [lsort [dict keys $groups]] {
  if {[string first . $key] >= 0} {
    continue
  }
  set worst_pin [lindex [dict get $groups $key] 1]
  if {[string first / $worst_pin] < 0} {
    report_checks -to [get_ports $worst_pin] >> $out_dir/unit_paths.txt
  } else {
    report_checks -to [get_pins $worst_pin] >> $out_dir/unit_paths.txt
  }
}
