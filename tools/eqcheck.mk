# Equivalence check: a synthesized netlist against the RTL of the same configuration
SHELL := /bin/bash
SYNTH_CONFIG ?= syn/layout.mk
SYNTH_DIR ?= build/synth-layout
EQCHECK_DIR ?= build/eqcheck
EQCHECK_WALL_S ?= 5400
EQCHECK_RSS_GB ?= 8

export PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
include $(SYNTH_CONFIG)
include $(PLATFORM_DIR)/config.mk
export NUM_CORES ?= $(shell nproc)

NETLIST ?= $(SYNTH_DIR)/$(DESIGN_NAME).v
STAGES := $(SYNTH_DIR)/stages
INPUTS := $(EQCHECK_DIR)/in

# An x of the RTL (reads past the end of an array, undriven bits) may take any value in the
# netlist, as the synthesizer is allowed to choose it. The findings of the reference decide.
X_KINDS := x|undriven|full_case|parallel_case

.PHONY: eqcheck
eqcheck:
	test -s $(NETLIST) || { echo "no netlist $(NETLIST): run synthesis first"; exit 1; }
	test -f $(STAGES)/ladder.txt || { echo "no stages in $(STAGES): run synthesis with SYNTH_STAGES"; exit 1; }
	rm -rf $(EQCHECK_DIR)
	mkdir -p $(INPUTS)

# REFERENCE
	set -o pipefail; gatesyn ref --top $(DESIGN_NAME) --ignore-assertions \
	  $(addprefix --lib ,$(ADDITIONAL_LIBS)) $(addprefix --blackbox ,$(RAM_MACROS)) \
	  --findings $(INPUTS)/ref.findings -o $(INPUTS)/ref.v $(VERILOG_FILES) 2>&1 | tee $(EQCHECK_DIR)/ref.log
	test -s $(INPUTS)/ref.v

# CANDIDATE
	cp $(NETLIST) $(INPUTS)/net.v
	cp -r $(STAGES) $(INPUTS)/stages

# JOB
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(DESIGN_NAME)'"; \
	  echo "verilog_design2_top: '$(DESIGN_NAME)'"; \
	  echo "liberty_files: [$(subst $() $(),$(comma) ,$(foreach lib,$(WC_LIB_FILES),'$(lib)'))]"; \
	  echo "mode: replace"; \
	  if grep -Eq '^($(X_KINDS))\b' $(INPUTS)/ref.findings; then \
	    echo "golden_x: dont_care"; else echo "golden_x: free"; fi; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(NUM_CORES)"; \
	  echo "budget_wall_s: $(EQCHECK_WALL_S)"; \
	  echo "budget_rss_gb: $(EQCHECK_RSS_GB)"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqcheck.log'"; \
	} > $(EQCHECK_DIR)/job.yaml
	cat $(EQCHECK_DIR)/job.yaml

# PROOF
# Only exit 0 passes: 1 is a difference, 2 no answer within the budget.
	cd "$$(realpath $(EQCHECK_DIR))" && eqcheck --config job.yaml

comma := ,

# EARLIER RTL AGAINST THIS NETLIST
# The reference of GOLDEN_ROOT (a copy of the earlier tree) against the netlist synthesized from
# this tree, for a change of the RTL that must keep the ports cycle-exact. The job is that of
# eqcheck, so registers are matched by function and renamed ones need no map.
# BOX_RENAME lists old:new instance prefixes for macros that the change moved into another
# module, applied to a copy of the netlist, since the check pairs boxes by name.
GOLDEN_ROOT ?=
BOX_RENAME ?=
RENAMED_NETLIST = $(EQCHECK_DIR)-netlist/$(notdir $(NETLIST))
GOLDEN_FILES = $(addprefix $(GOLDEN_ROOT)/,$(shell grep -v '^syn/models/' $(GOLDEN_ROOT)/rtl/nv_toe.f) \
  $(shell grep -v '^-f ' $(GOLDEN_ROOT)/rtl/nv_toe_layout.f))

.PHONY: eqcheck-golden
eqcheck-golden:
	test -f $(GOLDEN_ROOT)/rtl/nv_toe.f || { echo "no earlier tree in '$(GOLDEN_ROOT)'"; exit 1; }
	mkdir -p $(dir $(RENAMED_NETLIST))
	sed $(foreach pair,$(BOX_RENAME),-e 's/\\$(subst .,\.,$(word 1,$(subst :, ,$(pair))))\./\\$(word 2,$(subst :, ,$(pair)))./g') \
	  -e '' $(NETLIST) > $(RENAMED_NETLIST)
	$(MAKE) --no-print-directory -f tools/eqcheck.mk VERILOG_FILES="$(GOLDEN_FILES)" \
	  NETLIST=$(RENAMED_NETLIST) eqcheck
