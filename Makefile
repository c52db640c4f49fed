# Llandeilo-SD build and test entry points
SHELL := bash
BUILD := build
VERILATOR ?= verilator
SLANG ?= slang
PYTHON ?= python3
YOSYS ?= yosys

RTL_F := rtl/lsd_top.f
TESTS :=
TEST_MODELS :=

include tools/tools.mk
include tools/ldpc.mk
include $(sort $(wildcard dv/*/test.mk))
include dv/ldpc/ldpc.mk
include tools/ldpc_second_sim.mk

# Tests run in parallel under make -j, with the core count in the continuous integration. To stay
# safe there, a new test adds its name to TESTS, records its result through dv/scripts/run_test.sh,
# and builds and writes only in its own folder under $(BUILD). A model or generated file that
# several tests share is built under flock, and best once beforehand by an order-only prerequisite
# that ignores a failure and is listed in TEST_MODELS (core-model in dv/core/test.mk), so no test
# holds a job slot while it waits on the lock. Every top-level test waits in this way for the
# top-level model and the cases.
$(addprefix test-,$(filter top_%,$(TESTS))): | top-model top-cases

.PHONY: all lint test elab clean timing-table

all: lint test

# Lint each shipped build with Verilator and slang
lint:
	$(VERILATOR) --lint-only -Wall rtl/lsd_lint.vlt -f $(RTL_F) --top-module lsd_top
	$(VERILATOR) --lint-only -Wall rtl/lsd_lint.vlt -f $(RTL_F) --top-module lsd_top -GNUM_CORES=1 -GSTORE_DEPTH=64
	$(SLANG) -f $(RTL_F) -f rtl/lsd_checkers.f --top lsd_top -Werror
	$(SLANG) -f $(RTL_F) -f rtl/lsd_checkers.f --top lsd_top -GNUM_CORES=1 -GSTORE_DEPTH=64 -Werror

test:
	@rm -rf $(BUILD)/results
	@$(MAKE) --no-print-directory -k $(TEST_MODELS) $(addprefix test-,$(TESTS)); \
	  $(PYTHON) dv/scripts/summary.py $(BUILD)/results $(TESTS)

timing-table:
	$(PYTHON) dv/scripts/timing_table.py > doc/timing_table.rst

# No output port depends on rst_n through logic, and only the listed ones on other inputs. The
# structural checks of make elab include it for both shipped builds.
PORT_PATHS_DIR := $(BUILD)/port_paths

# $(call port_paths,run,top,file list,macro ports,macros,parameters,outputs that follow inputs)
define port_paths
	@mkdir -p $(PORT_PATHS_DIR)
	PATHS_TOP=$(2) PATHS_FILELIST=$(3) PATHS_PORTS="$(4)" PATHS_MACROS="$(5)" PATHS_PARAMS="$(6)" \
	  PATHS_CLOCK=clk PATHS_RESET=rst_n PATHS_COMB_OUTPUTS="$(7)" \
	  $(YOSYS) -q -l $(PORT_PATHS_DIR)/$(1).log -c syn/port_paths.tcl
	@grep '^port_paths: [a-z_]*: ' $(PORT_PATHS_DIR)/$(1).log
endef

.PHONY: port-paths
elab: port-paths

port-paths:
	$(call port_paths,lsd_top,lsd_top,$(RTL_F),syn/fakeram7_256x256_ports.v,fakeram7_256x256,,pready pslverr)
	$(call port_paths,lsd_top_1_64,lsd_top,$(RTL_F),syn/fakeram7_256x256_ports.v,fakeram7_256x256,NUM_CORES=1 STORE_DEPTH=64,pready pslverr)

clean:
	rm -rf $(BUILD)
