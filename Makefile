# Aubergine-CHEST build and test entry points.
BUILD ?= small
SEED  ?= 1
JOBS  ?= $(shell nproc)

include tools/tools.mk

ifeq ($(BUILD),small)
  NUM_CHAINS  := 2
  NUM_STREAMS := 2
else ifeq ($(BUILD),large)
  NUM_CHAINS  := 4
  NUM_STREAMS := 4
else
  $(error BUILD must be small or large)
endif

RTL_LIST   := rtl/agc.f
BUILD_DIR  := build/$(BUILD)
PARAMS     := NUM_CHAINS=$(NUM_CHAINS) NUM_STREAMS=$(NUM_STREAMS)

.PHONY: all test measure lint elab mutants unit-% clean

all: lint test elab

# TESTS
test:
	python3 dv/run_tests.py --build $(BUILD) --seed $(SEED) --jobs $(JOBS) --one-cpu \
	  --sim-template '$(SIM_BATCH_TEMPLATE)' --sim-random-init '$(SIM_RANDOM_INIT)' \
	  --sim-define '$(SIM_DEFINE)'

MEASURE_SIM := --sim-template '$(SIM_BATCH_TEMPLATE)' --sim-random-init '$(SIM_RANDOM_INIT)' \
	  --sim-define '$(SIM_DEFINE)'

measure:
	status=0; \
	python3 dv/run_tests.py --build $(BUILD) --seed $(SEED) --jobs $(JOBS) --list dv/tests/measure.txt \
	  --timeout 3600 $(MEASURE_SIM) || status=1; \
	python3 dv/model/agc_measure.py --build $(BUILD) --what detect --frames 2000 --jobs $(JOBS) \
	  $(MEASURE_SIM) || status=1; \
	python3 dv/model/agc_measure.py --build $(BUILD) --what false $(MEASURE_SIM) || status=1; \
	python3 dv/model/agc_loss.py --build $(BUILD) $(MEASURE_SIM) || status=1; \
	python3 dv/model/agc_bound.py --build $(BUILD) --modulation qam64 --snrs 40 || status=1; \
	exit $$status

unit-%:
	python3 dv/run_tests.py --build $(BUILD) --seed $(SEED) --only $* --one-cpu \
	  --sim-template '$(SIM_BATCH_TEMPLATE)' --sim-random-init '$(SIM_RANDOM_INIT)' \
	  --sim-define '$(SIM_DEFINE)'

# MUTANTS (deliberate test bugs, each applied to a copy of the tree)
mutants:
	python3 dv/mutants/run.py --jobs $(JOBS) \
	  --sim-template '$(SIM_BATCH_TEMPLATE)' --sim-random-init '$(SIM_RANDOM_INIT)' \
	  --sim-define '$(SIM_DEFINE)'

# LINT
lint:
	verilator --lint-only -Wall -Irtl -f $(RTL_LIST) --top-module agc_top \
	  $(foreach p,$(PARAMS),-G$(p))
	slang --quiet -Irtl -f $(RTL_LIST) --top agc_top $(foreach p,$(PARAMS),-G $(p))

# ELABORATION CHECK
elab:
	$(ELAB_CMD) -I rtl -f $(RTL_LIST)

clean:
	rm -rf build
include syn/syn.mk
include dv/coverage/coverage.mk
include dv/formal/formal.mk
include dv/gate/gate.mk
