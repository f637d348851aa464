# COVERAGE
COV_JOBS ?= $(JOBS)

.PHONY: coverage

coverage:
	python3 dv/coverage/run.py --build $(BUILD) --jobs $(COV_JOBS)
