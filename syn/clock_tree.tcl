# Clock tree after clock tree synthesis, by corner, for the choice of the port latency
set tree_report $::env(REPORTS_DIR)/4_clock_tree.rpt

sta::redirect_file_begin $tree_report
foreach corner $::env(CORNERS) {
  puts "corner $corner"
  report_clock_latency -clock clk -scenes $corner
}
sta::redirect_file_end

report_cts -out_file $::env(REPORTS_DIR)/4_cts_summary.rpt
