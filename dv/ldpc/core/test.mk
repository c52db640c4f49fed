# Decoder core tests against the bit-true and timing models, and the cycle table
LDPC_CORE_BUILD := $(BUILD)/ldpc_core
LDPC_CORE_VFLAGS := --binary --timing --timescale 1ns/100ps --assert -Wall --x-assign unique \
  --x-initial unique --build-jobs 2 $(LDPC_LINT_VLT) dv/ldpc/core/lint.vlt
LDPC_CORE_RUN := +verilator+rand+reset+2
LDPC_CORE_CHECKERS := rtl/ldpc/lsd_ldpc_core_checker.sv rtl/ldpc/lsd_ldpc_datapath_checker.sv \
  rtl/ldpc/lsd_ldpc_core_bind.sv rtl/ldpc/lsd_ldpc_cover.sv
LDPC_CORE_SRC := $(wildcard $(shell cat $(LDPC_CORE_F) $(LDPC_RAM_MODELS_F) 2>/dev/null)) \
  $(LDPC_CORE_CHECKERS) dv/ldpc/core/tb_lsd_ldpc_core.sv
LDPC_CORE_GEN := $(PYTHON) dv/ldpc/core/gen_core_case.py

# Test name and suite; each suite has its own seed
LDPC_CORE_SUITES := codes:1 layers:2 early:3 extremes:4 random:5 flush:6 table:7
LDPC_CORE_SHARED := $(foreach s,$(LDPC_CORE_SUITES),ldpc_core_$(firstword $(subst :, ,$(s))))

TESTS += $(LDPC_CORE_SHARED) ldpc_timing_table ldpc_timing_model
LDPC_TESTS += $(LDPC_CORE_SHARED) ldpc_timing_table ldpc_timing_model

.PHONY: $(addprefix test-,$(LDPC_CORE_SHARED)) test-ldpc_timing_table test-ldpc_timing_model
.PHONY: ldpc-core-model ldpc-timing-table

$(LDPC_CORE_BUILD)/model/tb: $(LDPC_CORE_F) $(LDPC_RAM_MODELS_F) $(LDPC_CORE_SRC) \
  dv/ldpc/core/lint.vlt
	@mkdir -p $(LDPC_CORE_BUILD)/model
	$(VERILATOR) $(LDPC_CORE_VFLAGS) -Mdir $(LDPC_CORE_BUILD)/model -o tb -f $(LDPC_CORE_F) \
	  -f $(LDPC_RAM_MODELS_F) $(LDPC_CORE_CHECKERS) dv/ldpc/core/tb_lsd_ldpc_core.sv \
	  --top-module tb_lsd_ldpc_core

# The core tests share one model. It is built first, outside the tests, so none of them holds a
# job slot while another builds it. A failed build is ignored there, because every test builds
# again under the lock and records the failure.
LDPC_CORE_LOCKED_MAKE := flock $(LDPC_CORE_BUILD)/model.lock $(MAKE) --no-print-directory \
  $(LDPC_CORE_BUILD)/model/tb

TEST_MODELS += ldpc-core-model

ldpc-core-model:
	@mkdir -p $(LDPC_CORE_BUILD)
	-@$(LDPC_CORE_LOCKED_MAKE) >$(LDPC_CORE_BUILD)/model.log 2>&1

$(addprefix test-,$(LDPC_CORE_SHARED)): | ldpc-core-model

# ldpc_core_run: suite, seed
define ldpc_core_run
test-ldpc_core_$(1):
	@mkdir -p $(LDPC_CORE_BUILD)
	@dv/scripts/run_test.sh ldpc_core_$(1) bash -c \
	  '$(LDPC_CORE_LOCKED_MAKE) && \
	  $(LDPC_CORE_GEN) --suite $(1) --seed $(2) --out $(LDPC_CORE_BUILD)/$(1) && \
	  $(LDPC_CORE_BUILD)/model/tb $(LDPC_CORE_RUN) +test=ldpc_core_$(1) \
	  +stimulus=$(LDPC_CORE_BUILD)/$(1)/stimulus.txt +expected=$(LDPC_CORE_BUILD)/$(1)/expected.txt'
endef

$(foreach s,$(LDPC_CORE_SUITES),$(eval $(call ldpc_core_run,$(firstword $(subst :, ,$(s))),$(lastword $(subst :, ,$(s))))))

# The committed cycle table equals a fresh run of its generator
test-ldpc_timing_table:
	@mkdir -p $(LDPC_CORE_BUILD)
	@dv/scripts/run_test.sh ldpc_timing_table bash -c \
	  '$(PYTHON) dv/ldpc/scripts/timing_table.py --out $(LDPC_CORE_BUILD)/timing_table.rst && \
	  diff doc/ldpc/timing_table.rst $(LDPC_CORE_BUILD)/timing_table.rst'

test-ldpc_timing_model:
	@dv/scripts/run_test.sh ldpc_timing_model $(PYTHON) dv/ldpc/core/check_timing.py

# The three-state-set stall never delays a read with these codes, so no simulation reaches it
TESTS += ldpc_timing_state_sets
LDPC_TESTS += ldpc_timing_state_sets

.PHONY: test-ldpc_timing_state_sets

test-ldpc_timing_state_sets:
	@dv/scripts/run_test.sh ldpc_timing_state_sets $(PYTHON) dv/ldpc/core/check_state_sets.py

ldpc-timing-table:
	$(PYTHON) dv/ldpc/scripts/timing_table.py
