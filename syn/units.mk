# each unit synthesized alone at the default sizes with the stock OpenROAD flow,
# then timed at the slow corner against one SDC, outside CI
UNITS_WORK := $(CURDIR)/$(BUILD)/synth_units
UNITS := filter link_rx in_tracker out_tracker conflict link_tx contain fab_in fab_out regs
UNITS_PARALLEL ?= 4
UNITS_TIME_LIMIT ?= 5400

# The area script is used for every unit, as in make synth, so that the unit
# figures compare with the full-size ones. The speed script ran for over an
# hour on the snoop tracker's entry array.
ABC_AREA_DEFAULT ?= 1
units_abc_area = $(or $(ABC_AREA_$(1)),$(ABC_AREA_DEFAULT))

units_netlist = $(UNITS_WORK)/results/asap7/$(1)/base/1_2_yosys.v
UNITS_RTL := $(shell grep -v '^\s*-' rtl/dcb_top.f 2>/dev/null) syn/units/config.mk syn/config.mk

.PHONY: synth-units synth-units-sta $(addprefix synth-unit-,$(UNITS))

synth-units:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	-@$(MAKE) --no-print-directory -k -j$(UNITS_PARALLEL) $(addprefix synth-unit-,$(UNITS))
	python3 scripts/synth_units.py $(UNITS_WORK) $(UNITS)

# timing only, on the netlists already built
synth-units-sta:
	-@$(MAKE) --no-print-directory -k -j$(UNITS_PARALLEL) $(addprefix $(UNITS_WORK)/sta_,$(addsuffix .log,$(UNITS)))
	python3 scripts/synth_units.py $(UNITS_WORK) $(UNITS)

$(addprefix synth-unit-,$(UNITS)): synth-unit-%: $(UNITS_WORK)/sta_%.log

$(UNITS_WORK)/sta_%.log: $(UNITS_WORK)/results/asap7/%/base/1_2_yosys.v syn/units/constraint.sdc syn/units/sta.tcl syn/sta.tcl
	STA_DESIGN=dcb_$* NETLIST=$< SDC_FILE=$(CURDIR)/syn/units/constraint.sdc \
	  PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 sta -no_init -exit syn/units/sta.tcl > $@.tmp 2>&1
	mv $@.tmp $@

# make would delete the netlists as intermediate files once timed
.PRECIOUS: $(UNITS_WORK)/results/asap7/%/base/1_2_yosys.v

# The time limit stops the unit's whole process group and leaves a failure
# record for the table. It catches a mapping that hangs or runs away.
$(UNITS_WORK)/results/asap7/%/base/1_2_yosys.v: $(UNITS_RTL)
	@mkdir -p $(UNITS_WORK)
	@rm -f $(UNITS_WORK)/synth_$*.failed
	@echo "synth-units: $* started $$(date -u +%H:%M:%S)"
	@rc=0; TERM=xterm TMPDIR=/tmp timeout -k 60 $(UNITS_TIME_LIMIT) $(MAKE) -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(CURDIR)/syn/units/config.mk WORK_HOME=$(UNITS_WORK) UNIT=dcb_$* \
	    ABC_AREA=$(call units_abc_area,$*) $@ > $(UNITS_WORK)/synth_$*.log 2>&1 || rc=$$?; \
	  echo "synth-units: $* finished with status $$rc at $$(date -u +%H:%M:%S)"; \
	  if [ $$rc -ne 0 ]; then echo $$rc > $(UNITS_WORK)/synth_$*.failed; rm -f $@; exit 1; fi
