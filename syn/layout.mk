# 256-QP layout tops on ASAP7, in the variables of OpenROAD-flow-scripts
# UNIT names one unit top (nv_UNIT_layout), built from the layout configuration through its
# wrapper; without it the whole engine (nv_toe_layout) is taken.
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

UNIT ?=
LAYOUT_TOP = $(if $(UNIT),nv_$(UNIT)_layout,nv_toe_layout)

export DESIGN_NAME = $(LAYOUT_TOP)
export DESIGN_NICKNAME = $(LAYOUT_TOP)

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

# Each macro is moved by under half a track onto the via track above its pin column, and that
# track is blocked there, so that its pins are entered along M4 clear of its rails.
export POST_MACRO_PLACE_TCL = $(NV_ROOT)/syn/macro_pin_grid.tcl

# PORT CLOCK LATENCY (ps)
# The trees of the host interface, receive placement and the generator, balanced to 50 ps, reach
# their registers about 420 to 550 ps after the source at WC and 250 to 350 ps at BC, so no one
# latency lies within both corners. Their ports take 260 ps, near the early end of the BC tree.
# The inputs are padded at WC, where a hold buffer adds two to three times the delay that it adds
# at BC, and the outputs are held against the late end of the BC tree (below).
PORT_LATENCY_UNITS = host_if:260 rx_placement:260 pkt_gen:260
export PORT_CLOCK_LATENCY = $(or $(patsubst $(UNIT):%,%,$(filter $(UNIT):%,$(PORT_LATENCY_UNITS))),150)

# Hold repair margin (ps)
export HOLD_SLACK_MARGIN = 20

# OUTPUT HOLD (ps)
# The clock tree hook holds the outputs against the latest BC register plus this margin, through
# a negative minimum output delay, because routing moves the BC tree by up to about 30 ps.
export PORT_HOLD_MARGIN = 30
# The repair after global routing pads the outputs this much more, because detailed routing
# brings the BC tree earlier than global routing estimates, by up to about 80 ps at the early
# registers of receive placement.
export PORT_HOLD_ROUTE_SHIFT = 120

# HOOKS
export POST_FLOORPLAN_TCL = $(NV_ROOT)/syn/reset_release.tcl
export POST_CTS_TCL = $(NV_ROOT)/syn/clock_tree.tcl
export PRE_GLOBAL_ROUTE_TCL = $(NV_ROOT)/syn/output_hold_route.tcl
export POST_GLOBAL_ROUTE_TCL = $(NV_ROOT)/syn/output_hold_route.tcl
export POST_FINAL_REPORT_TCL = $(NV_ROOT)/syn/layout_checks.tcl
