# SYNTHESIS SETTINGS
SYN_ROOT     := build/syn
SYN_SDC      := syn/constraints.sdc
SYN_THREADS  := 4
# The machine is shared, so a run that outgrows this many kB of memory stops alone.
SYN_MEM_KB   ?= 14000000
SYN_RTL_FILES = $(filter-out +%,$(shell cat $(RTL_LIST)))

# Slow corner (SS, 0.63 V, 100 C) of the RVT cells, as the layout flow uses them
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LIBS      = $(addprefix $(ASAP7_LIB_DIR)/, \
                  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib)

# The same cells are barred as in the layout flow, so resizing has little to undo.
SYN_DONT_USE  = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# RAM wrappers are kept as empty instances and become macros in layout.
SYN_BLACKBOXES = agc_ram_1r1w agc_ram_1rw
SYN_BOX_FILES  = $(foreach box,$(SYN_BLACKBOXES),rtl/$(box).v)

# Modules that are built on their own and kept in the top netlist: the units of the top
# and the engines that repeat inside them, each built once per parameter set. A name must
# be instantiated in the build, so the weight cells differ.
SYN_KEEP_small = agc_fw_weight_cell
SYN_KEEP_large = agc_fw_quad_cell
SYN_TOP_KEEP   = agc_regs agc_front_end agc_chan_est agc_denoise agc_fft_weights agc_eq_demap \
                 agc_golay_corr agc_fft512 agc_cir_fft agc_ifft512 $(SYN_KEEP_$(BUILD))

# PARAMETERS AND FOLDERS
# PARAMS counts for a unit only when it is given on the command line, because the
# Makefile fills it with the top-level parameters that most units lack.
syn_empty :=
syn_space := $(syn_empty) $(syn_empty)
UNIT_PARAMS = $(if $(filter command line,$(origin PARAMS)),$(PARAMS))
UNIT_TAG    = $(UNIT)$(if $(strip $(UNIT_PARAMS)),.$(subst $(syn_space),.,$(subst =,-,$(strip $(UNIT_PARAMS)))))
UNIT_DIR    = $(SYN_ROOT)/$(UNIT_TAG)
TOP_DIR     = $(SYN_ROOT)/agc_top.$(BUILD)

define syn_run
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }
	@mkdir -p $(2)
	@echo "synthesizing $(1) into $(2)"
	@ulimit -v $(SYN_MEM_KB); $(SYNTH_CMD) top=$(1) out=$(2) sdc=$(SYN_SDC) threads=$(SYN_THREADS) \
	  'libs=$(SYN_LIBS)' 'dont_use=$(SYN_DONT_USE)' 'blackboxes=$(SYN_BLACKBOXES)' \
	  'params=$(3)' 'files=$(4)' 'libdir=$(5)' 'keep=$(6)' log=$(2)/synth.log incdir=rtl > $(2)/synth.log 2>&1 \
	  || { tail -n 20 $(2)/synth.log; exit 1; }
	@cat $(2)/summary.txt
endef

.PHONY: synth synth-unit

# ONE UNIT
# Instantiated modules are found by name in rtl/, so a unit need not be in the file list yet.
synth-unit:
	@test -n "$(UNIT)" || { echo "usage: make synth-unit UNIT=<module> [PARAMS='NAME=VALUE ...']"; exit 1; }
	$(call syn_run,$(UNIT),$(UNIT_DIR),$(UNIT_PARAMS),rtl/$(UNIT).v $(SYN_BOX_FILES),rtl)

# FULL TOP
synth:
	$(call syn_run,agc_top,$(TOP_DIR),NUM_CHAINS=$(NUM_CHAINS) NUM_STREAMS=$(NUM_STREAMS),$(SYN_RTL_FILES),,$(SYN_TOP_KEEP))
