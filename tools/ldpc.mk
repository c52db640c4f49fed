# Decoder synthesis and structural checks
LDPC_SDC := syn/ldpc/lsd_ldpc.sdc
LDPC_MACROS := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
LDPC_MACRO_PORTS := syn/ldpc/fakeregfile_ports.v
LDPC_ELAB_OPTIONS := --rules chip --no-latches --portable --ours $(LDPC_MACRO_PORTS) \
  $(addprefix --blackbox ,$(LDPC_MACROS)) --empty-blackboxes

# Standard cells as for the detector, then the register files, whose Liberty is in ns
LDPC_SYNTH_LIBS := $(filter-out %/fakeram7_256x256.lib,$(SYNTH_LIBS)) \
  $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(LDPC_MACROS)))
LDPC_SYNTH_LEFS := $(filter-out %/fakeram7_256x256.lef,$(SYNTH_LEFS)) \
  $(addprefix $(ASAP7_DIR)/lef/,$(addsuffix .lef,$(LDPC_MACROS)))

.PHONY: ldpc-elab ldpc-synth ldpc-synth-core ldpc-synth-top-1-units

# No latch, loop, undriven or multiply driven net, in every supported core count
ldpc-elab:
	set -e; for cores in 2 1 3 4; do \
	  $(GATESYN) lint --top lsd_ldpc_top $(LDPC_ELAB_OPTIONS) -GNUM_CORES=$$cores -f $(LDPC_RTL_F); \
	done

# The detector's script and settings, with the decoder's sources, constraints and macros
LDPC_SYNTH_RUNS := ldpc-synth ldpc-synth-core ldpc-synth-top-1-units
$(LDPC_SYNTH_RUNS): SYNTH_SDC := $(LDPC_SDC)
$(LDPC_SYNTH_RUNS): SYNTH_LIBS := $(LDPC_SYNTH_LIBS)
$(LDPC_SYNTH_RUNS): SYNTH_LEFS := $(LDPC_SYNTH_LEFS)
ldpc-synth ldpc-synth-top-1-units: RTL_F = $(LDPC_SYNTH_F)
ldpc-synth-core: RTL_F = $(LDPC_CORE_F)

# The script reads a flat list, so the core's list is expanded in place
LDPC_SYNTH_F = $(SYNTH_DIR)/lsd_ldpc_top.f

.PHONY: $(LDPC_SYNTH_F)
$(LDPC_SYNTH_F):
	@mkdir -p $(SYNTH_DIR)
	awk '$$1 == "-f" { while ((getline line < $$2) > 0) print line; next } { print }' \
	  $(LDPC_RTL_F) > $@

ldpc-synth: $(LDPC_SYNTH_F)
	$(call synth_run,lsd_ldpc_top,lsd_ldpc_top,)

# The one-core decoder with every unit below the top kept whole, for layout and a proof of
# equivalence unit by unit
LDPC_SYNTH_UNITS := lsd_ldpc_regs lsd_ldpc_input lsd_ldpc_dispatch lsd_ldpc_core lsd_ldpc_output

ldpc-synth-top-1-units: $(LDPC_SYNTH_F)
	$(call synth_run,lsd_ldpc_top_1_units,lsd_ldpc_top,NUM_CORES=1,$(LDPC_SYNTH_UNITS))

ldpc-synth-core:
	$(call synth_run,lsd_ldpc_core,lsd_ldpc_core,)

# The decoder's layouts, proved against the decoder's RTL with its macro libraries
LDPC_EQUIV_RUN := lsd_ldpc_top_1_units
LDPC_EQUIV_NETLIST = $(EQUIV_LAYOUTS)/$(LDPC_EQUIV_RUN)/base/1_2_yosys.v
LDPC_EQUIV_PARTS := $(addprefix equiv-part-,$(LDPC_SYNTH_UNITS) lsd_ldpc_top)
LDPC_EQUIV_TARGETS := equiv-lsd_ldpc_core equiv-lsd_ldpc_top_1_units $(LDPC_EQUIV_PARTS)
EQUIV_PARAMS.lsd_ldpc_regs := NUM_CORES=1
EQUIV_PARAMS.lsd_ldpc_input := NUM_CORES=1
EQUIV_PARAMS.lsd_ldpc_dispatch := NUM_CORES=1
# The top gives the output unit the five rows of the hard-decision read (BITS_READ_ROWS)
EQUIV_PARAMS.lsd_ldpc_output := NUM_CORES=1 READ_ROWS=5
EQUIV_PARAMS.lsd_ldpc_top := NUM_CORES=1

.PHONY: $(LDPC_EQUIV_TARGETS) ldpc-equiv

$(LDPC_EQUIV_TARGETS): SYNTH_LIBS := $(LDPC_SYNTH_LIBS)
$(LDPC_EQUIV_TARGETS): RTL_F = $(LDPC_SYNTH_F)
$(LDPC_EQUIV_PARTS): $(LDPC_SYNTH_F)

equiv-lsd_ldpc_core: RTL_F = $(LDPC_CORE_F)
equiv-lsd_ldpc_core:
	$(call equiv_unit,lsd_ldpc_core,lsd_ldpc_core,,ldpc-synth-core)

$(addprefix equiv-part-,$(LDPC_SYNTH_UNITS)): equiv-part-%:
	$(call equiv_rtl_job,$(EQUIV_DIR)/$(LDPC_EQUIV_RUN)/$*,$*,$(EQUIV_PARAMS.$*),$(LDPC_EQUIV_NETLIST),$(EQUIV_WALL),$(LDPC_EQUIV_RUN))

LDPC_EQUIV_TOP_DIR := $(EQUIV_DIR)/$(LDPC_EQUIV_RUN)/lsd_ldpc_top

equiv-part-lsd_ldpc_top:
	@mkdir -p $(LDPC_EQUIV_TOP_DIR)
	$(PYTHON) tools/netlist_drop.py $(LDPC_EQUIV_NETLIST) $(LDPC_EQUIV_TOP_DIR)/own_logic.v \
	  --drop $(LDPC_SYNTH_UNITS)
	$(call equiv_rtl_job,$(LDPC_EQUIV_TOP_DIR),lsd_ldpc_top,$(EQUIV_PARAMS.lsd_ldpc_top),$(LDPC_EQUIV_TOP_DIR)/own_logic.v,$(EQUIV_WALL),$(LDPC_EQUIV_RUN),$(addprefix --blackbox ,$(LDPC_SYNTH_UNITS)))

# As the detector's reduced top: the routed netlist against the synthesized one with registers
# paired, every unit against its RTL and the top's own logic with the units as black boxes. The
# parts need only the synthesized netlist, so they can also run one by one while the layout is
# still being routed, and equiv-result-lsd_ldpc_top_1_units then collects every job's result.
.PHONY: equiv-layout-lsd_ldpc_top_1_units equiv-result-lsd_ldpc_top_1_units

equiv-layout-lsd_ldpc_top_1_units:
	@test -f $(EQUIV_LAYOUTS)/$(LDPC_EQUIV_RUN)/base/6_final.v || \
	  { echo "equivalence: no routed netlist $(EQUIV_LAYOUTS)/$(LDPC_EQUIV_RUN)/base/6_final.v"; exit 1; }
	rm -rf $(EQUIV_DIR)/$(LDPC_EQUIV_RUN)/layout
	$(call equiv_layout_job,$(EQUIV_DIR)/$(LDPC_EQUIV_RUN)/layout,lsd_ldpc_top,$(LDPC_EQUIV_NETLIST),$(EQUIV_LAYOUTS)/$(LDPC_EQUIV_RUN)/base/6_final.v)

equiv-result-lsd_ldpc_top_1_units:
	$(call equiv_result_of,$(LDPC_EQUIV_RUN),layout $(LDPC_SYNTH_UNITS) lsd_ldpc_top)

equiv-lsd_ldpc_top_1_units:
	$(call equiv_inputs,$(LDPC_EQUIV_RUN),lsd_ldpc_top,ldpc-synth-top-1-units)
	-@$(MAKE) --no-print-directory -k equiv-layout-lsd_ldpc_top_1_units $(LDPC_EQUIV_PARTS)
	@$(MAKE) --no-print-directory equiv-result-lsd_ldpc_top_1_units

ldpc-equiv:
	@rm -f $(EQUIV_DIR)/lsd_ldpc_core/result $(EQUIV_DIR)/$(LDPC_EQUIV_RUN)/result
	@$(MAKE) --no-print-directory -k equiv-lsd_ldpc_core equiv-lsd_ldpc_top_1_units; \
	  status=0; for unit in lsd_ldpc_core $(LDPC_EQUIV_RUN); do \
	    result=$$(cat $(EQUIV_DIR)/$$unit/result 2>/dev/null || echo "FAIL no result"); \
	    time=$$(cat $(EQUIV_DIR)/$$unit/runtime.txt 2>/dev/null || echo "not run"); \
	    echo "$$unit: $$result ($$time)"; \
	    test "$$result" = PASS || status=1; \
	  done; exit $$status
