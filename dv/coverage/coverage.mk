# COVERAGE
COV_JOBS ?= 8

.PHONY: coverage

coverage:
	python3 dv/coverage/run.py --build $(BUILD) --jobs $(COV_JOBS)
