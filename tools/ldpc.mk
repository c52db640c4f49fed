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

.PHONY: ldpc-elab ldpc-synth ldpc-synth-core

# No latch, loop, undriven or multiply driven net, in every supported core count
ldpc-elab:
	set -e; for cores in 2 1 3 4; do \
	  $(GATESYN) lint --top lsd_ldpc_top $(LDPC_ELAB_OPTIONS) -GNUM_CORES=$$cores -f $(LDPC_RTL_F); \
	done

# The detector's script and settings, with the decoder's sources, constraints and macros
ldpc-synth ldpc-synth-core: SYNTH_SDC := $(LDPC_SDC)
ldpc-synth ldpc-synth-core: SYNTH_LIBS := $(LDPC_SYNTH_LIBS)
ldpc-synth ldpc-synth-core: SYNTH_LEFS := $(LDPC_SYNTH_LEFS)
ldpc-synth: RTL_F = $(LDPC_SYNTH_F)
ldpc-synth-core: RTL_F = $(LDPC_CORE_F)

# The script reads a flat list, so the core's list is expanded in place
LDPC_SYNTH_F = $(SYNTH_DIR)/lsd_ldpc_top.f

ldpc-synth:
	@mkdir -p $(SYNTH_DIR)
	awk '$$1 == "-f" { while ((getline line < $$2) > 0) print line; next } { print }' \
	  $(LDPC_RTL_F) > $(LDPC_SYNTH_F)
	$(call synth_run,lsd_ldpc_top,lsd_ldpc_top,)

ldpc-synth-core:
	$(call synth_run,lsd_ldpc_core,lsd_ldpc_core,)
