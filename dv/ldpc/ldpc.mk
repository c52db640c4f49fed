# LDPC decoder: file lists, lint and its own test entry point
LDPC_RTL_F := rtl/ldpc/lsd_ldpc_top.f
LDPC_CORE_F := rtl/ldpc/lsd_ldpc_core.f
LDPC_CHECKERS_F := rtl/ldpc/lsd_ldpc_checkers.f
LDPC_RAM_MODELS_F := dv/ldpc/ram/lsd_ldpc_ram_models.f
LDPC_LINT_VLT := rtl/ldpc/lsd_ldpc_lint.vlt
LDPC_BUILD := $(BUILD)/ldpc
LDPC_TESTS :=

include $(sort $(wildcard dv/ldpc/*/test.mk))

.PHONY: ldpc-lint ldpc-test

# Each shipped build: the default two cores and the one-core build
ldpc-lint:
	$(VERILATOR) --lint-only -Wall $(LDPC_LINT_VLT) -f $(LDPC_RTL_F) --top-module lsd_ldpc_top
	$(VERILATOR) --lint-only -Wall $(LDPC_LINT_VLT) -f $(LDPC_RTL_F) --top-module lsd_ldpc_top \
	  -GNUM_CORES=1
	$(SLANG) -f $(LDPC_RTL_F) -f $(LDPC_CHECKERS_F) --top lsd_ldpc_top -Werror
	$(SLANG) -f $(LDPC_RTL_F) -f $(LDPC_CHECKERS_F) --top lsd_ldpc_top -GNUM_CORES=1 -Werror

# The decoder's tests alone
ldpc-test:
	@rm -rf $(addprefix $(BUILD)/results/,$(LDPC_TESTS))
	@$(MAKE) --no-print-directory -k $(addprefix test-,$(LDPC_TESTS)); \
	  $(PYTHON) dv/scripts/summary.py $(BUILD)/results $(LDPC_TESTS)
