# COVERAGE
COV_JOBS ?= $(JOBS)
COV_OPTIONS ?=

.PHONY: coverage coverage-build

coverage:
	python3 dv/coverage/run.py --build $(BUILD) --jobs $(COV_JOBS) $(COV_OPTIONS)

# The testbench and unit benches alone, so that CI can build them while make test runs.
coverage-build:
	python3 dv/coverage/run.py --build $(BUILD) --jobs $(COV_JOBS) --build-only
