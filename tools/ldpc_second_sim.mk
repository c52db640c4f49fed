# Decoder top-level and chained tests in the second simulator (poppy, four-state)
LDPC_SECOND_BUILD := $(BUILD)/ldpc_second_sim
LDPC_SECOND_TESTS := $(LDPC_TOP_TESTS) $(LDPC_CHAIN_TESTS)

LDPC_SECOND_TOP_SOURCES := -f $(LDPC_RTL_F) -f $(LDPC_CHECKERS_F) -f $(LDPC_RAM_MODELS_F) \
  -f dv/ldpc/tb/lsd_ldpc_tb.f
LDPC_SECOND_CHAIN_SOURCES := -f $(RTL_F) -f rtl/lsd_checkers.f -f $(LDPC_RTL_F) \
  -f $(LDPC_CHECKERS_F) -f $(LDPC_RAM_MODELS_F) -f dv/ldpc/chain/lsd_chain_tb.f

.PHONY: ldpc-test-second-sim ldpc-second-sim-top ldpc-second-sim-chain

# One test with random tready and input gaps in CI, the others in ldpc-test-second-sim
TESTS += ldpc_top_random_tready_second_sim
LDPC_TESTS += ldpc_top_random_tready_second_sim

# Each test runs with its own case, seed, plusargs and core count. The design starts from X, so
# there is no counterpart of the random start state. A run passes only when poppy exits 0 and the
# testbench printed its pass line, so a run that stops early never counts.
$(addprefix test-,$(addsuffix _second_sim,$(LDPC_TOP_TESTS))): test-%_second_sim:
	@dv/scripts/run_test.sh $*_second_sim $(MAKE) --no-print-directory ldpc-second-sim-top \
	  SECOND_TEST=$* $(LDPC_TOP_SETTINGS.$*)

$(addprefix test-,$(addsuffix _second_sim,$(LDPC_CHAIN_TESTS))): test-%_second_sim:
	@dv/scripts/run_test.sh $*_second_sim $(MAKE) --no-print-directory ldpc-second-sim-chain \
	  SECOND_TEST=$*

ldpc-second-sim-top:
	@test -n "$(LDPC_TOP_CASE.$(SECOND_TEST))" || { echo "error: no top-level test $(SECOND_TEST)" >&2; exit 1; }
	@mkdir -p $(LDPC_TOP_CASES) $(LDPC_SECOND_BUILD)
	flock $(LDPC_TOP_CASES)/.lock $(MAKE) --no-print-directory \
	  $(LDPC_TOP_CASES)/$(LDPC_TOP_CASE.$(SECOND_TEST))/case.txt
	set -o pipefail; $(POPPY) sim --threads $(POPPY_THREADS) -GNUM_CORES=$(LDPC_TOP_CORES) \
	  $(LDPC_SECOND_TOP_SOURCES) --top tb_lsd_ldpc --seed $(LDPC_TOP_SEED.$(SECOND_TEST)) \
	  +case=$(LDPC_TOP_CASES)/$(LDPC_TOP_CASE.$(SECOND_TEST)) +test=$(SECOND_TEST) \
	  +seed=$(LDPC_TOP_SEED.$(SECOND_TEST)) +timeout=$(LDPC_TOP_TIMEOUT) \
	  $(LDPC_TOP_ARGS.$(SECOND_TEST)) 2>&1 | tee $(LDPC_SECOND_BUILD)/$(SECOND_TEST).log
	grep -q "^tb_lsd_ldpc: test $(SECOND_TEST) PASSED" $(LDPC_SECOND_BUILD)/$(SECOND_TEST).log

ldpc-second-sim-chain:
	@test -n "$(LDPC_CHAIN_CASE.$(SECOND_TEST))" || { echo "error: no chained test $(SECOND_TEST)" >&2; exit 1; }
	@mkdir -p $(LDPC_CHAIN_CASES) $(LDPC_SECOND_BUILD)
	flock $(LDPC_CHAIN_CASES)/.lock $(MAKE) --no-print-directory \
	  $(LDPC_CHAIN_CASES)/$(LDPC_CHAIN_CASE.$(SECOND_TEST))/chain.json
	set -o pipefail; $(POPPY) sim --threads $(POPPY_THREADS) $(LDPC_SECOND_CHAIN_SOURCES) \
	  --top tb_lsd_chain --seed $(LDPC_CHAIN_SEED.$(SECOND_TEST)) \
	  +case=$(LDPC_CHAIN_CASES)/$(LDPC_CHAIN_CASE.$(SECOND_TEST)) +test=$(SECOND_TEST) \
	  +seed=$(LDPC_CHAIN_SEED.$(SECOND_TEST)) +timeout=$(LDPC_CHAIN_TIMEOUT) \
	  $(LDPC_CHAIN_ARGS.$(SECOND_TEST)) 2>&1 | tee $(LDPC_SECOND_BUILD)/$(SECOND_TEST).log
	grep -q "^tb_lsd_chain: PASS test=$(SECOND_TEST) " $(LDPC_SECOND_BUILD)/$(SECOND_TEST).log

# Every decoder top-level and chained test, outside CI
ldpc-test-second-sim:
	@rm -f $(addprefix $(BUILD)/results/,$(addsuffix _second_sim,$(LDPC_SECOND_TESTS)))
	@$(MAKE) --no-print-directory -k $(addprefix test-,$(addsuffix _second_sim,$(LDPC_SECOND_TESTS))); \
	  $(PYTHON) dv/scripts/summary.py $(BUILD)/results $(addsuffix _second_sim,$(LDPC_SECOND_TESTS))
