# Top-level tests in the second simulator (poppy, four-state)
POPPY_THREADS ?= 2

.PHONY: test-second-sim second-sim-run

# test-NAME_second_sim runs the top-level test NAME with its own case, seed, plusargs and build,
# and checks its acceptance cycles against the model as the Verilator run does. The design starts
# from X, so there is no counterpart of the random start state.
test-%_second_sim:
	@test -n "$(TOP_CASE.$*)" || { echo "error: no top-level test $*" >&2; exit 1; }
	@dv/scripts/run_test.sh $*_second_sim $(MAKE) --no-print-directory second-sim-run \
	  SECOND_TEST=$* $(TOP_BUILD.$*)

second-sim-run:
	@mkdir -p $(BUILD)/cases $(BUILD)/traces
	flock $(BUILD)/cases/.lock $(MAKE) --no-print-directory \
	  $(BUILD)/cases/$(TOP_CASE.$(SECOND_TEST))/meta.json
	rm -f $(BUILD)/traces/$(SECOND_TEST)_second_sim.txt
	$(POPPY) sim --threads $(POPPY_THREADS) +define+LSD_NUM_CORES=$(TOP_NUM_CORES) \
	  +define+LSD_STORE_DEPTH=$(TOP_STORE_DEPTH) -f $(RTL_F) -f rtl/lsd_checkers.f -f dv/tb/lsd_tb.f \
	  --top lsd_tb --seed $(TOP_SEED.$(SECOND_TEST)) +case=$(BUILD)/cases/$(TOP_CASE.$(SECOND_TEST)) \
	  +seed=$(TOP_SEED.$(SECOND_TEST)) +timeout=$(TOP_TIMEOUT) +test=$(SECOND_TEST) \
	  +trace=$(BUILD)/traces/$(SECOND_TEST)_second_sim.txt $(TOP_ARGS.$(SECOND_TEST))
	$(PYTHON) dv/model/check_accept.py $(BUILD)/cases/$(TOP_CASE.$(SECOND_TEST)) \
	  $(BUILD)/traces/$(SECOND_TEST)_second_sim.txt

# Every top-level test, outside CI
test-second-sim:
	@rm -f $(addprefix build/results/,$(addsuffix _second_sim,$(TOP_TESTS)))
	@$(MAKE) --no-print-directory -k $(addprefix test-,$(addsuffix _second_sim,$(TOP_TESTS))); \
	  $(PYTHON) dv/scripts/summary.py $(BUILD)/results $(addsuffix _second_sim,$(TOP_TESTS))
