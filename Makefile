SHELL := /bin/bash
export TMPDIR ?= /tmp

BUILD := build
VERILATOR := verilator
VFLAGS := -Wall -Irtl --assert
JOBS ?= $(shell nproc)

# shipped builds: default sizes, then the low and high ends of the parameter ranges
BUILD_DEFAULT :=
BUILD_SMALL := -GTRACKER_DEPTH=32 -GFILTER_SETS=256 -GPA_WIDTH=44
BUILD_LARGE := -GTRACKER_DEPTH=256 -GFILTER_SETS=4096 -GPA_WIDTH=52
BUILDS := default small large

TB_FILES := $(shell cat dv/tb/tb.f 2>/dev/null)
TB_TESTS := $(shell cat dv/tests/tests.list 2>/dev/null | grep -v '^\#')

.PHONY: ci lint lint-verilator lint-slang elab test test-unit test-top model synth clean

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

test: test-unit test-top

test-unit:
	@mkdir -p $(BUILD)/link_rx
	$(VERILATOR) --binary --timing $(VFLAGS) -Wno-fatal -j $(JOBS) --top-module tb_link_rx \
	  -Mdir $(BUILD)/link_rx -f rtl/dcb_top.f dv/unit/tb_link_rx.sv > $(BUILD)/link_rx/build.log
	$(BUILD)/link_rx/Vtb_link_rx

test-top:
	@mkdir -p $(BUILD)/tb
	$(VERILATOR) --binary --timing $(VFLAGS) -Wno-fatal -j $(JOBS) -Idv/tb --top-module tb_top \
	  -Mdir $(BUILD)/tb -f rtl/dcb_top.f $(TB_FILES) > $(BUILD)/tb/build.log
	@scripts/run_tests.sh $(BUILD)/tb/Vtb_top dv/tests/tests.list

model:
	@set -e; for m in dcb_messages dcb_pipeline; do \
	  mkdir -p $(BUILD)/model_$$m; \
	  rumur model/$$m.m --output $(BUILD)/model_$$m/$$m.c; \
	  cc -O2 -mcx16 -o $(BUILD)/model_$$m/$$m $(BUILD)/model_$$m/$$m.c -lpthread; \
	  timeout 300 $(BUILD)/model_$$m/$$m; \
	done

clean:
	rm -rf $(BUILD)
