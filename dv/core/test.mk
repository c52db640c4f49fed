# Search core tests
CORE_BUILD := $(BUILD)/core
CORE_VFLAGS := --binary --timing --timescale 1ns/100ps --assert -Wall --x-assign unique \
  --x-initial unique --build-jobs 2 dv/core/lint.vlt
CORE_RUN := +verilator+rand+reset+2
CORE_SRC := $(shell cat rtl/lsd_core.f 2>/dev/null) dv/core/tb_core.sv
CORE_GEN := $(PYTHON) dv/core/gen_core.py

TESTS += core_child_order core_required core_ties core_sweep core_random core_flush

.PHONY: test-core_child_order test-core_required test-core_ties test-core_sweep
.PHONY: test-core_random test-core_flush lint-core

$(CORE_BUILD)/child_order/tb: rtl/lsd_pkg.sv rtl/lsd_child_order.sv dv/core/tb_child_order.sv \
  dv/core/lint.vlt
	@mkdir -p $(CORE_BUILD)/child_order
	$(VERILATOR) $(CORE_VFLAGS) -Mdir $(CORE_BUILD)/child_order -o tb \
	  rtl/lsd_pkg.sv rtl/lsd_child_order.sv dv/core/tb_child_order.sv --top-module tb_child_order

$(CORE_BUILD)/core/tb: rtl/lsd_core.f $(CORE_SRC) dv/core/lint.vlt
	@mkdir -p $(CORE_BUILD)/core
	$(VERILATOR) $(CORE_VFLAGS) -Mdir $(CORE_BUILD)/core -o tb -f rtl/lsd_core.f \
	  dv/core/tb_core.sv --top-module tb_core

lint-core:
	$(VERILATOR) --lint-only -Wall dv/core/lint.vlt -f rtl/lsd_core.f --top-module lsd_core
	$(SLANG) -f rtl/lsd_core.f --top lsd_core -Weverything -Wno-unused -Wno-implicit-conv

test-core_child_order:
	@dv/scripts/run_test.sh core_child_order bash -c \
	  '$(MAKE) --no-print-directory $(CORE_BUILD)/child_order/tb && \
	  $(CORE_BUILD)/child_order/tb $(CORE_RUN)'

# Five tests share the core model. It is built first, outside the tests, so none of them holds a
# job slot while another builds it. A failed build is ignored there, because every test builds
# again under the lock and records the failure.
CORE_SHARED := core_required core_ties core_sweep core_random core_flush
CORE_LOCKED_MAKE := flock $(CORE_BUILD)/core.lock $(MAKE) --no-print-directory $(CORE_BUILD)/core/tb

TEST_MODELS += core-model

.PHONY: core-model
core-model:
	@mkdir -p $(CORE_BUILD)
	-@$(CORE_LOCKED_MAKE) >$(CORE_BUILD)/core_model.log 2>&1

$(addprefix test-,$(CORE_SHARED)): | core-model

# core_run: name, generator options, testbench options
define core_run
	@mkdir -p $(CORE_BUILD)
	@dv/scripts/run_test.sh $(1) bash -c \
	  '$(CORE_LOCKED_MAKE) && \
	  $(CORE_GEN) $(2) --out $(CORE_BUILD)/$(1).txt && \
	  $(CORE_BUILD)/core/tb $(CORE_RUN) +stim=$(CORE_BUILD)/$(1).txt $(3)'
endef

test-core_required:
	$(call core_run,core_required,--suite required --count 24 --seed 1,)

test-core_ties:
	$(call core_run,core_ties,--suite ties --count 48 --seed 2,)

test-core_sweep:
	$(call core_run,core_sweep,--suite sweep --seed 3,)

test-core_random:
	$(call core_run,core_random,--suite random --count 120 --seed 4,+freeze=25 +seed=4)

test-core_flush:
	$(call core_run,core_flush,--suite random --count 40 --seed 5,+flush_after=17 +freeze=10 +seed=5)
