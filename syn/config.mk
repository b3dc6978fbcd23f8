export PLATFORM = asap7
export DESIGN_NAME ?= dcb_top
export DESIGN_NICKNAME ?= dcb

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
PROJECT_DIR := $(abspath $(SYN_DIR)/..)

export VERILOG_FILES = $(foreach f,$(shell grep -v '^\s*-' $(PROJECT_DIR)/rtl/dcb_top.f),$(PROJECT_DIR)/$(f))
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl
export VERILOG_DEFINES = -DDCB_MACROS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Units are kept as modules, so ABC maps one at a time. Flat, it did not finish in two hours.
export SYNTH_HIERARCHICAL ?= 1
# The area script maps in one pass. The speed script repeats its mapping five
# times and spent over an hour on the snoop tracker's entry array alone.
export ABC_AREA ?= 1
export VERILOG_TOP_PARAMS ?=
export SDC_FILE = $(SYN_DIR)/constraint.sdc

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=

# macros of the RAM wrappers
MACROS := fakeregfile_128x64 fakeregfile_32x46 fakeram7_256x256
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.5

# the header pool and tracker tables are multi-ported register arrays by design
export SYNTH_MEMORY_MAX_BITS = 16384
