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
# Flops: a synchronous reset stays one cell at the D pin (see the file)
export DFF_MAP_FILE = $(PMD_SYN_DIR)/pmd_dff_map.v

# Keep the units as modules, so synth_stat.txt gives each unit's cells and area
export SYNTH_HIERARCHICAL ?= 1

# Memory macros that pmd_ram_sp and pmd_ram_1r1w can choose
PMD_MACROS = \
	fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
	fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
	fakeram_32x46 fakeram_64x20 fakeram_64x22 fakeram_256x64 fakeram_256x128 fakeram_512x8 \
	fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

# Corners, slow for synthesis and both for sign-off
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LIBS ?= $(foreach macro,$(PMD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export ADDITIONAL_LEFS ?= $(foreach macro,$(PMD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and macros
export CORE_UTILIZATION ?= 40
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
