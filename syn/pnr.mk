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
             agc_fw_buffer:NUM_CHAINS=4,BUF_BLOCKS=8 agc_timing_regress:NUM_CHAINS=4 \
             agc_cfo_sco_est:NUM_CHAINS=4 agc_frame_seq:NUM_CHAINS=4,NUM_STREAMS=4 \
             agc_eq_output:NUM_STREAMS=4 agc_regs:NUM_CHAINS=4,NUM_STREAMS=4 \
             agc_fw_control:NUM_CHAINS=4,BUF_BLOCKS=8,FEED_ROUNDS=2,START_GAP=255 \
             agc_fw_delay_rot:NUM_STREAMS=4

# The back end's control at the start gap that agc_fft_weights gives it in the small build.
PNR_UNITS += agc_fw_control:START_GAP=0

# The decision update of the tracker, past 40,000 cells, which one run of the flow takes
# whole, and the rounding stage of the tracker bins' engine.
PNR_UNITS += agc_fw_track_update agc_fft_round:IN_DW=23,OUT_W=19

# Units that only the large build has: the copy alignment of the channel estimator and
# the 4x4 weight cell with its three stages.
PNR_UNITS += agc_chan_est_align agc_fw_quad_output agc_fw_quad_gram agc_fw_quad_schur

# A unit with blocks comes after them.
PNR_UNITS += agc_fw_track_edge agc_fft512:SCALE_LOG2=2 agc_ifft512 agc_cir_fft agc_fw_cir \
             agc_fw_weights agc_front_end agc_fw_quad_cell agc_fft512:OUT_W=19,SCALE_LOG2=2 agc_eq_track

# Settings of the flow for one unit. The die of agc_frame_seq is set by its 2,633 port
# bits, which do not fit the perimeter at the default utilization.
PNR_VARS_agc_frame_seq = CORE_UTILIZATION=15

# The copy alignment of the large build has 19,412 port bits, for which every second
# track of its die's perimeter (13,048 places) is too few, so its pins take every track.
PNR_VARS_agc_chan_est_align = 'PLACE_PINS_ARGS=-min_distance 1 -min_distance_in_tracks'

# Hold met after CTS on placement estimates fell to -0.5 ps at WC after routing, on
# an input captured straight into a flop, so repair keeps 10 ps in hand.
PNR_VARS_agc_chan_est = HOLD_SLACK_MARGIN=10

# The detailed router reserves address space for a grid of the whole die. Under a 6 GB
# process limit that reservation failed for dies of 532 um and more, under 8 GB for
# 447 um, and under 12 GB for 688 um, although the whole run of each unit then peaked
# at 1.5 GB resident or less. The units below therefore raise the limit, and units made
# of large blocks fill more of their core, which shrinks the die. At 75 % the weight
# engine left too few tracks between a cell and the die edge for the cell's bus, so it
# fills 60 %, and the band-edge unit, of a factor and two weight cells, does the same.
# The weight cell, eight of which make up the weight engine, is packed at 55 %. The CIR
# engine stays at the default, because at 55 % the buses between its stages overflowed
# global routing. The two engines of the tracker bins, 318 um square each, did not fit a
# square core at 75 %, so that core is half as high as it is wide.
PNR_VARS_agc_fw_weight_cell  = CORE_UTILIZATION=55
PNR_VARS_agc_fw_cir          = CORE_UTILIZATION=75 $(PNR_NO_IR_DROP)
PNR_VARS_agc_fw_weights      = CORE_UTILIZATION=60
PNR_VARS_agc_fw_track_edge   = CORE_UTILIZATION=60
PNR_VARS_agc_eq_track        = CORE_UTILIZATION=75 CORE_ASPECT_RATIO=0.5 $(PNR_NO_IR_DROP)
PNR_MEM_KB_agc_fw_cir        = 20000000
PNR_MEM_KB_agc_fw_weights    = 12000000
PNR_MEM_KB_agc_fw_track_edge = 12000000
PNR_MEM_KB_agc_eq_track      = 20000000

# Large flat logic: the router of the copy alignment (267,000 cells) stopped under 8 GB
# at 5.2 GB resident, and the 4x4 weight cell has 283,518 cells of its own around its
# blocks, on a die of 646 um, past the 447 um that stopped under 8 GB.
PNR_MEM_KB_agc_chan_est_align = 16000000
PNR_MEM_KB_agc_fw_quad_cell   = 20000000

# The front end is laid out with its four large sub-units as blocks, ten instances in the
# small build that take 286,000 um^2, and its other four sub-units flat among them. Its
# own signals cross a block on M7 alone, which runs vertically, so every horizontal run
# between blocks takes a channel. With all eight sub-units as blocks (15 instances) at
# 75 % utilization, global routing overflowed by 4.3 million tracks, and at 50 % by
# 38,000: the small sub-units bring 590 to 3,000 pins each on blocks of 60 to 116 um. At
# 50 % with the four large blocks the overflow left in global routing was 5 tracks. The
# die of 775 um runs under a limit of 32 GB, as the router's grid grows with the die,
# and the run peaked at 3.4 GB resident.
PNR_VARS_agc_front_end      = CORE_UTILIZATION=50
PNR_MEM_KB_agc_front_end    = 32000000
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

# The engine of the equalizer's tracker bins differs from that of agc_fft_weights in its
# output width alone, which only its rounding stage takes. A block list named after an
# entry (its folder name with dots and dashes turned into underscores) serves that entry
# alone, in place of the list named after the module.
PNR_BLOCKS_agc_fft512_OUT_W_19_SCALE_LOG2_2 = $(filter-out agc_fft_round:%,$(PNR_BLOCKS_agc_fft512)) \
                                              agc_fft_round:IN_DW=23,OUT_W=19

# The tracker bins have their two engines as blocks, which hold blocks of their own.
PNR_BLOCKS_agc_eq_track = agc_fft512:OUT_W=19,SCALE_LOG2=2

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

# The 4x4 weight cell has its Gram, Schur and output stages as blocks.
PNR_BLOCKS_agc_fw_quad_cell = agc_fw_quad_gram agc_fw_quad_schur agc_fw_quad_output

# The large sub-units of each chain of the front end: the search and slot correlators,
# the detector and the derotator with its resampler.
PNR_BLOCKS_agc_front_end = agc_golay_corr:MAX_LOG2=6 agc_golay_corr:MAX_LOG2=8 agc_detector agc_derot_resamp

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
PNR_SELF_VARS     = $(if $(filter $(PNR_UNIT_ENTRY),$(PNR_BLOCK_ENTRIES)),$(if $(PNR_UNIT_BLOCKS),,MAX_ROUTING_LAYER=M6)) \
                    $(if $(PNR_UNIT_BLOCKS),PDN_TCL=$(CURDIR)/syn/pnr_pdn_blocks.tcl \
                      POST_PDN_TCL=$(CURDIR)/syn/pnr_pdn_check.tcl)

PNR_UNIT_BLOCKS   = $(or $(PNR_BLOCKS_$(PNR_BLOCK_NAME)),$(PNR_BLOCKS_$(UNIT)))
PNR_BLOCK_MODULES = $(sort $(foreach entry,$(PNR_UNIT_BLOCKS),$(call pnr_module,$(entry))))
PNR_BLOCK_FILES   = $(foreach entry,$(PNR_UNIT_BLOCKS), \
                      $(CURDIR)/$(PNR_ROOT)/$(call pnr_tag,$(entry))/results/asap7/$(call pnr_module,$(entry))/base/$(call pnr_name,$(entry)))
PNR_BLOCK_VARS    = $(if $(PNR_UNIT_BLOCKS), \
                      'PNR_BLOCK_LEFS=$(addsuffix .lef,$(PNR_BLOCK_FILES))' \
                      'PNR_BLOCK_WC_LIBS=$(addsuffix _WC.lib,$(PNR_BLOCK_FILES))' \
                      'PNR_BLOCK_BC_LIBS=$(addsuffix _BC.lib,$(PNR_BLOCK_FILES))' \
                      'PNR_BLOCK_GDS=$(addsuffix .gds,$(PNR_BLOCK_FILES))')

.PHONY: pnr pnr-unit pnr-check pnr-report pnr-abstract

# ALL UNITS
# Each entry of PNR_UNITS is a rule of its own, whose prerequisites are the entries of its
# blocks, so a unit is laid out after its blocks and a block's abstract is written once,
# right after its own layout. PNR_JOBS layouts run at a time, each on PNR_CORES cores. A
# unit that fails does not stop the others, and the report of every listed unit decides.
PNR_JOBS ?= $(shell n=$$(( $$(nproc) / 4 )); [ $$n -ge 1 ] && echo $$n || echo 1)
PNR_TAGS  = $(foreach entry,$(PNR_UNITS),$(call pnr_tag,$(entry)))

# The entries are started last first, so that the units with blocks, whose chains take
# longest, begin with their blocks, and the small units fill in at the end.
pnr_reverse = $(if $(1),$(call pnr_reverse,$(wordlist 2,$(words $(1)),$(1))) $(firstword $(1)))

pnr:
	@$(MAKE) --no-print-directory -j $(PNR_JOBS) $(addprefix pnr-entry/,$(call pnr_reverse,$(PNR_TAGS))); \
	$(MAKE) --no-print-directory pnr-report

# One rule per entry: $(1) tag, $(2) module, $(3) parameters separated by spaces. Once
# the entry is done, the databases of the steps before the final one are removed, so the
# whole list ends at about 36 GB. make pnr-unit alone keeps them.
define pnr_entry_rule
pnr-entry/$(1): $$(foreach block,$$(or $$(PNR_BLOCKS_$$(subst .,_,$$(subst -,_,$(1)))),$$(PNR_BLOCKS_$(2))),pnr-entry/$$(call pnr_tag,$$(block)))
	@mkdir -p $$(PNR_ROOT); echo "$$$$(date +%T) laying out $(1)"
	@$$(MAKE) -j 1 --no-print-directory pnr-unit UNIT=$(2) $(if $(3),PARAMS='$(3)') > $$(PNR_ROOT)/$(1).log 2>&1; \
	  echo "$$$$(date +%T) $(1) finished, exit $$$$?"
	@$(if $(filter $(1),$(foreach entry,$(PNR_BLOCK_ENTRIES),$(call pnr_tag,$(entry)))), \
	  test ! -f $$(PNR_ROOT)/$(1)/results/asap7/$(2)/base/6_final.odb || \
	  $$(MAKE) -j 1 --no-print-directory pnr-abstract UNIT=$(2) $(if $(3),PARAMS='$(3)') >> $$(PNR_ROOT)/$(1).log 2>&1 || true)
	@rm -f $$(PNR_ROOT)/$(1)/results/asap7/$(2)/base/[1-5]_*.odb $$(PNR_ROOT)/$(1)/results/asap7/$(2)/base/6_1_*
endef
$(foreach entry,$(PNR_UNITS),$(eval $(call pnr_entry_rule,$(call pnr_tag,$(entry)),$(call pnr_module,$(entry)),$(call pnr_params,$(entry)))))
.PHONY: $(addprefix pnr-entry/,$(PNR_TAGS))

# ONE UNIT
# Synthesis with the macros, the flow from that netlist, then the equivalence check of
# the routed netlist against the RTL. The flow skips its own synthesis.
pnr-unit:
	@test -n "$(UNIT)" || { echo "usage: make pnr-unit UNIT=<module> [PARAMS='NAME=VALUE ...']"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }
	@$(foreach entry,$(PNR_UNIT_BLOCKS), \
	  test -f $(PNR_ROOT)/$(call pnr_tag,$(entry))/results/asap7/$(call pnr_module,$(entry))/base/$(call pnr_name,$(entry)).gds || \
	    $(MAKE) --no-print-directory pnr-abstract UNIT=$(call pnr_module,$(entry)) PARAMS='$(call pnr_params,$(entry))' || exit 1;)
	@mkdir -p $(PNR_DIR)/syn
	@{ git rev-parse --short HEAD; git diff --quiet HEAD -- rtl syn tools || echo "changed"; } > $(PNR_DIR)/tree.txt
	@echo "synthesizing $(UNIT) for layout into $(PNR_DIR)/syn"
	@ulimit -v $(PNR_UNIT_MEM_KB); $(SYNTH_CMD) top=$(UNIT) out=$(PNR_DIR)/syn sdc=$(SYN_SDC) threads=$(SYN_THREADS) \
	  'libs=$(PNR_SYN_LIBS)' 'dont_use=$(SYN_DONT_USE)' 'blackboxes=$(PNR_BLOCK_MODULES)' \
	  'params=$(UNIT_PARAMS)' 'files=rtl/$(UNIT).v' 'libdir=rtl' 'keep=' log=$(PNR_DIR)/syn/synth.log incdir=rtl \
	  > $(PNR_DIR)/syn/synth.log 2>&1 || { tail -n 20 $(PNR_DIR)/syn/synth.log; exit 1; }
	@$(if $(PNR_UNIT_BLOCKS),python3 syn/pnr_blocks.py $(PNR_DIR)/syn/$(UNIT).v $(PNR_UNIT_BLOCKS))
	@rm -f $(PNR_DIR)/blocks.txt
	@$(if $(PNR_UNIT_BLOCKS),printf '%s\n' $(PNR_UNIT_BLOCKS) > $(PNR_DIR)/blocks.txt)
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
# One line per unit of PNR_UNITS; a unit without a folder, a missing report or figure, or a
# unit that is not closed fails it. PNR_REPORT_UNITS=all prints every folder under build/pnr.
PNR_REPORT_UNITS ?= $(PNR_TAGS)
pnr-report:
	@python3 syn/pnr_report.py $(if $(filter all,$(PNR_REPORT_UNITS)),$(sort $(wildcard $(PNR_ROOT)/*/)),$(addprefix $(PNR_ROOT)/,$(PNR_REPORT_UNITS)))
