# Starboard-BPU build

SHELL := /bin/bash
.DEFAULT_GOAL := all
.DELETE_ON_ERROR:

TOP      := sbp_top
FILELIST := rtl/sbp.f

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
PYTHON    ?= python3

# Tests register themselves from their tests.mk fragments. A fragment appends
# its name to TESTS and defines test-<name>. A prerequisite that every test
# shares (trace generation, for example) goes in TEST_PREREQS, so it is built
# once before the runner starts the tests in parallel.
TESTS        :=
TEST_PREREQS :=
TEST_ARGS    ?=

include $(sort $(wildcard dv/*/tests.mk dv/unit/*/tests.mk))
include syn/synth.mk

.PHONY: all lint lint-verilator lint-slang elab test list-tests clean

all: lint elab test

# Lint the whole design, with and without assertions
LINT_DEFINES := "" +define+SBP_ASSERT_ON

lint: lint-verilator lint-slang

lint-verilator:
	@for defines in $(LINT_DEFINES); do \
	  echo "lint: verilator -Wall over $(FILELIST) $$defines"; \
	  $(VERILATOR) --lint-only -Wall $$defines $(sort $(wildcard lint/*.vlt)) \
	    -F $(FILELIST) --top-module $(TOP) || exit 1; \
	done

lint-slang:
	@for defines in $(LINT_DEFINES); do \
	  echo "lint: slang over $(FILELIST) $$defines"; \
	  $(SLANG) -Werror $$defines -F $(FILELIST) --top $(TOP) || exit 1; \
	done

# Elaborate in Yosys and check the netlist
elab:
	@echo "elab: yosys read_slang over $(FILELIST)"
	@mkdir -p build/infra
	TMPDIR=/tmp $(YOSYS) -q -l build/infra/elab.log -c syn/elab.tcl

# Check that the elaboration script finds each kind of fault
ELAB_CASES := latch:logic_loop loop:logic_loop undriven:driven_by_x multidriven:conflicting_drivers

TESTS += elab_selftest

.PHONY: test-elab_selftest
test-elab_selftest:
	@mkdir -p build/infra/elab_selftest
	@echo "elab_selftest: clean design"
	@SBP_FILELIST=syn/selftest/clean.f SBP_TOP=clean SBP_ELAB_DIR=build/infra/elab_selftest TMPDIR=/tmp \
	  $(YOSYS) -q -l build/infra/elab_selftest/clean.log -c syn/elab.tcl
	@for entry in $(ELAB_CASES); do \
	  name=$${entry%%:*}; finding=$${entry#*:}; finding=$${finding//_/ }; \
	  echo "elab_selftest: $$name must fail with '$$finding'"; \
	  if SBP_FILELIST=syn/selftest/$$name.f SBP_TOP=$$name SBP_ELAB_DIR=build/infra/elab_selftest TMPDIR=/tmp \
	     $(YOSYS) -q -l build/infra/elab_selftest/$$name.log -c syn/elab.tcl > /dev/null 2>&1; then \
	    echo "elab_selftest: $$name passed the checks"; exit 1; \
	  fi; \
	  grep -q "$$finding" build/infra/elab_selftest/$$name.log \
	    || { echo "elab_selftest: $$name failed without '$$finding'"; exit 1; }; \
	done
	@echo "elab_selftest: every fault was found"

# Run every registered test
test: $(TEST_PREREQS)
	$(PYTHON) dv/run_tests.py $(TEST_ARGS) $(TESTS)

list-tests:
	@printf '%s\n' $(TESTS)

clean:
	rm -rf build/infra
