# Equivalence of the routed netlists with the RTL (eqcheck), outside CI
EQCHECK ?= eqcheck
EQUIV_LAYOUTS ?= $(BUILD)/pnr/results/asap7
EQUIV_DIR := $(BUILD)/equiv
EQUIV_THREADS ?= 4
EQUIV_WALL ?= 3600
EQUIV_TOP_WALL ?= 5400

# Physical cells of the layout. The job ignores only these, and only after a check that none of
# them connects a net.
EQUIV_PHYSICAL := TAPCELL_ASAP7_75t_R FILLERxp5_ASAP7_75t_R FILLER_ASAP7_75t_R \
  DECAPx1_ASAP7_75t_R DECAPx2_ASAP7_75t_R DECAPx4_ASAP7_75t_R DECAPx6_ASAP7_75t_R \
  DECAPx10_ASAP7_75t_R

EQUIV_UNITS := lsd_top_1_units lsd_core lsd_qr lsd_backend lsd_dispatch lsd_ldpc_core \
  lsd_ldpc_top_1_units

.PHONY: equiv equiv-lsd_top_1 $(addprefix equiv-,$(EQUIV_UNITS))

# Inputs of one layout: $(call equiv_inputs,name,top,synthesis target). Synthesis runs again
# unless its netlist is the one the layout started from, so the stages fit the RTL of this tree.
define equiv_inputs
	@test -f $(EQUIV_LAYOUTS)/$(1)/base/6_final.v || \
	  { echo "equivalence: no routed netlist $(EQUIV_LAYOUTS)/$(1)/base/6_final.v"; exit 1; }
	@test -d $(SYNTH_DIR)/$(1)/stages && cmp -s $(SYNTH_DIR)/$(1)/$(2).v \
	  $(EQUIV_LAYOUTS)/$(1)/base/1_2_yosys.v || $(MAKE) --no-print-directory $(3)
	rm -rf $(EQUIV_DIR)/$(1)
	@cmp -s $(SYNTH_DIR)/$(1)/$(2).v $(EQUIV_LAYOUTS)/$(1)/base/1_2_yosys.v 2>/dev/null \
	  && echo "equivalence: the stages come from the run that gave the layout's netlist" \
	  || echo "equivalence: the stages come from another synthesis run, and only guide the search"
endef

# A job against the RTL: $(call equiv_rtl_job,folder,top,parameters,netlist,wall,name[,ref options])
# The checker refuses inputs in its own folder and paths through links, so they are copied
# into in/ below the folder it runs in.
define equiv_rtl_job
	@mkdir -p $(1)/in
	cp $(4) $(1)/in/netlist.v
	cp -r $(SYNTH_DIR)/$(6)/stages $(1)/in/stages
	$(GATESYN) ref --top $(2) $(addprefix -G ,$(3)) $(7) $(addprefix --lib ,$(SYNTH_LIBS)) \
	  -o $(1)/in/ref.v --findings $(1)/in/findings.txt -f $(RTL_F) > $(1)/ref.log 2>&1
	$(PYTHON) tools/equiv_job.py --folder $(1) --netlist in/netlist.v --top $(2) \
	  --libs $(abspath $(SYNTH_LIBS)) --physical $(EQUIV_PHYSICAL) --threads $(EQUIV_THREADS) \
	  --wall $(5) | tee $(1)/physical.txt
	$(call equiv_check,$(1))
endef

# A job of the routed netlist against the synthesized one, registers paired unless the fifth
# argument says otherwise:
# $(call equiv_layout_job,folder,top,synthesized netlist,routed netlist[,job options])
define equiv_layout_job
	@mkdir -p $(1)/in
	cp $(3) $(1)/in/synthesized.v
	cp $(4) $(1)/in/netlist.v
	$(PYTHON) tools/equiv_job.py --folder $(1) --golden in/synthesized.v --netlist in/netlist.v \
	  --top $(2) --libs $(abspath $(SYNTH_LIBS)) --physical $(EQUIV_PHYSICAL) \
	  --threads $(EQUIV_THREADS) --wall $(EQUIV_WALL) $(5) | tee $(1)/physical.txt
	$(call equiv_check,$(1))
endef

# Only exit 0 passes: no answer within the budget is a failure
define equiv_check
	cd $(1) && { env time -f 'wall %e s, peak %M KiB' -o runtime.txt \
	  $(EQCHECK) --config job.yaml > eqcheck.out 2>&1; echo $$? > exit_code; }
	@cat $(1)/runtime.txt
	@grep -h "Verdict" $(1)/eqcheck.out || echo "equivalence: $(1) gave no verdict"
	@test "$$(cat $(1)/exit_code)" = 0 && echo PASS > $(1)/result \
	  || echo "FAIL exit $$(cat $(1)/exit_code)" > $(1)/result
	@echo "equivalence $(1): $$(cat $(1)/result)"
endef

# The result of a layout proved in named jobs, PASS only if each of them left a PASS:
# $(call equiv_result_of,name,jobs)
define equiv_result_of
	@for job in $(2); do cat $(EQUIV_DIR)/$(1)/$$job/result 2>/dev/null || echo "FAIL no result"; \
	  done | sort -u | { read first; read second; test "$$first" = PASS -a -z "$$second"; } \
	  && echo PASS > $(EQUIV_DIR)/$(1)/result || echo FAIL > $(EQUIV_DIR)/$(1)/result
	@for job in $(2); do echo "$$job: $$(cat $(EQUIV_DIR)/$(1)/$$job/result 2>/dev/null || echo 'FAIL no result')" \
	  "($$(cat $(EQUIV_DIR)/$(1)/$$job/runtime.txt 2>/dev/null || echo 'not run'))"; done \
	  | tee $(EQUIV_DIR)/$(1)/jobs.txt
	@cat $(addprefix $(EQUIV_DIR)/$(1)/,$(addsuffix /runtime.txt,$(2))) 2>/dev/null \
	  | awk '{ s += $$2 } END { print "wall", s, "s" }' > $(EQUIV_DIR)/$(1)/runtime.txt
	@echo "equivalence $(1): $$(cat $(EQUIV_DIR)/$(1)/result)"
	@test "$$(cat $(EQUIV_DIR)/$(1)/result)" = PASS
endef

# One job for each unit, the routed netlist against the RTL
define equiv_unit
	$(call equiv_inputs,$(1),$(2),$(4))
	$(call equiv_rtl_job,$(EQUIV_DIR)/$(1)/rtl,$(2),$(3),$(EQUIV_LAYOUTS)/$(1)/base/6_final.v,$(EQUIV_WALL),$(1))
	$(call equiv_result_of,$(1),rtl)
endef

# The reduced top is too large for one job. Its synthesized netlist, the layout's own input, is
# proved against the RTL, and the routed netlist against that netlist.
define equiv_split
	$(call equiv_inputs,$(1),$(2),$(4))
	@test -f $(EQUIV_LAYOUTS)/$(1)/base/1_2_yosys.v || \
	  { echo "equivalence: no synthesized netlist $(EQUIV_LAYOUTS)/$(1)/base/1_2_yosys.v"; exit 1; }
	$(call equiv_layout_job,$(EQUIV_DIR)/$(1)/layout,$(2),$(EQUIV_LAYOUTS)/$(1)/base/1_2_yosys.v,$(EQUIV_LAYOUTS)/$(1)/base/6_final.v)
	$(call equiv_rtl_job,$(EQUIV_DIR)/$(1)/synthesis,$(2),$(3),$(EQUIV_LAYOUTS)/$(1)/base/1_2_yosys.v,$(EQUIV_TOP_WALL),$(1))
	$(call equiv_result_of,$(1),layout synthesis)
endef

equiv-lsd_top_1:
	$(call equiv_split,lsd_top_1,lsd_top,NUM_CORES=1,synth-top-1)

# The reduced top with its units kept whole by synthesis (synth-top-1-units). The routed netlist
# is proved against the synthesized one with registers paired, every unit of the synthesized
# netlist against its RTL, and lsd_top's own logic with every unit a black box on both sides.
# Each job has the budget EQUIV_WALL.
EQUIV_SPLIT_RUN := lsd_top_1_units
EQUIV_SPLIT_NETLIST = $(EQUIV_LAYOUTS)/$(EQUIV_SPLIT_RUN)/base/1_2_yosys.v
EQUIV_SPLIT_JOBS := layout $(SYNTH_UNITS) lsd_top
EQUIV_PARAMS.lsd_regs := NUM_CORES=1
EQUIV_PARAMS.lsd_dispatch := NUM_CORES=1
EQUIV_PARAMS.lsd_advance_tree := NUM_CORES=1
EQUIV_PARAMS.lsd_top := NUM_CORES=1

.PHONY: $(addprefix equiv-part-,$(SYNTH_UNITS) lsd_top)

$(addprefix equiv-part-,$(filter-out lsd_qr,$(SYNTH_UNITS))): equiv-part-%:
	$(call equiv_rtl_job,$(EQUIV_DIR)/$(EQUIV_SPLIT_RUN)/$*,$*,$(EQUIV_PARAMS.$*),$(EQUIV_SPLIT_NETLIST),$(EQUIV_WALL),$(EQUIV_SPLIT_RUN))

# lsd_qr gets no answer against its RTL within the budget without a ladder of stages, and those of
# the reduced top's run are of the whole lsd_top. So it is proved in two chained jobs through a
# synthesis of lsd_qr alone from the same RTL (synth-qr). The unit's module is proved against that
# netlist, then that netlist against the RTL with its own stages, both in mode replace. Registers
# are free in the first job because the two runs merge and drop different ones, so they do not
# pair one to one.
EQUIV_QR_DIR := $(EQUIV_DIR)/$(EQUIV_SPLIT_RUN)/lsd_qr
EQUIV_QR_NETLIST := $(SYNTH_DIR)/lsd_qr/lsd_qr.v
# Mutant copies of the decoder carry no detector file list, so it is read only where it exists
EQUIV_RTL_SOURCES := $(if $(wildcard $(RTL_F)),$(shell sed 's@//.*@@; s@#.*@@' $(RTL_F)))

# The standalone run is made again whenever an RTL source is newer than its stages
$(SYNTH_DIR)/lsd_qr/stages/ladder.txt: $(EQUIV_RTL_SOURCES) $(RTL_F)
	$(MAKE) --no-print-directory synth-qr

equiv-part-lsd_qr: $(SYNTH_DIR)/lsd_qr/stages/ladder.txt
	rm -rf $(EQUIV_QR_DIR)
	$(call equiv_layout_job,$(EQUIV_QR_DIR)/netlists,lsd_qr,$(EQUIV_QR_NETLIST),$(EQUIV_SPLIT_NETLIST),--registers free)
	$(call equiv_rtl_job,$(EQUIV_QR_DIR)/alone,lsd_qr,,$(EQUIV_QR_NETLIST),$(EQUIV_WALL),lsd_qr)
	$(call equiv_result_of,$(EQUIV_SPLIT_RUN)/lsd_qr,netlists alone)

EQUIV_TOP_PART_DIR := $(EQUIV_DIR)/$(EQUIV_SPLIT_RUN)/lsd_top

equiv-part-lsd_top:
	@mkdir -p $(EQUIV_TOP_PART_DIR)
	$(PYTHON) tools/netlist_drop.py $(EQUIV_SPLIT_NETLIST) $(EQUIV_TOP_PART_DIR)/own_logic.v \
	  --drop $(SYNTH_UNITS)
	$(call equiv_rtl_job,$(EQUIV_TOP_PART_DIR),lsd_top,$(EQUIV_PARAMS.lsd_top),$(EQUIV_TOP_PART_DIR)/own_logic.v,$(EQUIV_WALL),$(EQUIV_SPLIT_RUN),$(addprefix --blackbox ,$(SYNTH_UNITS)))

# The jobs of the reduced top can also be run one by one, the unit parts before the layout is done,
# and the result then read from their folders
.PHONY: equiv-part-layout equiv-result-lsd_top_1_units

equiv-part-layout:
	$(call equiv_layout_job,$(EQUIV_DIR)/lsd_top_1_units/layout,lsd_top,$(EQUIV_SPLIT_NETLIST),$(EQUIV_LAYOUTS)/lsd_top_1_units/base/6_final.v)

equiv-result-lsd_top_1_units:
	$(call equiv_result_of,lsd_top_1_units,$(EQUIV_SPLIT_JOBS))

equiv-lsd_top_1_units:
	$(call equiv_inputs,lsd_top_1_units,lsd_top,synth-top-1-units)
	$(call equiv_layout_job,$(EQUIV_DIR)/lsd_top_1_units/layout,lsd_top,$(EQUIV_SPLIT_NETLIST),$(EQUIV_LAYOUTS)/lsd_top_1_units/base/6_final.v)
	-@$(MAKE) --no-print-directory -k $(addprefix equiv-part-,$(SYNTH_UNITS) lsd_top)
	$(call equiv_result_of,lsd_top_1_units,$(EQUIV_SPLIT_JOBS))

equiv-lsd_core:
	$(call equiv_unit,lsd_core,lsd_core,,synth-core)

equiv-lsd_qr:
	$(call equiv_unit,lsd_qr,lsd_qr,,synth-qr)

equiv-lsd_backend:
	$(call equiv_unit,lsd_backend,lsd_backend,,synth-backend)

equiv-lsd_dispatch:
	$(call equiv_unit,lsd_dispatch,lsd_dispatch,,synth-dispatch)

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
