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

# The decoder with one core, from the netlist that its layout starts from (every unit below the
# top kept whole), with our models of the register-file macros. The file lists of dv/ldpc are
# read later, so these two expand when used.
LDPC_GATE_NAME := lsd_ldpc_top_1_units
LDPC_GATE_NETLIST ?= $(SYNTH_DIR)/$(LDPC_GATE_NAME)/lsd_ldpc_top.v
LDPC_GATE_MODELS = $(filter-out %.sv,$(GATE_MODELS)) $(shell cat $(LDPC_RAM_MODELS_F))
LDPC_GATE_SIM = $(POPPY) sim -nospecify --threads $(POPPY_THREADS) \
  $(addprefix -v ,$(LDPC_GATE_MODELS))
LDPC_GATE_TB := +define+LSD_NETLIST +define+LSD_NUM_CORES=1 -f dv/ldpc/tb/lsd_ldpc_tb.f \
  --top tb_lsd_ldpc

.PHONY: ldpc-gate-level ldpc-gate-sim ldpc-gate-run ldpc-gate-reset ldpc-gate-netlist

ldpc-gate-netlist: $(if $(filter yes,$(GATE_SYNTH)),ldpc-synth-top-1-units)
	@test -f $(LDPC_GATE_NETLIST) || { echo "gate level: no netlist at $(LDPC_GATE_NETLIST)"; exit 1; }
	@for model in $(LDPC_GATE_MODELS); do \
	  test -f $$model || { echo "gate level: no cell model $$model"; exit 1; }; done

# The twelve codes with tready high check bits, status, order and every latency against its
# bound, and the job changes under random tready and input gaps check the same bits with the
# port checker's limits for one core
ldpc-gate-sim: ldpc-gate-netlist
	@mkdir -p $(GATE_DIR) $(LDPC_TOP_CASES)
	@flock $(LDPC_TOP_CASES)/.lock $(MAKE) --no-print-directory \
	  $(LDPC_TOP_CASES)/ldpc_top_codes/case.txt $(LDPC_TOP_CASES)/ldpc_top_job_changes/case.txt
	@dv/scripts/run_test.sh ldpc_gate_top_codes $(MAKE) --no-print-directory ldpc-gate-run \
	  LDPC_GATE_TEST=ldpc_gate_top_codes LDPC_GATE_CASE=ldpc_top_codes LDPC_GATE_SEED=1 \
	  LDPC_GATE_ARGS="+tready=high"
	@dv/scripts/run_test.sh ldpc_gate_top_random_tready $(MAKE) --no-print-directory ldpc-gate-run \
	  LDPC_GATE_TEST=ldpc_gate_top_random_tready LDPC_GATE_CASE=ldpc_top_job_changes \
	  LDPC_GATE_SEED=3 LDPC_GATE_ARGS="+tready=random +gaps=30"
	@cat $(GATE_DIR)/ldpc_gate_top_codes_runtime.txt $(GATE_DIR)/ldpc_gate_top_random_tready_runtime.txt
	@$(PYTHON) dv/scripts/summary.py $(BUILD)/results ldpc_gate_top_codes ldpc_gate_top_random_tready

ldpc-gate-run:
	env time -f 'wall %e s, peak %M KiB' -o $(GATE_DIR)/$(LDPC_GATE_TEST)_runtime.txt \
	  $(LDPC_GATE_SIM) $(LDPC_GATE_NETLIST) $(LDPC_GATE_TB) --seed $(LDPC_GATE_SEED) \
	  +case=$(LDPC_TOP_CASES)/$(LDPC_GATE_CASE) +test=$(LDPC_GATE_TEST) +seed=$(LDPC_GATE_SEED) \
	  +timeout=$(LDPC_TOP_TIMEOUT) $(LDPC_GATE_ARGS)

# Reset from X: every control output known after reset
ldpc-gate-reset: ldpc-gate-netlist
	@mkdir -p $(GATE_DIR)
	@dv/scripts/run_test.sh ldpc_gate_reset_from_x $(LDPC_GATE_SIM) --timescale 1ns/1ps \
	  $(LDPC_GATE_NETLIST) dv/netlist/lsd_ldpc_reset_tb.sv --top lsd_ldpc_reset_tb
	@$(PYTHON) dv/scripts/summary.py $(BUILD)/results ldpc_gate_reset_from_x

ldpc-gate-level:
	@$(MAKE) --no-print-directory -k ldpc-gate-sim ldpc-gate-reset GATE_SYNTH=$(GATE_SYNTH)
