# Equivalence of the routed netlists with the RTL (eqcheck), outside CI
EQCHECK ?= eqcheck
EQUIV_LAYOUTS ?= $(BUILD)/pnr/results/asap7
EQUIV_DIR := $(BUILD)/equiv
EQUIV_THREADS ?= 4
EQUIV_WALL ?= 3600

# Physical cells of the layout. The job ignores only these, and only after a check that none of
# them connects a net.
EQUIV_PHYSICAL := TAPCELL_ASAP7_75t_R FILLERxp5_ASAP7_75t_R FILLER_ASAP7_75t_R \
  DECAPx1_ASAP7_75t_R DECAPx2_ASAP7_75t_R DECAPx4_ASAP7_75t_R DECAPx6_ASAP7_75t_R \
  DECAPx10_ASAP7_75t_R

EQUIV_UNITS := lsd_top_1 lsd_core lsd_qr lsd_backend lsd_dispatch

.PHONY: equiv $(addprefix equiv-,$(EQUIV_UNITS))

# One proof: $(call equiv_run,name,top,parameters,synthesis target). The stages of the synthesis
# run guide the search. The checker refuses inputs in its own folder and paths through links,
# so it runs in the unit's folder with copies of its inputs in in/.
define equiv_run
	@test -f $(EQUIV_LAYOUTS)/$(1)/base/6_final.v || \
	  { echo "equivalence: no routed netlist $(EQUIV_LAYOUTS)/$(1)/base/6_final.v"; exit 1; }
	@test -d $(SYNTH_DIR)/$(1)/stages || $(MAKE) --no-print-directory $(4)
	rm -rf $(EQUIV_DIR)/$(1)
	@mkdir -p $(EQUIV_DIR)/$(1)/in
	cp $(EQUIV_LAYOUTS)/$(1)/base/6_final.v $(EQUIV_DIR)/$(1)/in/6_final.v
	cp -r $(SYNTH_DIR)/$(1)/stages $(EQUIV_DIR)/$(1)/in/stages
	@cmp -s $(SYNTH_DIR)/$(1)/$(2).v $(EQUIV_LAYOUTS)/$(1)/base/1_2_yosys.v 2>/dev/null \
	  && echo "equivalence: the stages come from the run that gave the layout's netlist" \
	  || echo "equivalence: the stages come from another synthesis run, and only guide the search"
	$(GATESYN) ref --top $(2) $(addprefix -G ,$(3)) $(addprefix --lib ,$(SYNTH_LIBS)) \
	  -o $(EQUIV_DIR)/$(1)/in/ref.v --findings $(EQUIV_DIR)/$(1)/in/findings.txt -f $(RTL_F) \
	  > $(EQUIV_DIR)/$(1)/ref.log 2>&1
	$(PYTHON) tools/equiv_job.py --folder $(EQUIV_DIR)/$(1) --netlist in/6_final.v --top $(2) \
	  --libs $(abspath $(SYNTH_LIBS)) --physical $(EQUIV_PHYSICAL) --threads $(EQUIV_THREADS) \
	  --wall $(EQUIV_WALL) | tee $(EQUIV_DIR)/$(1)/physical.txt
	cd $(EQUIV_DIR)/$(1) && { env time -f 'wall %e s, peak %M KiB' -o runtime.txt \
	  $(EQCHECK) --config job.yaml > eqcheck.out 2>&1; echo $$? > exit_code; }
	@cat $(EQUIV_DIR)/$(1)/runtime.txt
	@grep -h "Verdict" $(EQUIV_DIR)/$(1)/eqcheck.out || echo "equivalence: $(1) gave no verdict"
	@test "$$(cat $(EQUIV_DIR)/$(1)/exit_code)" = 0 && echo PASS > $(EQUIV_DIR)/$(1)/result \
	  || echo "FAIL exit $$(cat $(EQUIV_DIR)/$(1)/exit_code)" > $(EQUIV_DIR)/$(1)/result
	@echo "equivalence $(1): $$(cat $(EQUIV_DIR)/$(1)/result)"
	@test "$$(cat $(EQUIV_DIR)/$(1)/result)" = PASS
endef

equiv-lsd_top_1:
	$(call equiv_run,lsd_top_1,lsd_top,NUM_CORES=1,synth-top-1)

equiv-lsd_core:
	$(call equiv_run,lsd_core,lsd_core,,synth-core)

equiv-lsd_qr:
	$(call equiv_run,lsd_qr,lsd_qr,,synth-qr)

equiv-lsd_backend:
	$(call equiv_run,lsd_backend,lsd_backend,,synth-backend)

equiv-lsd_dispatch:
	$(call equiv_run,lsd_dispatch,lsd_dispatch,,synth-dispatch)

# Every layout in turn, with one line each at the end. A missing result is a failure.
equiv:
	@rm -f $(addsuffix /result,$(addprefix $(EQUIV_DIR)/,$(EQUIV_UNITS)))
	@$(MAKE) --no-print-directory -k $(addprefix equiv-,$(EQUIV_UNITS)); \
	  status=0; for unit in $(EQUIV_UNITS); do \
	    result=$$(cat $(EQUIV_DIR)/$$unit/result 2>/dev/null || echo "FAIL no result"); \
	    time=$$(cat $(EQUIV_DIR)/$$unit/runtime.txt 2>/dev/null || echo "not run"); \
	    echo "$$unit: $$result ($$time)"; \
	    test "$$result" = PASS || status=1; \
	  done; exit $$status
