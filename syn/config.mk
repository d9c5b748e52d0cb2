# OpenROAD flow configuration shared by every block
#
# The caller sets DESIGN_NAME and VERILOG_FILES (absolute paths) on the make
# command line. The root Makefile does this for make synth and make pnr.

PMD_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME ?= $(error DESIGN_NAME is not set)
export DESIGN_NICKNAME = $(DESIGN_NAME)
export VERILOG_FILES ?= $(error VERILOG_FILES is not set)
export SDC_FILE = $(PMD_SYN_DIR)/constraints.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Corners, slow for synthesis and both for sign-off
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LIBS ?=
export ADDITIONAL_LEFS ?=
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and macros
export CORE_UTILIZATION ?= 40
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
