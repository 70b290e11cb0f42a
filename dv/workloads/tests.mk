# Workload programs and commit traces

WORKLOAD_DIR     := dv/workloads
WORKLOAD_SRC     := dv/tests/cases/workloads
WORKLOAD_BUILD   := build/workloads
TRACE_DIR        := build/traces
WORKLOAD_CC      ?= riscv64-unknown-elf-gcc
WORKLOAD_QEMU    ?= qemu-riscv64
WORKLOAD_OBJDUMP ?= riscv64-unknown-elf-objdump

WORKLOADS := pointer_chase

WORKLOAD_CFLAGS := -march=rv64gc -mabi=lp64d -static -nostdlib -nostartfiles \
  -ffreestanding -Wall -Wextra -Werror
WORKLOAD_OPT    := -O2

WORKLOAD_ELFS := $(WORKLOADS:%=$(WORKLOAD_BUILD)/%.elf)
TRACES        := $(WORKLOADS:%=$(TRACE_DIR)/%.trace)

TEST_PREREQS += traces

.PHONY: traces workload-tools
.SECONDARY: $(WORKLOAD_ELFS)

# Build every program and convert its run
traces: $(TRACES)
	@echo "traces: $(words $(TRACES)) traces in $(TRACE_DIR)"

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
	$(PYTHON) $(WORKLOAD_DIR)/qemu_to_trace.py --qemu $(WORKLOAD_QEMU) $< $@
