# Top-level tests in the second simulator (poppy, four-state)
POPPY_THREADS ?= 2

.PHONY: test-second-sim

# test-NAME_second_sim runs the top-level test NAME with its own case, seed and plusargs. The
# design starts from X, so there is no counterpart of the random start state.
test-%_second_sim:
	@test -n "$(TOP_CASE.$*)" || { echo "error: no top-level test $*" >&2; exit 1; }
	@mkdir -p $(BUILD)/cases
	@flock $(BUILD)/cases/.lock $(MAKE) --no-print-directory $(BUILD)/cases/$(TOP_CASE.$*)/meta.json
	@dv/scripts/run_test.sh $*_second_sim $(POPPY) sim --threads $(POPPY_THREADS) \
	  -f $(RTL_F) -f rtl/lsd_checkers.f -f dv/tb/lsd_tb.f --top lsd_tb --seed $(TOP_SEED.$*) \
	  +case=$(BUILD)/cases/$(TOP_CASE.$*) +seed=$(TOP_SEED.$*) +timeout=$(TOP_TIMEOUT) \
	  +test=$* $(TOP_ARGS.$*)

# Every top-level test, outside CI
test-second-sim:
	@rm -f $(addprefix build/results/,$(addsuffix _second_sim,$(TOP_TESTS)))
	@$(MAKE) --no-print-directory -k $(addprefix test-,$(addsuffix _second_sim,$(TOP_TESTS))); \
	  $(PYTHON) dv/scripts/summary.py $(BUILD)/results $(addsuffix _second_sim,$(TOP_TESTS))
