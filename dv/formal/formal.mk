# Formal proofs with SymbiYosys

SBY           ?= sby
FORMAL_DIR    ?= build/formal
FORMAL_LIMIT  ?= 900
FORMAL_WALL   ?= 3600
FORMAL_JOBS   ?= $(shell nproc)
FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard dv/formal/*.sby))))

# Start the proofs longest first, in the order of their measured times, so
# that none of them is left running alone at the end. A proof not listed
# follows in name order.
FORMAL_FIRST  := upd_drain_cover upd_wait vpv upd_rows_cover upd_once upd_drain vp_landing ftq bank_port
FORMAL_ORDER  := $(foreach proof,$(FORMAL_FIRST),$(filter $(proof),$(FORMAL_PROOFS))) $(filter-out $(FORMAL_FIRST),$(FORMAL_PROOFS))
FORMAL_RESULTS = $(FORMAL_PROOFS:%=$(FORMAL_DIR)/%.result)

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS)) $(addprefix formal-status-,$(FORMAL_PROOFS))

# Prove every property, FORMAL_JOBS proofs at a time, and count only a proof
# that ends in PASS
formal:
	@rm -f $(FORMAL_RESULTS)
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-status-,$(FORMAL_ORDER)) || true
	@passed=$$(cat $(FORMAL_RESULTS) 2>/dev/null | grep -c '^PASS$$'); \
	failed=$$(($(words $(FORMAL_PROOFS)) - passed)); \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Run one proof and print its status and time; the status also goes to
# FORMAL_DIR/<name>.result for the count
$(addprefix formal-status-,$(FORMAL_PROOFS)): formal-status-%:
	@echo "formal: proving $*"
	@mkdir -p $(FORMAL_DIR)
	@start=$$SECONDS; \
	$(MAKE) --no-print-directory -s formal-$* > /dev/null 2>&1; \
	status=$$(head -n 1 $(FORMAL_DIR)/$*/status 2>/dev/null | cut -d ' ' -f 1); \
	echo "$${status:-ERROR}" > $(FORMAL_DIR)/$*.result; \
	echo "$${status:-ERROR} $* ($$((SECONDS - start)) s, log in $(FORMAL_DIR)/$*/logfile.txt)"

# Run one proof, stopped after FORMAL_LIMIT seconds of processor time in any one process or
# FORMAL_WALL seconds on the clock, so that a loaded machine does not fail a proof by itself
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(FORMAL_DIR)/$*
	cd dv/formal && ulimit -t $(FORMAL_LIMIT) && \
	  timeout $(FORMAL_WALL) $(SBY) -f -d $(CURDIR)/$(FORMAL_DIR)/$* $*.sby || \
	  { code=$$?; if [ $$code -eq 124 ]; then mkdir -p $(CURDIR)/$(FORMAL_DIR)/$* && echo TIMEOUT > $(CURDIR)/$(FORMAL_DIR)/$*/status; fi; exit $$code; }
