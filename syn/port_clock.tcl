# Latest arrival of clk at a register clock pin, at one corner
proc latest_clock_arrival {corner} {
  sta::redirect_string_begin
  report_clock_latency -clock clk -scenes $corner
  set report [sta::redirect_string_end]
  set latest ""
  foreach line [split $report "\n"] {
    if {[regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $line -> early late]} {
      if {$latest eq "" || $late > $latest} {
        set latest $late
      }
    }
  }
  if {$latest eq ""} {
    error "no latency of clk at corner $corner in report_clock_latency"
  }
  return $latest
}

# Source latency of the port clock and the minimum output delay of every output, as the
# constraints in force hold them
proc port_constraints {} {
  close [file tempfile sdc_path port_constraints.sdc]
  write_sdc -no_timestamp $sdc_path
  set sdc_channel [open $sdc_path]
  set lines [split [read $sdc_channel] "\n"]
  close $sdc_channel
  file delete $sdc_path

  set latency ""
  set min_delays [dict create]
  foreach line $lines {
    if {[regexp {^set_clock_latency -source (-?[0-9.]+) \[get_clocks \{clk_ports\}\]$} $line -> value]} {
      set latency $value
    } elseif {[regexp {^set_output_delay (-?[0-9.]+) -clock \[get_clocks \{clk_ports\}\] .*-min .*\[get_ports \{(.*)\}\]$} \
        $line -> value names]} {
      foreach name $names {
        dict set min_delays $name $value
      }
    }
  }
  if {$latency eq ""} {
    error "no source latency of clk_ports in the constraints"
  }
  return [list $latency $min_delays]
}
