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
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM MACROS
# One LEF and one Liberty file for each shape of agc_ram_1r1w and agc_ram_1rw.
export ADDITIONAL_LEFS ?=
export ADDITIONAL_LIBS ?=
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
