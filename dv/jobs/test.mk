# Job interface and register tests
JOBS_BUILD := $(BUILD)/jobs
JOBS_RTL := $(shell cat rtl/lsd_jobs.f)
JOBS_VFLAGS := --binary --timing --assert -Wall --x-assign unique --x-initial unique \
  --timescale 1ns/1ps --build-jobs 2
JOBS_RUN := +verilator+rand+reset+2
JOBS_REGS_TB := dv/jobs/lsd_apb_bfm.sv dv/jobs/tb_lsd_regs.sv
JOBS_CHAN_TB := dv/jobs/lsd_apb_bfm.sv dv/jobs/tb_qr_standin.sv dv/jobs/tb_lsd_chan.sv
JOBS_QR_RTL := $(filter-out rtl/lsd_pkg.sv,$(shell cat rtl/lsd_qr.f))
JOBS_SUBMAKE := $(MAKE) --no-print-directory

TESTS += jobs_lint jobs_header jobs_regs jobs_regs_small jobs_chan jobs_chan_qr

.PHONY: test-jobs_lint test-jobs_header test-jobs_regs test-jobs_regs_small test-jobs_chan \
  test-jobs_chan_qr

# Register testbench for one (NUM_CORES, STORE_DEPTH)
define jobs_regs_build
$(JOBS_BUILD)/regs_$(1)_$(2)/tb: rtl/lsd_jobs.f $(JOBS_RTL) $(JOBS_REGS_TB) dv/jobs/lint_waivers.vlt
	@mkdir -p $(JOBS_BUILD)
	$(VERILATOR) $(JOBS_VFLAGS) -Mdir $(JOBS_BUILD)/regs_$(1)_$(2) -o tb \
	  -GNUM_CORES=$(1) -GSTORE_DEPTH=$(2) dv/jobs/lint_waivers.vlt -f rtl/lsd_jobs.f \
	  $(JOBS_REGS_TB) --top-module tb_lsd_regs
endef

$(eval $(call jobs_regs_build,8,1024))
$(eval $(call jobs_regs_build,1,64))

$(JOBS_BUILD)/chan/tb: rtl/lsd_jobs.f $(JOBS_RTL) $(JOBS_CHAN_TB) dv/jobs/lint_waivers.vlt
	@mkdir -p $(JOBS_BUILD)
	$(VERILATOR) $(JOBS_VFLAGS) -Mdir $(JOBS_BUILD)/chan -o tb dv/jobs/lint_waivers.vlt \
	  -f rtl/lsd_jobs.f $(JOBS_CHAN_TB) --top-module tb_lsd_chan

# The same testbench with the QR unit in place of the stand-in
$(JOBS_BUILD)/chan_qr/tb: rtl/lsd_jobs.f rtl/lsd_qr.f $(JOBS_RTL) $(JOBS_QR_RTL) $(JOBS_CHAN_TB) \
    dv/jobs/lint_waivers.vlt dv/qr/lint.vlt
	@mkdir -p $(JOBS_BUILD)
	$(VERILATOR) $(JOBS_VFLAGS) -Mdir $(JOBS_BUILD)/chan_qr -o tb dv/jobs/lint_waivers.vlt \
	  dv/qr/lint.vlt -f rtl/lsd_jobs.f $(JOBS_QR_RTL) $(JOBS_CHAN_TB) --top-module tb_lsd_chan \
	  -GREAL_QR=1

# Builds run inside the test, so a failed build records a failed test
test-jobs_lint:
	@dv/scripts/run_test.sh jobs_lint bash -c '\
	  for top in lsd_regs lsd_chan_if lsd_bank_ctrl lsd_jobs_checker; do \
	    $(VERILATOR) --lint-only -Wall --assert dv/jobs/lint_waivers.vlt -f rtl/lsd_jobs.f \
	      --top-module $$top || exit 1; \
	    $(SLANG) -f rtl/lsd_jobs.f --top $$top || exit 1; \
	  done; \
	  $(VERILATOR) --lint-only -Wall dv/jobs/lint_waivers.vlt -f rtl/lsd_jobs.f \
	    --top-module lsd_regs -GNUM_CORES=1 -GSTORE_DEPTH=64'

# The C header builds as plain C99 and holds the documented values
test-jobs_header:
	@mkdir -p $(JOBS_BUILD)
	@dv/scripts/run_test.sh jobs_header bash -c '\
	  $(CC) -std=c99 -Wall -Wextra -pedantic -Werror -Isw dv/jobs/regs_header_test.c \
	    -o $(JOBS_BUILD)/regs_header_test && $(JOBS_BUILD)/regs_header_test'

test-jobs_regs:
	@dv/scripts/run_test.sh jobs_regs bash -c '\
	  $(JOBS_SUBMAKE) $(JOBS_BUILD)/regs_8_1024/tb && \
	  $(PYTHON) dv/jobs/timing_ref.py --cores 8 $(JOBS_BUILD)/timing_8.txt && \
	  $(JOBS_BUILD)/regs_8_1024/tb $(JOBS_RUN) +verilator+seed+1 +timing=$(JOBS_BUILD)/timing_8.txt'

test-jobs_regs_small:
	@dv/scripts/run_test.sh jobs_regs_small bash -c '\
	  $(JOBS_SUBMAKE) $(JOBS_BUILD)/regs_1_64/tb && \
	  $(PYTHON) dv/jobs/timing_ref.py --cores 1 $(JOBS_BUILD)/timing_1.txt && \
	  $(JOBS_BUILD)/regs_1_64/tb $(JOBS_RUN) +verilator+seed+2 +timing=$(JOBS_BUILD)/timing_1.txt'

test-jobs_chan:
	@dv/scripts/run_test.sh jobs_chan bash -c '\
	  $(JOBS_SUBMAKE) $(JOBS_BUILD)/chan/tb && $(JOBS_BUILD)/chan/tb $(JOBS_RUN) +verilator+seed+3'

# Every job's READY cycle against the rule of the interface document
test-jobs_chan_qr:
	@dv/scripts/run_test.sh jobs_chan_qr bash -c '\
	  $(JOBS_SUBMAKE) $(JOBS_BUILD)/chan_qr/tb && $(JOBS_BUILD)/chan_qr/tb $(JOBS_RUN) +verilator+seed+4'
