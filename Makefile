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

.PHONY: all lint lint-verilator lint-slang elab test list-tests clean

all: lint elab test

# Lint the whole design
lint: lint-verilator lint-slang

lint-verilator:
	@echo "lint: verilator -Wall over $(FILELIST)"
	$(VERILATOR) --lint-only -Wall $(sort $(wildcard lint/*.vlt)) -F $(FILELIST) --top-module $(TOP)

lint-slang:
	@echo "lint: slang over $(FILELIST)"
	$(SLANG) -F $(FILELIST) --top $(TOP)

# Elaborate in Yosys and check the netlist
elab:
	@echo "elab: yosys read_slang over $(FILELIST)"
	@mkdir -p build/infra
	TMPDIR=/tmp $(YOSYS) -q -l build/infra/elab.log -s syn/elab.ys

# Run every registered test
test: $(TEST_PREREQS)
	$(PYTHON) dv/run_tests.py $(TEST_ARGS) $(TESTS)

list-tests:
	@printf '%s\n' $(TESTS)

clean:
	rm -rf build/infra
