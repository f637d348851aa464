# GATE-LEVEL SIMULATION
# Each unit's netlist replaces its RTL in the otherwise RTL top, one unit per run, after a
# run of the RTL alone and before a run with every listed netlist at once. A name in
# GATE_UNITS is a folder under build/syn, which holds the unit and its parameters as make
# synth-unit names it.
GATE_CASE        ?= clean_qpsk
GATE_TOP_UNITS   := agc_regs agc_front_end agc_chan_est agc_denoise agc_fft_weights agc_eq_demap
GATE_UNITS_small := $(GATE_TOP_UNITS)
GATE_UNITS_large := $(addsuffix .NUM_CHAINS-4.NUM_STREAMS-4,$(GATE_TOP_UNITS))
GATE_UNITS       ?= $(GATE_UNITS_$(BUILD))
GATE_OUT         := $(BUILD_DIR)/gate
# --together-only runs the RTL and the run of every netlist at once, without the single runs
GATE_OPTIONS     ?=

# Zero-delay models of the RVT cells that synthesis maps to
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS    = $(addprefix $(GATE_CELL_DIR)/, \
                  asap7sc7p5t_SIMPLE_RVT_TT_201020.v \
                  asap7sc7p5t_INVBUF_RVT_TT_201020.v \
                  asap7sc7p5t_AO_RVT_TT_201020.v \
                  asap7sc7p5t_OA_RVT_TT_201020.v \
                  asap7sc7p5t_SEQ_RVT_TT_220101.v \
                  empty.v)

gate_module   = $(firstword $(subst ., ,$(1)))
GATE_NETLISTS = $(foreach unit,$(GATE_UNITS),$(SYN_ROOT)/$(unit)/$(call gate_module,$(unit)).v)

.PHONY: gate gate-top

gate: $(GATE_NETLISTS)
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }
	python3 dv/gate/run.py --build $(BUILD) --case $(GATE_CASE) --out $(GATE_OUT) \
	  --units $(GATE_UNITS) --together $(GATE_OPTIONS) --cells $(GATE_CELLS) \
	  --sim-template='$(SIM_TEMPLATE)' --sim-define='$(SIM_DEFINE)' \
	  --sim-library='$(SIM_LIBRARY)' --sim-gate='$(SIM_GATE_OPTIONS)'

# WHOLE TOP
# The netlist of make synth replaces agc_top, and the RAM wrappers, black boxes there, run
# as their RTL models. The whole top needs up to 14 GB to synthesize, so a missing or
# stale netlist stops the run instead of starting make synth.
GATE_TOP_TAG     = agc_top.$(BUILD)
GATE_TOP_NETLIST = $(SYN_ROOT)/$(GATE_TOP_TAG)/agc_top.v

gate-top:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }
	@test -f $(GATE_TOP_NETLIST) || { echo "missing $(GATE_TOP_NETLIST), run make synth BUILD=$(BUILD)"; exit 1; }
	@stale="$$(find $(GATE_RTL_DEPS) -newer $(GATE_TOP_NETLIST) | head -n 1)"; \
	  test -z "$$stale" || { echo "$(GATE_TOP_NETLIST) is older than $$stale"; exit 1; }
	python3 dv/gate/run.py --build $(BUILD) --case $(GATE_CASE) --out $(GATE_OUT) \
	  --units $(GATE_TOP_TAG) --known-units $(GATE_TOP_UNITS) --cells $(GATE_CELLS) \
	  --sim-template='$(SIM_TEMPLATE)' --sim-define='$(SIM_DEFINE)' \
	  --sim-library='$(SIM_LIBRARY)' --sim-gate='$(SIM_GATE_OPTIONS)'

# NETLISTS
# A missing or stale netlist is synthesized with the parameters of its folder name. The
# back end needs more than 8 GB flat, so it is built with its engines kept, as in the
# whole-top run. The inverse engines of the equalizer are kept so that the FFT checker
# binds on their ports. The large build's weights come from the four-stream cells.
GATE_WEIGHT_CELL_small    = agc_fw_weight_cell
GATE_WEIGHT_CELL_large    = agc_fw_quad_cell
GATE_KEEP_agc_fft_weights = agc_fft512 agc_cir_fft $(GATE_WEIGHT_CELL_$(BUILD))
GATE_KEEP_agc_eq_demap    = agc_ifft512 agc_fft512

gate_tag        = $(patsubst %/,%,$(dir $(1)))
gate_params     = $(subst -,=,$(wordlist 2,99,$(subst ., ,$(1))))
gate_kept       = $(foreach netlist,$(1),$(if $(GATE_KEEP_$(basename $(notdir $(netlist)))),$(netlist)))
GATE_KEPT_FILES = $(call gate_kept,$(GATE_NETLISTS))
GATE_FLAT_FILES = $(filter-out $(GATE_KEPT_FILES),$(GATE_NETLISTS))
GATE_RTL_DEPS   = $(wildcard rtl/*.v rtl/*.vh) $(SYN_SDC)

$(GATE_FLAT_FILES): $(SYN_ROOT)/%.v: $(GATE_RTL_DEPS)
	$(MAKE) synth-unit UNIT=$(notdir $*) \
	  $(if $(call gate_params,$(call gate_tag,$*)),PARAMS='$(call gate_params,$(call gate_tag,$*))')

$(GATE_KEPT_FILES): $(SYN_ROOT)/%.v: $(GATE_RTL_DEPS)
	$(call syn_run,$(notdir $*),$(SYN_ROOT)/$(call gate_tag,$*),$(call gate_params,$(call gate_tag,$*)),rtl/$(notdir $*).v $(SYN_BOX_FILES),rtl,$(GATE_KEEP_$(notdir $*)))
