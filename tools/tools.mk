# Commands of the team's simulator, synthesis, router and equivalence tools.
# Everything outside this folder refers to them only through these variables.

SIM_VERSION_CMD   = poppy --version
SIM_TEMPLATE      = poppy sim -f {flist} --top {top} --seed {seed} {defines} {plusargs}

# Runners that keep one simulation on every core (test, mutants, measure) hold each to one
# thread, because the build threads of the default cost about a third more CPU time for
# the same wall time once the cores are full.
SIM_BATCH_TEMPLATE = $(SIM_TEMPLATE) --threads 1 --build-threads 1
SIM_RANDOM_INIT   = --two-state=random:{seed} --two-state-module agc_top
SIM_DEFINE        = -D {name}={value}

# The elaboration check also fails on a read that can pass the end of a vector.
ELAB_CMD          = sh tools/elab.sh $(BUILD_DIR)/elab.run.json --top agc_top --rules chip \
                    --no-latches $(foreach p,$(PARAMS),-G $(p))

SYNTH_VERSION_CMD = gatesyn --version
PNR_VERSION_CMD   = laypnr -version
EQ_VERSION_CMD    = eqcheck --version

# Synthesis of one top; the words after the script are name=value pairs.
SYNTH_CMD         = gatesyn tools/synth.tcl

# Layout runs the OpenROAD flow scripts with the router in place of openroad.
PNR_FLOW_VARS     = OPENROAD_EXE=$(shell command -v laypnr)

# Static timing of a stitched netlist by the router's timer; the environment names the inputs.
TIME_CMD          = laypnr -exit -no_init -no_splash -threads 4 tools/time_top.tcl

# Gate-level simulation: cell models are read as a library, and the netlist runs without
# delays, so the cells' timing paths and checks are off.
SIM_LIBRARY       = -v {file}
SIM_GATE_OPTIONS  = -nospecify

# Equivalence of a netlist against its RTL; the environment names the inputs
# (see equiv.sh), and only exit 0 is a pass.
EQ_CMD            = sh tools/equiv.sh
EQ_BUDGET_S       = 3600
# Memory of one check in GB. The checker of the proof stops when it runs out, and the
# process limit of make pnr-check (PNR_MEM_KB) must leave room for it.
export EQ_RSS_GB  ?= 7
