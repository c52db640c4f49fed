# Decoder input unit: framing, rate matching, buffer and copy against the bench's own reference
LDPC_INPUT_BUILD := $(BUILD)/ldpc_input
# The bench's models start from declared values and count errors with blocking updates, and the
# units it does not instantiate leave package items and bound signals unread
LDPC_INPUT_VFLAGS := --binary --timing --assert -Wall --x-assign unique --x-initial unique \
  --build-jobs 2 -Wno-PROCASSINIT -Wno-BLKSEQ -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM
LDPC_INPUT_RUN := +verilator+rand+reset+2
LDPC_INPUT_SRC := rtl/ldpc/lsd_ldpc_pkg.sv rtl/ldpc/lsd_ldpc_ram.sv rtl/ldpc/lsd_ldpc_ram_checker.sv \
  dv/ldpc/ram/lsd_ldpc_regfile_model.sv dv/ldpc/ram/fakeregfile_32x46.sv \
  dv/ldpc/ram/fakeregfile_64x64.sv dv/ldpc/ram/fakeregfile_128x64.sv \
  rtl/ldpc/lsd_ldpc_rate_match.sv rtl/ldpc/lsd_ldpc_framing.sv \
  rtl/ldpc/lsd_ldpc_input_buffer.sv rtl/ldpc/lsd_ldpc_input.sv rtl/ldpc/lsd_ldpc_regs.sv \
  rtl/ldpc/lsd_ldpc_dispatch.sv rtl/ldpc/lsd_ldpc_output.sv rtl/ldpc/lsd_ldpc_regs_checker.sv \
  rtl/ldpc/lsd_ldpc_dispatch_checker.sv rtl/ldpc/lsd_ldpc_output_checker.sv \
  rtl/ldpc/lsd_ldpc_input_checker.sv rtl/ldpc/lsd_ldpc_top_bind.sv rtl/ldpc/lsd_ldpc_cover.sv \
  dv/ldpc/input/tb_input.sv
LDPC_INPUT_GEN := $(PYTHON) dv/ldpc/input/gen_input_cases.py

LDPC_INPUT_TESTS := ldpc_input_random ldpc_input_errors ldpc_input_flush ldpc_input_one_core \
  ldpc_input_pace ldpc_input_full_rate ldpc_input_queue_room ldpc_input_queue_room_one_core \
  ldpc_input_flush_count
TESTS += $(LDPC_INPUT_TESTS)
LDPC_TESTS += $(LDPC_INPUT_TESTS)

.PHONY: $(addprefix test-,$(LDPC_INPUT_TESTS))

# Builds: two cores, one core, two cores with the acceptance check of the paced input, and two
# cores that must take a beat in every cycle
$(LDPC_INPUT_BUILD)/cores2/tb: $(LDPC_INPUT_SRC)
	mkdir -p $(LDPC_INPUT_BUILD)
	$(VERILATOR) $(LDPC_INPUT_VFLAGS) -Mdir $(LDPC_INPUT_BUILD)/cores2 -o tb $(LDPC_LINT_VLT) \
	  $(LDPC_INPUT_SRC) --top-module tb_input -GNUM_CORES=2

$(LDPC_INPUT_BUILD)/cores1/tb: $(LDPC_INPUT_SRC)
	mkdir -p $(LDPC_INPUT_BUILD)
	$(VERILATOR) $(LDPC_INPUT_VFLAGS) -Mdir $(LDPC_INPUT_BUILD)/cores1 -o tb $(LDPC_LINT_VLT) \
	  $(LDPC_INPUT_SRC) --top-module tb_input -GNUM_CORES=1

$(LDPC_INPUT_BUILD)/pace/tb: $(LDPC_INPUT_SRC)
	mkdir -p $(LDPC_INPUT_BUILD)
	$(VERILATOR) $(LDPC_INPUT_VFLAGS) -Mdir $(LDPC_INPUT_BUILD)/pace -o tb $(LDPC_LINT_VLT) \
	  $(LDPC_INPUT_SRC) --top-module tb_input -GNUM_CORES=2 -GPACE=1 -GRELEASE_MAX=400

$(LDPC_INPUT_BUILD)/full/tb: $(LDPC_INPUT_SRC)
	mkdir -p $(LDPC_INPUT_BUILD)
	$(VERILATOR) $(LDPC_INPUT_VFLAGS) -Mdir $(LDPC_INPUT_BUILD)/full -o tb $(LDPC_LINT_VLT) \
	  $(LDPC_INPUT_SRC) --top-module tb_input -GNUM_CORES=2 -GFULL_RATE=1 -GRELEASE_MAX=60

# $(call ldpc_input_run,name,build,generator options,seed,plusargs). Tests that share a build wait on
# its lock.
define ldpc_input_run
	@dv/scripts/run_test.sh $(1) bash -c \
	  'set -e; mkdir -p $(LDPC_INPUT_BUILD); \
	   flock $(LDPC_INPUT_BUILD)/$(2).lock $(MAKE) --no-print-directory $(LDPC_INPUT_BUILD)/$(2)/tb; \
	   $(LDPC_INPUT_GEN) $(3) --seed $(4) --stimulus $(LDPC_INPUT_BUILD)/$(1).stim \
	     --expected $(LDPC_INPUT_BUILD)/$(1).exp; \
	   $(LDPC_INPUT_BUILD)/$(2)/tb +stimulus=$(LDPC_INPUT_BUILD)/$(1).stim \
	     +expected=$(LDPC_INPUT_BUILD)/$(1).exp +verilator+seed+$(4) $(LDPC_INPUT_RUN) $(5)'
endef

test-ldpc_input_random:
	$(call ldpc_input_run,ldpc_input_random,cores2,--jobs 60,41)

test-ldpc_input_errors:
	$(call ldpc_input_run,ldpc_input_errors,cores2,--jobs 120 --errors,42)

test-ldpc_input_flush:
	$(call ldpc_input_run,ldpc_input_flush,cores2,--jobs 80 --errors --flush,45)

test-ldpc_input_one_core:
	$(call ldpc_input_run,ldpc_input_one_core,cores1,--jobs 60 --errors,43)

test-ldpc_input_pace:
	$(call ldpc_input_run,ldpc_input_pace,pace,--jobs 12 --plain --lengths 2 --gap 8,44)

test-ldpc_input_full_rate:
	$(call ldpc_input_run,ldpc_input_full_rate,full,--jobs 12 --plain --lengths 2 --gap 0,46)

# Directed cases. Items fill the queue while every slot is busy, and a beat offered with six of
# them waiting must wait for tready and then reach the queue within C_in, with two cores and one.
test-ldpc_input_queue_room:
	$(call ldpc_input_run,ldpc_input_queue_room,cores2,--directed queue_room,47,+show_beats)

test-ldpc_input_queue_room_one_core:
	$(call ldpc_input_run,ldpc_input_queue_room_one_core,cores1,--directed queue_room,48,+show_beats)

# FLUSH at every offset from 0 to 6 cycles after a beat that reveals each error case: the bench
# checks the cycle of every count against h + 4 and h + 5 and the counts that FLUSH drops.
test-ldpc_input_flush_count:
	$(call ldpc_input_run,ldpc_input_flush_count,cores2,--directed flush_count,49,+show_beats)
