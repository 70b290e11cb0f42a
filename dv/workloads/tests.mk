# Workload programs and commit traces

WORKLOAD_DIR     := dv/workloads
WORKLOAD_SRC     := dv/tests/cases/workloads
WORKLOAD_BUILD   := build/workloads
TRACE_DIR        := build/traces
WORKLOAD_CC      ?= riscv64-unknown-elf-gcc
WORKLOAD_QEMU    ?= qemu-riscv64
WORKLOAD_OBJDUMP ?= riscv64-unknown-elf-objdump
WORKLOAD_JOBS    ?= 3

# Every program in the source folder is built and traced
WORKLOADS := $(sort $(basename $(notdir $(wildcard $(WORKLOAD_SRC)/*.c $(WORKLOAD_SRC)/*.S))))

WORKLOAD_OPT_hash_probe     := -Os
WORKLOAD_OPT_many_functions := -Os

WORKLOAD_CFLAGS := -march=rv64gc -mabi=lp64d -static -nostdlib -nostartfiles \
  -ffreestanding -Wall -Wextra -Werror
WORKLOAD_OPT    := -O2

WORKLOAD_ELFS := $(WORKLOADS:%=$(WORKLOAD_BUILD)/%.elf)
TRACES        := $(WORKLOADS:%=$(TRACE_DIR)/%.trace)

TESTS        += traces_purpose
TEST_PREREQS += traces

.PHONY: traces workload-traces workload-tools test-traces_purpose
.SECONDARY: $(WORKLOAD_ELFS)

# Build every program and convert its run, a few at a time
traces:
	@$(MAKE) --no-print-directory -j$(WORKLOAD_JOBS) workload-traces
	@echo "traces: $(words $(TRACES)) traces in $(TRACE_DIR)"

workload-traces: $(TRACES)

# Fail at once when a tool is missing
workload-tools:
	@for tool in $(WORKLOAD_CC) $(WORKLOAD_QEMU) $(WORKLOAD_OBJDUMP) $(PYTHON); do \
	  command -v $$tool >/dev/null || { echo "traces: $$tool is not on PATH" >&2; exit 1; }; \
	done

$(WORKLOAD_BUILD)/%.elf: $(WORKLOAD_SRC)/%.c $(WORKLOAD_DIR)/crt0.S $(WORKLOAD_DIR)/tests.mk | workload-tools
	@mkdir -p $(@D)
	@echo "traces: compiling $*"
	$(WORKLOAD_CC) $(WORKLOAD_CFLAGS) $(WORKLOAD_OPT) $(WORKLOAD_OPT_$*) -o $@ $(WORKLOAD_DIR)/crt0.S $< -lgcc

$(WORKLOAD_BUILD)/%.elf: $(WORKLOAD_SRC)/%.S $(WORKLOAD_DIR)/crt0.S $(WORKLOAD_DIR)/tests.mk | workload-tools
	@mkdir -p $(@D)
	@echo "traces: assembling $*"
	$(WORKLOAD_CC) $(WORKLOAD_CFLAGS) -o $@ $(WORKLOAD_DIR)/crt0.S $<

$(TRACE_DIR)/%.trace: $(WORKLOAD_BUILD)/%.elf $(WORKLOAD_DIR)/qemu_to_trace.py | workload-tools
	@mkdir -p $(@D)
	$(PYTHON) $(WORKLOAD_DIR)/qemu_to_trace.py --qemu $(WORKLOAD_QEMU) --objdump $(WORKLOAD_OBJDUMP) $< $@

# Check that every trace holds what the top-level tests use it for
test-traces_purpose: traces
	$(PYTHON) $(WORKLOAD_DIR)/check_traces.py $(TRACES)
