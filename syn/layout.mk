# 256-QP layout top on ASAP7, in the variables of OpenROAD-flow-scripts
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export DESIGN_NAME = nv_toe_layout
export DESIGN_NICKNAME = nv_toe_layout

export VERILOG_FILES = $(addprefix $(NV_ROOT)/,$(shell grep -v '^syn/models/' $(NV_ROOT)/rtl/nv_toe.f) \
  $(shell grep -v '^-f ' $(NV_ROOT)/rtl/nv_toe_layout.f))

# The equivalence check pairs the macros one to one, so synthesis keeps those whose data
# nothing reads.
export SYNTH_KEEP_MACROS = 1

# LAYOUT
# The flow takes the netlist of synthesis (SYNTH_NETLIST_FILES, given by make pnr) and skips its own.
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export TNS_END_PERCENT = 100

# The clock is still missed by several hundred ps, where incremental repair after global
# routing can leave the detailed router stuck (DRT-9419), so that repair is skipped.
export SKIP_INCREMENTAL_REPAIR = 1

export POST_FINAL_REPORT_TCL = $(NV_ROOT)/syn/layout_checks.tcl
