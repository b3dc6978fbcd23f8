# two-socket tests at the ends of the parameter ranges, one build per corner
CORNERS := small large

CORNER_GEN_small := -GTRACKER_DEPTH=32 -GFILTER_SETS=256 -GPA_WIDTH=44
CORNER_GEN_large := -GTRACKER_DEPTH=256 -GFILTER_SETS=4096 -GPA_WIDTH=52

CORNER_TESTS_COMMON := latency first_cycle regs reset_first_access reset_mid random_s1 random_bp_s1 \
  snoop_ack late_cancel silent_home \
  case_credit_starvation case_data_beat_check case_far_sharers_upgrade \
  case_filter_victim_pinned case_linkdown_flush case_snoop_unanswered \
  model_far_read_dirty_shared model_home_snoop_joins_far_read_snoop \
  model_home_snoop_past_far_read model_snoop_keeps_grant \
  model_writeback_queued_behind_far_read model_filter_same_set model_rewake_order \
  model_snoop_at_delivery model_victim_under_snoop \
  tb_drop_data tb_dup_data tb_flag_data tb_hold_rsp tb_home_then_far tb_linkdown \
  tb_remote_evict tb_remote_read tb_remote_write \
  filter_wb_race filter_set_full linkdown_sweep_poison

# The throughput figures, linkdown_busy and class_floor need at least 128 outbound entries, and the
# injected orphans name tags 128 to 255, which are live entries at depth 256.
CORNER_TESTS_small := $(CORNER_TESTS_COMMON) lost_records lost_records_outbound drain_snoop_sweep_end
CORNER_TESTS_large := $(CORNER_TESTS_COMMON) throughput throughput_filter_full linkdown_busy \
  class_floor

# Each test is cut off after this many seconds of wall time. The large corner's filter-full
# throughput test alone takes about three minutes of processor time, which a loaded machine can
# stretch several times.
CORNER_LIMIT_small ?= 600
CORNER_LIMIT_large ?= 1800

.PHONY: test-corners

test-corners: $(foreach c,$(CORNERS),corner-$(c))

corner-%:
	@set -e; dir=$(BUILD)/corner_$*; mkdir -p $$dir; start=$$SECONDS; \
	  : > $$dir/tests.list; \
	  for t in $(CORNER_TESTS_$*); do \
	    line=$$(grep "^$$t " dv/tests/tests.list) || { echo "corner $*: no test $$t in the list" >&2; exit 1; }; \
	    echo "$*.$$line" >> $$dir/tests.list; \
	  done; \
	  $(VERILATOR) --binary --timing $(SIMFLAGS) -Wno-fatal -j $(JOBS) -Idv/tb --top-module tb_top \
	    $(CORNER_GEN_$*) -Mdir $$dir -f rtl/dcb_top.f $(TB_FILES) > $$dir/build.log; \
	  built=$$SECONDS; \
	  status=0; TEST_LIMIT=$(CORNER_LIMIT_$*) TEST_JOBS=$(JOBS) scripts/run_tests.sh $$dir/Vtb_top $$dir/tests.list \
	    || status=$$?; \
	  echo "corner $*: build $$((built - start)) s, run $$((SECONDS - built)) s"; \
	  exit $$status
