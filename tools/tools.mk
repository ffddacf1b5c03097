# Commands of the simulator, synthesis, layout and equivalence tools

SIM_VERSION_CMD := poppy --version
SYN_VERSION_CMD := gatesyn --version

# Simulation: compile and run in one call, exit 1 on $error or a failed assertion
SIM_RUN := poppy sim --cache $(BUILD)/simcache
SIM_SEED_OPT := --seed
SIM_TOP_OPT := --top
SIM_FILES_OPT := -f
# Random two-state start of the named module
SIM_RANDOM_START = --two-state=random:$(1) --two-state-module $(2)

# Elaboration check: refuses latches, combinational loops, undriven and multiply driven nets
ELAB_RUN = gatesyn lint --top $(1) --rules chip --no-latches -f $(2)
SIM_COMPILE_ONLY_OPT := --lint-only

# Synthesis of the full-size design at the slow corner, RAMs as macros
SYNTH_RUN = $(MAKE) --no-print-directory -f tools/synth.mk SYNTH_DIR=$(BUILD)/synth synth

# Synthesis of the 256-QP layout top, with the inner stages that the equivalence check reads
SYNTH_LAYOUT_RUN = $(MAKE) --no-print-directory -f tools/synth.mk SYNTH_CONFIG=syn/layout.mk \
  SYNTH_DIR=$(BUILD)/synth-layout SYNTH_STAGES=$(BUILD)/synth-layout/stages synth

# Equivalence of the 256-QP netlist with its RTL, from the stages of SYNTH_LAYOUT_RUN
EQUIV_RUN = $(MAKE) --no-print-directory -f tools/eqcheck.mk SYNTH_CONFIG=syn/layout.mk \
  SYNTH_DIR=$(BUILD)/synth-layout EQCHECK_DIR=$(BUILD)/eqcheck eqcheck

# Gate-level simulation: cell models without their timing
SIM_GATE_OPT := -nospecify

# Layout of the 256-QP netlist by the OpenROAD flow with the router in place of openroad.
# The first call copies the netlist in; -o then keeps later calls from redoing every stage.
PNR_WORK = $(abspath $(BUILD)/pnr)
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/layout.mk) \
  WORK_HOME=$(PNR_WORK) OPENROAD_EXE=$(shell command -v laypnr) \
  SYNTH_NETLIST_FILES=$(abspath $(BUILD)/synth-layout/nv_toe_layout.v)
PNR_RESULTS = $(PNR_WORK)/results/asap7/nv_toe_layout/base
PNR_RUN = $(PNR_FLOW) synth && $(PNR_FLOW) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish
