# LAYOUT SETTINGS
include syn/macros.mk

PNR_ROOT    := build/pnr
PNR_CORES   ?= 3
# Every step of a layout stays under this many kB of address space, as on the shared
# machine, unless the unit sets its own limit (PNR_MEM_KB_<unit>).
PNR_MEM_KB  ?= 8000000
PNR_CONFIG   = $(CURDIR)/syn/config.mk
PNR_DIR      = $(PNR_ROOT)/$(UNIT_TAG)
PNR_RESULTS  = $(PNR_DIR)/results/asap7/$(UNIT)/base

# The RAM wrappers are built in layout synthesis, so their macros enter as Liberty cells.
PNR_MACRO_LIBS = $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(RAM_MACROS)))
PNR_SYN_LIBS   = $(SYN_LIBS) $(PNR_MACRO_LIBS)

# Fast-corner cells for the equivalence check are not needed: the check reads functions only.
PNR_EQ_LIBS    = $(PNR_SYN_LIBS)

# UNITS
# Each entry is a module, with its parameters after a colon and joined by commas. The
# first list runs smallest first. Units past about 40,000 cells are laid out through their
# sub-units, and some also whole (see doc/implementation.rst).
PNR_UNITS ?= agc_denoise_index agc_denoise_gain agc_chan_est_recip agc_fft_lanes agc_fft_round \
             agc_fft_w8 agc_eq_golay agc_fw_beta_inv agc_fw_buffer agc_fft_sdf agc_eq_cordic \
             agc_eq_cordic:VECTORING=0 agc_fifo:DATA_W=384,DEPTH_LOG2=8 agc_eq_noise agc_cordic \
             agc_eq_packer agc_frame_seq agc_eq_llr_lane agc_input_cond agc_eq_record agc_eq_output \
             agc_denoise_cir agc_nco agc_resamp_buffer agc_eq_gi_track agc_golay_stage \
             agc_resamp_prefilter agc_timing_regress agc_fw_control agc_fft_twiddle agc_regs \
             agc_resamp_farrow agc_chan_est_acc agc_cfo_sco_est agc_fw_delay_rot agc_detector \
             agc_golay_corr:MAX_LOG2=6 agc_chan_est_stats agc_denoise agc_fw_weight_cell \
             agc_derot_resamp agc_golay_corr:MAX_LOG2=8 agc_fw_apply \
             agc_chan_est agc_fw_track_start agc_regs_fold agc_fw_track_factor

# Stages of the three FFT engines at the parameters that each engine gives them, in the
# order of agc_fft512, agc_ifft512 and agc_cir_fft.
PNR_UNITS += agc_fft_sdf:ROT_BIT=7 agc_fft_sdf:STRIDE_LOG2=4,IN_DW=17,OUT_DW=18 \
             agc_fft_w8:DW=18,A_BIT=6 agc_fft_sdf:STRIDE_LOG2=3,IN_DW=18,OUT_DW=19 \
             agc_fft_twiddle:DW=19 agc_fft_sdf:STRIDE_LOG2=2,IN_DW=19,OUT_DW=20,ROT_BIT=4 \
             agc_fft_sdf:STRIDE_LOG2=1,IN_DW=20,OUT_DW=21 agc_fft_w8:DW=21,A_BIT=3 \
             agc_fft_sdf:STRIDE_LOG2=0,IN_DW=21,OUT_DW=22 agc_fft_twiddle:DW=22,FINE=1 \
             agc_fft_lanes:IN_DW=22,OUT_DW=23,ROT_BIT=1 agc_fft_lanes:SPAN_LOG2=1,IN_DW=23,OUT_DW=23,HALVE=1 \
             agc_fft_w8:DW=23 agc_fft_lanes:SPAN_LOG2=0,IN_DW=23,OUT_DW=23,HALVE=1 agc_fft_round:IN_DW=23
PNR_UNITS += agc_fft_sdf:IN_DW=22,OUT_DW=22,HALVE=1 \
             agc_fft_sdf:STRIDE_LOG2=4,IN_DW=22,OUT_DW=22,HALVE=1,ROT_BIT=7,CONJ=1 \
             agc_fft_w8:DW=22,A_BIT=6,CONJ=1 agc_fft_sdf:STRIDE_LOG2=3,IN_DW=22,OUT_DW=22,HALVE=1 \
             agc_fft_twiddle:DW=22,CONJ=1 agc_fft_sdf:STRIDE_LOG2=2,IN_DW=22,OUT_DW=22,HALVE=1 \
             agc_fft_sdf:STRIDE_LOG2=1,IN_DW=22,OUT_DW=22,HALVE=1,ROT_BIT=4,CONJ=1 \
             agc_fft_w8:DW=22,A_BIT=3,CONJ=1 agc_fft_sdf:STRIDE_LOG2=0,IN_DW=22,OUT_DW=22,HALVE=1 \
             agc_fft_twiddle:DW=22,FINE=1,CONJ=1 agc_fft_lanes:IN_DW=22,OUT_DW=22,HALVE=1 \
             agc_fft_lanes:SPAN_LOG2=1,IN_DW=22,OUT_DW=22,HALVE=1,ROT_BIT=1,CONJ=1 agc_fft_w8:DW=22,CONJ=1 \
             agc_fft_lanes:SPAN_LOG2=0,IN_DW=22,OUT_DW=22,HALVE=1 agc_fft_round:IN_DW=22,OUT_W=16
PNR_UNITS += agc_fft_sdf:STRIDE_LOG2=2,IN_DW=23,OUT_DW=24,ROT_BIT=4 agc_fft_twiddle:DW=23 \
             agc_fft_sdf:STRIDE_LOG2=1,IN_DW=24,OUT_DW=25 agc_fft_w8:DW=25,A_BIT=3 \
             agc_fft_sdf:STRIDE_LOG2=0,IN_DW=25,OUT_DW=26 agc_fft_twiddle:DW=26,FINE=1 \
             agc_fft_lanes:IN_DW=26,OUT_DW=26,ROT_BIT=1 agc_fft_lanes:SPAN_LOG2=1,IN_DW=26,OUT_DW=26 \
             agc_fft_w8:DW=26 agc_fft_lanes:SPAN_LOG2=0,IN_DW=26,OUT_DW=26 agc_fft_round:IN_DW=26

# Units of the large build whose parameters differ from the small build's.
PNR_UNITS += agc_fw_track_start:NUM_CHAINS=4 agc_eq_packer:NUM_STREAMS=4 agc_eq_record:NUM_STREAMS=4 \
             agc_fw_buffer:NUM_CHAINS=4,BUF_BLOCKS=8 agc_timing_regress:NUM_CHAINS=4

# A unit with blocks comes after them.
PNR_UNITS += agc_fw_track_edge agc_fft512:SCALE_LOG2=2 agc_ifft512 agc_cir_fft agc_fw_cir \
             agc_fw_weights agc_front_end

# Settings of the flow for one unit. The die of agc_frame_seq is set by its 2,633 port
# bits, which do not fit the perimeter at the default utilization.
PNR_VARS_agc_frame_seq = CORE_UTILIZATION=15

# Hold met after CTS on placement estimates fell to -0.5 ps at WC after routing, on
# an input captured straight into a flop, so repair keeps 10 ps in hand.
PNR_VARS_agc_chan_est = HOLD_SLACK_MARGIN=10

# The detailed router reserves address space for a grid of the whole die. Under a 6 GB
# process limit that reservation failed for dies of 532 um and more, and under 12 GB for
# 688 um, although the whole run of either unit below then peaked at 1.3 GB resident.
# These units therefore raise the limit. The utilizations come from the runs under the
# lower limits, which shrank the dies: the units made of large blocks fill more of their
# core, and the weight cell, eight of which make up the weight engine, is packed more
# tightly. At 75 % the weight engine left too few tracks between a cell and the die edge
# for the cell's bus, so it fills 60 %. The CIR engine stays at the default, because at
# 55 % the buses between its stages overflowed global routing.
PNR_VARS_agc_fw_weight_cell = CORE_UTILIZATION=55
PNR_VARS_agc_fw_cir         = CORE_UTILIZATION=75 $(PNR_NO_IR_DROP)
PNR_VARS_agc_fw_weights     = CORE_UTILIZATION=60
PNR_MEM_KB_agc_fw_cir       = 20000000
PNR_MEM_KB_agc_fw_weights   = 12000000

# The front end's blocks take 315,000 um^2, like the CIR unit's engines.
PNR_VARS_agc_front_end      = CORE_UTILIZATION=75
PNR_MEM_KB_agc_front_end    = 20000000
PNR_UNIT_MEM_KB             = $(or $(PNR_MEM_KB_$(UNIT)),$(PNR_MEM_KB))

# The final report's IR drop analysis stops on a layer without resistance, and the
# platform gives none for M8, which carries the supply stripes over blocks that hold
# blocks. Such a unit skips the analysis.
PNR_NO_IR_DROP = PWR_NETS_VOLTAGES= GND_NETS_VOLTAGES=

# SUB-UNITS AS BLOCKS
# A unit can take sub-units from their own layouts as blocks. Synthesis and the
# equivalence check keep them as black boxes, and the flow reads the abstract of each
# (LEF, one Liberty model per corner and the GDS), which make pnr-abstract writes into
# the sub-unit's folder once it is laid out. A block entry is written as in PNR_UNITS
# and comes earlier in that list. The flow's netlist reader takes no parameters on an
# instance, so syn/pnr_blocks.py matches the parameters of every block instance to an
# entry and gives the instance that block's own name. The name of a block at other
# than its default parameters is its folder name with dots and dashes turned into
# underscores, so that each parameter set is a macro of its own.
PNR_BLOCKS_agc_fw_track_edge = agc_fw_track_factor agc_fw_weight_cell

# The stages of the forward engine at the parameters of agc_fft_weights (SCALE_LOG2=2).
PNR_BLOCKS_agc_fft512 = agc_fft_sdf:ROT_BIT=7 agc_fft_sdf:STRIDE_LOG2=4,IN_DW=17,OUT_DW=18 \
                        agc_fft_w8:DW=18,A_BIT=6 agc_fft_sdf:STRIDE_LOG2=3,IN_DW=18,OUT_DW=19 \
                        agc_fft_twiddle:DW=19 agc_fft_sdf:STRIDE_LOG2=2,IN_DW=19,OUT_DW=20,ROT_BIT=4 \
                        agc_fft_sdf:STRIDE_LOG2=1,IN_DW=20,OUT_DW=21 agc_fft_w8:DW=21,A_BIT=3 \
                        agc_fft_sdf:STRIDE_LOG2=0,IN_DW=21,OUT_DW=22 agc_fft_twiddle:DW=22,FINE=1 \
                        agc_fft_lanes:IN_DW=22,OUT_DW=23,ROT_BIT=1 \
                        agc_fft_lanes:SPAN_LOG2=1,IN_DW=23,OUT_DW=23,HALVE=1 agc_fft_w8:DW=23 \
                        agc_fft_lanes:SPAN_LOG2=0,IN_DW=23,OUT_DW=23,HALVE=1 agc_fft_round:IN_DW=23

# The stages of the inverse engine at its default parameters, as agc_eq_demap gives them.
PNR_BLOCKS_agc_ifft512 = agc_fft_sdf:IN_DW=22,OUT_DW=22,HALVE=1 \
                         agc_fft_sdf:STRIDE_LOG2=4,IN_DW=22,OUT_DW=22,HALVE=1,ROT_BIT=7,CONJ=1 \
                         agc_fft_w8:DW=22,A_BIT=6,CONJ=1 agc_fft_sdf:STRIDE_LOG2=3,IN_DW=22,OUT_DW=22,HALVE=1 \
                         agc_fft_twiddle:DW=22,CONJ=1 agc_fft_sdf:STRIDE_LOG2=2,IN_DW=22,OUT_DW=22,HALVE=1 \
                         agc_fft_sdf:STRIDE_LOG2=1,IN_DW=22,OUT_DW=22,HALVE=1,ROT_BIT=4,CONJ=1 \
                         agc_fft_w8:DW=22,A_BIT=3,CONJ=1 agc_fft_sdf:STRIDE_LOG2=0,IN_DW=22,OUT_DW=22,HALVE=1 \
                         agc_fft_twiddle:DW=22,FINE=1,CONJ=1 agc_fft_lanes:IN_DW=22,OUT_DW=22,HALVE=1 \
                         agc_fft_lanes:SPAN_LOG2=1,IN_DW=22,OUT_DW=22,HALVE=1,ROT_BIT=1,CONJ=1 \
                         agc_fft_w8:DW=22,CONJ=1 agc_fft_lanes:SPAN_LOG2=0,IN_DW=22,OUT_DW=22,HALVE=1 \
                         agc_fft_round:IN_DW=22,OUT_W=16

# The CIR engine has its 11 stages as blocks around its own input logic, and is itself a
# block of agc_fw_cir, one per CIR. The weight engine of the small build has one weight
# cell per lane.
PNR_BLOCKS_agc_cir_fft = agc_fft_twiddle:DW=23 agc_fft_sdf:STRIDE_LOG2=2,IN_DW=23,OUT_DW=24,ROT_BIT=4 \
                         agc_fft_sdf:STRIDE_LOG2=1,IN_DW=24,OUT_DW=25 agc_fft_w8:DW=25,A_BIT=3 \
                         agc_fft_sdf:STRIDE_LOG2=0,IN_DW=25,OUT_DW=26 agc_fft_twiddle:DW=26,FINE=1 \
                         agc_fft_lanes:IN_DW=26,OUT_DW=26,ROT_BIT=1 agc_fft_lanes:SPAN_LOG2=1,IN_DW=26,OUT_DW=26 \
                         agc_fft_w8:DW=26 agc_fft_lanes:SPAN_LOG2=0,IN_DW=26,OUT_DW=26 agc_fft_round:IN_DW=26
PNR_BLOCKS_agc_fw_cir     = agc_cir_fft
PNR_BLOCKS_agc_fw_weights = agc_fw_weight_cell

# Every sub-unit of the front end, of each chain and shared.
PNR_BLOCKS_agc_front_end = agc_input_cond agc_golay_corr:MAX_LOG2=6 agc_golay_corr:MAX_LOG2=8 agc_detector \
                           agc_derot_resamp agc_cfo_sco_est agc_timing_regress agc_frame_seq

pnr_comma := ,
pnr_module = $(firstword $(subst :, ,$(1)))
pnr_params = $(subst $(pnr_comma), ,$(word 2,$(subst :, ,$(1))))
pnr_tag    = $(call pnr_module,$(1))$(if $(call pnr_params,$(1)),.$(subst $(pnr_comma),.,$(subst =,-,$(word 2,$(subst :, ,$(1))))))
pnr_name   = $(subst .,_,$(subst -,_,$(call pnr_tag,$(1))))

# A block is routed up to M6, with its supply pins on M6, so that the unit around it can
# cross it on M7 and reach those pins from there. The unit's grid adds the M7 stripes. A
# block that holds blocks is routed up to M7 and its pins are on M7, so the unit around
# it routes its signals around it and reaches its pins with M8 stripes.
PNR_BLOCK_ENTRIES = $(sort $(foreach list,$(filter PNR_BLOCKS_%,$(.VARIABLES)),$($(list))))
PNR_UNIT_ENTRY    = $(UNIT)$(if $(strip $(UNIT_PARAMS)),:$(subst $(syn_space),$(pnr_comma),$(strip $(UNIT_PARAMS))))
PNR_BLOCK_NAME    = $(call pnr_name,$(PNR_UNIT_ENTRY))
PNR_SELF_VARS     = $(if $(filter $(PNR_UNIT_ENTRY),$(PNR_BLOCK_ENTRIES)),$(if $(PNR_BLOCKS_$(UNIT)),,MAX_ROUTING_LAYER=M6)) \
                    $(if $(PNR_BLOCKS_$(UNIT)),PDN_TCL=$(CURDIR)/syn/pnr_pdn_blocks.tcl \
                      POST_PDN_TCL=$(CURDIR)/syn/pnr_pdn_check.tcl)

PNR_BLOCK_MODULES = $(sort $(foreach entry,$(PNR_BLOCKS_$(UNIT)),$(call pnr_module,$(entry))))
PNR_BLOCK_FILES   = $(foreach entry,$(PNR_BLOCKS_$(UNIT)), \
                      $(CURDIR)/$(PNR_ROOT)/$(call pnr_tag,$(entry))/results/asap7/$(call pnr_module,$(entry))/base/$(call pnr_name,$(entry)))
PNR_BLOCK_VARS    = $(if $(PNR_BLOCKS_$(UNIT)), \
                      'PNR_BLOCK_LEFS=$(addsuffix .lef,$(PNR_BLOCK_FILES))' \
                      'PNR_BLOCK_WC_LIBS=$(addsuffix _WC.lib,$(PNR_BLOCK_FILES))' \
                      'PNR_BLOCK_BC_LIBS=$(addsuffix _BC.lib,$(PNR_BLOCK_FILES))' \
                      'PNR_BLOCK_GDS=$(addsuffix .gds,$(PNR_BLOCK_FILES))')

.PHONY: pnr pnr-unit pnr-check pnr-report pnr-abstract

# ALL UNITS
# One layout at a time, so the machine is not overloaded. A unit that fails does not stop
# the others, and make fails at the end.
pnr:
	@status=0; \
	for entry in $(PNR_UNITS); do \
	  unit=$${entry%%:*}; params=$$(echo "$${entry#$$unit}" | sed -e 's/^://' -e 's/,/ /g'); \
	  if [ -n "$$params" ]; then \
	    $(MAKE) --no-print-directory pnr-unit UNIT=$$unit PARAMS="$$params" || status=1; \
	  else \
	    $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || status=1; \
	  fi; \
	done; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	exit $$status

# ONE UNIT
# Synthesis with the macros, the flow from that netlist, then the equivalence check of
# the routed netlist against the RTL. The flow skips its own synthesis.
pnr-unit:
	@test -n "$(UNIT)" || { echo "usage: make pnr-unit UNIT=<module> [PARAMS='NAME=VALUE ...']"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }
	@$(foreach entry,$(PNR_BLOCKS_$(UNIT)), \
	  test -f $(PNR_ROOT)/$(call pnr_tag,$(entry))/results/asap7/$(call pnr_module,$(entry))/base/$(call pnr_name,$(entry)).gds || \
	    $(MAKE) --no-print-directory pnr-abstract UNIT=$(call pnr_module,$(entry)) PARAMS='$(call pnr_params,$(entry))' || exit 1;)
	@mkdir -p $(PNR_DIR)/syn
	@{ git rev-parse --short HEAD; git diff --quiet HEAD -- rtl syn tools || echo "changed"; } > $(PNR_DIR)/tree.txt
	@echo "synthesizing $(UNIT) for layout into $(PNR_DIR)/syn"
	@ulimit -v $(PNR_UNIT_MEM_KB); $(SYNTH_CMD) top=$(UNIT) out=$(PNR_DIR)/syn sdc=$(SYN_SDC) threads=$(SYN_THREADS) \
	  'libs=$(PNR_SYN_LIBS)' 'dont_use=$(SYN_DONT_USE)' 'blackboxes=$(PNR_BLOCK_MODULES)' \
	  'params=$(UNIT_PARAMS)' 'files=rtl/$(UNIT).v' 'libdir=rtl' 'keep=' log=$(PNR_DIR)/syn/synth.log incdir=rtl \
	  > $(PNR_DIR)/syn/synth.log 2>&1 || { tail -n 20 $(PNR_DIR)/syn/synth.log; exit 1; }
	@$(if $(PNR_BLOCKS_$(UNIT)),python3 syn/pnr_blocks.py $(PNR_DIR)/syn/$(UNIT).v $(PNR_BLOCKS_$(UNIT)))
	@rm -f $(PNR_DIR)/blocks.txt
	@$(if $(PNR_BLOCKS_$(UNIT)),printf '%s\n' $(PNR_BLOCKS_$(UNIT)) > $(PNR_DIR)/blocks.txt)
	@cat $(PNR_DIR)/syn/summary.txt
	@echo "laying out $(UNIT) in $(PNR_DIR)"
	@rm -rf $(PNR_DIR)/logs $(PNR_DIR)/objects $(PNR_DIR)/reports $(PNR_DIR)/results
	@ulimit -v $(PNR_UNIT_MEM_KB); $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
	  WORK_HOME=$(CURDIR)/$(PNR_DIR) DESIGN_NAME=$(UNIT) \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_DIR)/syn/$(UNIT).v NUM_CORES=$(PNR_CORES) \
	  $(PNR_FLOW_VARS) $(PNR_SELF_VARS) $(PNR_VARS_$(UNIT)) $(PNR_BLOCK_VARS) > $(PNR_DIR)/flow.log 2>&1; \
	  echo "exit $$?" > $(PNR_DIR)/flow.txt
	@tail -n 3 $(PNR_DIR)/flow.log
	@$(MAKE) --no-print-directory pnr-check UNIT=$(UNIT) $(if $(UNIT_PARAMS),PARAMS='$(UNIT_PARAMS)')

# EQUIVALENCE AND FIGURES
# Runs again on the layout that pnr-unit left.
pnr-check:
	@test -n "$(UNIT)" || { echo "usage: make pnr-check UNIT=<module> [PARAMS='NAME=VALUE ...']"; exit 1; }
	@echo "checking the routed netlist of $(UNIT) against the RTL"
	@if [ -f $(PNR_RESULTS)/6_final.v ]; then \
	  ulimit -v $(PNR_UNIT_MEM_KB); EQ_TOP=$(UNIT) EQ_PARAMS='$(UNIT_PARAMS)' EQ_FILES='rtl/$(UNIT).v' \
	  EQ_BLACKBOXES='$(PNR_BLOCK_MODULES)' \
	  EQ_LIBS='$(PNR_EQ_LIBS)' EQ_NETLIST=$(PNR_RESULTS)/6_final.v EQ_STAGES=$(PNR_DIR)/syn/stages \
	  EQ_OUT=$(CURDIR)/$(PNR_DIR)/equivalence EQ_BUDGET_S=$(EQ_BUDGET_S) $(EQ_CMD); \
	  echo "exit $$?" > $(PNR_DIR)/equivalence.txt; \
	else \
	  echo "no routed netlist" > $(PNR_DIR)/equivalence.txt; \
	fi
	@python3 syn/pnr_report.py $(PNR_DIR)

# ABSTRACT
# LEF, one Liberty timing model per corner and the GDS of a finished layout, under the
# block's name, for a unit that uses it as a block. The models are written with the
# clock propagated and the parasitics of the routed design.
pnr-abstract:
	@test -n "$(UNIT)" || { echo "usage: make pnr-abstract UNIT=<module> [PARAMS='NAME=VALUE ...']"; exit 1; }
	@test -f $(PNR_RESULTS)/6_final.odb || { echo "no finished layout of $(UNIT) in $(PNR_DIR)"; exit 1; }
	@ulimit -v $(PNR_UNIT_MEM_KB); $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
	  WORK_HOME=$(CURDIR)/$(PNR_DIR) DESIGN_NAME=$(UNIT) \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_DIR)/syn/$(UNIT).v NUM_CORES=$(PNR_CORES) \
	  $(PNR_FLOW_VARS) $(PNR_SELF_VARS) $(PNR_VARS_$(UNIT)) $(PNR_BLOCK_VARS) do-generate_abstract > $(PNR_DIR)/abstract.log 2>&1 \
	  || { tail -n 20 $(PNR_DIR)/abstract.log; exit 1; }
	@python3 syn/pnr_abstract.py $(PNR_RESULTS) $(UNIT) $(PNR_BLOCK_NAME)
	@ls $(addprefix $(PNR_RESULTS)/$(PNR_BLOCK_NAME),.lef _WC.lib _BC.lib .gds)

# REPORT
# One line per unit laid out under build/pnr; a missing report or figure fails it.
pnr-report:
	@python3 syn/pnr_report.py $(sort $(wildcard $(PNR_ROOT)/*/))
