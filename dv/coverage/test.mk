# Line, branch and cover point coverage of the RTL over the simulation tests
VERILATOR_COVERAGE ?= verilator_coverage

COV_DIR := $(BUILD)/coverage
COV_TREE := $(COV_DIR)/tree
COV_DATA := $(COV_DIR)/data
# Tests that build no simulation model add nothing to the figures, and the mutant runs measure
# deliberately broken tests. ldpc_mutants_output_one_row runs in the decoder's mutant stage.
COV_SKIP := jobs_lint jobs_header qr_lint qr_mul_limit qr_bound backend_lint model_selfcheck \
  model_qr_bound mutants_% ldpc_mutants_% ldpc_units_lint ldpc_units_header ldpc_model_selfcheck \
  ldpc_tables ldpc_timing_table ldpc_timing_model ldpc_timing_state_sets ldpc_cores_limit \
  ldpc_%_second_sim

# Both blocks by default. make ldpc-coverage runs and reports the decoder alone.
COV_SET ?= all
ifeq ($(COV_SET),ldpc)
COV_TESTS = $(filter-out $(COV_SKIP),$(LDPC_TESTS))
COV_MODELS = $(filter ldpc-%,$(TEST_MODELS))
COV_BLOCKS := ldpc
else
COV_TESTS = $(filter-out $(COV_SKIP),$(TESTS))
COV_MODELS = $(TEST_MODELS)
COV_BLOCKS := detector ldpc
endif

.PHONY: coverage coverage-tree coverage-run coverage-tests coverage-report ci-tests ldpc-coverage

# The tests run in a copy of the sources, so their builds, results and logs stay under the
# coverage folder and an edit during the run cannot mix two versions of a file. Copies keep their
# times, so a unit model is rebuilt only when its sources changed.
coverage-tree:
	@rm -rf $(COV_DATA) $(COV_TREE)/build/results $(COV_TREE)/build/logs $(COV_DIR)/annotated
	@mkdir -p $(COV_DATA) $(COV_TREE)/build
	@for entry in $(filter-out $(BUILD),$(wildcard *)); do \
	  rm -rf $(COV_TREE)/$$entry && cp -a $$entry $(COV_TREE)/$$entry || exit 1; \
	done

# Every simulation test in the copy, in parallel under make -j. The models carry line, branch and
# cover point counters and keep their assertions, so one run gives both the test result and the
# coverage data.
coverage-run: coverage-tree
	@start=$$(date +%s); \
	COVERAGE_VERILATOR='$(VERILATOR)' COVERAGE_DATA=$(abspath $(COV_DATA)) \
	  $(MAKE) --no-print-directory -C $(COV_TREE) -k \
	  VERILATOR=$(abspath $(COV_TREE))/dv/coverage/verilator_cov.sh \
	  $(COV_MODELS) $(addprefix test-,$(COV_TESTS)); \
	echo "coverage: tests took $$(( $$(date +%s) - start )) s"

coverage-tests: coverage-run
	@$(PYTHON) dv/scripts/summary.py $(COV_TREE)/build/results $(COV_TESTS)

# Figures from the data of the last run
coverage-report:
	@$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_DATA)/*.dat && \
	  (cd $(COV_TREE) && $(VERILATOR_COVERAGE) --annotate $(abspath $(COV_DIR))/annotated \
	    --annotate-min 1 $(abspath $(COV_DIR))/merged.dat) >$(COV_DIR)/annotate.log || \
	  { echo "FAIL: the coverage data could not be merged"; exit 1; }
	@$(PYTHON) dv/coverage/report.py $(COV_DIR)/merged.dat \
	  --exclusions $(COV_TREE)/dv/coverage/exclusions.txt --tree $(COV_TREE) \
	  --report $(COV_DIR)/report.txt $(COV_BLOCKS)

# The figures are printed even when a test fails
coverage:
	@$(MAKE) --no-print-directory coverage-tests; tests=$$?; \
	$(MAKE) --no-print-directory coverage-report; report=$$?; \
	[ $$tests = 0 ] || echo "FAIL: a test failed, see $(COV_TREE)/build/logs"; \
	[ $$tests = 0 ] && [ $$report = 0 ]

ldpc-coverage:
	@$(MAKE) --no-print-directory coverage COV_SET=ldpc

# Every test but the mutant runs, once: the simulation tests as in the coverage run and the others
# in this tree, all in one parallel make. Results and logs of both go to build/results and
# build/logs, and make coverage-report then gives the figures without building again.
CI_TESTS = $(filter-out mutants_% ldpc_mutants_%,$(TESTS))

ci-tests:
	@rm -rf $(BUILD)/results
	@$(MAKE) --no-print-directory -k coverage-run \
	  $(addprefix test-,$(filter-out $(COV_TESTS),$(CI_TESTS))); \
	mkdir -p $(BUILD)/results $(BUILD)/logs; \
	for test in $(filter $(COV_TESTS),$(CI_TESTS)); do \
	  cp -p $(COV_TREE)/build/results/$$test $(BUILD)/results/ 2>/dev/null; \
	  cp -p $(COV_TREE)/build/logs/$$test.log $(BUILD)/logs/ 2>/dev/null; \
	done; \
	$(PYTHON) dv/scripts/summary.py $(BUILD)/results $(CI_TESTS)
