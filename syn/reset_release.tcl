# Release of rst_n from placement on
# The interface has rst_n released synchronously to clk, within the port's input delays. The SDC
# leaves it untimed for synthesis, where the net is not yet buffered, so the exception is removed
# here and the flow buffers the net and times its recovery and removal like any input path.
unset_path_exceptions -from [get_ports rst_n]

if {[llength [find_timing_paths -from [get_ports rst_n] -to [all_registers -async_pins] \
    -path_delay min_max]] == 0} {
  error "rst_n reaches no asynchronous register pin in the timing graph"
}
