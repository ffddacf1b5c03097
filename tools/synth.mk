# Synthesis run: the flow variables of syn/config.mk over those of the ASAP7 platform
SHELL := /bin/bash
SYNTH_DIR ?= build/synth

export PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
include syn/config.mk
include $(PLATFORM_DIR)/config.mk
export NUM_CORES ?= $(shell nproc)

.PHONY: synth
synth:
	mkdir -p $(SYNTH_DIR)
	set -o pipefail; gatesyn --run-record $(SYNTH_DIR)/run.json \
	  tools/synth.tcl $(SYNTH_DIR) 2>&1 | tee $(SYNTH_DIR)/synth.log
