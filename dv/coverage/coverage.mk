# line and branch coverage of the RTL over the top-level test list, and the test plan's cover points
COV_DIR := $(BUILD)/cov
COV_FLAGS := --coverage-line --coverage-user
COV_FILES := dv/coverage/dcb_cover_credit.sv dv/coverage/dcb_cover_out_drain.sv dv/coverage/dcb_cover_in_drain.sv \
  dv/coverage/dcb_cover_bind.sv

.PHONY: coverage coverage-build coverage-report

# the figures are reported even when a test fails, and the run fails after them
coverage:
	@status=0; $(MAKE) --no-print-directory test-top || status=$$?; \
	  $(MAKE) --no-print-directory coverage-report && exit $$status

coverage-build:
	@rm -rf $(COV_DIR)/dat $(COV_DIR)/logs; mkdir -p $(COV_DIR)
	$(VERILATOR) --binary --timing $(SIMFLAGS) $(COV_FLAGS) -Wno-fatal -j $(JOBS) -Idv/tb --top-module tb_top \
	  -Mdir $(COV_DIR)/obj -f rtl/dcb_top.f $(COV_FILES) $(TB_FILES) > $(COV_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(COV_DIR)/build.log; exit 1; }

# figures of the last test-top run, known failures included, because each adds to them
coverage-report:
	python3 scripts/coverage.py --dir $(COV_DIR) --tests dv/tests/tests.list
