# Commands of the simulator, synthesis, layout and equivalence tools

SIM_VERSION_CMD := poppy --version
SYN_VERSION_CMD := gatesyn --version

# Simulation: compile and run in one call, exit 1 on $error or a failed assertion. The RTL sets no
# time unit; the testbenches do, and the RTL takes theirs rather than a warning of the mix.
SIM_RUN := poppy sim --cache $(BUILD)/simcache --timescale 1ns/1ps
SIM_SEED_OPT := --seed
SIM_TOP_OPT := --top
SIM_FILES_OPT := -f
# Random two-state start of the named module
SIM_RANDOM_START = --two-state=random:$(1) --two-state-module $(2)

# Elaboration check: refuses latches, combinational loops, undriven and multiply driven nets.
# $(1) is the top, $(2) its file list and $(3) the path of RUN.log, RUN.run.json and
# RUN.cases (case statements and selects the check could not prove complete or in range), and
# the RAM macros in $(RAM_MACROS) stay black boxes, as in synthesis. The log is printed too.
ELAB_RUN = rm -f $(3).log $(3).run.json $(3).cases; \
  gatesyn --run-record $(3).run.json lint --top $(1) --rules chip --no-latches --cases $(3).cases \
  $(addprefix --blackbox ,$(RAM_MACROS)) -f $(2) > $(3).log 2>&1; \
  status=$$?; cat $(3).log; exit $$status
# Every warning of the runs in $(1) must be listed in elab_waivers.txt with its reason
ELAB_CHECK = python3 tools/elab_check.py --waivers tools/elab_waivers.txt $(1)
SIM_COMPILE_ONLY_OPT := --lint-only

# Synthesis of the full-size design at the slow corner, RAMs as macros
SYNTH_RUN = $(MAKE) --no-print-directory -f tools/synth.mk SYNTH_DIR=$(BUILD)/synth synth

# Synthesis of the 256-QP layout top, with the inner stages that the equivalence check reads
SYNTH_LAYOUT_RUN = $(MAKE) --no-print-directory -f tools/synth.mk SYNTH_CONFIG=syn/layout.mk \
  SYNTH_DIR=$(BUILD)/synth-layout SYNTH_STAGES=$(BUILD)/synth-layout/stages synth

# The same for one unit top of the layout configuration: $(1) is the unit
UNIT_DIR = $(BUILD)/units/$(1)
SYNTH_UNIT_RUN = $(MAKE) --no-print-directory -f tools/synth.mk SYNTH_CONFIG=syn/layout.mk UNIT=$(1) \
  SYNTH_DIR=$(call UNIT_DIR,$(1))/synth SYNTH_STAGES=$(call UNIT_DIR,$(1))/synth/stages synth

# Equivalence of the 256-QP netlist with its RTL, from the stages of SYNTH_LAYOUT_RUN
EQUIV_RUN = $(MAKE) --no-print-directory -f tools/eqcheck.mk SYNTH_CONFIG=syn/layout.mk \
  SYNTH_DIR=$(BUILD)/synth-layout EQCHECK_DIR=$(BUILD)/eqcheck eqcheck

# Equivalence of one unit's routed netlist with its RTL, from the stages of SYNTH_UNIT_RUN
EQUIV_UNIT_RUN = $(MAKE) --no-print-directory -f tools/eqcheck.mk SYNTH_CONFIG=syn/layout.mk UNIT=$(1) \
  SYNTH_DIR=$(call UNIT_DIR,$(1))/synth NETLIST=$(call PNR_UNIT_RESULTS,$(1))/6_final.v \
  EQCHECK_DIR=$(call UNIT_DIR,$(1))/eqcheck eqcheck

# The same on one unit's synthesized netlist, for a unit that has not been routed
EQUIV_UNIT_SYNTH_RUN = $(MAKE) --no-print-directory -f tools/eqcheck.mk SYNTH_CONFIG=syn/layout.mk UNIT=$(1) \
  SYNTH_DIR=$(call UNIT_DIR,$(1))/synth EQCHECK_DIR=$(call UNIT_DIR,$(1))/eqcheck_synth eqcheck

# Gate-level simulation: cell models without their timing
SIM_GATE_OPT := -nospecify

# Clock tree skew limit of the router (-max_skew, 50 ps) for the units with the deepest trees.
# Without it the tree's skew on receive placement and the generator stayed near a tenth of the
# period (about 310 ps), which the hold repair then paid for. The flow's own options are kept.
PNR_SKEW_UNITS := rx_placement host_if pkt_gen
PNR_CTS_ARGS := -sink_clustering_enable -repair_clock_nets -max_skew 50

# Layout of one unit's 256-QP netlist by the OpenROAD flow with the router in place of openroad.
# The first call copies the netlist in; -o then keeps later calls from redoing every stage.
PNR_UNIT_WORK = $(abspath $(call UNIT_DIR,$(1))/pnr)
PNR_UNIT_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/layout.mk) \
  UNIT=$(1) WORK_HOME=$(call PNR_UNIT_WORK,$(1)) OPENROAD_EXE=$(shell command -v laypnr) \
  $(if $(filter $(PNR_SKEW_UNITS),$(1)),CTS_ARGS="$(PNR_CTS_ARGS)") \
  SYNTH_NETLIST_FILES=$(abspath $(call UNIT_DIR,$(1))/synth/nv_$(1)_layout.v)
PNR_UNIT_RESULTS = $(call PNR_UNIT_WORK,$(1))/results/asap7/nv_$(1)_layout/base
PNR_UNIT_REPORTS = $(call PNR_UNIT_WORK,$(1))/reports/asap7/nv_$(1)_layout/base
PNR_UNIT_LOGS = $(call PNR_UNIT_WORK,$(1))/logs/asap7/nv_$(1)_layout/base
PNR_UNIT_RUN = $(call PNR_UNIT_FLOW,$(1)) synth && $(call PNR_UNIT_FLOW,$(1)) \
  -o $(call PNR_UNIT_RESULTS,$(1))/1_2_yosys.v -o $(call PNR_UNIT_RESULTS,$(1))/1_2_yosys.sdc finish
# The same up to clock tree synthesis only
PNR_UNIT_CTS_RUN = $(call PNR_UNIT_FLOW,$(1)) synth && $(call PNR_UNIT_FLOW,$(1)) \
  -o $(call PNR_UNIT_RESULTS,$(1))/1_2_yosys.v -o $(call PNR_UNIT_RESULTS,$(1))/1_2_yosys.sdc cts
