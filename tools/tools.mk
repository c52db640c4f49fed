# Team tools: synthesis (gatesyn), the simulator (poppy), equivalence (eqcheck), the router (laypnr)
GATESYN ?= gatesyn
POPPY ?= poppy

.PHONY: elab

# Structural checks on the whole design: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top lsd_top --rules chip --no-latches --portable \
	  --ours syn/fakeram7_256x256_ports.v --blackbox fakeram7_256x256 --empty-blackboxes \
	  -f $(RTL_F)
	$(GATESYN) lint --top lsd_top --rules chip --no-latches --portable -GNUM_CORES=1 -GSTORE_DEPTH=64 \
	  --ours syn/fakeram7_256x256_ports.v --blackbox fakeram7_256x256 --empty-blackboxes \
	  -f $(RTL_F)
