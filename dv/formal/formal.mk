# Formal proofs with SymbiYosys

SBY           ?= sby
FORMAL_DIR    ?= build/formal
FORMAL_LIMIT  ?= 900
FORMAL_WALL   ?= 3600
FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard dv/formal/*.sby))))

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

# Prove every property and count only a proof that ends in PASS
formal:
	@passed=0; failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  echo "formal: proving $$proof"; \
	  start=$$SECONDS; \
	  $(MAKE) --no-print-directory -s formal-$$proof > /dev/null 2>&1; \
	  code=$$?; \
	  status=$$(head -n 1 $(FORMAL_DIR)/$$proof/status 2>/dev/null | cut -d ' ' -f 1); \
	  if [ $$code -eq 124 ]; then status=TIMEOUT; fi; \
	  if [ "$$status" = PASS ]; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	  fi; \
	  echo "$${status:-ERROR} $$proof ($$((SECONDS - start)) s, log in $(FORMAL_DIR)/$$proof/logfile.txt)"; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Run one proof, stopped after FORMAL_LIMIT seconds of processor time in any one process or
# FORMAL_WALL seconds on the clock, so that a loaded machine does not fail a proof by itself
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(FORMAL_DIR)/$*
	cd dv/formal && ulimit -t $(FORMAL_LIMIT) && \
	  timeout $(FORMAL_WALL) $(SBY) -f -d $(CURDIR)/$(FORMAL_DIR)/$* $*.sby
