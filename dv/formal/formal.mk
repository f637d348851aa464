# FORMAL
# Every .sby job under dv/formal runs from the repository root into build/formal/<job>.
# JOBS jobs run at once, and each writes its verdict line to build/formal/<job>.result.
FORMAL_JOBS := $(sort $(wildcard dv/formal/*.sby))
FORMAL_RESULTS := $(patsubst dv/formal/%.sby,build/formal/%.result,$(FORMAL_JOBS))

.PHONY: formal

formal:
	@mkdir -p build/formal
	@rm -f $(FORMAL_RESULTS)
	@printf '%s\n' $(FORMAL_JOBS) | xargs -P $(JOBS) -I {} sh -c '\
	  name=$$(basename {} .sby); \
	  start=$$(date +%s); \
	  if sby -f -d build/formal/$$name {} > build/formal/$$name.log 2>&1; then \
	    result=PASS; \
	  else \
	    result=FAIL; \
	  fi; \
	  echo "$$result  $$name  $$(( $$(date +%s) - start )) s  $$(grep -o "DONE.*" build/formal/$$name.log | tail -1)" \
	    > build/formal/$$name.result'
	@cat $(FORMAL_RESULTS)
	@passed=$$(cat $(FORMAL_RESULTS) | grep -c '^PASS'); \
	echo "$$passed passed, $$(( $(words $(FORMAL_JOBS)) - passed )) failed"; \
	test $$passed -gt 0 && test $$passed -eq $(words $(FORMAL_JOBS))
	@FAULT_JOBS=$(JOBS) python3 dv/formal/faults.py
