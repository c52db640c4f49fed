# Team tools: synthesis (gatesyn), the simulator (poppy), equivalence (eqcheck), the router (laypnr)
GATESYN ?= gatesyn
POPPY ?= poppy

.PHONY: elab synth synth-core synth-top-1 synth-top-2 synth-top-1-units synth-qr synth-backend synth-dispatch synth-reduced synth-units synth-summary synth-tree-check

# Structural checks on the whole design: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top lsd_top --rules chip --no-latches --portable \
	  --ours syn/fakeram7_256x256_ports.v --blackbox fakeram7_256x256 --empty-blackboxes \
	  -f $(RTL_F)
	$(GATESYN) lint --top lsd_top --rules chip --no-latches --portable -GNUM_CORES=1 -GSTORE_DEPTH=64 \
	  --ours syn/fakeram7_256x256_ports.v --blackbox fakeram7_256x256 --empty-blackboxes \
	  -f $(RTL_F)

# ASAP7 slow corner, RVT cells, macro Liberty last because the first file sets the units
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_DIR)/lib/NLDM
SYNTH_VT ?= R
SYNTH_LIBS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_$(SYNTH_VT)VT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_$(SYNTH_VT)VT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_$(SYNTH_VT)VT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_$(SYNTH_VT)VT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_$(SYNTH_VT)VT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/fakeram7_256x256.lib
SYNTH_LEFS := \
  $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
  $(ASAP7_DIR)/lef/asap7sc7p5t_28_$(SYNTH_VT)_1x_220121a.lef \
  $(ASAP7_DIR)/lef/fakeram7_256x256.lef
SYNTH_RC := $(ASAP7_DIR)/setRC.tcl

# Same barred cells as the platform's layout flow
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_SDC := syn/lsd_top.sdc
SYNTH_THREADS ?= 2
SYNTH_EFFORT ?= medium
SYNTH_DIR := $(BUILD)/syn

# One run: $(call synth_run,name,top,parameters[,modules that keep their boundaries])
define synth_run
	@test -d "$(ASAP7_DIR)" || { echo "synthesis: no ASAP7 platform at '$(ASAP7_DIR)', set FLOW_HOME"; exit 1; }
	@mkdir -p $(SYNTH_DIR)/$(1)
	set -o pipefail; env time -f 'wall %e s, peak %M KiB' -o $(SYNTH_DIR)/$(1)/runtime.txt \
	  $(GATESYN) tools/synth.tcl top=$(2) out=$(SYNTH_DIR)/$(1) filelist=$(RTL_F) sdc=$(SYNTH_SDC) \
	  libs="$(SYNTH_LIBS)" lefs="$(SYNTH_LEFS)" rc=$(SYNTH_RC) dont_use="$(SYNTH_DONT_USE)" \
	  params="$(3)" threads=$(SYNTH_THREADS) effort=$(SYNTH_EFFORT) stages=$(SYNTH_DIR)/$(1)/stages \
	  keep="$(4)" \
	  2>&1 | tee $(SYNTH_DIR)/$(1)/synth.log
	@cat $(SYNTH_DIR)/$(1)/runtime.txt
endef

synth:
	$(call synth_run,lsd_top,lsd_top,)

synth-core:
	$(call synth_run,lsd_core,lsd_core,)

synth-top-1:
	$(call synth_run,lsd_top_1,lsd_top,NUM_CORES=1)

synth-top-2:
	$(call synth_run,lsd_top_2,lsd_top,NUM_CORES=2)

# The reduced top with every unit below lsd_top kept whole, so that its netlist can be proved
# equal to the RTL one unit at a time
SYNTH_UNITS := lsd_regs lsd_chan_if lsd_bank_ctrl lsd_qr lsd_chan_store lsd_dispatch lsd_rotate \
  lsd_core lsd_backend lsd_outbuf lsd_advance_tree

synth-top-1-units:
	$(call synth_run,lsd_top_1_units,lsd_top,NUM_CORES=1,$(SYNTH_UNITS))

synth-qr:
	$(call synth_run,lsd_qr,lsd_qr,)

synth-backend:
	$(call synth_run,lsd_backend,lsd_backend,)

synth-dispatch:
	$(call synth_run,lsd_dispatch,lsd_dispatch,)

synth-reduced: synth-top-1 synth-top-2
synth-units: synth-core synth-qr synth-backend synth-dispatch

synth-summary:
	$(PYTHON) tools/synth_summary.py $(sort $(wildcard $(SYNTH_DIR)/*/))

# Every register of the advance tree is a flip-flop of its own in the full design's netlist
synth-tree-check:
	$(PYTHON) tools/check_advance_tree.py $(SYNTH_DIR)/lsd_top/lsd_top.v

# The top-level testbench in the second simulator, four-state, on one case in CI
TESTS += top_2x2_16qam_second_sim

include tools/pnr.mk
include tools/second_sim.mk
include tools/gatelevel.mk
include tools/equiv.mk
