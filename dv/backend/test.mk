# Back-end unit tests: lint, and the testbench at the fastest spacing, with gaps and freezes, and
# with flushes

BACKEND_BUILD := $(BUILD)/backend
BACKEND_SIM := $(BACKEND_BUILD)/obj/Vtb_backend
BACKEND_RTL := $(shell cat rtl/lsd_backend.f) rtl/lsd_backend_checker.sv
BACKEND_TB := dv/backend/lint.vlt dv/backend/tb_backend.sv
BACKEND_VERILATOR_FLAGS := --assert -Wall --x-assign unique --x-initial unique -j 2

TESTS += backend_lint backend_dense backend_freeze backend_flush

.PHONY: test-backend_lint test-backend_dense test-backend_freeze test-backend_flush

$(BACKEND_SIM): $(BACKEND_RTL) $(BACKEND_TB) rtl/lsd_backend.f
	@mkdir -p $(BACKEND_BUILD)
	$(VERILATOR) --binary --timing $(BACKEND_VERILATOR_FLAGS) -Mdir $(BACKEND_BUILD)/obj \
	  --top-module tb_backend dv/backend/lint.vlt -f rtl/lsd_backend.f \
	  rtl/lsd_backend_checker.sv dv/backend/tb_backend.sv \
	  >$(BACKEND_BUILD)/build.log 2>&1 || (tail -n 40 $(BACKEND_BUILD)/build.log; exit 1)

# Runs one testbench case: name, seed, vector count, generator options, plusargs
define backend_case
	@mkdir -p $(BACKEND_BUILD)
	@dv/scripts/run_test.sh $(1) bash -c '\
	  $(PYTHON) dv/backend/gen_backend.py --seed $(2) --count $(3) $(4) \
	    --stim $(BACKEND_BUILD)/$(1).stim --expect $(BACKEND_BUILD)/$(1).expect && \
	  $(BACKEND_SIM) +verilator+rand+reset+2 +verilator+seed+$(2) \
	    +stim=$(BACKEND_BUILD)/$(1).stim +expect=$(BACKEND_BUILD)/$(1).expect +seed=$(2) $(5)'
endef

test-backend_lint:
	@dv/scripts/run_test.sh backend_lint bash -c '\
	  $(VERILATOR) --lint-only -Wall dv/backend/lint.vlt -f rtl/lsd_backend.f \
	    --top-module lsd_backend && \
	  $(VERILATOR) --lint-only -Wall dv/backend/lint.vlt -f rtl/lsd_backend.f \
	    rtl/lsd_backend_checker.sv --top-module lsd_backend && \
	  $(SLANG) -f rtl/lsd_backend.f rtl/lsd_backend_checker.sv --top lsd_backend'

test-backend_dense: $(BACKEND_SIM)
	$(call backend_case,backend_dense,11,3000,,)

test-backend_freeze: $(BACKEND_SIM)
	$(call backend_case,backend_freeze,12,2000,--gaps,+freeze=30)

test-backend_flush: $(BACKEND_SIM)
	$(call backend_case,backend_flush,13,2000,--gaps,+freeze=20 +flush=3)
