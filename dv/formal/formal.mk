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

.PHONY: formal

# Runs go one at a time, because each one starts a base case and an induction solver. A run
# passes only when SymbiYosys reports PASS, so an error, a time-out or an open proof fails.
formal:
	@rm -rf $(FORMAL_BUILD) && mkdir -p $(FORMAL_BUILD)
	@status=0; \
	for run in $(FORMAL_RUNS); do \
	  file=$${run%%:*}; task=$${run#*:}; name=$$file$${task:+_$$task}; \
	  start=$$(date +%s); \
	  if (cd dv/formal && timeout 900 $(SBY) -f -d $(abspath $(FORMAL_BUILD))/$$name $$file.sby $$task) \
	      >$(FORMAL_BUILD)/$$name.log 2>&1 && grep -q 'DONE (PASS' $(FORMAL_BUILD)/$$name.log; then \
	    result=PASS; \
	  else \
	    result=FAIL; status=1; \
	  fi; \
	  echo "$$result $$name $$(( $$(date +%s) - start )) s" | tee -a $(FORMAL_BUILD)/summary.txt; \
	done; \
	if grep -q '^formal-merge:' dv/merge/test.mk 2>/dev/null; then \
	  if $(MAKE) --no-print-directory formal-merge; then result=PASS; else result=FAIL; status=1; fi; \
	  echo "$$result formal-merge" | tee -a $(FORMAL_BUILD)/summary.txt; \
	else \
	  echo "formal-merge is not defined, merge unit proof not run" | tee -a $(FORMAL_BUILD)/summary.txt; \
	fi; \
	exit $$status
