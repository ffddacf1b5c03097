`verilator_config
// Assertions read rst_n in "disable iff", which Verilator counts as a
// synchronous use; no design logic samples the reset synchronously.
lint_off -rule SYNCASYNCNET
// The layout-size configuration is used only by the layout top.
lint_off -rule UNUSEDPARAM -file "*rtl/nv_pkg.sv" -match "*NV_CFG_LAYOUT*"
