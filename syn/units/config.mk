# one unit of the bridge at the default sizes, synthesis only: UNIT names the
# module and ABC_AREA picks the mapping script
export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(patsubst dcb_%,%,$(UNIT))
export FLOW_VARIANT = base

UNITS_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
PROJECT_DIR := $(abspath $(UNITS_DIR)/../..)

export VERILOG_FILES = $(foreach f,$(shell grep -v '^\s*-' $(PROJECT_DIR)/rtl/dcb_top.f),$(PROJECT_DIR)/$(f))
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl
export VERILOG_DEFINES = -DDCB_MACROS
export VERILOG_TOP_PARAMS =
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ABC_AREA ?= 1
export SDC_FILE = $(UNITS_DIR)/constraint.sdc

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=

# macros of the RAM wrappers at the default sizes
MACROS := fakeregfile_128x64 fakeregfile_32x46 fakeram7_256x256
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# register arrays stay in flops, as in the full-size synthesis
export SYNTH_MEMORY_MAX_BITS = 16384
