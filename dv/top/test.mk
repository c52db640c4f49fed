# Top-level testbench

TOP_NUM_CORES ?= 8
TOP_STORE_DEPTH ?= 1024
# Every reduced build gets its own folder, because tests of different builds run in parallel
TOP_DIR := $(BUILD)/top$(if $(filter-out 8-1024,$(TOP_NUM_CORES)-$(TOP_STORE_DEPTH)),-$(TOP_NUM_CORES)-$(TOP_STORE_DEPTH))
TOP_SIM := $(TOP_DIR)/obj/Vlsd_tb
TOP_TIMEOUT ?= 200000
TOP_SEED ?= 1
TOP_ARGS ?=
# The model's C++ compile is the longest step of the tests, so a full machine can give it more jobs
TOP_BUILD_JOBS ?= 2

TOP_VFLAGS := --binary --timing --assert -Wall --x-assign unique --x-initial unique \
  --top-module lsd_tb --Mdir $(TOP_DIR)/obj -o Vlsd_tb --build-jobs $(TOP_BUILD_JOBS) \
  +define+LSD_NUM_CORES=$(TOP_NUM_CORES) +define+LSD_STORE_DEPTH=$(TOP_STORE_DEPTH)

.PHONY: top-build top-model top-cases top-sim

# The simulator skips regeneration when no source changed, so the build always runs. Tests may
# run in parallel, so the build and the case generation hold a lock.
top-build:
	@test -f $(RTL_F) || { echo "error: $(RTL_F) is missing, lsd_top cannot be built" >&2; exit 1; }
	@mkdir -p $(TOP_DIR)
	flock $(TOP_DIR)/.lock $(VERILATOR) $(TOP_VFLAGS) rtl/lsd_lint.vlt \
	  -f $(RTL_F) -f rtl/lsd_checkers.f -f dv/tb/lsd_tb.f

# Built before the tests start, so no test holds a job slot while it waits on the lock. A failed
# build is ignored here, because every test builds again and records the failure. It goes ahead
# of the other shared models because it takes longest.
TEST_MODELS := top-model top-cases $(TEST_MODELS)

top-model:
	@mkdir -p $(TOP_DIR)
	-@$(MAKE) --no-print-directory top-build >$(TOP_DIR)/model.log 2>&1

# The reduced builds of the one- and two-core tests start beside it
TEST_MODELS += top-model-1-64 top-model-2-64
.PHONY: top-model-1-64 top-model-2-64

top-model-1-64:
	-@$(MAKE) --no-print-directory top-model TOP_NUM_CORES=1 TOP_STORE_DEPTH=64

top-model-2-64:
	-@$(MAKE) --no-print-directory top-model TOP_NUM_CORES=2 TOP_STORE_DEPTH=64

# Every case is generated in parallel while the model builds, because the tests would otherwise
# queue on the case lock one after the other
TOP_CASES := $(patsubst dv/tests/cases/%.json,$(BUILD)/cases/%/meta.json, \
  $(wildcard dv/tests/cases/*.json))

top-cases:
	@mkdir -p $(BUILD)/cases
	-@$(MAKE) --no-print-directory -k $(TOP_CASES) >$(BUILD)/cases/generate.log 2>&1

$(BUILD)/cases/%/meta.json: dv/tests/cases/%.json dv/model/gen_case.py dv/model/lsd_model.py
	rm -rf $(@D).tmp
	$(PYTHON) dv/model/gen_case.py $< --out $(@D).tmp
	rm -rf $(@D)
	mv $(@D).tmp $(@D)

# Every acceptance cycle is then checked against the model, from the handshakes that the run
# recorded in its trace
top-sim:
	@test -n "$(TOP_CASE)" || { echo "error: TOP_CASE is not set" >&2; exit 1; }
	@test -n "$(TOP_TEST)" || { echo "error: TOP_TEST is not set" >&2; exit 1; }
	$(MAKE) --no-print-directory top-build
	@mkdir -p $(BUILD)/cases $(BUILD)/traces
	flock $(BUILD)/cases/.lock $(MAKE) --no-print-directory $(BUILD)/cases/$(TOP_CASE)/meta.json
	rm -f $(BUILD)/traces/$(TOP_TEST).txt
	$(TOP_SIM) +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) \
	  +case=$(BUILD)/cases/$(TOP_CASE) +seed=$(TOP_SEED) +timeout=$(TOP_TIMEOUT) \
	  +test=$(TOP_TEST) +trace=$(BUILD)/traces/$(TOP_TEST).txt $(TOP_ARGS)
	$(PYTHON) dv/model/check_accept.py $(BUILD)/cases/$(TOP_CASE) $(BUILD)/traces/$(TOP_TEST).txt

# One top-level test: $(call top_test,name,case,seed,plusargs,build settings). The case, seed,
# plusargs and build of every test are kept in variables, so that the same list can be run in
# another simulator.
define top_test
TESTS += $(1)
TOP_TESTS += $(1)
TOP_CASE.$(1) := $(2)
TOP_SEED.$(1) := $(3)
TOP_ARGS.$(1) := $(4)
TOP_BUILD.$(1) := $(5)
.PHONY: test-$(1)
test-$(1):
	@dv/scripts/run_test.sh $(1) $$(MAKE) --no-print-directory top-sim \
	  TOP_CASE=$(2) TOP_TEST=$(1) TOP_SEED=$(3) TOP_ARGS="$(4)" $(5)
endef

TOP_TESTS :=

$(eval $(call top_test,top_2x2_16qam,top_2x2_16qam,1,+tready=high))
$(eval $(call top_test,top_2x2_16qam_random_tready,top_2x2_16qam,7,+tready=random))
$(eval $(call top_test,top_2x2_16qam_two_jobs,top_2x2_16qam_two_jobs,1,+tready=high))
$(eval $(call top_test,top_small_mixed,top_small_mixed,1,+tready=high))
# Same case with random gaps on both inputs, latency still checked to the cycle
$(eval $(call top_test,top_small_mixed_gaps,top_small_mixed,3,+tready=high +gaps=25))
$(eval $(call top_test,top_configs,top_configs,1,+tready=high))
$(eval $(call top_test,top_cfg_change,top_cfg_change,1,+tready=high))
$(eval $(call top_test,top_one_vector_jobs,top_one_vector_jobs,1,+tready=high))
$(eval $(call top_test,top_small_large,top_small_large,1,+tready=high))
# The requirement is one 4x4 256-QAM K = 10 vector every 9 cycles
$(eval $(call top_test,top_throughput,top_throughput,1,+tready=high +rate=9 +timeout=80000))
$(eval $(call top_test,top_corners,top_corners,1,+tready=high))
$(eval $(call top_test,top_errors,top_errors,1,+tready=high))
$(eval $(call top_test,top_error_short,top_error_short,1,+tready=high))
$(eval $(call top_test,top_flush,top_flush,1,+tready=high))
$(eval $(call top_test,top_reset,top_reset,1,+tready=high))
# The power-on reset released with a beat on both inputs and an APB write already waiting
$(eval $(call top_test,top_reset_power_on,top_reset_power_on,1,+tready=high))
# rst_n asserted at a clock edge under random tready, with a stalled LLR beat, both inputs' next
# beats and an APB write held across the reset
$(eval $(call top_test,top_reset_sync,top_reset_sync,9,+tready=random))

# FLUSH set and cleared back to back at 1x1 QPSK, once with every leaf of the advance tree low and
# once while the lead is low and the leaves are still high
$(eval $(call top_test,top_flush_pulse_frozen,top_flush_pulse,1,+tready=high +flush_pulse=frozen))
$(eval $(call top_test,top_flush_pulse_window,top_flush_pulse,1,+tready=high +flush_pulse=window))

# Reduced builds, where condition 3 of the acceptance rule can hold a vector back alone
$(eval $(call top_test,top_one_core,top_one_core,1,+tready=high,TOP_NUM_CORES=1 TOP_STORE_DEPTH=64))
$(eval $(call top_test,top_two_cores,top_two_cores,1,+tready=high,TOP_NUM_CORES=2 TOP_STORE_DEPTH=64))

# The same cases with random gaps on both inputs, every acceptance still checked against the
# model
$(eval $(call top_test,top_one_core_gaps,top_one_core,2,+tready=high +gaps=30,TOP_NUM_CORES=1 TOP_STORE_DEPTH=64))
$(eval $(call top_test,top_two_cores_gaps,top_two_cores,4,+tready=high +gaps=30,TOP_NUM_CORES=2 TOP_STORE_DEPTH=64))

# One vector a cycle into random tready, so the output buffer fills and advance toggles
$(eval $(call top_test,top_small_mixed_random_tready,top_small_mixed,5,+tready=random))

# Long jobs at one and two cycles per vector into random tready, so advance drops while the
# store is read
$(eval $(call top_test,top_backpressure,top_backpressure,11,+tready=random))

# Mixed configurations into random tready
$(eval $(call top_test,top_configs_random_tready,top_configs,13,+tready=random))

# Short 1x1 QPSK jobs at one vector a cycle into random tready, so the channels of a job wait for
# a bank that is freed while the path is frozen
$(eval $(call top_test,top_short_jobs_random_tready,top_short_jobs,11,+tready=random))
