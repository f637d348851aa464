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

# The RAM wrapper is kept as an empty instance and becomes macros in layout.
SYN_BLACKBOXES = agc_ram_1r1w
SYN_BOX_FILES  = $(foreach box,$(SYN_BLACKBOXES),rtl/$(box).v)

# Modules that are built on their own and kept in the top netlist: the units of the top
# and the engines that repeat inside them, each built once per parameter set. A name must
# be instantiated in the run that keeps it.
SYN_KEEP_small = agc_regs agc_front_end agc_chan_est agc_denoise agc_fft_weights agc_eq_demap \
                 agc_golay_corr agc_fft512 agc_cir_fft agc_ifft512 agc_fw_weight_cell
SYN_KEEP_large = agc_regs agc_front_end agc_chan_est agc_denoise agc_eq_demap agc_golay_corr \
                 agc_ifft512 agc_fft512
SYN_TOP_KEEP   = $(SYN_KEEP_$(BUILD))

# The large top does not fit one run, so its back end is synthesized in a run of its own
# and is an empty box in the run of the rest. The whole is summed over both runs.
SYN_APART_large = agc_fft_weights
SYN_APART       = $(SYN_APART_$(BUILD))
SYN_KEEP_agc_fft_weights = agc_fft512 agc_cir_fft agc_fw_quad_cell
TOP_PARAMS      = NUM_CHAINS=$(NUM_CHAINS) NUM_STREAMS=$(NUM_STREAMS)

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
	  'libs=$(SYN_LIBS)' 'dont_use=$(SYN_DONT_USE)' 'blackboxes=$(SYN_BLACKBOXES) $(7)' \
	  'params=$(3)' 'files=$(4)' 'libdir=$(5)' 'keep=$(6)' log=$(2)/synth.log incdir=rtl > $(2)/synth.log 2>&1 \
	  || { tail -n 20 $(2)/synth.log; exit 1; }
	@cat $(2)/summary.txt
endef

.PHONY: synth synth-unit synth-apart synth-stitch

# ONE UNIT
# Instantiated modules are found by name in rtl/, so a unit need not be in the file list yet.
synth-unit:
	@test -n "$(UNIT)" || { echo "usage: make synth-unit UNIT=<module> [PARAMS='NAME=VALUE ...']"; exit 1; }
	$(call syn_run,$(UNIT),$(UNIT_DIR),$(UNIT_PARAMS),rtl/$(UNIT).v $(SYN_BOX_FILES),rtl)

# FULL TOP
# Sizes add up over the runs, and the worst slack of any run counts.
SYN_SUMMARIES = $(TOP_DIR)/summary.txt $(foreach unit,$(SYN_APART),$(TOP_DIR)/$(unit)/summary.txt)
SYN_SUM_AWK   = /^(cells|flops|area_um2) / { sum[$$1] += $$2 } \
                /_wns_ps / { if (!($$1 in low) || $$2 < low[$$1]) low[$$1] = $$2 } \
                END { printf "runs               %d\n", ARGC - 1; \
                      for (key in sum) printf "%-18s %d\n", key, sum[key]; \
                      for (key in low) printf "%-18s %d\n", key, low[key] }

synth: $(if $(SYN_APART),synth-apart)
	$(call syn_run,agc_top,$(TOP_DIR),$(TOP_PARAMS),$(SYN_RTL_FILES),,$(SYN_TOP_KEEP),$(SYN_APART))
	$(if $(SYN_APART),@awk '$(SYN_SUM_AWK)' $(SYN_SUMMARIES) > $(TOP_DIR)/summary_all.txt)
	$(if $(SYN_APART),@echo "whole top summed over the runs:" && cat $(TOP_DIR)/summary_all.txt)

synth-apart:
	$(foreach unit,$(SYN_APART),$(call syn_run,$(unit),$(TOP_DIR)/$(unit),$(TOP_PARAMS),$(SYN_RTL_FILES),,$(SYN_KEEP_$(unit))))

# STITCHED TOP
# Times the netlists of a split run as one design. The large top needs more than the
# memory limit for it. The timer reads plain module names, so each RAM shape gets a box of its own
# (agc_ram_1r1w_<DATA_W>_<ADDR_W> in hexadecimal) and unit instances lose their parameters.
STITCH_DIR      = $(TOP_DIR)/stitched
STITCH_NETLISTS = $(TOP_DIR)/agc_top.v $(foreach unit,$(SYN_APART),$(TOP_DIR)/$(unit)/$(unit).v)

synth-stitch:
	@mkdir -p $(STITCH_DIR)
	@for netlist in $(STITCH_NETLISTS); do \
	  sed -E -e "s/^  (agc_ram_[a-z0-9]+) #\(\.DATA_W\(32'sh([0-9a-f]+)\), \.ADDR_W\(32'sh([0-9a-f]+)\)\)/  \1_\2_\3/" \
	    -e 's/^(  [A-Za-z_][A-Za-z0-9_]*) #\(.*\) (\S+ +\()$$/\1 \2/' \
	    $$netlist > $(STITCH_DIR)/$$(basename $$netlist); \
	done
	@ulimit -v $(SYN_MEM_KB); TIME_LIBS='$(SYN_LIBS)' TIME_TOP=agc_top TIME_SDC=$(SYN_SDC) \
	  TIME_OUT=$(STITCH_DIR) TIME_NETLISTS='$(addprefix $(STITCH_DIR)/,$(notdir $(STITCH_NETLISTS)))' \
	  $(TIME_CMD) > $(STITCH_DIR)/time.log 2>&1 || { tail -n 20 $(STITCH_DIR)/time.log; exit 1; }
	@cat $(STITCH_DIR)/summary_top.txt
include syn/pnr.mk
