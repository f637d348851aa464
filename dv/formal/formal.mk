# FORMAL
# Every .sby job under dv/formal runs from the repository root into build/formal/<job>.
FORMAL_JOBS := $(sort $(wildcard dv/formal/*.sby))

.PHONY: formal

formal:
	@mkdir -p build/formal
	@passed=0; failed=0; \
	for job in $(FORMAL_JOBS); do \
	  name=$$(basename $$job .sby); \
	  start=$$(date +%s); \
	  if sby -f -d build/formal/$$name $$job > build/formal/$$name.log 2>&1; then \
	    passed=$$((passed + 1)); result=PASS; \
	  else \
	    failed=$$((failed + 1)); result=FAIL; \
	  fi; \
	  echo "$$result  $$name  $$(( $$(date +%s) - start )) s  $$(grep -o 'DONE.*' build/formal/$$name.log | tail -1)"; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
	@python3 dv/formal/faults.py
