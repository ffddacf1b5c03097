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

.PHONY: all ci lint test test-unit test-top elab synth synth-layout equiv gls pnr model formal mutants regs coverage clean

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

synth-layout:
	$(SYNTH_LAYOUT_RUN)

# EQUIVALENCE (outside CI)
equiv:
	$(EQUIV_RUN)

# GATE-LEVEL SIMULATION (outside CI)
# One top-level test on the netlist of synth-layout, with the ASAP7 cell models.
GLS_NETLIST := $(BUILD)/synth-layout/nv_toe_layout.v
GLS_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gls:
	test -s $(GLS_NETLIST)
	mkdir -p $(BUILD)/gls
	{ echo +define+NV_NETLIST; grep -v '^dv/nv_tb_cover.sv' dv/top.f; echo $(GLS_NETLIST); \
	  printf '%s\n' $(GLS_CELLS); } > $(BUILD)/gls/netlist.f
	SIM_RUN="$(SIM_RUN) $(SIM_GATE_OPT)" python3 scripts/run_tests.py --build $(BUILD)/gls \
	  --top-list dv/gls_tests.list --top tb_top --top-files $(RTL_F) $(BUILD)/gls/netlist.f

# LAYOUT (outside CI)
# The 256-QP netlist of synth-layout through the OpenROAD flow, at the slow and fast corners.
pnr:
	test -s $(BUILD)/synth-layout/nv_toe_layout.v
	$(PNR_RUN)
	python3 scripts/pnr_check.py --corners WC BC \
	  --reports $(PNR_WORK)/reports/asap7/nv_toe_layout/base --logs $(PNR_WORK)/logs/asap7/nv_toe_layout/base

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
# Verilator builds the top-level testbench at the layout size, 256 QPs.
coverage:
	python3 scripts/coverage.py --build $(BUILD)/coverage --unit-list dv/unit/units.list \
	  --top-list dv/tests.list --top tb_top --top-files $(RTL_F) dv/top.f --top-param LAYOUT=1 \
	  --top-skip dv/coverage_skip.list --cover-files dv/nv_tb_cover.sv --known dv/known_failures.list \
	  --config dv/coverage.vlt --rtl-list $(RTL_F) --waivers dv/coverage_waivers.txt

# REGISTER TABLE
regs:
	python3 scripts/gen_regs.py

clean:
	rm -rf $(BUILD)
