# one unit of the bridge at reduced sizes: UNIT names the module, PARAMS holds
# its parameter overrides as name/value pairs, SIZE tags the run folder
export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(patsubst dcb_%,%,$(UNIT))
export FLOW_VARIANT = $(SIZE)

PNR_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
PROJECT_DIR := $(abspath $(PNR_DIR)/../..)

export VERILOG_FILES = $(foreach f,$(shell grep -v '^\s*-' $(PROJECT_DIR)/rtl/dcb_top.f),$(PROJECT_DIR)/$(f))
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl
export VERILOG_DEFINES = -DDCB_MACROS
export VERILOG_TOP_PARAMS = $(PARAMS)
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 0
export SDC_FILE = $(PNR_DIR)/constraint.sdc

# timing at both corners, slow corner for optimization
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=

# every macro the RAM wrappers can pick
MACROS := fakeram7_256x256 fakeram7_2048x39 fakeram7_64x256 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# register arrays stay in flops, as in the full-size synthesis
export SYNTH_MEMORY_MAX_BITS = 16384

export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY ?= 0.55
export TNS_END_PERCENT = 100
export SKIP_LAST_GASP ?= 1
