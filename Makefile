SHELL := /bin/bash
export TMPDIR ?= /tmp

BUILD := build
VERILATOR := verilator
VFLAGS := -Wall -Irtl --assert
# simulation builds start every run from a random initial state, seeded by the test name
SIMFLAGS := $(VFLAGS) --x-assign unique --x-initial unique
reset_seed = $$(( $$(cksum <<<"$(1)" | cut -d' ' -f1) % 1000000 + 1 ))
RESET_ARGS = +verilator+rand+reset+2 +verilator+seed+$(call reset_seed,$(1))
JOBS ?= $(shell nproc)

# shipped builds: default sizes, then the low and high ends of the parameter ranges
BUILD_DEFAULT :=
BUILD_SMALL := -GTRACKER_DEPTH=32 -GFILTER_SETS=256 -GPA_WIDTH=44
BUILD_LARGE := -GTRACKER_DEPTH=256 -GFILTER_SETS=4096 -GPA_WIDTH=52
BUILDS := default small large

TB_FILES := $(shell cat dv/tb/tb.f 2>/dev/null)
TB_TESTS := $(shell cat dv/tests/tests.list 2>/dev/null | grep -v '^\#')

.PHONY: ci lint test-regs top-one soak mutants lint-verilator lint-slang elab test test-unit test-top model synth clean

ci: lint elab test

lint: lint-verilator lint-slang

lint-verilator:
	@set -e; for b in $(BUILDS); do \
	  case $$b in default) g="$(BUILD_DEFAULT)";; small) g="$(BUILD_SMALL)";; large) g="$(BUILD_LARGE)";; esac; \
	  echo "lint verilator $$b"; \
	  $(VERILATOR) --lint-only $(VFLAGS) $$g rtl/lint.vlt -f rtl/dcb_top.f --top-module dcb_top; \
	done

# useless-cast: address casts are identity at PA_WIDTH 52 and widen at smaller sizes
lint-slang:
	@set -e; for b in $(BUILDS); do \
	  case $$b in default) g="$(BUILD_DEFAULT)";; small) g="$(BUILD_SMALL)";; large) g="$(BUILD_LARGE)";; esac; \
	  echo "lint slang $$b"; \
	  slang --quiet -Werror -Wextra -Wno-useless-cast $$g -f rtl/dcb_top.f --top dcb_top; \
	done

elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: no latch, loop, undriven or multiply driven net"

# The unit tests and the register header check run while the instrumented top builds. Every part
# runs to its end, so that one failure does not hide another, and any failure fails the target.
test:
	@$(MAKE) --no-print-directory -k -j3 --output-sync=target test-unit test-regs test-top

# unit testbenches: name and sizes as FILTER_SETS_PA_WIDTH, with SNOOP_DEPTH as an optional third field
UNIT_TESTS := link_rx.default link_rx.32_32 filter.256_44 filter.2048_52 filter.4096_44 filter.256_44_16 conflict.default

UNIT_LOGS := $(BUILD)/unit_logs

# Unit testbenches are compiled at -O0, because each runs for seconds and the build dominates.
# One is built at a time with two compile jobs, which adds about 3.5 GB to the memory of the
# instrumented top build beside it, and the mutants' builds share the machine in CI.
UNIT_CXX := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0
UNIT_RUNS ?= 1
UNIT_RESULTS := $(UNIT_TESTS:%=$(UNIT_LOGS)/unit-%.result)
UNIT_LIMIT ?= 600

# every unit test runs, and the known-failures list judges the failures as for the top level
test-unit:
	@rm -rf $(UNIT_LOGS); mkdir -p $(UNIT_LOGS); status=0; \
	  $(MAKE) --no-print-directory -k -j$(UNIT_RUNS) JOBS=2 $(UNIT_RESULTS) || status=1; \
	  for u in $(UNIT_TESTS); do \
	    result=$$(cat $(UNIT_LOGS)/unit-$$u.result 2>/dev/null) || result="unit-$$u FAIL 0 0"; \
	    echo "$${result% * *}"; \
	    grep -E "passed|failed|FAILED" $(UNIT_LOGS)/unit-$$u.log | tail -n 3; \
	    echo "$$result" >> $(UNIT_LOGS)/results.txt; \
	  done; \
	  python3 scripts/known_list.py judge $(UNIT_LOGS)/results.txt $(UNIT_LOGS) && [ $$status -eq 0 ]

$(UNIT_LOGS)/unit-%.result:
	@start=$$SECONDS; verdict=PASS; \
	  $(MAKE) --no-print-directory unit-$* > $(UNIT_LOGS)/unit-$*.log 2>&1 || verdict=FAIL; \
	  echo "unit-$* $$verdict $$((SECONDS - start)) 0" > $@

unit-%:
	@set -e; name=$(word 1,$(subst ., ,$*)); size=$(word 2,$(subst ., ,$*)); \
	  case $$name.$$size in \
	    *.default) g="";; \
	    link_rx.*) g="-GHDR_DEPTH=$${size%_*} -GDAT_DEPTH=$${size#*_}";; \
	    *) IFS=_ read -r sets pa snoops <<< "$$size"; \
	       g="-GFILTER_SETS=$$sets -GPA_WIDTH=$$pa$${snoops:+ -GSNOOP_DEPTH=$$snoops}";; \
	  esac; \
	  dir=$(BUILD)/unit_$${name}_$$size; mkdir -p $$dir; \
	  $(VERILATOR) --binary --timing $(SIMFLAGS) $(UNIT_CXX) -Wno-fatal -j $(JOBS) $$g --top-module tb_$$name \
	    -Mdir $$dir -f rtl/dcb_top.f dv/unit/tb_$$name.sv > $$dir/build.log; \
	  timeout $(UNIT_LIMIT) $$dir/Vtb_$$name $(call RESET_ARGS,unit-$*) || { status=$$?; \
	    [ $$status -ne 124 ] || echo "FAIL unit-$*: cut off after $(UNIT_LIMIT) s"; exit $$status; }

# register header against the register block
test-regs:
	@mkdir -p $(BUILD)/regs_header
	gcc -std=c99 -O1 -Wall -Wextra -Werror -Isw -c dv/tests/regs_header_check.c \
	  -o $(BUILD)/regs_header/regs_header_check.o
	rm -f $(BUILD)/regs_header/Vdcb_regs
	$(VERILATOR) --cc --exe --build $(VFLAGS) -GTRACKER_DEPTH=256 -GFILTER_SETS=4096 -GPA_WIDTH=52 \
	  -j $(JOBS) -Mdir $(BUILD)/regs_header rtl/lint.vlt rtl/dcb_pkg.sv rtl/dcb_regs_pkg.sv \
	  rtl/dcb_regs.sv --top-module dcb_regs dv/tests/regs_header_harness.cpp \
	  -LDFLAGS $(CURDIR)/$(BUILD)/regs_header/regs_header_check.o > $(BUILD)/regs_header/build.log
	$(BUILD)/regs_header/Vdcb_regs

# one build with coverage serves the test results and the coverage figures (dv/coverage/coverage.mk)
test-top: coverage-build
	@TEST_LOGS=$(COV_DIR)/logs TEST_COVERAGE=$(COV_DIR)/dat scripts/run_tests.sh $(COV_DIR)/obj/Vtb_top \
	  dv/tests/tests.list

# one top-level test by name, as listed in dv/tests/tests.list
top-one:
	@mkdir -p $(BUILD)/tb
	$(VERILATOR) --binary --timing $(SIMFLAGS) -Wno-fatal -j $(JOBS) -Idv/tb --top-module tb_top \
	  -Mdir $(BUILD)/tb -f rtl/dcb_top.f $(TB_FILES) > $(BUILD)/tb/build.log
	$(BUILD)/tb/Vtb_top $$(grep "^$(TEST) " dv/tests/tests.list | cut -d' ' -f2-) $(call RESET_ARGS,$(TEST))

# long contention runs outside CI: every link delay, a few seeds, ten times the list's length
SOAK_CYCLES ?= 200000
SOAK_SEEDS ?= 11 12 13
soak:
	@mkdir -p $(BUILD)/tb $(BUILD)/soak
	$(VERILATOR) --binary --timing $(SIMFLAGS) -Wno-fatal -j $(JOBS) -Idv/tb --top-module tb_top \
	  -Mdir $(BUILD)/tb -f rtl/dcb_top.f $(TB_FILES) > $(BUILD)/tb/build.log
	@failed=0; for seed in $(SOAK_SEEDS); do for delay in 1 20 100; do \
	  log=$(BUILD)/soak/race_$${seed}_$$delay.log; \
	  echo "soak seed $$seed link delay $$delay"; \
	  $(BUILD)/tb/Vtb_top +test=race +seed=$$seed +link_delay=$$delay +race_cycles=$(SOAK_CYCLES) \
	    +race_lines=30 +race_stall +race_quiesce +max_cycles=$$(( $(SOAK_CYCLES) * 3 )) \
	    $(call RESET_ARGS,soak_$${seed}_$$delay) > $$log 2>&1 || failed=$$((failed + 1)); \
	  grep -E "^race: [0-9]+ operations|passed," $$log || echo "no summary, see $$log"; \
	done; done; \
	echo "soak: $$failed runs failed"; [ $$failed -eq 0 ]

# deliberate test bugs of dv/mutants/mutants.tsv, armed in a copy of the tree
mutants:
	JOBS=$(JOBS) python3 scripts/mutants.py run

# model runs as file or file:NAME=VALUE,...; each setting replaces the value of a constant
MODEL_RUNS := dcb_messages dcb_messages:WBFABRIC=1,HOMECORES=1 \
  dcb_messages:TIMEOUTS=1,NCORE=1,HOMECORES=1,NOUT=1,NIN=1,CLEANSNOOP=1,REQEXPIRY=0 \
  dcb_pipeline

model:
	@set -e; for run in $(MODEL_RUNS); do \
	  m=$${run%%:*}; settings=$${run#$$m}; settings=$${settings#:}; \
	  dir=$(BUILD)/model_$$m$${settings:+_$$(echo $$settings | tr ',=' '__')}; \
	  mkdir -p $$dir; cp model/$$m.m $$dir/$$m.m; \
	  for setting in $${settings//,/ }; do \
	    name=$${setting%=*}; value=$${setting#*=}; \
	    grep -q "^  $$name *: [0-9]*;" $$dir/$$m.m || { echo "model $$m: no constant $$name"; exit 1; }; \
	    sed -i "s/^\(  $$name *: \)[0-9]*;/\1$$value;/" $$dir/$$m.m; \
	  done; \
	  echo "model $$run"; \
	  rumur $$dir/$$m.m --output $$dir/$$m.c; \
	  cc -O2 -mcx16 -o $$dir/$$m $$dir/$$m.c -lpthread; \
	  timeout 300 $$dir/$$m; \
	done

clean:
	rm -rf $(BUILD)

# full-size synthesis with the stock OpenROAD flow, then slow-corner timing of the netlist
SYNTH_WORK := $(CURDIR)/$(BUILD)/synth
SYNTH_NETLIST := $(SYNTH_WORK)/results/asap7/dcb/base/1_2_yosys.v
synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_WORK)
	TERM=xterm TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(SYNTH_WORK) FLOW_VARIANT=base $(SYNTH_NETLIST)
	NETLIST=$(SYNTH_NETLIST) SDC_FILE=$(CURDIR)/syn/constraint.sdc \
	  PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 sta -no_init -exit syn/sta.tcl \
	  | tee $(SYNTH_WORK)/sta.log
	grep -A5 "^=== design hierarchy ===" $(SYNTH_WORK)/reports/asap7/dcb/base/synth_stat.txt | tail -1

include formal/formal.mk
include syn/pnr.mk
include syn/units.mk
include dv/coverage/coverage.mk
include dv/tests/corners.mk
