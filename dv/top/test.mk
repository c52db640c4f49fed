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

# Tests
TESTS += top_2x2_16qam
.PHONY: test-top_2x2_16qam
test-top_2x2_16qam:
	@dv/scripts/run_test.sh top_2x2_16qam $(MAKE) --no-print-directory top-sim \
	  TOP_CASE=top_2x2_16qam TOP_TEST=top_2x2_16qam TOP_SEED=1 TOP_ARGS=+tready=high

TESTS += top_2x2_16qam_random_tready
.PHONY: test-top_2x2_16qam_random_tready
test-top_2x2_16qam_random_tready:
	@dv/scripts/run_test.sh top_2x2_16qam_random_tready $(MAKE) --no-print-directory top-sim \
	  TOP_CASE=top_2x2_16qam TOP_TEST=top_2x2_16qam_random_tready TOP_SEED=7 TOP_ARGS=+tready=random

TESTS += top_2x2_16qam_two_jobs
.PHONY: test-top_2x2_16qam_two_jobs
test-top_2x2_16qam_two_jobs:
	@dv/scripts/run_test.sh top_2x2_16qam_two_jobs $(MAKE) --no-print-directory top-sim \
	  TOP_CASE=top_2x2_16qam_two_jobs TOP_TEST=top_2x2_16qam_two_jobs TOP_SEED=1 TOP_ARGS=+tready=high

TESTS += top_small_mixed
.PHONY: test-top_small_mixed
test-top_small_mixed:
	@dv/scripts/run_test.sh top_small_mixed $(MAKE) --no-print-directory top-sim \
	  TOP_CASE=top_small_mixed TOP_TEST=top_small_mixed TOP_SEED=1 TOP_ARGS=+tready=high

# Same case with random gaps on both inputs, latency still checked to the cycle
TESTS += top_small_mixed_gaps
.PHONY: test-top_small_mixed_gaps
test-top_small_mixed_gaps:
	@dv/scripts/run_test.sh top_small_mixed_gaps $(MAKE) --no-print-directory top-sim \
	  TOP_CASE=top_small_mixed TOP_TEST=top_small_mixed_gaps TOP_SEED=3 TOP_ARGS="+tready=high +gaps=25"

# One top-level test per case, tready high, with optional plusargs and build settings
define top_test
TESTS += $(1)
.PHONY: test-$(1)
test-$(1):
	@dv/scripts/run_test.sh $(1) $$(MAKE) --no-print-directory top-sim \
	  TOP_CASE=$(1) TOP_TEST=$(1) TOP_SEED=1 TOP_ARGS="+tready=high $(2)" $(3)
endef

$(eval $(call top_test,top_configs))
$(eval $(call top_test,top_cfg_change))
$(eval $(call top_test,top_one_vector_jobs))
$(eval $(call top_test,top_small_large))
# The requirement is one 4x4 256-QAM K = 10 vector every 9 cycles
$(eval $(call top_test,top_throughput,+rate=9 +timeout=80000))
$(eval $(call top_test,top_corners))
$(eval $(call top_test,top_errors))
$(eval $(call top_test,top_error_short))
$(eval $(call top_test,top_flush))
$(eval $(call top_test,top_reset))

# FLUSH set and cleared back to back at 1x1 QPSK, once with every leaf of the advance tree low and
# once while the lead is low and the leaves are still high
TESTS += top_flush_pulse_frozen top_flush_pulse_window
.PHONY: test-top_flush_pulse_frozen test-top_flush_pulse_window
test-top_flush_pulse_frozen:
	@dv/scripts/run_test.sh top_flush_pulse_frozen $(MAKE) --no-print-directory top-sim \
	  TOP_CASE=top_flush_pulse TOP_TEST=top_flush_pulse_frozen TOP_SEED=1 \
	  TOP_ARGS="+tready=high +flush_pulse=frozen"

test-top_flush_pulse_window:
	@dv/scripts/run_test.sh top_flush_pulse_window $(MAKE) --no-print-directory top-sim \
	  TOP_CASE=top_flush_pulse TOP_TEST=top_flush_pulse_window TOP_SEED=1 \
	  TOP_ARGS="+tready=high +flush_pulse=window"

# Reduced builds, where condition 3 of the acceptance rule can hold a vector back alone
$(eval $(call top_test,top_one_core,,TOP_NUM_CORES=1 TOP_STORE_DEPTH=64))
$(eval $(call top_test,top_two_cores,,TOP_NUM_CORES=2 TOP_STORE_DEPTH=64))

# The same cases with random gaps on both inputs, every acceptance still checked against the
# model
TESTS += top_one_core_gaps
.PHONY: test-top_one_core_gaps
test-top_one_core_gaps:
	@dv/scripts/run_test.sh top_one_core_gaps $(MAKE) --no-print-directory top-sim \
	  TOP_CASE=top_one_core TOP_TEST=top_one_core_gaps TOP_SEED=2 \
	  TOP_ARGS="+tready=high +gaps=30" TOP_NUM_CORES=1 TOP_STORE_DEPTH=64

TESTS += top_two_cores_gaps
.PHONY: test-top_two_cores_gaps
test-top_two_cores_gaps:
	@dv/scripts/run_test.sh top_two_cores_gaps $(MAKE) --no-print-directory top-sim \
	  TOP_CASE=top_two_cores TOP_TEST=top_two_cores_gaps TOP_SEED=4 \
	  TOP_ARGS="+tready=high +gaps=30" TOP_NUM_CORES=2 TOP_STORE_DEPTH=64

# One vector a cycle into random tready, so the output buffer fills and advance toggles
TESTS += top_small_mixed_random_tready
.PHONY: test-top_small_mixed_random_tready
test-top_small_mixed_random_tready:
	@dv/scripts/run_test.sh top_small_mixed_random_tready $(MAKE) --no-print-directory top-sim \
	  TOP_CASE=top_small_mixed TOP_TEST=top_small_mixed_random_tready TOP_SEED=5 \
	  TOP_ARGS=+tready=random

# Long jobs at one and two cycles per vector into random tready, so advance drops while the
# store is read
TESTS += top_backpressure
.PHONY: test-top_backpressure
test-top_backpressure:
	@dv/scripts/run_test.sh top_backpressure $(MAKE) --no-print-directory top-sim \
	  TOP_CASE=top_backpressure TOP_TEST=top_backpressure TOP_SEED=11 TOP_ARGS=+tready=random
