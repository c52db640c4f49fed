# Chained tests: detector top, testbench deparser and decoder top
LDPC_CHAIN_BUILD := $(BUILD)/ldpc_chain
LDPC_CHAIN_SIM := $(LDPC_CHAIN_BUILD)/obj/Vtb_lsd_chain
LDPC_CHAIN_CASES := $(LDPC_CHAIN_BUILD)/cases
LDPC_CHAIN_SEED ?= 1
LDPC_CHAIN_ARGS ?=
LDPC_CHAIN_TIMEOUT ?= 400000
LDPC_CHAIN_BUILD_JOBS ?= 2
LDPC_CHAIN_TESTS :=

# The detector is built with two cores and 64 subcarriers, as in its own reduced tests, to keep
# the build short
LDPC_CHAIN_VFLAGS := --binary --timing --assert -Wall --x-assign unique --x-initial unique \
  --top-module tb_lsd_chain --Mdir $(LDPC_CHAIN_BUILD)/obj -o Vtb_lsd_chain \
  --build-jobs $(LDPC_CHAIN_BUILD_JOBS)
LDPC_CHAIN_SOURCES := rtl/lsd_lint.vlt $(LDPC_LINT_VLT) dv/ldpc/chain/lint.vlt \
  -f $(RTL_F) -f rtl/lsd_checkers.f -f $(LDPC_RTL_F) -f $(LDPC_CHECKERS_F) \
  -f $(LDPC_RAM_MODELS_F) -f dv/ldpc/chain/lsd_chain_tb.f
LDPC_CHAIN_MODEL_PY := dv/ldpc/chain/gen_chain_case.py dv/model/gen_case.py dv/model/lsd_model.py \
  $(wildcard dv/ldpc/model/*.py)

.PHONY: ldpc-chain-build ldpc-chain-model ldpc-chain-cases ldpc-chain-sim

# The simulator skips regeneration when no source changed, so the build always runs under a lock
ldpc-chain-build:
	@test -f $(RTL_F) || { echo "error: $(RTL_F) is missing" >&2; exit 1; }
	@test -f $(LDPC_RTL_F) || { echo "error: $(LDPC_RTL_F) is missing" >&2; exit 1; }
	@mkdir -p $(LDPC_CHAIN_BUILD)
	flock $(LDPC_CHAIN_BUILD)/.lock $(VERILATOR) $(LDPC_CHAIN_VFLAGS) $(LDPC_CHAIN_SOURCES)

# Built once before the tests, so no test holds a job slot while it waits on the lock. A failure
# is ignored here, because every test builds again and records it.
TEST_MODELS += ldpc-chain-model ldpc-chain-cases

ldpc-chain-model:
	@mkdir -p $(LDPC_CHAIN_BUILD)
	-@$(MAKE) --no-print-directory ldpc-chain-build >$(LDPC_CHAIN_BUILD)/model.log 2>&1

LDPC_CHAIN_CASE_FILES := $(patsubst dv/ldpc/tests/cases/%.json,$(LDPC_CHAIN_CASES)/%/chain.json, \
  $(wildcard dv/ldpc/tests/cases/chain_*.json))

ldpc-chain-cases:
	@mkdir -p $(LDPC_CHAIN_CASES)
	-@$(MAKE) --no-print-directory -k $(LDPC_CHAIN_CASE_FILES) >$(LDPC_CHAIN_CASES)/generate.log 2>&1

$(LDPC_CHAIN_CASES)/%/chain.json: dv/ldpc/tests/cases/%.json $(LDPC_CHAIN_MODEL_PY)
	rm -rf $(@D).tmp
	$(PYTHON) dv/ldpc/chain/gen_chain_case.py $< --out $(@D).tmp
	rm -rf $(@D)
	mv $(@D).tmp $(@D)

ldpc-chain-sim:
	@test -n "$(LDPC_CHAIN_CASE)" || { echo "error: LDPC_CHAIN_CASE is not set" >&2; exit 1; }
	@test -n "$(LDPC_CHAIN_TEST)" || { echo "error: LDPC_CHAIN_TEST is not set" >&2; exit 1; }
	$(MAKE) --no-print-directory ldpc-chain-build
	@mkdir -p $(LDPC_CHAIN_CASES)
	flock $(LDPC_CHAIN_CASES)/.lock $(MAKE) --no-print-directory \
	  $(LDPC_CHAIN_CASES)/$(LDPC_CHAIN_CASE)/chain.json
	$(LDPC_CHAIN_SIM) +verilator+rand+reset+2 +verilator+seed+$(LDPC_CHAIN_SEED) \
	  +case=$(LDPC_CHAIN_CASES)/$(LDPC_CHAIN_CASE) +test=$(LDPC_CHAIN_TEST) \
	  +seed=$(LDPC_CHAIN_SEED) +timeout=$(LDPC_CHAIN_TIMEOUT) $(LDPC_CHAIN_ARGS)

# One test: $(call ldpc_chain_test,name,case,seed,plusargs), its settings kept by name
define ldpc_chain_test
TESTS += $(1)
LDPC_TESTS += $(1)
LDPC_CHAIN_TESTS += $(1)
LDPC_CHAIN_CASE.$(1) := $(2)
LDPC_CHAIN_SEED.$(1) := $(3)
LDPC_CHAIN_ARGS.$(1) := $(4)
.PHONY: test-$(1)
test-$(1): | ldpc-chain-model ldpc-chain-cases
	@dv/scripts/run_test.sh $(1) $$(MAKE) --no-print-directory ldpc-chain-sim \
	  LDPC_CHAIN_CASE=$(2) LDPC_CHAIN_TEST=$(1) LDPC_CHAIN_SEED=$(3) LDPC_CHAIN_ARGS="$(4)"
endef

# Coded vectors at high SNR, where the decoded bits must equal the transmitted bits, and at a
# lower SNR, where the decoder corrects the detector's errors and some codewords fail
$(eval $(call ldpc_chain_test,ldpc_chain_256qam_high,chain_256qam_high,1,))
$(eval $(call ldpc_chain_test,ldpc_chain_256qam_low,chain_256qam_low,1,))
$(eval $(call ldpc_chain_test,ldpc_chain_16qam_high,chain_16qam_high,1,))
$(eval $(call ldpc_chain_test,ldpc_chain_16qam_low,chain_16qam_low,1,))

# Random tready on both outputs and gaps on the vectors and the decoder input
$(eval $(call ldpc_chain_test,ldpc_chain_backpressure,chain_16qam_low,3,+llr_ready=random +tready=random +gaps=30))
