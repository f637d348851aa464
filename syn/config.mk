export PLATFORM        = asap7
export DESIGN_NAME    ?= agc_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

# NETLIST AND CONSTRAINTS
# Layout starts from the netlist of make synth (or make synth-unit, by passing
# DESIGN_NAME and SYNTH_NETLIST_FILES), so the flow does not synthesize again.
export SYNTH_NETLIST_FILES ?= $(dir $(DESIGN_CONFIG))../build/syn/agc_top.small/agc_top.v
export VERILOG_FILES        = $(SYNTH_NETLIST_FILES)
export SDC_FILE             = $(dir $(DESIGN_CONFIG))constraints.sdc

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(PNR_BLOCK_WC_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(PNR_BLOCK_BC_LIBS)

# RAM MACROS
# Each macro has one Liberty file, which serves both corners.
include $(dir $(DESIGN_CONFIG))macros.mk
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef) $(PNR_BLOCK_LEFS)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
# The register files have every signal pin on one edge at the M4 pitch. With a halo of
# 2 um two facing macros left a 4 um channel and the router could not reach the pins.
export MACRO_PLACE_HALO = 10 10
export GDS_ALLOW_EMPTY  = fake.*

# SUB-UNIT BLOCKS
# Abstracts of sub-units laid out on their own, set by make pnr-unit for a unit that
# lists blocks. The WC and BC models hold each corner's own delays.
export ADDITIONAL_GDS = $(PNR_BLOCK_GDS)

# HOOKS
export POST_CTS_TCL          = $(dir $(DESIGN_CONFIG))pnr_hold.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))pnr_summary.tcl

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
