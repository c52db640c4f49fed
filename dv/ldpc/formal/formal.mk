# Formal proofs of the decoder's core sequencer
SBY ?= sby
LDPC_FORMAL_BUILD := $(BUILD)/ldpc_formal

# Proof file and task, one per run
LDPC_FORMAL_RUNS := seq:prove
LDPC_FORMAL_RUNS += flow:prove flow:cover

.PHONY: ldpc-formal

# A run passes only when SymbiYosys reports PASS, so an error, a time-out or an open proof fails
ldpc-formal:
	@rm -rf $(LDPC_FORMAL_BUILD) && mkdir -p $(LDPC_FORMAL_BUILD)
	@passed=0; failed=0; \
	for run in $(LDPC_FORMAL_RUNS); do \
	  file=$${run%%:*}; task=$${run#*:}; name=$${file}_$$task; start=$$(date +%s); \
	  if (cd dv/ldpc/formal && timeout 1800 $(SBY) -f -d $(abspath $(LDPC_FORMAL_BUILD))/$$name \
	      $$file.sby $$task) > $(LDPC_FORMAL_BUILD)/$$name.log 2>&1 && \
	      grep -q 'DONE (PASS' $(LDPC_FORMAL_BUILD)/$$name.log; then \
	    result=PASS; passed=$$((passed + 1)); \
	  else \
	    result=FAIL; failed=$$((failed + 1)); \
	  fi; \
	  echo "$$result $$name ($$(( $$(date +%s) - start )) s)"; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
