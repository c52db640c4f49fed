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

# Each shipped build and the other supported core counts, with our models of the register file
# macros in place of the macros
LDPC_LINT_SOURCES = -f $(LDPC_RTL_F) -f $(LDPC_RAM_MODELS_F)
LDPC_LINT_CORES := 2 1 3 4

ldpc-lint:
	set -e; for cores in $(LDPC_LINT_CORES); do \
	  $(VERILATOR) --lint-only -Wall $(LDPC_LINT_VLT) $(LDPC_LINT_SOURCES) --top-module lsd_ldpc_top \
	    -GNUM_CORES=$$cores; \
	  $(SLANG) $(LDPC_LINT_SOURCES) -f $(LDPC_CHECKERS_F) --top lsd_ldpc_top -GNUM_CORES=$$cores \
	    -Werror; \
	done

# No output port depends on rst_n through logic, and only the APB outputs that the interface
# specification lists depend on other inputs. The structural checks of make ldpc-elab include it
# for both shipped builds.
.PHONY: ldpc-port-paths
ldpc-elab: ldpc-port-paths

ldpc-port-paths:
	$(call port_paths,lsd_ldpc_top,lsd_ldpc_top,$(LDPC_RTL_F),$(LDPC_MACRO_PORTS),$(LDPC_MACROS),,prdata pslverr)
	$(call port_paths,lsd_ldpc_top_1,lsd_ldpc_top,$(LDPC_RTL_F),$(LDPC_MACRO_PORTS),$(LDPC_MACROS),NUM_CORES=1,prdata pslverr)

# Core counts outside the supported range must stop at elaboration, with the reason
TESTS += ldpc_cores_limit
LDPC_TESTS += ldpc_cores_limit

.PHONY: test-ldpc_cores_limit

test-ldpc_cores_limit:
	@mkdir -p $(LDPC_BUILD)
	@dv/scripts/run_test.sh ldpc_cores_limit bash -c '\
	  for cores in 0 5 8; do \
	    log=$(LDPC_BUILD)/cores_limit_$$cores; \
	    ! $(VERILATOR) --lint-only -Wall $(LDPC_LINT_VLT) $(LDPC_LINT_SOURCES) \
	      --top-module lsd_ldpc_top -GNUM_CORES=$$cores > $$log.verilator 2>&1 || exit 1; \
	    grep -q "NUM_CORES must be 1 to 4" $$log.verilator || exit 1; \
	    ! $(SLANG) $(LDPC_LINT_SOURCES) --top lsd_ldpc_top -GNUM_CORES=$$cores \
	      > $$log.slang 2>&1 || exit 1; \
	    grep -q "NUM_CORES must be 1 to 4" $$log.slang || exit 1; \
	    echo "$$cores cores refused"; \
	  done'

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
