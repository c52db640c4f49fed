# Unit tests of the decoder's register, dispatch and output units, and the C register header
LDPC_UNITS_BUILD := $(BUILD)/ldpc_units
LDPC_UNITS_VFLAGS := --binary --timing --assert -Wall --x-assign unique --x-initial unique \
  --timescale 1ns/1ps \
  --build-jobs 2
LDPC_UNITS_RUN := +verilator+rand+reset+2
LDPC_UNITS_RTL := rtl/ldpc/lsd_ldpc_pkg.sv rtl/ldpc/lsd_ldpc_regs.sv rtl/ldpc/lsd_ldpc_dispatch.sv \
  rtl/ldpc/lsd_ldpc_output.sv rtl/ldpc/lsd_ldpc_regs_checker.sv \
  rtl/ldpc/lsd_ldpc_dispatch_checker.sv rtl/ldpc/lsd_ldpc_output_checker.sv \
  dv/ldpc/units/lsd_ldpc_units_bind.sv
LDPC_UNITS_WAIVERS := $(LDPC_LINT_VLT) dv/ldpc/units/lint_waivers.vlt
# The benches also bind the cover points, which the lint of the units leaves out
LDPC_UNITS_BENCH_RTL := $(LDPC_UNITS_RTL) rtl/ldpc/lsd_ldpc_cover.sv
LDPC_UNITS_SUBMAKE := $(MAKE) --no-print-directory
# Two output tests share a testbench build, so they take it under a lock
LDPC_UNITS_OUTPUT_MAKE := mkdir -p $(LDPC_UNITS_BUILD) && flock $(LDPC_UNITS_BUILD)/output.lock \
  $(LDPC_UNITS_SUBMAKE)
LDPC_UNITS_CORES := 1 2 3 4
# Slower builds take the two shipped core counts and the largest
LDPC_UNITS_FEW_CORES := 1 2 4
# Rows a hard decision read of the core returns, as the top builds the output unit
LDPC_UNITS_READ_ROWS := 5

LDPC_UNITS_TESTS := ldpc_units_lint ldpc_units_header ldpc_units_regs ldpc_units_dispatch \
  ldpc_units_output ldpc_units_output_timing ldpc_units_output_wide
TESTS += $(LDPC_UNITS_TESTS)
LDPC_TESTS += $(LDPC_UNITS_TESTS)

.PHONY: $(addprefix test-,$(LDPC_UNITS_TESTS))

# Register testbench for one core count
$(LDPC_UNITS_BUILD)/regs_%/tb: $(LDPC_UNITS_BENCH_RTL) dv/ldpc/units/tb_regs.sv \
    $(LDPC_UNITS_WAIVERS)
	@mkdir -p $(LDPC_UNITS_BUILD)
	$(VERILATOR) $(LDPC_UNITS_VFLAGS) -Mdir $(LDPC_UNITS_BUILD)/regs_$* -o tb \
	  $(LDPC_UNITS_WAIVERS) $(LDPC_UNITS_BENCH_RTL) dv/ldpc/units/tb_regs.sv \
	  --top-module tb_regs -GNUM_CORES=$*

# Dispatch testbench for one core count
$(LDPC_UNITS_BUILD)/dispatch_%/tb: $(LDPC_UNITS_BENCH_RTL) dv/ldpc/units/tb_dispatch.sv \
    $(LDPC_UNITS_WAIVERS)
	@mkdir -p $(LDPC_UNITS_BUILD)
	$(VERILATOR) $(LDPC_UNITS_VFLAGS) -Mdir $(LDPC_UNITS_BUILD)/dispatch_$* -o tb \
	  $(LDPC_UNITS_WAIVERS) $(LDPC_UNITS_BENCH_RTL) dv/ldpc/units/tb_dispatch.sv \
	  --top-module tb_dispatch -GNUM_CORES=$*

# Each unit with its checker
test-ldpc_units_lint:
	@dv/scripts/run_test.sh ldpc_units_lint bash -c '\
	  for top in lsd_ldpc_regs lsd_ldpc_dispatch lsd_ldpc_output; do \
	    for cores in $(LDPC_UNITS_FEW_CORES); do \
	      $(VERILATOR) --lint-only -Wall --assert $(LDPC_LINT_VLT) $(LDPC_UNITS_RTL) \
	        --top-module $$top -GNUM_CORES=$$cores || exit 1; \
	      $(SLANG) $(LDPC_UNITS_RTL) --top $$top -GNUM_CORES=$$cores -Werror || exit 1; \
	    done; \
	  done'

# The C header builds as plain C99 and holds the documented values
test-ldpc_units_header:
	@mkdir -p $(LDPC_UNITS_BUILD)
	@dv/scripts/run_test.sh ldpc_units_header bash -c '\
	  $(CC) -std=c99 -Wall -Wextra -pedantic -Werror -Isw dv/ldpc/units/regs_header_test.c \
	    -o $(LDPC_UNITS_BUILD)/regs_header_test && $(LDPC_UNITS_BUILD)/regs_header_test'

test-ldpc_units_regs:
	@dv/scripts/run_test.sh ldpc_units_regs bash -c '\
	  for cores in 1 2 4; do \
	    $(LDPC_UNITS_SUBMAKE) $(LDPC_UNITS_BUILD)/regs_$$cores/tb || exit 1; \
	    dv/ldpc/units/run_bench.sh $(LDPC_UNITS_BUILD)/regs_$$cores/tb \
	      +seed=$$((30 + cores)) $(LDPC_UNITS_RUN) || exit 1; \
	  done'

test-ldpc_units_dispatch:
	@dv/scripts/run_test.sh ldpc_units_dispatch bash -c '\
	  for cores in $(LDPC_UNITS_CORES); do \
	    $(LDPC_UNITS_SUBMAKE) $(LDPC_UNITS_BUILD)/dispatch_$$cores/tb || exit 1; \
	    echo "cores $$cores"; \
	    dv/ldpc/units/run_bench.sh $(LDPC_UNITS_BUILD)/dispatch_$$cores/tb \
	      +seed=$$((40 + cores)) $(LDPC_UNITS_RUN) || exit 1; \
	  done'

# Output testbench for one core count and read width
$(LDPC_UNITS_BUILD)/output_%/tb: $(LDPC_UNITS_BENCH_RTL) dv/ldpc/units/tb_output.sv \
    $(LDPC_UNITS_WAIVERS)
	@mkdir -p $(LDPC_UNITS_BUILD)
	$(VERILATOR) $(LDPC_UNITS_VFLAGS) -Mdir $(LDPC_UNITS_BUILD)/output_$* -o tb \
	  $(LDPC_UNITS_WAIVERS) $(LDPC_UNITS_BENCH_RTL) dv/ldpc/units/tb_output.sv --top-module tb_output \
	  -GNUM_CORES=$(word 1,$(subst x, ,$*)) -GREAD_ROWS=$(word 2,$(subst x, ,$*))

# Bits, sideband, order, flush and reset under random tready
test-ldpc_units_output:
	@dv/scripts/run_test.sh ldpc_units_output bash -c '\
	  for cores in $(LDPC_UNITS_FEW_CORES); do \
	    $(LDPC_UNITS_OUTPUT_MAKE) $(LDPC_UNITS_BUILD)/output_$${cores}x$(LDPC_UNITS_READ_ROWS)/tb && \
	    dv/ldpc/units/run_bench.sh $(LDPC_UNITS_BUILD)/output_$${cores}x$(LDPC_UNITS_READ_ROWS)/tb \
	      +seed=$$((50 + cores)) $(LDPC_UNITS_RUN) || exit 1; \
	  done'

# First beat at most 4 cycles after the item is ready, then one beat a cycle, with tready high
test-ldpc_units_output_timing:
	@dv/scripts/run_test.sh ldpc_units_output_timing bash -c '\
	  $(LDPC_UNITS_OUTPUT_MAKE) $(LDPC_UNITS_BUILD)/output_2x$(LDPC_UNITS_READ_ROWS)/tb && \
	  dv/ldpc/units/run_bench.sh $(LDPC_UNITS_BUILD)/output_2x$(LDPC_UNITS_READ_ROWS)/tb +seed=61 \
	    +timing $(LDPC_UNITS_RUN)'

# The same checks with five rows a read, which the first-beat bound and one beat a cycle need
test-ldpc_units_output_wide:
	@dv/scripts/run_test.sh ldpc_units_output_wide bash -c '\
	  $(LDPC_UNITS_OUTPUT_MAKE) $(LDPC_UNITS_BUILD)/output_2x5/tb && \
	  dv/ldpc/units/run_bench.sh $(LDPC_UNITS_BUILD)/output_2x5/tb +seed=62 $(LDPC_UNITS_RUN) && \
	  dv/ldpc/units/run_bench.sh $(LDPC_UNITS_BUILD)/output_2x5/tb +seed=63 +timing \
	    $(LDPC_UNITS_RUN)'
