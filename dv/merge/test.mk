# Merge unit and root enumerator tests
MERGE_BUILD := $(BUILD)/merge
MERGE_VFLAGS := --binary --timing --assert -Wall --x-assign unique --x-initial unique \
  --build-jobs 2 dv/merge/lsd_merge.vlt
MERGE_RUN := +verilator+rand+reset+2

TESTS += merge_unit merge_root

.PHONY: test-merge_unit test-merge_root formal-merge

MERGE_UNIT_SRC := rtl/lsd_pkg.sv rtl/lsd_merge.sv rtl/lsd_merge_checker.sv dv/merge/lsd_merge_tb.sv
MERGE_ROOT_SRC := rtl/lsd_pkg.sv rtl/lsd_child_order.sv rtl/lsd_root.sv rtl/lsd_root_checker.sv \
  dv/merge/lsd_root_tb.sv

$(MERGE_BUILD)/unit/tb: $(MERGE_UNIT_SRC) dv/merge/lsd_merge.vlt
	mkdir -p $(MERGE_BUILD)
	$(VERILATOR) $(MERGE_VFLAGS) -Mdir $(MERGE_BUILD)/unit -o tb $(MERGE_UNIT_SRC) \
	  --top-module lsd_merge_tb

$(MERGE_BUILD)/root/tb: $(MERGE_ROOT_SRC) dv/merge/lsd_merge.vlt
	mkdir -p $(MERGE_BUILD)
	$(VERILATOR) $(MERGE_VFLAGS) -Mdir $(MERGE_BUILD)/root -o tb $(MERGE_ROOT_SRC) \
	  --top-module lsd_root_tb

test-merge_unit:
	@dv/scripts/run_test.sh merge_unit bash -c \
	  '$(MAKE) --no-print-directory $(MERGE_BUILD)/unit/tb && \
	  $(MERGE_BUILD)/unit/tb $(MERGE_RUN) +mode=directed && \
	  $(MERGE_BUILD)/unit/tb $(MERGE_RUN) +mode=random +seed=1 +count=20000 && \
	  $(MERGE_BUILD)/unit/tb $(MERGE_RUN) +mode=random +seed=2 +count=20000'

test-merge_root:
	@dv/scripts/run_test.sh merge_root bash -c \
	  '$(MAKE) --no-print-directory $(MERGE_BUILD)/root/tb && \
	  $(PYTHON) dv/merge/root_cases.py $(MERGE_BUILD)/root/cases --seed 1 && \
	  $(MERGE_BUILD)/root/tb $(MERGE_RUN) +stimulus=$(MERGE_BUILD)/root/cases/root_stimulus.txt \
	    +expected=$(MERGE_BUILD)/root/cases/root_expected.txt && \
	  $(MERGE_BUILD)/root/tb $(MERGE_RUN) +stimulus=$(MERGE_BUILD)/root/cases/root_stimulus.txt \
	    +expected=$(MERGE_BUILD)/root/cases/root_expected.txt +stall=25'

formal-merge:
	rm -rf $(MERGE_BUILD)/formal
	mkdir -p $(MERGE_BUILD)/formal
	cd dv/merge/formal && sby -f -j 2 --prefix $(CURDIR)/$(MERGE_BUILD)/formal/lsd_merge lsd_merge.sby
