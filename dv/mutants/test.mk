# Mutation runs: every fault of dv/mutants/mutants.tsv in its own copy under build/mutants
MUTANT_UNITS := jobs qr vecpath core merge backend
MUTANT_RUN := $(PYTHON) dv/mutants/run.py

.PHONY: mutants $(addprefix mutants-,$(MUTANT_UNITS))

mutants:
	$(MUTANT_RUN)

$(addprefix mutants-,$(MUTANT_UNITS)): mutants-%:
	$(MUTANT_RUN) --unit $*

# Units whose rows are all killed run in the regression, one entry per unit. The QR unit joins
# when its survivors are settled.
MUTANT_TESTS := jobs vecpath core merge backend

TESTS += $(addprefix mutants_,$(MUTANT_TESTS))

# The regression's mutant entries alone, in parallel under make -j
.PHONY: mutants-regression
mutants-regression:
	@rm -rf $(addprefix $(BUILD)/results/mutants_,$(MUTANT_TESTS))
	@$(MAKE) --no-print-directory -k $(addprefix test-mutants_,$(MUTANT_TESTS)); \
	  $(PYTHON) dv/scripts/summary.py $(BUILD)/results $(addprefix mutants_,$(MUTANT_TESTS))

.PHONY: $(addprefix test-mutants_,$(MUTANT_TESTS))

$(addprefix test-mutants_,$(MUTANT_TESTS)): test-mutants_%:
	@dv/scripts/run_test.sh mutants_$* $(MUTANT_RUN) --unit $*
