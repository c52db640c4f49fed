# Decoder top-level tests
LDPC_TOP_BUILD := $(BUILD)/ldpc_top
LDPC_TOP_CORES ?= 2
LDPC_TOP_DIR = $(LDPC_TOP_BUILD)/cores$(LDPC_TOP_CORES)
LDPC_TOP_SIM = $(LDPC_TOP_DIR)/Vtb_lsd_ldpc
LDPC_TOP_CASES := $(LDPC_TOP_BUILD)/cases
LDPC_TOP_T_MAX := $(LDPC_TOP_BUILD)/t_max.json
LDPC_TOP_SEED ?= 1
LDPC_TOP_ARGS ?=
LDPC_TOP_TIMEOUT ?= 400000
LDPC_TOP_BUILD_JOBS ?= 2
LDPC_TOP_RUN := +verilator+rand+reset+2

LDPC_TOP_VFLAGS = --binary --timing --assert -Wall --x-assign unique --x-initial unique \
  --top-module tb_lsd_ldpc --Mdir $(LDPC_TOP_DIR) -o Vtb_lsd_ldpc \
  --build-jobs $(LDPC_TOP_BUILD_JOBS) -GNUM_CORES=$(LDPC_TOP_CORES)
LDPC_TOP_SOURCES := $(LDPC_LINT_VLT) dv/ldpc/tb/lsd_ldpc_tb.vlt -f $(LDPC_RTL_F) \
  -f $(LDPC_CHECKERS_F) -f $(LDPC_RAM_MODELS_F) -f dv/ldpc/tb/lsd_ldpc_tb.f
LDPC_TOP_MODEL_PY := $(wildcard dv/ldpc/model/*.py)

# Core counts with a build of their own, the default first
LDPC_TOP_CORE_COUNTS := 2 1 3 4
LDPC_TOP_MODELS := $(addprefix ldpc-top-model-,$(LDPC_TOP_CORE_COUNTS))

.PHONY: ldpc-top-build ldpc-top-models $(LDPC_TOP_MODELS) ldpc-top-cases ldpc-top-sim

# The simulator skips regeneration when no source changed, so the build always runs. Tests of
# one build run in parallel, so the build holds a lock.
ldpc-top-build:
	@test -f $(LDPC_RTL_F) || { echo "error: $(LDPC_RTL_F) is missing" >&2; exit 1; }
	@mkdir -p $(LDPC_TOP_DIR)
	flock $(LDPC_TOP_DIR).lock $(VERILATOR) $(LDPC_TOP_VFLAGS) $(LDPC_TOP_SOURCES)

# Every build and every case are made once before the tests, so no test holds a job slot while
# it waits on a lock. A failure is ignored here, because each test makes them again and records
# the failure.
ldpc-top-models: $(LDPC_TOP_MODELS)

$(LDPC_TOP_MODELS): ldpc-top-model-%:
	@mkdir -p $(LDPC_TOP_BUILD)
	-@$(MAKE) --no-print-directory ldpc-top-build LDPC_TOP_CORES=$* >$(LDPC_TOP_BUILD)/cores$*.log 2>&1

TEST_MODELS += $(LDPC_TOP_MODELS) ldpc-top-cases

LDPC_TOP_CASE_FILES := $(patsubst dv/ldpc/tests/cases/%.json,$(LDPC_TOP_CASES)/%/case.txt, \
  $(wildcard dv/ldpc/tests/cases/ldpc_top_*.json))

ldpc-top-cases:
	@mkdir -p $(LDPC_TOP_CASES)
	-@$(MAKE) --no-print-directory -k $(LDPC_TOP_CASE_FILES) >$(LDPC_TOP_CASES)/generate.log 2>&1

# T_max comes from the cycle table, or from the core's timing model into a shared cache when the
# table has not been generated
$(LDPC_TOP_CASES)/%/case.txt: dv/ldpc/tests/cases/%.json dv/ldpc/top/gen_top_case.py \
    $(LDPC_TOP_MODEL_PY) $(wildcard doc/ldpc/timing_table.rst)
	rm -rf $(@D).tmp
	$(PYTHON) dv/ldpc/top/gen_top_case.py $< --out $(@D).tmp --t-max-cache $(LDPC_TOP_T_MAX)
	rm -rf $(@D)
	mv $(@D).tmp $(@D)

ldpc-top-sim:
	@test -n "$(LDPC_TOP_CASE)" || { echo "error: LDPC_TOP_CASE is not set" >&2; exit 1; }
	@test -n "$(LDPC_TOP_TEST)" || { echo "error: LDPC_TOP_TEST is not set" >&2; exit 1; }
	$(MAKE) --no-print-directory ldpc-top-build
	@mkdir -p $(LDPC_TOP_CASES)
	flock $(LDPC_TOP_CASES)/.lock $(MAKE) --no-print-directory \
	  $(LDPC_TOP_CASES)/$(LDPC_TOP_CASE)/case.txt
	$(LDPC_TOP_SIM) $(LDPC_TOP_RUN) +verilator+seed+$(LDPC_TOP_SEED) \
	  +case=$(LDPC_TOP_CASES)/$(LDPC_TOP_CASE) +test=$(LDPC_TOP_TEST) +seed=$(LDPC_TOP_SEED) \
	  +timeout=$(LDPC_TOP_TIMEOUT) $(LDPC_TOP_ARGS)

# One test: $(call ldpc_top_test,name,case,seed,plusargs,build settings). The settings of each
# test are kept by name, so another simulator can run the same test.
define ldpc_top_test
TESTS += $(1)
LDPC_TESTS += $(1)
LDPC_TOP_TESTS += $(1)
LDPC_TOP_CASE.$(1) := $(2)
LDPC_TOP_SEED.$(1) := $(3)
LDPC_TOP_ARGS.$(1) := $(4)
LDPC_TOP_SETTINGS.$(1) := $(5)
.PHONY: test-$(1)
test-$(1): | $(LDPC_TOP_MODELS) ldpc-top-cases
	@dv/scripts/run_test.sh $(1) $$(MAKE) --no-print-directory ldpc-top-sim \
	  LDPC_TOP_CASE=$(2) LDPC_TOP_TEST=$(1) LDPC_TOP_SEED=$(3) LDPC_TOP_ARGS="$(4)" $(5)
endef

LDPC_TOP_TESTS :=

# Codes, rate matching and job changes, with the latency of every codeword checked
$(eval $(call ldpc_top_test,ldpc_top_codes,ldpc_top_codes,1,+tready=high))
$(eval $(call ldpc_top_test,ldpc_top_rate_match,ldpc_top_rate_match,1,+tready=high))
$(eval $(call ldpc_top_test,ldpc_top_job_changes,ldpc_top_job_changes,1,+tready=high))
$(eval $(call ldpc_top_test,ldpc_top_one_codeword_jobs,ldpc_top_one_codeword_jobs,1,+tready=high))
$(eval $(call ldpc_top_test,ldpc_top_early_termination,ldpc_top_early_termination,1,+tready=high))

# The same bits, status and order under random tready and random input gaps
$(eval $(call ldpc_top_test,ldpc_top_random_tready,ldpc_top_job_changes,5,+tready=random +gaps=30))
$(eval $(call ldpc_top_test,ldpc_top_random_tready_codes,ldpc_top_codes,6,+tready=random +ready_percent=30 +gaps=50))
$(eval $(call ldpc_top_test,ldpc_top_gaps,ldpc_top_rate_match,7,+tready=high +gaps=60))

# Errors, flush and reset
$(eval $(call ldpc_top_test,ldpc_top_errors,ldpc_top_errors,1,+tready=high))
$(eval $(call ldpc_top_test,ldpc_top_errors_random_tready,ldpc_top_errors,8,+tready=random +gaps=20))
$(eval $(call ldpc_top_test,ldpc_top_flush_mid_codeword,ldpc_top_flush_mid_codeword,1,+tready=high))
$(eval $(call ldpc_top_test,ldpc_top_flush_full,ldpc_top_flush_full,1,+tready=high))
$(eval $(call ldpc_top_test,ldpc_top_flush_running,ldpc_top_flush_running,2,+tready=random +gaps=10))
$(eval $(call ldpc_top_test,ldpc_top_reset,ldpc_top_reset,1,+tready=high))
# rst_n asserted at a clock edge under random tready while the input is full, with the next
# segment's first beat and an APB write held across the reset. With tready high in 30% of the
# cycles the first codeword's beats wait long enough for the reset to find one stalled.
$(eval $(call ldpc_top_test,ldpc_top_reset_sync,ldpc_top_reset_sync,9,+tready=random +ready_percent=30))

# Throughput at n = 1,944, limit 8, early termination off: input every cycle, then one beat
# every 9 cycles
$(eval $(call ldpc_top_test,ldpc_top_throughput_1_2,ldpc_top_throughput_1_2,1,+tready=high))
$(eval $(call ldpc_top_test,ldpc_top_throughput_2_3,ldpc_top_throughput_2_3,1,+tready=high))
$(eval $(call ldpc_top_test,ldpc_top_throughput_3_4,ldpc_top_throughput_3_4,1,+tready=high))
$(eval $(call ldpc_top_test,ldpc_top_throughput_5_6,ldpc_top_throughput_5_6,1,+tready=high))
$(eval $(call ldpc_top_test,ldpc_top_pace_1_2,ldpc_top_pace_1_2,1,+tready=high))
$(eval $(call ldpc_top_test,ldpc_top_pace_2_3,ldpc_top_pace_2_3,1,+tready=high))
$(eval $(call ldpc_top_test,ldpc_top_pace_3_4,ldpc_top_pace_3_4,1,+tready=high))
$(eval $(call ldpc_top_test,ldpc_top_pace_5_6,ldpc_top_pace_5_6,1,+tready=high))

# One core
$(eval $(call ldpc_top_test,ldpc_top_one_core_codes,ldpc_top_codes,1,+tready=high,LDPC_TOP_CORES=1))
$(eval $(call ldpc_top_test,ldpc_top_one_core_random_tready,ldpc_top_job_changes,3,+tready=random +gaps=30,LDPC_TOP_CORES=1))
$(eval $(call ldpc_top_test,ldpc_top_one_core_errors,ldpc_top_errors,1,+tready=high,LDPC_TOP_CORES=1))
$(eval $(call ldpc_top_test,ldpc_top_one_core_flush_full,ldpc_top_flush_full,1,+tready=high,LDPC_TOP_CORES=1))
$(eval $(call ldpc_top_test,ldpc_top_one_core_reset,ldpc_top_reset,1,+tready=high,LDPC_TOP_CORES=1))

# Three and four cores: a short mixed job set under random tready and input gaps, and the input
# held until every slot and both buffer halves are full, then flushed
$(eval $(call ldpc_top_test,ldpc_top_three_cores_random_tready,ldpc_top_job_changes,11,+tready=random +gaps=30,LDPC_TOP_CORES=3))
$(eval $(call ldpc_top_test,ldpc_top_four_cores_random_tready,ldpc_top_job_changes,12,+tready=random +gaps=30,LDPC_TOP_CORES=4))
$(eval $(call ldpc_top_test,ldpc_top_four_cores_flush_full,ldpc_top_flush_full,1,+tready=high,LDPC_TOP_CORES=4))

# Repetition through more rows than the row pair holds, words of three rows whose last row is read
# again while it is still being written, and repeated LLRs at full scale
$(eval $(call ldpc_top_test,ldpc_top_repeat_rows,ldpc_top_repeat_rows,1,+tready=high))

# Markers fill the item queue while every slot decodes, so the beat being decided waits for room
$(eval $(call ldpc_top_test,ldpc_top_queue_full,ldpc_top_queue_full,1,+tready=high))

# One-beat jobs whose beats each add up to three items, in set orders and in random mixes, with
# no beat taken while six items wait for their slots and every codeword ready within C_in
$(eval $(call ldpc_top_test,ldpc_top_queue_wait,ldpc_top_queue_wait,1,+tready=high))
$(eval $(call ldpc_top_test,ldpc_top_queue_wait_mix,ldpc_top_queue_wait_mix,1,+tready=high))
$(eval $(call ldpc_top_test,ldpc_top_queue_wait_random_tready,ldpc_top_queue_wait_mix,9,+tready=random))
$(eval $(call ldpc_top_test,ldpc_top_one_core_queue_wait,ldpc_top_queue_wait_mix,1,+tready=high,LDPC_TOP_CORES=1))

# FLUSH placed 0 to 8 cycles after the beat that reveals each kind of framing or configuration
# error, with the counters and IRQ_STATUS read after each
$(eval $(call ldpc_top_test,ldpc_top_flush_errors,ldpc_top_flush_errors,1,+tready=high))
