# Vector path tests: channel store, rotation, dispatcher and output buffer
VECPATH_BUILD := $(BUILD)/vecpath
VECPATH_VFLAGS := --binary --timing --assert -Wall --x-assign unique --x-initial unique \
  --build-jobs 2
VECPATH_RUN := +verilator+rand+reset+2
VECPATH_LINT := dv/vecpath/lint.vlt

TESTS += vecpath_rotate

.PHONY: test-vecpath_rotate

VECPATH_ROTATE_SRC := rtl/lsd_pkg.sv rtl/lsd_rotate.sv rtl/lsd_rotate_checker.sv \
  dv/vecpath/tb_rotate.sv

$(VECPATH_BUILD)/rotate/tb: $(VECPATH_ROTATE_SRC) $(VECPATH_LINT)
	mkdir -p $(VECPATH_BUILD)
	$(VERILATOR) $(VECPATH_VFLAGS) -Mdir $(VECPATH_BUILD)/rotate -o tb $(VECPATH_LINT) \
	  $(VECPATH_ROTATE_SRC) --top-module tb_rotate

test-vecpath_rotate:
	@dv/scripts/run_test.sh vecpath_rotate bash -c \
	  '$(MAKE) --no-print-directory $(VECPATH_BUILD)/rotate/tb && \
	   $(PYTHON) dv/vecpath/gen_rotate.py $(VECPATH_BUILD)/rotate/cases 3000 7 && \
	   $(VECPATH_BUILD)/rotate/tb +dir=$(VECPATH_BUILD)/rotate/cases +seed=7 $(VECPATH_RUN)'

# Channel store: the simulation RAM model, then the synthesis tile of macros and the flop array
TESTS += vecpath_store vecpath_store_macro vecpath_store_flops

.PHONY: test-vecpath_store test-vecpath_store_macro test-vecpath_store_flops

VECPATH_STORE_SRC := rtl/lsd_pkg.sv rtl/lsd_ram_sp.sv rtl/lsd_ram_sp_checker.sv \
  rtl/lsd_chan_store.sv rtl/lsd_chan_store_checker.sv dv/vecpath/tb_store.sv

$(VECPATH_BUILD)/store/tb: $(VECPATH_STORE_SRC) $(VECPATH_LINT)
	mkdir -p $(VECPATH_BUILD)
	$(VERILATOR) $(VECPATH_VFLAGS) -Mdir $(VECPATH_BUILD)/store -o tb $(VECPATH_LINT) \
	  $(VECPATH_STORE_SRC) --top-module tb_store -GSTORE_DEPTH=64

$(VECPATH_BUILD)/store_macro/tb: $(VECPATH_STORE_SRC) dv/vecpath/fakeram7_256x256.sv \
  dv/vecpath/synthesis.vlt $(VECPATH_LINT)
	mkdir -p $(VECPATH_BUILD)
	$(VERILATOR) $(VECPATH_VFLAGS) -DSYNTHESIS -Mdir $(VECPATH_BUILD)/store_macro -o tb \
	  $(VECPATH_LINT) dv/vecpath/synthesis.vlt $(VECPATH_STORE_SRC) \
	  dv/vecpath/fakeram7_256x256.sv --top-module tb_store -GSTORE_DEPTH=1024 -GNUM_CYCLES=20000

$(VECPATH_BUILD)/store_flops/tb: $(VECPATH_STORE_SRC) dv/vecpath/synthesis.vlt $(VECPATH_LINT)
	mkdir -p $(VECPATH_BUILD)
	$(VERILATOR) $(VECPATH_VFLAGS) -DSYNTHESIS -Mdir $(VECPATH_BUILD)/store_flops -o tb \
	  $(VECPATH_LINT) dv/vecpath/synthesis.vlt $(VECPATH_STORE_SRC) \
	  --top-module tb_store -GSTORE_DEPTH=4

test-vecpath_store:
	@dv/scripts/run_test.sh vecpath_store bash -c \
	  '$(MAKE) --no-print-directory $(VECPATH_BUILD)/store/tb && \
	   $(VECPATH_BUILD)/store/tb +seed=3 $(VECPATH_RUN)'

test-vecpath_store_macro:
	@dv/scripts/run_test.sh vecpath_store_macro bash -c \
	  '$(MAKE) --no-print-directory $(VECPATH_BUILD)/store_macro/tb && \
	   $(VECPATH_BUILD)/store_macro/tb +seed=4 $(VECPATH_RUN)'

test-vecpath_store_flops:
	@dv/scripts/run_test.sh vecpath_store_flops bash -c \
	  '$(MAKE) --no-print-directory $(VECPATH_BUILD)/store_flops/tb && \
	   $(VECPATH_BUILD)/store_flops/tb +seed=5 $(VECPATH_RUN)'

# Output buffer, with random tready and with tready toggling around the advance limit
TESTS += vecpath_outbuf vecpath_outbuf_toggle

.PHONY: test-vecpath_outbuf test-vecpath_outbuf_toggle

VECPATH_OUTBUF_SRC := rtl/lsd_pkg.sv rtl/lsd_outbuf.sv rtl/lsd_outbuf_checker.sv \
  dv/vecpath/tb_outbuf.sv

$(VECPATH_BUILD)/outbuf/tb: $(VECPATH_OUTBUF_SRC) $(VECPATH_LINT)
	mkdir -p $(VECPATH_BUILD)
	$(VERILATOR) $(VECPATH_VFLAGS) -Mdir $(VECPATH_BUILD)/outbuf -o tb $(VECPATH_LINT) \
	  $(VECPATH_OUTBUF_SRC) --top-module tb_outbuf

# Both tests share one model, built first under a lock like the dispatcher's below
VECPATH_OUTBUF_MAKE := flock $(VECPATH_BUILD)/outbuf.lock $(MAKE) --no-print-directory \
  $(VECPATH_BUILD)/outbuf/tb

TEST_MODELS += vecpath-outbuf-model

.PHONY: vecpath-outbuf-model
vecpath-outbuf-model:
	@mkdir -p $(VECPATH_BUILD)
	-@$(VECPATH_OUTBUF_MAKE) >$(VECPATH_BUILD)/outbuf_model.log 2>&1

test-vecpath_outbuf test-vecpath_outbuf_toggle: | vecpath-outbuf-model

test-vecpath_outbuf:
	@dv/scripts/run_test.sh vecpath_outbuf bash -c \
	  'mkdir -p $(VECPATH_BUILD) && $(VECPATH_OUTBUF_MAKE) && \
	   $(VECPATH_BUILD)/outbuf/tb +seed=11 $(VECPATH_RUN)'

test-vecpath_outbuf_toggle:
	@dv/scripts/run_test.sh vecpath_outbuf_toggle bash -c \
	  'mkdir -p $(VECPATH_BUILD) && $(VECPATH_OUTBUF_MAKE) && \
	   $(VECPATH_BUILD)/outbuf/tb +seed=12 +mode=4 $(VECPATH_RUN)'

# Dispatcher with the store and the rotation against the model's schedule: eight cores with
# advance always high and with random freezes, and one core with freezes
TESTS += vecpath_dispatch vecpath_dispatch_freeze vecpath_dispatch_one_core

.PHONY: test-vecpath_dispatch test-vecpath_dispatch_freeze test-vecpath_dispatch_one_core

VECPATH_DISPATCH_SRC := rtl/lsd_pkg.sv rtl/lsd_ram_sp.sv rtl/lsd_ram_sp_checker.sv \
  rtl/lsd_chan_store.sv rtl/lsd_chan_store_checker.sv rtl/lsd_rotate.sv \
  rtl/lsd_rotate_checker.sv rtl/lsd_dispatch.sv rtl/lsd_vecpath_checker.sv \
  dv/vecpath/tb_dispatch.sv

$(VECPATH_BUILD)/dispatch8/tb: $(VECPATH_DISPATCH_SRC) $(VECPATH_LINT)
	mkdir -p $(VECPATH_BUILD)
	$(VERILATOR) $(VECPATH_VFLAGS) -Mdir $(VECPATH_BUILD)/dispatch8 -o tb $(VECPATH_LINT) \
	  $(VECPATH_DISPATCH_SRC) --top-module tb_dispatch -GNUM_CORES=8

$(VECPATH_BUILD)/dispatch1/tb: $(VECPATH_DISPATCH_SRC) $(VECPATH_LINT)
	mkdir -p $(VECPATH_BUILD)
	$(VERILATOR) $(VECPATH_VFLAGS) -Mdir $(VECPATH_BUILD)/dispatch1 -o tb $(VECPATH_LINT) \
	  $(VECPATH_DISPATCH_SRC) --top-module tb_dispatch -GNUM_CORES=1

# Two tests share the eight-core model, built first under a lock for the reason given in the core
# tests
VECPATH_DISPATCH8_MAKE := flock $(VECPATH_BUILD)/dispatch8.lock $(MAKE) --no-print-directory \
  $(VECPATH_BUILD)/dispatch8/tb

TEST_MODELS += vecpath-dispatch-model

.PHONY: vecpath-dispatch-model
vecpath-dispatch-model:
	@mkdir -p $(VECPATH_BUILD)
	-@$(VECPATH_DISPATCH8_MAKE) >$(VECPATH_BUILD)/dispatch8_model.log 2>&1

test-vecpath_dispatch test-vecpath_dispatch_freeze: | vecpath-dispatch-model

test-vecpath_dispatch:
	@dv/scripts/run_test.sh vecpath_dispatch bash -c \
	  '$(VECPATH_DISPATCH8_MAKE) && \
	   $(PYTHON) dv/vecpath/gen_dispatch.py $(VECPATH_BUILD)/dispatch8/cases 21 8 && \
	   $(VECPATH_BUILD)/dispatch8/tb +dir=$(VECPATH_BUILD)/dispatch8/cases +seed=21 \
	     +freeze=0 $(VECPATH_RUN)'

test-vecpath_dispatch_freeze:
	@dv/scripts/run_test.sh vecpath_dispatch_freeze bash -c \
	  '$(VECPATH_DISPATCH8_MAKE) && \
	   $(PYTHON) dv/vecpath/gen_dispatch.py $(VECPATH_BUILD)/dispatch8/freeze_cases 23 8 && \
	   $(VECPATH_BUILD)/dispatch8/tb +dir=$(VECPATH_BUILD)/dispatch8/freeze_cases +seed=23 \
	     +freeze=30 $(VECPATH_RUN)'

test-vecpath_dispatch_one_core:
	@dv/scripts/run_test.sh vecpath_dispatch_one_core bash -c \
	  '$(MAKE) --no-print-directory $(VECPATH_BUILD)/dispatch1/tb && \
	   $(PYTHON) dv/vecpath/gen_dispatch.py $(VECPATH_BUILD)/dispatch1/cases 22 1 && \
	   $(VECPATH_BUILD)/dispatch1/tb +dir=$(VECPATH_BUILD)/dispatch1/cases +seed=22 \
	     +freeze=30 $(VECPATH_RUN)'
