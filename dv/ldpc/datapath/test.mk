# Decoder datapath unit tests: shifters, check-node lanes and the RAM wrapper
LDPC_DATAPATH_BUILD := $(BUILD)/ldpc_datapath
LDPC_DATAPATH_VFLAGS := --binary --timing --assert -Wall --x-assign unique --x-initial unique \
  --build-jobs 2
LDPC_DATAPATH_RUN := +verilator+rand+reset+2

TESTS += ldpc_datapath_shifter ldpc_datapath_cn ldpc_datapath_app_mem ldpc_datapath_ram
LDPC_TESTS += ldpc_datapath_shifter ldpc_datapath_cn ldpc_datapath_app_mem ldpc_datapath_ram

.PHONY: test-ldpc_datapath_shifter test-ldpc_datapath_cn test-ldpc_datapath_app_mem \
  test-ldpc_datapath_ram

$(LDPC_DATAPATH_BUILD)/shifter/tb: rtl/ldpc/lsd_ldpc_pkg.sv rtl/ldpc/lsd_ldpc_shifter.sv \
  dv/ldpc/datapath/tb_shifter.sv
	mkdir -p $(LDPC_DATAPATH_BUILD)
	$(VERILATOR) $(LDPC_DATAPATH_VFLAGS) -Mdir $(LDPC_DATAPATH_BUILD)/shifter -o tb \
	  $(LDPC_LINT_VLT) $^ --top-module tb_shifter

$(LDPC_DATAPATH_BUILD)/cn/tb: rtl/ldpc/lsd_ldpc_pkg.sv rtl/ldpc/lsd_ldpc_cn.sv \
  dv/ldpc/datapath/tb_cn.sv
	mkdir -p $(LDPC_DATAPATH_BUILD)
	$(VERILATOR) $(LDPC_DATAPATH_VFLAGS) -Mdir $(LDPC_DATAPATH_BUILD)/cn -o tb \
	  $(LDPC_LINT_VLT) $^ --top-module tb_cn

LDPC_DATAPATH_APP_MEM_SRC := rtl/ldpc/lsd_ldpc_pkg.sv rtl/ldpc/lsd_ldpc_ram.sv \
  rtl/ldpc/lsd_ldpc_ram_checker.sv rtl/ldpc/lsd_ldpc_app_mem.sv \
  dv/ldpc/ram/lsd_ldpc_regfile_model.sv dv/ldpc/ram/fakeregfile_32x46.sv \
  dv/ldpc/ram/fakeregfile_64x64.sv dv/ldpc/ram/fakeregfile_128x64.sv \
  dv/ldpc/datapath/tb_app_mem.sv

$(LDPC_DATAPATH_BUILD)/app_mem/tb: $(LDPC_DATAPATH_APP_MEM_SRC)
	mkdir -p $(LDPC_DATAPATH_BUILD)
	$(VERILATOR) $(LDPC_DATAPATH_VFLAGS) -Mdir $(LDPC_DATAPATH_BUILD)/app_mem -o tb \
	  $(LDPC_LINT_VLT) $^ --top-module tb_app_mem

test-ldpc_datapath_app_mem:
	@dv/scripts/run_test.sh ldpc_datapath_app_mem bash -c \
	  '$(MAKE) --no-print-directory $(LDPC_DATAPATH_BUILD)/app_mem/tb && \
	   $(LDPC_DATAPATH_BUILD)/app_mem/tb +seed=34 $(LDPC_DATAPATH_RUN)'

test-ldpc_datapath_shifter:
	@dv/scripts/run_test.sh ldpc_datapath_shifter bash -c \
	  '$(MAKE) --no-print-directory $(LDPC_DATAPATH_BUILD)/shifter/tb && \
	   $(LDPC_DATAPATH_BUILD)/shifter/tb +seed=31 $(LDPC_DATAPATH_RUN)'

test-ldpc_datapath_cn:
	@dv/scripts/run_test.sh ldpc_datapath_cn bash -c \
	  '$(MAKE) --no-print-directory $(LDPC_DATAPATH_BUILD)/cn/tb && \
	   $(LDPC_DATAPATH_BUILD)/cn/tb +seed=32 $(LDPC_DATAPATH_RUN)'

# The RAM wrapper in each of its forms: flops, and tiles of every macro with one and with several
# rows, each with and without the read hold. Each shape is its own build, named by depth, width
# and hold.
LDPC_DATAPATH_RAM_SHAPES := $(foreach shape,32x100 24x810 184x81 128x810 64x128,$(shape)x1 $(shape)x0)
LDPC_DATAPATH_RAM_SRC := rtl/ldpc/lsd_ldpc_ram.sv rtl/ldpc/lsd_ldpc_ram_checker.sv \
  dv/ldpc/ram/lsd_ldpc_regfile_model.sv dv/ldpc/ram/fakeregfile_32x46.sv \
  dv/ldpc/ram/fakeregfile_64x64.sv dv/ldpc/ram/fakeregfile_128x64.sv dv/ldpc/datapath/tb_ram.sv

$(LDPC_DATAPATH_BUILD)/ram_%/tb: $(LDPC_DATAPATH_RAM_SRC)
	mkdir -p $(LDPC_DATAPATH_BUILD)
	$(VERILATOR) $(LDPC_DATAPATH_VFLAGS) -Mdir $(LDPC_DATAPATH_BUILD)/ram_$* -o tb \
	  $(LDPC_DATAPATH_RAM_SRC) --top-module tb_ram \
	  -GDEPTH=$(word 1,$(subst x, ,$*)) -GWIDTH=$(word 2,$(subst x, ,$*)) \
	  -GREAD_HOLD=$(word 3,$(subst x, ,$*))

test-ldpc_datapath_ram:
	@dv/scripts/run_test.sh ldpc_datapath_ram bash -c \
	  'set -e; for shape in $(LDPC_DATAPATH_RAM_SHAPES); do \
	     $(MAKE) --no-print-directory $(LDPC_DATAPATH_BUILD)/ram_$$shape/tb; \
	     echo "shape $$shape"; \
	     $(LDPC_DATAPATH_BUILD)/ram_$$shape/tb +seed=33 $(LDPC_DATAPATH_RUN); \
	   done'

# The datapath alone, driven with the reads and writes of the schedule's timing model, against the
# iteration results and hard decisions of the bit-true model
TESTS += ldpc_datapath_schedule
LDPC_TESTS += ldpc_datapath_schedule

.PHONY: test-ldpc_datapath_schedule

LDPC_DATAPATH_SRC := rtl/ldpc/lsd_ldpc_pkg.sv rtl/ldpc/lsd_ldpc_ram.sv rtl/ldpc/lsd_ldpc_shifter.sv \
  rtl/ldpc/lsd_ldpc_cn.sv rtl/ldpc/lsd_ldpc_update.sv rtl/ldpc/lsd_ldpc_msg_mem.sv \
  rtl/ldpc/lsd_ldpc_app_mem.sv rtl/ldpc/lsd_ldpc_q_fifo.sv rtl/ldpc/lsd_ldpc_datapath.sv \
  rtl/ldpc/lsd_ldpc_ram_checker.sv rtl/ldpc/lsd_ldpc_datapath_checker.sv \
  dv/ldpc/ram/lsd_ldpc_regfile_model.sv dv/ldpc/ram/fakeregfile_32x46.sv \
  dv/ldpc/ram/fakeregfile_64x64.sv dv/ldpc/ram/fakeregfile_128x64.sv \
  dv/ldpc/datapath/tb_datapath.sv

$(LDPC_DATAPATH_BUILD)/datapath/tb: $(LDPC_DATAPATH_SRC)
	mkdir -p $(LDPC_DATAPATH_BUILD)
	$(VERILATOR) $(LDPC_DATAPATH_VFLAGS) -Mdir $(LDPC_DATAPATH_BUILD)/datapath -o tb \
	  $(LDPC_LINT_VLT) $(LDPC_DATAPATH_SRC) --top-module tb_datapath

test-ldpc_datapath_schedule:
	@dv/scripts/run_test.sh ldpc_datapath_schedule bash -c \
	  '$(MAKE) --no-print-directory $(LDPC_DATAPATH_BUILD)/datapath/tb && \
	   $(PYTHON) dv/ldpc/datapath/gen_datapath.py $(LDPC_DATAPATH_BUILD)/datapath/stimulus.txt \
	     43 24 && \
	   $(LDPC_DATAPATH_BUILD)/datapath/tb +stimulus=$(LDPC_DATAPATH_BUILD)/datapath/stimulus.txt \
	     $(LDPC_DATAPATH_RUN)'
