# Line, branch and cover point coverage of the RTL over the simulation tests
VERILATOR_COVERAGE ?= verilator_coverage

COV_DIR := $(BUILD)/coverage
COV_TREE := $(COV_DIR)/tree
COV_DATA := $(COV_DIR)/data
# Tests that build no simulation model add nothing to the figures, and the mutant runs measure
# deliberately broken tests
COV_SKIP := jobs_lint jobs_header qr_lint qr_bound backend_lint model_selfcheck model_qr_bound \
  mutants_%
COV_TESTS = $(filter-out $(COV_SKIP),$(TESTS))

.PHONY: coverage

# The tests run in a copy of the sources, so their builds, results and logs stay under the
# coverage folder and an edit during the run cannot mix two versions of a file. Copies keep their
# times, so a unit model is rebuilt only when its sources changed.
coverage:
	@rm -rf $(COV_DATA) $(COV_TREE)/build/results $(COV_TREE)/build/logs $(COV_DIR)/annotated
	@mkdir -p $(COV_DATA) $(COV_TREE)/build
	@for entry in $(filter-out $(BUILD),$(wildcard *)); do \
	  rm -rf $(COV_TREE)/$$entry && cp -a $$entry $(COV_TREE)/$$entry || exit 1; \
	done
	@# Some unit builds write two folders deep without creating the first one
	@mkdir -p $(addprefix $(COV_TREE)/build/,$(notdir $(wildcard dv/*)))
	@start=$$(date +%s); \
	COVERAGE_VERILATOR='$(VERILATOR)' COVERAGE_DATA=$(abspath $(COV_DATA)) \
	  $(MAKE) --no-print-directory -C $(COV_TREE) -k \
	  VERILATOR=$(abspath $(COV_TREE))/dv/coverage/verilator_cov.sh $(addprefix test-,$(COV_TESTS)); \
	$(PYTHON) dv/scripts/summary.py $(COV_TREE)/build/results $(COV_TESTS); tests=$$?; \
	echo "coverage: tests took $$(( $$(date +%s) - start )) s"; \
	merged=0; \
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_DATA)/*.dat && \
	  (cd $(COV_TREE) && $(VERILATOR_COVERAGE) --annotate $(abspath $(COV_DIR))/annotated \
	    --annotate-min 1 $(abspath $(COV_DIR))/merged.dat) >$(COV_DIR)/annotate.log || merged=1; \
	report=1; \
	if [ $$merged = 0 ]; then \
	  $(PYTHON) dv/coverage/report.py $(COV_DIR)/merged.dat \
	    --exclusions $(COV_TREE)/dv/coverage/exclusions.txt --tree $(COV_TREE) \
	    --report $(COV_DIR)/report.txt; report=$$?; \
	else \
	  echo "FAIL: the coverage data could not be merged"; \
	fi; \
	[ $$tests = 0 ] || echo "FAIL: a test failed, see $(COV_TREE)/build/logs"; \
	[ $$tests = 0 ] && [ $$report = 0 ]
