# LDPC decoder: file lists, lint and its own test entry point
LDPC_RTL_F := rtl/ldpc/lsd_ldpc_top.f
LDPC_CORE_F := rtl/ldpc/lsd_ldpc_core.f
LDPC_CHECKERS_F := rtl/ldpc/lsd_ldpc_checkers.f
LDPC_RAM_MODELS_F := dv/ldpc/ram/lsd_ldpc_ram_models.f
LDPC_LINT_VLT := rtl/ldpc/lsd_ldpc_lint.vlt
LDPC_BUILD := $(BUILD)/ldpc
LDPC_TESTS :=

include $(sort $(wildcard dv/ldpc/*/test.mk))
include dv/ldpc/formal/formal.mk

.PHONY: ldpc-lint ldpc-test ldpc-mutants-regression

# Each shipped build, with our models of the register file macros in place of the macros
LDPC_LINT_SOURCES = -f $(LDPC_RTL_F) -f $(LDPC_RAM_MODELS_F)

ldpc-lint:
	$(VERILATOR) --lint-only -Wall $(LDPC_LINT_VLT) $(LDPC_LINT_SOURCES) --top-module lsd_ldpc_top
	$(VERILATOR) --lint-only -Wall $(LDPC_LINT_VLT) $(LDPC_LINT_SOURCES) --top-module lsd_ldpc_top \
	  -GNUM_CORES=1
	$(SLANG) $(LDPC_LINT_SOURCES) -f $(LDPC_CHECKERS_F) --top lsd_ldpc_top -Werror
	$(SLANG) $(LDPC_LINT_SOURCES) -f $(LDPC_CHECKERS_F) --top lsd_ldpc_top -GNUM_CORES=1 -Werror

# The decoder's tests alone
ldpc-test:
	@rm -rf $(addprefix $(BUILD)/results/,$(LDPC_TESTS))
	@$(MAKE) --no-print-directory -k $(addprefix test-,$(LDPC_TESTS)); \
	  $(PYTHON) dv/scripts/summary.py $(BUILD)/results $(LDPC_TESTS)

# The decoder's mutant entries alone, a stage of their own in the continuous integration
LDPC_MUTANT_ENTRIES = $(filter ldpc_mutants_%,$(LDPC_TESTS))

ldpc-mutants-regression:
	@rm -rf $(addprefix $(BUILD)/results/,$(LDPC_MUTANT_ENTRIES))
	@$(MAKE) --no-print-directory -k $(addprefix test-,$(LDPC_MUTANT_ENTRIES)); \
	  $(PYTHON) dv/scripts/summary.py $(BUILD)/results $(LDPC_MUTANT_ENTRIES)
