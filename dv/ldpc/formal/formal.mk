# Formal proofs of the decoder
SBY ?= sby
LDPC_FORMAL_BUILD := $(BUILD)/ldpc_formal

# Proof file and task, one per run. The runs of ldpc-formal fit the continuous integration, and
# the bounded run on the full code table takes several minutes, so it has a target of its own.
LDPC_FORMAL_RUNS := seq:small_prove seq:small_cover seq:small_bmc
LDPC_FORMAL_RUNS += flow:prove flow:cover
LDPC_FORMAL_FULL_RUNS := seq:full_bmc seq:full_cover

.PHONY: ldpc-formal ldpc-formal-full

# A run passes only when SymbiYosys reports PASS, so an error, a time-out or an open proof fails.
# The proof files set their own time-outs, and the limit here stops a run that hangs beyond them.
define ldpc_formal_loop
@rm -rf $(1) && mkdir -p $(1)
@passed=0; failed=0; \
	for run in $(2); do \
	  file=$${run%%:*}; task=$${run#*:}; name=$${file}_$$task; start=$$(date +%s); \
	  if (cd dv/ldpc/formal && timeout $(3) $(SBY) -f -d $(abspath $(1))/$$name \
	      $$file.sby $$task) > $(1)/$$name.log 2>&1 && \
	      grep -q 'DONE (PASS' $(1)/$$name.log; then \
	    result=PASS; passed=$$((passed + 1)); \
	  else \
	    result=FAIL; failed=$$((failed + 1)); \
	  fi; \
	  echo "$$result $$name ($$(( $$(date +%s) - start )) s)"; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
endef

ldpc-formal:
	$(call ldpc_formal_loop,$(LDPC_FORMAL_BUILD),$(LDPC_FORMAL_RUNS),300)

ldpc-formal-full:
	$(call ldpc_formal_loop,$(LDPC_FORMAL_BUILD)_full,$(LDPC_FORMAL_FULL_RUNS),1500)
