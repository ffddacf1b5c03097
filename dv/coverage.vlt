`verilator_config

// Testbench and macro model lines are not counted, which also shortens the build
coverage_off -file "dv/*"
coverage_off -file "syn/*"
