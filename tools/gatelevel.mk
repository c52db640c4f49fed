# Gate-level runs of the synthesized reduced top (lsd_top, NUM_CORES=1) in poppy, four-state
GATE_NAME := lsd_top_1
GATE_NETLIST ?= $(SYNTH_DIR)/$(GATE_NAME)/lsd_top.v
GATE_DIR := $(BUILD)/gatelevel
GATE_CASE := top_2x2_16qam_one_core

# PDK cell models, RVT, and our model of the RAM macro. Timing checks and paths are off, so the
# run is functional only.
GATE_CELL_DIR := $(ASAP7_DIR)/verilog/stdcell
GATE_MODELS := \
  $(GATE_CELL_DIR)/asap7sc7p5t_AO_RVT_TT_201020.v \
  $(GATE_CELL_DIR)/asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  $(GATE_CELL_DIR)/asap7sc7p5t_OA_RVT_TT_201020.v \
  $(GATE_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v \
  $(GATE_CELL_DIR)/asap7sc7p5t_SIMPLE_RVT_TT_201020.v \
  dv/vecpath/fakeram7_256x256.sv
GATE_SIM := $(POPPY) sim -nospecify --threads $(POPPY_THREADS) $(addprefix -v ,$(GATE_MODELS))

# GATE_SYNTH=no runs on the netlist already in build/syn
GATE_SYNTH ?= yes

.PHONY: gate-level gate-sim gate-run gate-reset gate-netlist

gate-netlist: $(if $(filter yes,$(GATE_SYNTH)),synth-top-1)
	@test -f $(GATE_NETLIST) || { echo "gate level: no netlist at $(GATE_NETLIST)"; exit 1; }
	@for model in $(GATE_MODELS); do \
	  test -f $$model || { echo "gate level: no cell model $$model"; exit 1; }; done

# The top-level test with random tready checks the LLRs and that no beat comes before L. The
# same case with tready high checks every latency against L. Both check every acceptance against
# the model afterwards.
gate-sim: gate-netlist
	@mkdir -p $(GATE_DIR) $(BUILD)/cases $(BUILD)/traces
	@flock $(BUILD)/cases/.lock $(MAKE) --no-print-directory $(BUILD)/cases/$(GATE_CASE)/meta.json
	@dv/scripts/run_test.sh gate_top_random_tready $(MAKE) --no-print-directory gate-run \
	  GATE_TEST=gate_top_random_tready GATE_SEED=7 GATE_READY=random
	@dv/scripts/run_test.sh gate_top_latency $(MAKE) --no-print-directory gate-run \
	  GATE_TEST=gate_top_latency GATE_SEED=1 GATE_READY=high
	@cat $(GATE_DIR)/gate_top_random_tready_runtime.txt $(GATE_DIR)/gate_top_latency_runtime.txt
	@$(PYTHON) dv/scripts/summary.py $(BUILD)/results gate_top_random_tready gate_top_latency

gate-run:
	rm -f $(BUILD)/traces/$(GATE_TEST).txt
	env time -f 'wall %e s, peak %M KiB' -o $(GATE_DIR)/$(GATE_TEST)_runtime.txt $(GATE_SIM) \
	  +define+LSD_NETLIST +define+LSD_NUM_CORES=1 $(GATE_NETLIST) -f dv/tb/lsd_tb.f --top lsd_tb \
	  --seed $(GATE_SEED) +case=$(BUILD)/cases/$(GATE_CASE) +seed=$(GATE_SEED) \
	  +timeout=$(TOP_TIMEOUT) +test=$(GATE_TEST) +trace=$(BUILD)/traces/$(GATE_TEST).txt \
	  +tready=$(GATE_READY)
	$(PYTHON) dv/model/check_accept.py $(BUILD)/cases/$(GATE_CASE) $(BUILD)/traces/$(GATE_TEST).txt

# Reset from X: every control output known after reset
gate-reset: gate-netlist
	@mkdir -p $(GATE_DIR)
	@dv/scripts/run_test.sh gate_reset_from_x $(GATE_SIM) --timescale 1ns/1ps $(GATE_NETLIST) \
	  dv/netlist/lsd_reset_tb.sv --top lsd_reset_tb
	@$(PYTHON) dv/scripts/summary.py $(BUILD)/results gate_reset_from_x

gate-level:
	@$(MAKE) --no-print-directory -k gate-sim gate-reset GATE_SYNTH=$(GATE_SYNTH)
