# Layout: synthesis netlist through the stock flow, with laypnr as the router
LAYPNR ?= laypnr
PNR_THREADS ?= 4
PNR_CONFIG := $(CURDIR)/syn/pnr/config.mk
PNR_WORK := $(CURDIR)/$(BUILD)/pnr

.PHONY: pnr pnr-top pnr-top-1 pnr-top-1-units pnr-core pnr-qr pnr-backend pnr-dispatch pnr-units pnr-summary
.PHONY: ldpc-pnr ldpc-pnr-core ldpc-pnr-top-1

# The release set: the detector's reduced top, synthesized with its units kept whole so that it
# can be proved unit by unit, and its four units, then the decoder's core and its one-core top,
# also with its units kept whole
PNR_RUNS ?= lsd_top_1_units lsd_core lsd_qr lsd_backend lsd_dispatch lsd_ldpc_core \
  lsd_ldpc_top_1_units

# One layout: $(call pnr_run,name,top)
define pnr_run
	@test -x "$$(command -v $(LAYPNR))" || { echo "layout: router '$(LAYPNR)' not found"; exit 1; }
	@test -f $(SYNTH_DIR)/$(1)/$(2).v || { echo "layout: no netlist in $(SYNTH_DIR)/$(1)"; exit 1; }
	rm -rf $(PNR_WORK)/*/asap7/$(1)
	@mkdir -p $(PNR_WORK)/runs/$(1)
	set -o pipefail; cd $(PNR_WORK) && env time -f 'wall %e s, peak %M KiB' -o runs/$(1)/runtime.txt \
	  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
	  WORK_HOME=$(PNR_WORK) DESIGN_NAME=$(2) DESIGN_NICKNAME=$(1) \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(SYNTH_DIR)/$(1)/$(2).v \
	  OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_THREADS) finish 2>&1 | tee runs/$(1)/flow.log
	@cat $(PNR_WORK)/runs/$(1)/runtime.txt
endef

# PNR_SYNTH=no lays out the netlist already in build/syn
PNR_SYNTH ?= yes
pnr_synth = $(if $(filter yes,$(PNR_SYNTH)),$(1))

pnr-top: $(call pnr_synth,synth)
	$(call pnr_run,lsd_top,lsd_top)

pnr-top-1: $(call pnr_synth,synth-top-1)
	$(call pnr_run,lsd_top_1,lsd_top)

pnr-top-1-units: $(call pnr_synth,synth-top-1-units)
	$(call pnr_run,lsd_top_1_units,lsd_top)

pnr-core: $(call pnr_synth,synth-core)
	$(call pnr_run,lsd_core,lsd_core)

pnr-qr: $(call pnr_synth,synth-qr)
	$(call pnr_run,lsd_qr,lsd_qr)

pnr-backend: $(call pnr_synth,synth-backend)
	$(call pnr_run,lsd_backend,lsd_backend)

pnr-dispatch: $(call pnr_synth,synth-dispatch)
	$(call pnr_run,lsd_dispatch,lsd_dispatch)

pnr-units: pnr-core pnr-qr pnr-backend pnr-dispatch

ldpc-pnr-core: $(call pnr_synth,ldpc-synth-core)
	$(call pnr_run,lsd_ldpc_core,lsd_ldpc_core)

ldpc-pnr-top-1: $(call pnr_synth,ldpc-synth-top-1-units)
	$(call pnr_run,lsd_ldpc_top_1_units,lsd_ldpc_top)

ldpc-pnr: ldpc-pnr-core ldpc-pnr-top-1

# Every layout runs even if one fails, and the table closes the target
pnr:
	@status=0; $(MAKE) --no-print-directory -k pnr-top-1-units pnr-units ldpc-pnr || status=1; \
	  $(MAKE) --no-print-directory pnr-summary || status=1; exit $$status

pnr-summary:
	$(PYTHON) syn/pnr/results.py $(PNR_WORK) $(PNR_RUNS)
