# one unit of the bridge at the default sizes, synthesis only: UNIT names the
# module and ABC_AREA picks the mapping script. Every other setting is the
# full-size synthesis's own.
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(patsubst dcb_%,%,$(UNIT))
export FLOW_VARIANT = base
export VERILOG_TOP_PARAMS =

UNITS_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
include $(UNITS_DIR)/../config.mk

export SDC_FILE = $(UNITS_DIR)/constraint.sdc
