# layout of each unit at reduced sizes with the stock OpenROAD flow, outside CI
PNR_WORK := $(CURDIR)/$(BUILD)/pnr

# Units in run order, each laid out whole but link receive, whose parts are
# laid out one by one at the sizes link receive gives them. The whole of link
# receive is synthesized only, for its cell count.
PNR_UNITS := link_tx regs fab_out fab_in contain out_tracker in_tracker conflict filter \
  link_rx_check link_rx_classify link_rx_hdr_pool link_rx_dat_pool link_rx_credit link_rx_err
PNR_SYNTH_UNITS := $(PNR_UNITS) link_rx

PNR_PARAMS_link_tx := QUEUE_DEPTH 8 DATA_DEPTH 32
PNR_PARAMS_regs := TRACKER_DEPTH 32 FILTER_SETS 256 PA_WIDTH 44
PNR_PARAMS_fab_out := LINE_W 38
PNR_PARAMS_fab_in := LINE_W 38
PNR_PARAMS_contain := TRACKER_DEPTH 32
PNR_PARAMS_out_tracker := TRACKER_DEPTH 32 LINE_W 38
PNR_PARAMS_in_tracker := TRACKER_DEPTH 32 LINE_W 38
PNR_PARAMS_conflict := TRACKER_DEPTH 32 LINE_W 38
PNR_PARAMS_filter := FILTER_SETS 256 LINE_W 38 SNOOP_DEPTH 16 SNOOP_FLOOR 4
PNR_PARAMS_link_rx := HDR_DEPTH 32 DAT_DEPTH 32
PNR_PARAMS_link_rx_hdr_pool := DEPTH 32 STAMP_W 16
PNR_PARAMS_link_rx_dat_pool := DEPTH 32 STAMP_W 16

pnr_size = $(if $(PNR_PARAMS_$(1)),$(subst $(eval) ,_,$(PNR_PARAMS_$(1))),default)
pnr_stage = $(or $(PNR_STAGE_$(1)),finish)
PNR_CORES ?= 4

# The detailed router frees its workers' memory after each batch, but glibc's
# allocator keeps it, so jemalloc (Debian package libjemalloc2) is preloaded.
# The inbound tracker's layout peaked at 18.3 GB with it and 19.8 GB without,
# on nearly the same RTL.
pnr_flow = LD_PRELOAD=libjemalloc.so.2 TERM=xterm TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk NUM_CORES=$(PNR_CORES) \
  WORK_HOME=$(PNR_WORK) UNIT=dcb_$(1) SIZE=$(call pnr_size,$(1)) PARAMS="$(PNR_PARAMS_$(1))"

.PHONY: pnr pnr-check gl-netlist gl-sta gl-x gl-cells gl-test $(addprefix pnr-,$(PNR_UNITS)) \
  $(addprefix pnr-synth-,$(PNR_SYNTH_UNITS))

pnr: $(addprefix pnr-,$(PNR_UNITS))
	python3 scripts/pnr_check.py $(PNR_WORK) $(foreach u,$(PNR_UNITS),$(u):$(call pnr_size,$(u)))

pnr-check:
	python3 scripts/pnr_check.py $(PNR_WORK) $(foreach u,$(PNR_UNITS),$(u):$(call pnr_size,$(u)))

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_WORK)
	$(call pnr_flow,$*) $(call pnr_stage,$*)
	$(call pnr_flow,$*) PNR_STAGE=$(call pnr_stage,$*) run RUN_SCRIPT=$(CURDIR)/syn/pnr/report.tcl \
	  RUN_LOG_NAME_STEM=7_pnr_summary

# synthesis alone, for the cell count that sets a unit's sizes
$(addprefix pnr-synth-,$(PNR_SYNTH_UNITS)): pnr-synth-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_WORK)
	$(call pnr_flow,$*) synth
	@grep -E "^ +[0-9]+ +[0-9.E+]+ +cells$$|Number of cells" \
	  $(PNR_WORK)/reports/asap7/$*/$(call pnr_size,$*)/synth_stat.txt | tail -1

# gate level: the reduced top synthesized without layout. PA_WIDTH stays at 52
# because the two-socket testbench drives 46-bit line addresses.
GL_PARAMS := TRACKER_DEPTH 32 FILTER_SETS 256 PA_WIDTH 52
GL_SIZE := $(subst $(eval) ,_,$(GL_PARAMS))
GL_NETLIST := $(PNR_WORK)/results/asap7/top/$(GL_SIZE)/1_2_yosys.v
GL_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)
GL_MACROS := $(wildcard dv/gl/fake*.sv)
GL_TEST ?= latency

# Every module is mapped on its own (hierarchical synthesis) with the area
# script, because abc's speed script ran for hours on the flattened top and for
# over half an hour on the snoop tracker alone. abc also stalls without a
# terminal type or with a long temporary path.
gl-netlist:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_WORK)
	TERM=xterm TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	  WORK_HOME=$(PNR_WORK) UNIT=dcb_top SIZE=$(GL_SIZE) PARAMS="$(GL_PARAMS)" \
	  SYNTH_HIERARCHICAL=1 ABC_AREA=1 $(GL_NETLIST)

# slow-corner timing of the reduced top, with the same script as make synth
gl-sta: gl-netlist
	@mkdir -p $(BUILD)/gl
	NETLIST=$(GL_NETLIST) SDC_FILE=$(CURDIR)/syn/constraint.sdc PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 \
	  sta -no_init -exit syn/sta.tcl | tee $(BUILD)/gl/sta.log

# icarus starts every flop and RAM word at X; a port width mismatch fails the run
gl-x: gl-netlist
	@mkdir -p $(BUILD)/gl
	iverilog -g2012 -o $(BUILD)/gl/reset.vvp dv/gl/tb_gl_reset.sv $(GL_MACROS) \
	  $(GL_NETLIST) $(GL_CELLS) 2>&1 | grep -v "sorry: ifnone" | tee $(BUILD)/gl/reset_build.log
	@! grep -qi "port.*expects\|error" $(BUILD)/gl/reset_build.log
	vvp -n $(BUILD)/gl/reset.vvp | tee $(BUILD)/gl/reset.log
	@grep -q "^gl-x: pass" $(BUILD)/gl/reset.log

# The netlist has no parameters, so the sizes the testbench passes are
# ignored, and the property binds, which look inside the RTL, are left out.
GL_STDCELL := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_LIBERTY = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_TT_nldm_2*.lib.gz)
GL_TB_PARAMS := -GTRACKER_DEPTH=32 -GFILTER_SETS=256 -GPA_WIDTH=52

# The model's C++ is compiled without optimization, because at -Os the build
# of the reduced top had not finished after 26 minutes and 9 GB. Only one test
# runs at gate level, so the slower model costs little.
GL_CXX_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

# every combinational cell type of the netlist, platform model against liberty function
gl-cells: gl-netlist
	@mkdir -p $(BUILD)/gl
	python3 scripts/gl_cells.py --bench $(GL_NETLIST) $(BUILD)/gl/cells_tb.sv $(GL_STDCELL) $(GL_LIBERTY)
	iverilog -g2012 -o $(BUILD)/gl/cells.vvp $(BUILD)/gl/cells_tb.sv \
	  $(filter-out %_SEQ_RVT_TT_220101.v,$(GL_CELLS)) 2>&1 | grep -v "sorry: ifnone" | tee $(BUILD)/gl/cells_build.log
	@! grep -qi "error" $(BUILD)/gl/cells_build.log
	vvp -n $(BUILD)/gl/cells.vvp | tee $(BUILD)/gl/cells.log
	@grep -q "^gl-cells: pass" $(BUILD)/gl/cells.log

# Verilator's preprocessor takes at most 40,000 tokens on a line, and the
# netlist's widest port connections run to about 11,000 bits on one line, so
# long lines are broken after every comma. Each combinational cell is then
# written as one assignment of its liberty function (checked by gl-cells),
# because Verilator's memory for the cell instances themselves outgrew the
# machine. Each flop is written as a clocked assignment to its net, which
# Verilator must be told to accept, because Verilator takes no UDP tables and
# its inlining pass counts every flop instance for every other, which made no
# progress in a quarter of an hour over the 95,000 flops. The dataflow
# optimization is turned off to keep the model's build short. Verilator
# would join its C++ files (about 820 files and 560 MB) into one compile unit
# per build job, and each compiler passed 4 GiB within two minutes, so the
# files are compiled one by one. Verilation and the C++ build are separate
# steps, so that Verilator's 8 GiB are freed before the compilers start.
gl-test: gl-netlist gl-cells
	@mkdir -p $(BUILD)/gl_tb
	awk 'length($$0) > 20000 { gsub(/ , /, " ,\n") } 1' $(GL_NETLIST) > $(BUILD)/gl_tb/netlist.v
	python3 scripts/gl_cells.py $(BUILD)/gl_tb/netlist.v $(BUILD)/gl_tb/cells.v $(GL_LIBERTY)
	$(VERILATOR) --cc --exe --main --timing -fno-dfg -Wno-fatal -Wno-lint -Wno-style -Wno-PROCASSWIRE \
	  -Wno-SPECIFYIGN -Wno-PINNOTFOUND -Wno-TIMESCALEMOD --no-decoration -j $(JOBS) --output-groups 0 \
	  -Idv/tb --top-module tb_top -Mdir $(BUILD)/gl_tb $(GL_TB_PARAMS) \
	  $(filter %_pkg.sv,$(shell cat rtl/dcb_top.f)) $(filter-out formal/%,$(TB_FILES)) $(GL_MACROS) \
	  $(BUILD)/gl_tb/cells.v > $(BUILD)/gl_tb/build.log
	$(MAKE) -C $(BUILD)/gl_tb -f Vtb_top.mk -j $(JOBS) $(GL_CXX_OPT) >> $(BUILD)/gl_tb/build.log
	$(BUILD)/gl_tb/Vtb_top $$(grep "^$(GL_TEST) " dv/tests/tests.list | cut -d' ' -f2-)
