BUILD ?= build
TOP := nv_toe_top
RTL_F := rtl/nv_toe.f
LAYOUT_F := rtl/nv_toe_layout.f

include tools/tools.mk
# Options of a test marked @random_start=<module> in a test list
SIM_RANDOM_START_OPT := $(call SIM_RANDOM_START,{seed},{module})
export SIM_RUN SIM_SEED_OPT SIM_TOP_OPT SIM_FILES_OPT SIM_COMPILE_ONLY_OPT SIM_RANDOM_START_OPT

VERILATOR_LINT := verilator --lint-only -Wall --timing lint/verilator.vlt
SLANG := slang --quiet

.PHONY: all ci lint test test-unit test-top elab synth model formal mutants regs coverage clean

all: lint test elab

# CI: everything that runs on each landing
ci: lint elab test formal mutants

# LINT
lint:
	$(VERILATOR_LINT) -f $(RTL_F) --top-module $(TOP)
	$(VERILATOR_LINT) -f $(LAYOUT_F) --top-module nv_toe_layout
	$(SLANG) -f $(RTL_F) --top $(TOP)
	$(SLANG) -f $(LAYOUT_F) --top nv_toe_layout
	python3 scripts/gen_regs.py --check

# SIMULATION
test: test-unit test-top

test-unit:
	python3 scripts/run_tests.py --build $(BUILD)/test-unit --unit-list dv/unit/units.list \
	  --known dv/known_failures.list

test-top:
	python3 scripts/run_tests.py --build $(BUILD)/test-top --top-list dv/tests.list \
	  --top tb_top --top-files $(RTL_F) dv/top.f --known dv/known_failures.list

# ELABORATION
elab:
	$(call ELAB_RUN,$(TOP),$(RTL_F))
	$(call ELAB_RUN,nv_toe_layout,$(LAYOUT_F))

# SYNTHESIS (outside CI)
synth:
	$(SYNTH_RUN)

# PROTOCOL MODELS (outside CI)
model:
	$(MAKE) -C model BUILD=$(abspath $(BUILD))/model

# FORMAL
formal:
	$(MAKE) -C formal FORMAL_BUILD=$(abspath $(BUILD))/formal

# MUTANTS
mutants:
	python3 scripts/mutants.py run --table dv/mutants.tsv --tests dv/mutant_tests.list \
	  --enabled dv/mutant_units.list --waivers dv/mutant_waivers.list --build $(BUILD)/mutants

# COVERAGE (outside CI)
# The top-level testbench joins with COVERAGE_TOP=1 because its build takes longer than the units.
COVERAGE_TOP_ARGS := --top-list dv/tests.list --top tb_top --top-files $(RTL_F) dv/top.f

coverage:
	python3 scripts/coverage.py --build $(BUILD)/coverage --unit-list dv/unit/units.list \
	  --rtl-list $(RTL_F) --waivers dv/coverage_waivers.txt $(if $(COVERAGE_TOP),$(COVERAGE_TOP_ARGS))

# REGISTER TABLE
regs:
	python3 scripts/gen_regs.py

clean:
	rm -rf $(BUILD)
