# line and branch coverage of the RTL over the top-level test list, and the test plan's cover points
COV_DIR := $(BUILD)/cov
COV_FLAGS := --coverage-line --coverage-user
COV_FILES := dv/coverage/dcb_cover_credit.sv dv/coverage/dcb_cover_out_drain.sv dv/coverage/dcb_cover_in_drain.sv \
  dv/coverage/dcb_cover_bind.sv

.PHONY: coverage coverage-build coverage-run

coverage: coverage-build
	$(MAKE) coverage-run
	python3 scripts/coverage.py --dir $(COV_DIR) --tests dv/tests/tests.list

coverage-build:
	@mkdir -p $(COV_DIR)
	$(VERILATOR) --binary --timing $(VFLAGS) $(COV_FLAGS) -Wno-fatal -j $(JOBS) -Idv/tb --top-module tb_top \
	  -Mdir $(COV_DIR)/obj -f rtl/dcb_top.f $(COV_FILES) $(TB_FILES) > $(COV_DIR)/build.log 2>&1

# every listed test runs, known failures included, because each adds to the merged figures
coverage-run:
	@rm -rf $(COV_DIR)/dat $(COV_DIR)/logs; mkdir -p $(COV_DIR)/dat $(COV_DIR)/logs
	@grep -v -e '^#' -e '^\s*$$' dv/tests/tests.list | xargs -P $(JOBS) -L 1 sh -c \
	  'timeout 1200 $(COV_DIR)/obj/Vtb_top "$$@" +verilator+coverage+file+$(COV_DIR)/dat/$$0.dat \
	    > $(COV_DIR)/logs/$$0.log 2>&1; echo "$$0 exit $$?"' > $(COV_DIR)/runs.txt
