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

.PHONY: gate-level gate-sim gate-reset gate-netlist

gate-netlist: $(if $(filter yes,$(GATE_SYNTH)),synth-top-1)
	@test -f $(GATE_NETLIST) || { echo "gate level: no netlist at $(GATE_NETLIST)"; exit 1; }
	@for model in $(GATE_MODELS); do \
	  test -f $$model || { echo "gate level: no cell model $$model"; exit 1; }; done

# The top-level test with random tready checks the LLRs and that no beat comes before L. The
# same case with tready high checks every latency against L.
gate-sim: gate-netlist
	@mkdir -p $(GATE_DIR) $(BUILD)/cases
	@flock $(BUILD)/cases/.lock $(MAKE) --no-print-directory $(BUILD)/cases/$(GATE_CASE)/meta.json
	@dv/scripts/run_test.sh gate_top_random_tready env time -f 'wall %e s, peak %M KiB' \
	  -o $(GATE_DIR)/random_tready_runtime.txt $(GATE_SIM) \
	  +define+LSD_NETLIST +define+LSD_NUM_CORES=1 $(GATE_NETLIST) -f dv/tb/lsd_tb.f --top lsd_tb \
	  --seed 7 +case=$(BUILD)/cases/$(GATE_CASE) +seed=7 +timeout=$(TOP_TIMEOUT) \
	  +test=gate_top_random_tready +tready=random
	@dv/scripts/run_test.sh gate_top_latency env time -f 'wall %e s, peak %M KiB' \
	  -o $(GATE_DIR)/latency_runtime.txt $(GATE_SIM) \
	  +define+LSD_NETLIST +define+LSD_NUM_CORES=1 $(GATE_NETLIST) -f dv/tb/lsd_tb.f --top lsd_tb \
	  --seed 1 +case=$(BUILD)/cases/$(GATE_CASE) +seed=1 +timeout=$(TOP_TIMEOUT) \
	  +test=gate_top_latency +tready=high
	@cat $(GATE_DIR)/random_tready_runtime.txt $(GATE_DIR)/latency_runtime.txt
	@$(PYTHON) dv/scripts/summary.py $(BUILD)/results gate_top_random_tready gate_top_latency

# Reset from X: every control output known after reset
gate-reset: gate-netlist
	@mkdir -p $(GATE_DIR)
	@dv/scripts/run_test.sh gate_reset_from_x $(GATE_SIM) --timescale 1ns/1ps $(GATE_NETLIST) \
	  dv/netlist/lsd_reset_tb.sv --top lsd_reset_tb
	@$(PYTHON) dv/scripts/summary.py $(BUILD)/results gate_reset_from_x

gate-level:
	@$(MAKE) --no-print-directory -k gate-sim gate-reset GATE_SYNTH=$(GATE_SYNTH)
