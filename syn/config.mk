# Full-size design on ASAP7, in the variables of OpenROAD-flow-scripts
NV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME = nv_toe_top
export DESIGN_NICKNAME = nv_toe

# Macro models serve simulation only; the macros come from their LEF and Liberty.
export VERILOG_FILES = $(addprefix $(NV_ROOT)/,$(shell grep -v '^syn/models/' $(NV_ROOT)/rtl/nv_toe.f))
export SDC_FILE = $(NV_ROOT)/syn/nv_toe.sdc

# The full-size netlist missed 320 MHz before repair at medium effort (host QP table, event
# buffer lists, completion writer) and meets it at high effort, in about twice the time.
export SYNTH_EFFORT = high

# RAM MACROS
RAM_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
