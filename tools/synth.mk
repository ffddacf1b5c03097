# Synthesis run: the flow variables of a design configuration over those of the ASAP7 platform
SHELL := /bin/bash
SYNTH_DIR ?= build/synth
SYNTH_CONFIG ?= syn/config.mk

export PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
include $(SYNTH_CONFIG)
include $(PLATFORM_DIR)/config.mk
export NUM_CORES ?= $(shell nproc)

# Inner stages for the equivalence checker, written where SYNTH_STAGES names a folder
export SYNTH_STAGES ?=

.PHONY: synth
synth:
	mkdir -p $(SYNTH_DIR)
	set -o pipefail; gatesyn --run-record $(SYNTH_DIR)/run.json \
	  tools/synth.tcl $(SYNTH_DIR) 2>&1 | tee $(SYNTH_DIR)/synth.log
