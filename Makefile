BUILD ?= build
TOP := nv_toe_top
RTL_F := rtl/nv_toe.f
LAYOUT_F := rtl/nv_toe_layout.f

include tools/tools.mk
# Options of a test marked @random_start=<module> in a test list
SIM_RANDOM_START_OPT := $(call SIM_RANDOM_START,{seed},{module})
export SIM_RUN SIM_SEED_OPT SIM_TOP_OPT SIM_FILES_OPT SIM_COMPILE_ONLY_OPT SIM_RANDOM_START_OPT

VERILATOR_LINT := verilator --lint-only -Wall --timing lint/verilator.vlt
SLANG := slang --quiet -Werror
VERIBLE_FORMAT := verible-verilog-format

.PHONY: all ci ci-checks lint test test-unit test-top elab synth synth-layout synth-units equiv equiv-layout gls pnr model formal mutants regs coverage clean

all: lint test elab

# CI: everything that runs on each landing. The checks run side by side under make's jobserver
# with CI_JOBS jobs, and the scripts of tests, mutants and coverage take a job from it for every
# simulation or build past their first, so CI_JOBS bounds the work at once. The longest start first.
CI_JOBS ?= $(shell nproc)

ci:
	$(MAKE) --no-print-directory -j$(CI_JOBS) ci-checks

ci-checks: coverage test-top mutants formal test-unit lint elab

# LINT
lint:
	$(VERILATOR_LINT) -f $(RTL_F) --top-module $(TOP)
	$(VERILATOR_LINT) -f $(LAYOUT_F) --top-module nv_toe_layout
	$(SLANG) -f $(RTL_F) --top $(TOP)
	$(SLANG) -f $(LAYOUT_F) $(addprefix --top ,nv_toe_layout $(LAYOUT_UNITS:%=nv_%_layout))
	python3 scripts/gen_regs.py --check
	@for file in $(wildcard rtl/*.sv); do \
	  $(VERIBLE_FORMAT) --verify $$file > /dev/null || { echo "lint: $$file is not in Verible's format"; exit 1; }; \
	done

# SIMULATION
test: test-unit test-top

test-unit:
	python3 scripts/run_tests.py --build $(BUILD)/test-unit --unit-list dv/unit/units.list \
	  --known dv/known_failures.list

test-top:
	python3 scripts/run_tests.py --build $(BUILD)/test-top --top-list dv/tests.list \
	  --top tb_top --top-files $(RTL_F) dv/top.f --known dv/known_failures.list

# ELABORATION
# Both tops through the synthesis front end, with the RAM macros as black boxes, since synthesis
# takes them from their Liberty and never builds their simulation models. The target fails when
# the front end refuses the design, on any warning not listed with its reason in
# tools/elab_waivers.txt, on a listed warning that no longer appears, and on a log or run record
# that is missing, has a line the check cannot read or counts other warnings than the log shows.
RAM_MACROS := $(shell sed -n 's/^RAM_MACROS = //p' syn/config.mk)

elab:
	test -n "$(RAM_MACROS)"
	mkdir -p $(BUILD)/elab
	$(call ELAB_RUN,$(TOP),$(RTL_F),$(BUILD)/elab/full)
	$(call ELAB_RUN,nv_toe_layout,$(LAYOUT_F),$(BUILD)/elab/layout)
	$(call ELAB_CHECK,$(BUILD)/elab/full $(BUILD)/elab/layout)

# SYNTHESIS (outside CI)
synth:
	$(SYNTH_RUN)

synth-layout:
	$(SYNTH_LAYOUT_RUN)

# Unit tops of the layout configuration, each synthesized and laid out on its own
LAYOUT_UNITS := pkt_gen pipeline event_buffer scheduler timer rx_parser rx_placement host_if

synth-units: $(addprefix synth-unit-,$(LAYOUT_UNITS))

synth-unit-%:
	$(call SYNTH_UNIT_RUN,$*)

# EQUIVALENCE (outside CI)
# Each unit's routed netlist against its RTL; every unit is run and any failure fails the target.
equiv:
	@failed=; for unit in $(LAYOUT_UNITS); do \
	  $(MAKE) --no-print-directory equiv-unit-$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "equiv FAIL:$$failed"; exit 1; fi; echo "equiv: every unit passed"

equiv-unit-%:
	test -s $(call PNR_UNIT_RESULTS,$*)/6_final.v
	$(call EQUIV_UNIT_RUN,$*)

# One unit's synthesized netlist against its RTL
equiv-synth-unit-%:
	$(call EQUIV_UNIT_SYNTH_RUN,$*)

# Whole engine against its RTL, from the netlist of synth-layout
equiv-layout:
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
# Every unit top through synthesis and the OpenROAD flow at the slow and fast corners, then the
# check of routing, router DRC and slack. Every unit is run and any failure fails the target.
pnr:
	@failed=; for unit in $(LAYOUT_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit-$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr FAIL:$$failed"; exit 1; fi; echo "pnr: every unit passed"

pnr-unit-%:
	mkdir -p $(call UNIT_DIR,$*) && date +%s > $(call UNIT_DIR,$*)/pnr_start
	rm -f $(call PNR_UNIT_REPORTS,$*)/6_layout_checks.rpt $(call PNR_UNIT_LOGS,$*)/5_2_route.json \
	  $(call PNR_UNIT_RESULTS,$*)/6_final.v
	$(call SYNTH_UNIT_RUN,$*)
	$(call PNR_UNIT_RUN,$*)
	echo "wall $$(( $$(date +%s) - $$(cat $(call UNIT_DIR,$*)/pnr_start) )) s" > $(call UNIT_DIR,$*)/pnr_time.txt
	python3 scripts/pnr_check.py --corners WC BC --reports $(call PNR_UNIT_REPORTS,$*) \
	  --logs $(call PNR_UNIT_LOGS,$*) > $(call UNIT_DIR,$*)/pnr_check.txt; \
	  status=$$?; cat $(call UNIT_DIR,$*)/pnr_check.txt $(call UNIT_DIR,$*)/pnr_time.txt; exit $$status

# Clock tree of one unit, without routing: the flow up to clock tree synthesis, then the tree's
# latency at each corner
pnr-cts-unit-%:
	rm -f $(call PNR_UNIT_REPORTS,$*)/4_clock_tree.rpt
	$(call SYNTH_UNIT_RUN,$*)
	$(call PNR_UNIT_CTS_RUN,$*)
	cat $(call PNR_UNIT_REPORTS,$*)/4_clock_tree.rpt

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

# COVERAGE
# Verilator builds the top-level testbench at the layout size, 256 QPs, and the unit testbenches
# at their own sizes. The RTL compiles at -O1 and the testbench classes at -O0, since at -O1 the
# classes took far longer to compile than to run, and -O2 ran no faster.
# COVERAGE_RUN_JOBS caps the simulations at once, 0 for one a core.
COVERAGE_RUN_JOBS ?= 0

coverage:
	python3 scripts/coverage.py --build $(BUILD)/coverage --unit-list dv/unit/units.list \
	  --run-jobs $(COVERAGE_RUN_JOBS) --top-list dv/tests.list --top tb_top --top-files $(RTL_F) dv/top.f --top-param LAYOUT=1 \
	  --top-skip dv/coverage_skip.list --cover-files dv/nv_tb_cover.sv --cover-gaps dv/coverage_gaps.list \
	  --known dv/known_failures.list dv/coverage_known.list \
	  --config dv/coverage.vlt --rtl-list $(RTL_F) --waivers dv/coverage_waivers.txt

# REGISTER TABLE
regs:
	python3 scripts/gen_regs.py

clean:
	rm -rf $(BUILD)
