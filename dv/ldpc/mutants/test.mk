# Decoder mutation runs: every fault of dv/ldpc/mutants/mutants.tsv in its own copy under
# build/ldpc_mutants
LDPC_MUTANT_UNITS := datapath units core input
LDPC_MUTANT_RUN := $(PYTHON) dv/ldpc/mutants/run.py

# A unit joins the regression once its own tests pass
LDPC_MUTANT_TESTS := datapath units core input

TESTS += $(addprefix ldpc_mutants_,$(LDPC_MUTANT_TESTS))
LDPC_TESTS += $(addprefix ldpc_mutants_,$(LDPC_MUTANT_TESTS))

.PHONY: ldpc-mutants $(addprefix ldpc-mutants-,$(LDPC_MUTANT_UNITS))
.PHONY: $(addprefix test-ldpc_mutants_,$(LDPC_MUTANT_TESTS))

ldpc-mutants:
	$(LDPC_MUTANT_RUN)

$(addprefix ldpc-mutants-,$(LDPC_MUTANT_UNITS)): ldpc-mutants-%:
	$(LDPC_MUTANT_RUN) --unit $*

$(addprefix test-ldpc_mutants_,$(LDPC_MUTANT_TESTS)): test-ldpc_mutants_%:
	@dv/scripts/run_test.sh ldpc_mutants_$* $(LDPC_MUTANT_RUN) --unit $*

# The output bench with one-row reads, where the beats outrun the reads and wait for the loaded
# bit count. Five-row reads always stay ahead of the beats, so the unit's own tests never make a
# beat wait.
TESTS += ldpc_mutants_output_one_row
LDPC_TESTS += ldpc_mutants_output_one_row

.PHONY: test-ldpc_mutants_output_one_row

test-ldpc_mutants_output_one_row:
	@dv/scripts/run_test.sh ldpc_mutants_output_one_row bash -c '\
	  $(LDPC_UNITS_OUTPUT_MAKE) $(LDPC_UNITS_BUILD)/output_2x1/tb && \
	  dv/ldpc/units/run_bench.sh $(LDPC_UNITS_BUILD)/output_2x1/tb +seed=54 $(LDPC_UNITS_RUN)'

# Equivalence proofs of the rows that no test can catch
LDPC_MUTANT_PROOFS := m05 m18 m19 m22

.PHONY: $(addprefix ldpc-equiv-,$(LDPC_MUTANT_PROOFS))

$(addprefix ldpc-equiv-,$(LDPC_MUTANT_PROOFS)): ldpc-equiv-%:
	$(PYTHON) dv/ldpc/mutants/equiv/prove.py $*
