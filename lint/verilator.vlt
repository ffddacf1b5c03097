`verilator_config
// Assertions read rst_n in "disable iff", which Verilator counts as a
// synchronous use; no design logic samples the reset synchronously.
lint_off -rule SYNCASYNCNET
// Package constants are shared; one unit, or the full-size top, uses a part.
lint_off -rule UNUSEDPARAM -file "*rtl/nv_pkg.sv"
