# Top-level testbench

TOP_DIR := $(BUILD)/top
TOP_SIM := $(TOP_DIR)/obj/Vlsd_tb
TOP_NUM_CORES ?= 8
TOP_STORE_DEPTH ?= 1024
TOP_TIMEOUT ?= 200000
TOP_SEED ?= 1
TOP_ARGS ?=

TOP_VFLAGS := --binary --timing --assert -Wall --x-assign unique --x-initial unique \
  --top-module lsd_tb --Mdir $(TOP_DIR)/obj -o Vlsd_tb --build-jobs 2 \
  +define+LSD_NUM_CORES=$(TOP_NUM_CORES) +define+LSD_STORE_DEPTH=$(TOP_STORE_DEPTH)

.PHONY: top-build top-sim

# The simulator skips regeneration when no source changed, so the build always runs. Tests may
# run in parallel, so the build and the case generation hold a lock.
top-build:
	@test -f $(RTL_F) || { echo "error: $(RTL_F) is missing, lsd_top cannot be built" >&2; exit 1; }
	@mkdir -p $(TOP_DIR)
	flock $(TOP_DIR)/.lock $(VERILATOR) $(TOP_VFLAGS) rtl/lsd_lint.vlt \
	  -f $(RTL_F) -f rtl/lsd_checkers.f -f dv/tb/lsd_tb.f

$(BUILD)/cases/%/meta.json: dv/tests/cases/%.json dv/model/gen_case.py dv/model/lsd_model.py
	rm -rf $(@D).tmp
	$(PYTHON) dv/model/gen_case.py $< --out $(@D).tmp
	rm -rf $(@D)
	mv $(@D).tmp $(@D)

top-sim:
	@test -n "$(TOP_CASE)" || { echo "error: TOP_CASE is not set" >&2; exit 1; }
	$(MAKE) --no-print-directory top-build
	@mkdir -p $(BUILD)/cases
	flock $(BUILD)/cases/.lock $(MAKE) --no-print-directory $(BUILD)/cases/$(TOP_CASE)/meta.json
	$(TOP_SIM) +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) \
	  +case=$(BUILD)/cases/$(TOP_CASE) +seed=$(TOP_SEED) +timeout=$(TOP_TIMEOUT) \
	  +test=$(or $(TOP_TEST),$(TOP_CASE)) $(TOP_ARGS)

# One top-level test: $(call top_test,name,case,seed,plusargs). The case, seed and plusargs of
# every test are kept in variables, so that the same list can be run in another simulator.
define top_test
TESTS += $(1)
TOP_TESTS += $(1)
TOP_CASE.$(1) := $(2)
TOP_SEED.$(1) := $(3)
TOP_ARGS.$(1) := $(4)
.PHONY: test-$(1)
test-$(1):
	@dv/scripts/run_test.sh $(1) $$(MAKE) --no-print-directory top-sim \
	  TOP_CASE=$(2) TOP_TEST=$(1) TOP_SEED=$(3) TOP_ARGS="$(4)"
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
