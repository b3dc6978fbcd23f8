# proofs as sby file:task, each run in its own folder; every one must pass
FORMAL_BUILD := $(abspath $(BUILD)/formal)
# the longest proofs come first, so that they never start last
FORMAL_PROOFS := out_tracker:timeout_bmc filter_snoop:bmc filter_snoop:cover out_tracker:timeout_cover \
  link_rx_hdr_pool:bmc link_rx:bmc link_rx:long_reset link_rx:cover \
  link_tx_credit:kind link_tx_credit:cover out_tracker:bmc out_tracker:cover \
  in_tracker:bmc in_tracker:cover conflict:bmc conflict:cover
# unit, or unit:DEFINE for a second run of the unit's sources with that define set
FORMAL_SIMS := link_rx_hdr_pool link_rx link_tx out_tracker in_tracker conflict \
  out_tracker:OUT_TIMEOUT

.PHONY: formal formal-one formal-sim

# at most JOBS proofs at once
formal:
	@mkdir -p $(FORMAL_BUILD)
	@for p in $(FORMAL_PROOFS); do rm -f $(FORMAL_BUILD)/$${p%%:*}_$${p##*:}.rc; done
	@printf '%s\n' $(FORMAL_PROOFS) | xargs -P $(JOBS) -I{} sh -c \
	  'p={}; f=$${p%%:*}; t=$${p##*:}; cd formal && sby -f -d $(FORMAL_BUILD)/$${f}_$$t $$f.sby $$t \
	     > $(FORMAL_BUILD)/$${f}_$$t.log 2>&1; echo $$? > $(FORMAL_BUILD)/$${f}_$$t.rc'; \
	fail=0; \
	for p in $(FORMAL_PROOFS); do \
	  sby_file=$${p%%:*}; task=$${p##*:}; \
	  rc=$$(cat $(FORMAL_BUILD)/$${sby_file}_$$task.rc 2>/dev/null || echo missing); \
	  status=$$(grep -o 'DONE ([A-Z]*' $(FORMAL_BUILD)/$${sby_file}_$$task.log | tail -1 | cut -c7-); \
	  secs=$$(grep -o 'Elapsed clock time.*(\([0-9]*\))' $(FORMAL_BUILD)/$${sby_file}_$$task.log | tail -1 | grep -o '([0-9]*)' | tr -d '()'); \
	  echo "formal $$sby_file $$task: $${status:-ERROR} (rc $$rc) $$secs s"; \
	  if [ "$$rc" != 0 ] || [ "$$status" != PASS ]; then \
	    if grep -q "^formal:$$sby_file:$$task " dv/tests/known_failures.list; then \
	      echo "known failure: formal $$sby_file $$task ($$(grep "^formal:$$sby_file:$$task " dv/tests/known_failures.list | cut -d' ' -f2-))"; \
	    else fail=1; fi; \
	  fi; \
	done; exit $$fail

# one proof by name, for example make formal-one PROOF=link_rx_hdr_pool:bmc
formal-one:
	@mkdir -p $(FORMAL_BUILD)
	@f=$(firstword $(subst :, ,$(PROOF))); t=$(lastword $(subst :, ,$(PROOF))); \
	  cd formal && sby -f -d $(FORMAL_BUILD)/$${f}_$$t $$f.sby $$t > $(FORMAL_BUILD)/$${f}_$$t.log 2>&1; \
	  rc=$$?; grep -E 'DONE|Elapsed clock' $(FORMAL_BUILD)/$${f}_$$t.log | tail -2; exit $$rc

# the same properties as concurrent assertions, in Verilator under random stimulus
formal-sim:
	@set -e; for s in $(FORMAL_SIMS); do \
	  u=$${s%%:*}; d=$${s#$$u}; d=$${d#:}; dir=$(FORMAL_BUILD)/sim_$$u$${d:+_$$d}; \
	  mkdir -p $$dir; \
	  $(VERILATOR) --binary --timing --assert -Wno-fatal -Irtl -Iformal -j $(JOBS) $${d:+-D$$d} \
	    --top-module tb_$$u -Mdir $$dir -f rtl/dcb_top.f \
	    formal/dcb_$${u}_harness.sv formal/dcb_$${u}_props.sv formal/tb_$$u.sv \
	    > $$dir/build.log 2>&1 || { cat $$dir/build.log; exit 1; }; \
	  $$dir/Vtb_$$u; \
	done
