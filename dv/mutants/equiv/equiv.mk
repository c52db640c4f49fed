# Equivalence proofs of the mutant rows that name one in their proof column
EQUIV_ROWS := m06 m07
EQUIV_BUILD := $(BUILD)/mutants/equiv

.PHONY: equiv-token-stream $(addprefix equiv-,$(EQUIV_ROWS))

# A proof passes only when sby reports PASS
equiv-token-stream:
	@mkdir -p $(EQUIV_BUILD)
	cd dv/mutants/equiv && TMPDIR=/tmp sby -f -d $(abspath $(EQUIV_BUILD))/token_stream \
	  token_stream.sby > $(abspath $(EQUIV_BUILD))/token_stream.log 2>&1; \
	  status=$$?; tail -n 1 $(abspath $(EQUIV_BUILD))/token_stream.log; \
	  [ $$status -eq 0 ] && grep -q 'DONE (PASS' $(abspath $(EQUIV_BUILD))/token_stream.log

$(addprefix equiv-,$(EQUIV_ROWS)): equiv-%: equiv-token-stream
	TMPDIR=/tmp $(PYTHON) dv/mutants/equiv/prove.py $*
