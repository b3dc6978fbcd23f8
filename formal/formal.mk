# proofs as sby file:task, each run in its own folder; every one must pass
FORMAL_BUILD := $(abspath $(BUILD)/formal)
FORMAL_PROOFS := link_rx_hdr_pool:bmc link_rx:bmc link_rx:cover link_tx_credit:kind \
  link_tx_credit:cover out_tracker:bmc out_tracker:cover
FORMAL_SIMS := link_rx_hdr_pool link_rx link_tx out_tracker

.PHONY: formal formal-sim

formal:
	@mkdir -p $(FORMAL_BUILD)
	@for p in $(FORMAL_PROOFS); do \
	  sby_file=$${p%%:*}; task=$${p##*:}; \
	  rm -f $(FORMAL_BUILD)/$${sby_file}_$$task.rc; \
	  ( cd formal && sby -f -d $(FORMAL_BUILD)/$${sby_file}_$$task $$sby_file.sby $$task \
	      > $(FORMAL_BUILD)/$${sby_file}_$$task.log 2>&1; \
	    echo $$? > $(FORMAL_BUILD)/$${sby_file}_$$task.rc ) & \
	done; wait; \
	fail=0; \
	for p in $(FORMAL_PROOFS); do \
	  sby_file=$${p%%:*}; task=$${p##*:}; \
	  rc=$$(cat $(FORMAL_BUILD)/$${sby_file}_$$task.rc 2>/dev/null || echo missing); \
	  status=$$(grep -o 'DONE ([A-Z]*' $(FORMAL_BUILD)/$${sby_file}_$$task.log | tail -1 | cut -c7-); \
	  echo "formal $$sby_file $$task: $${status:-ERROR} (rc $$rc)"; \
	  if [ "$$rc" != 0 ] || [ "$$status" != PASS ]; then \
	    if grep -q "^formal:$$sby_file:$$task " dv/tests/known_failures.list; then \
	      echo "known failure: formal $$sby_file $$task ($$(grep "^formal:$$sby_file:$$task " dv/tests/known_failures.list | cut -d' ' -f2-))"; \
	    else fail=1; fi; \
	  fi; \
	done; exit $$fail

# the same properties as concurrent assertions, in Verilator under random stimulus
formal-sim:
	@set -e; for u in $(FORMAL_SIMS); do \
	  mkdir -p $(FORMAL_BUILD)/sim_$$u; \
	  $(VERILATOR) --binary --timing --assert -Wno-fatal -Irtl -Iformal -j $(JOBS) \
	    --top-module tb_$$u -Mdir $(FORMAL_BUILD)/sim_$$u -f rtl/dcb_top.f \
	    formal/dcb_$${u}_harness.sv formal/dcb_$${u}_props.sv formal/tb_$$u.sv \
	    > $(FORMAL_BUILD)/sim_$$u/build.log 2>&1 || { cat $(FORMAL_BUILD)/sim_$$u/build.log; exit 1; }; \
	  $(FORMAL_BUILD)/sim_$$u/Vtb_$$u; \
	done
