# Formal proofs of the vector path and the bank control
SBY ?= sby
FORMAL_BUILD := $(BUILD)/formal

# Proof file and task, one per run, in the order of the README
FORMAL_RUNS := \
  dispatch_collect:c1x1_qpsk_k4 \
  dispatch_collect:c2x2_qam16_k8 \
  dispatch_collect:c4x4_qpsk_k4 \
  dispatch_collect:c2x2_qam16_k8_two_cores \
  freeze: \
  backend_latency: \
  outbuf_latency:backpressure \
  outbuf_latency:ready \
  bank: \
  accept:one_core \
  accept:one_core_4x4 \
  accept:two_cores

FORMAL_NAMES := $(foreach run,$(FORMAL_RUNS),$(subst :,_,$(patsubst %:,%,$(run))))

.PHONY: formal $(addprefix formal-run-,$(FORMAL_NAMES) merge)

# The merge unit's own proof (formal-merge in dv/merge/test.mk) runs with them as merge. Runs are
# independent and go in parallel under make -j, each in its own folder with its own log
# and result. Note that each run starts a base case and an induction solver, so it can load two
# cores. A run passes only when SymbiYosys reports PASS, so an error, a time-out or an open proof
# fails.
formal:
	@rm -rf $(FORMAL_BUILD) && mkdir -p $(FORMAL_BUILD)/results
	@$(MAKE) --no-print-directory -k $(addprefix formal-run-,$(FORMAL_NAMES) merge); \
	$(PYTHON) dv/scripts/summary.py $(FORMAL_BUILD)/results $(FORMAL_NAMES) merge \
	  | tee $(FORMAL_BUILD)/summary.txt; exit $${PIPESTATUS[0]}

define formal_run
formal-run-$(subst :,_,$(patsubst %:,%,$(1))):
	@mkdir -p $(FORMAL_BUILD)/results
	@start=$$$$(date +%s); name=$(subst :,_,$(patsubst %:,%,$(1))); \
	if (cd dv/formal && timeout 900 $(SBY) -f -d $(abspath $(FORMAL_BUILD))/$$$$name \
	    $(firstword $(subst :, ,$(1))).sby $(word 2,$(subst :, ,$(1)))) \
	    >$(FORMAL_BUILD)/$$$$name.log 2>&1 && grep -q 'DONE (PASS' $(FORMAL_BUILD)/$$$$name.log; then \
	  result=PASS; \
	else \
	  result=FAIL; \
	fi; \
	echo $$$$result >$(FORMAL_BUILD)/results/$$$$name; \
	echo "$$$$result $$$$name ($$$$(( $$$$(date +%s) - start )) s)"
endef

$(foreach run,$(FORMAL_RUNS),$(eval $(call formal_run,$(run))))

formal-run-merge:
	@mkdir -p $(FORMAL_BUILD)/results
	@start=$$(date +%s); \
	if $(MAKE) --no-print-directory formal-merge >$(FORMAL_BUILD)/merge.log 2>&1; then \
	  result=PASS; \
	else \
	  result=FAIL; \
	fi; \
	echo $$result >$(FORMAL_BUILD)/results/merge; \
	echo "$$result merge ($$(( $$(date +%s) - start )) s)"
