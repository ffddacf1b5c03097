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
