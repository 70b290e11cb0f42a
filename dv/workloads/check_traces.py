#!/usr/bin/env python3
"""Commit trace self-check."""

import argparse
import filecmp
import os
import re
import subprocess
import sys
import tempfile

from trace_stats import FormatError, WINDOW_BYTES, block_starts, is_narrow, read_trace, statistics

MIN_INSTRUCTIONS = 20_000
MAX_INSTRUCTIONS = 300_000
MICRO_BTB_ENTRIES = 64
MASK64 = (1 << 64) - 1

BRANCHES = {"beq", "bne", "blt", "bge", "bltu", "bgeu", "c.beqz", "c.bnez"}
LOADS = {
    "lb": (8, True), "lh": (16, True), "lw": (32, True), "ld": (64, True),
    "lbu": (8, False), "lhu": (16, False), "lwu": (32, False),
    "c.lw": (32, True), "c.ld": (64, True), "c.lwsp": (32, True), "c.ldsp": (64, True),
}
LINK_REGS = ("ra", "t0")
DISASSEMBLY = re.compile(r"\s*([0-9a-f]+):\s+([0-9a-f]+)\s+(\S+)\s*([^#<]*)")


class CheckError(Exception):
    pass


def disassemble(objdump, elf):
    """Map each code address to (size, mnemonic, operand list) from objdump."""
    result = subprocess.run([objdump, "-d", "-M", "no-aliases", elf], capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise CheckError(f"{objdump} failed: {result.stderr.strip()}")
    code = {}
    for line in result.stdout.splitlines():
        match = DISASSEMBLY.match(line)
        if match and re.fullmatch(r"\s*[0-9a-f]+:\t.*", line):
            address, encoding, mnemonic, operands = match.groups()
            if len(encoding) not in (4, 8):
                raise CheckError(f"unexpected encoding {encoding!r} at {address}")
            code[int(address, 16)] = (len(encoding) // 2, mnemonic, [op.strip() for op in operands.split(",") if op.strip()])
    if not code:
        raise CheckError(f"{objdump} listed no instruction in {elf}")
    return code


def expected_kind(mnemonic, operands):
    """Kind and load width of an instruction, decided from objdump's text."""
    if mnemonic in BRANCHES:
        return "B", None
    if mnemonic == "c.j":
        return "J", None
    if mnemonic == "jal":
        return ("C" if operands[0] in LINK_REGS else "J"), None
    if mnemonic == "c.jr":
        return ("R" if operands[0] in LINK_REGS else "I"), None
    if mnemonic == "c.jalr":
        return "K", None
    if mnemonic == "jalr":
        rd = operands[0]
        base = operands[1].split("(")[1].rstrip(")") if "(" in operands[1] else operands[1]
        if rd == "zero":
            return ("R" if base in LINK_REGS else "I"), None
        return "K", None
    if mnemonic in LOADS and operands[0] != "zero":
        return "N", LOADS[mnemonic]
    return "N", None


def check_records(records, code):
    """Format, flow, decode, load and call-stack rules. Return the deepest call stack."""
    static = {}
    stack = []
    deepest = 0
    for index, record in enumerate(records):
        where = f"record {index + 1} (pc {record.pc:x})"

        # Check the field rules
        if record.pc & 1:
            raise CheckError(f"{where}: odd pc")
        if record.kind in "JCRIK" and not record.taken:
            raise CheckError(f"{where}: {record.kind} must be taken")
        if record.kind == "N" and record.taken:
            raise CheckError(f"{where}: N cannot be taken")
        if record.taken and (record.target == 0 or record.target & 1):
            raise CheckError(f"{where}: taken with target {record.target:x}")
        if not record.taken and record.target:
            raise CheckError(f"{where}: not taken but target {record.target:x}")
        if not record.is_load and record.value:
            raise CheckError(f"{where}: value without a load")

        # Check the flow into the next record
        if index + 1 < len(records):
            following = record.target if record.taken else record.pc + record.size
            if records[index + 1].pc != following:
                raise CheckError(f"{where}: next pc {records[index + 1].pc:x}, expected {following:x}")

        # Compare with the independent disassembly
        listing = code.get(record.pc)
        if listing is None:
            raise CheckError(f"{where}: no instruction there in the disassembly")
        size, mnemonic, operands = listing
        kind, load = expected_kind(mnemonic, operands)
        if (size, kind, 1 if load else 0) != (record.size, record.kind, record.is_load):
            raise CheckError(f"{where}: trace says size {record.size} kind {record.kind} load {record.is_load}, "
                             f"disassembly says {mnemonic} {','.join(operands)}")

        # Check the value against the load width and signedness
        if load:
            width, signed = load
            if width < 64:
                low = record.value & ((1 << width) - 1)
                if signed and low >> (width - 1):
                    extended = (low - (1 << width)) & MASK64
                else:
                    extended = low
                if extended != record.value:
                    raise CheckError(f"{where}: {mnemonic} value {record.value:016x} is not {width}-bit extended")

        # Direct targets never change
        if record.kind in "JC" or (record.kind == "B" and record.taken):
            previous = static.setdefault(record.pc, record.target)
            if previous != record.target:
                raise CheckError(f"{where}: direct target {record.target:x} after {previous:x}")

        # Pair returns with calls
        if record.kind in "CK":
            stack.append(record.pc + record.size)
            deepest = max(deepest, len(stack))
        elif record.kind == "R":
            if not stack:
                raise CheckError(f"{where}: return with no call outstanding")
            link = stack.pop()
            if link != record.target:
                raise CheckError(f"{where}: return to {record.target:x}, call expects {link:x}")

    # End on the exit call
    last = records[-1]
    if code[last.pc][1] != "ecall":
        raise CheckError(f"last record at {last.pc:x} is {code[last.pc][1]}, not the exit ecall")
    return deepest


def longest_stride_run(records):
    """Longest run of equal value steps seen by one load PC."""
    state = {}
    best = 0
    for record in records:
        if not record.is_load:
            continue
        last, step, run = state.get(record.pc, (None, None, 0))
        if last is None:
            run = 0
        else:
            delta = (record.value - last) & MASK64
            run = run + 1 if delta == step else 1
            step = delta
        state[record.pc] = (record.value, step, run)
        best = max(best, run)
    return best


def crossings(records):
    """Set of (direction, sign) value crossings seen by any single load PC."""
    last = {}
    seen = set()
    for record in records:
        if not record.is_load:
            continue
        previous = last.get(record.pc)
        if previous is not None and is_narrow(previous) != is_narrow(record.value):
            direction = "to_wide" if is_narrow(previous) else "to_narrow"
            sign = "negative" if record.value >> 63 else "positive"
            seen.add((direction, sign))
        last[record.pc] = record.value
    return seen


def last_halfword_cfis(records):
    """(size, kind, taken) of CFIs and loads that start at offset 30 of a window."""
    seen = set()
    for record in records:
        if record.pc % WINDOW_BYTES == WINDOW_BYTES - 2 and (record.kind != "N" or record.is_load):
            seen.add((record.size, "L" if record.is_load else record.kind, record.taken))
    return seen


def one_block_loops(records):
    """Executions of taken branches whose target lies in their own window, earlier in it."""
    return sum(1 for record in records if record.kind == "B" and record.taken and record.target <= record.pc
               and record.target // WINDOW_BYTES == record.pc // WINDOW_BYTES)


def distinct_indirect_targets(records):
    targets = {}
    for record in records:
        if record.kind == "I":
            targets.setdefault(record.pc, set()).add(record.target)
    return max((len(value) for value in targets.values()), default=0)


def values_by_pc(records):
    values = {}
    for record in records:
        if record.is_load:
            values.setdefault(record.pc, []).append(record.value)
    return values


def require(condition, message):
    if not condition:
        raise CheckError(message)


def purpose_pointer_chase(records, stats, deepest):
    require(stats["loads"] * 5 >= stats["instructions"], "fewer than 20% loads")
    require(stats["wide"] >= 10_000, "fewer than 10,000 wide (pointer) load values")


def purpose_jump_table(records, stats, deepest):
    require(distinct_indirect_targets(records) >= 8, "no table jump reaches 8 targets")
    require(stats["indirect"] >= 1_000, "fewer than 1,000 indirect jumps")


def purpose_recursion(records, stats, deepest):
    require(deepest >= 42, f"call stack only {deepest} deep, 40 levels below main need 42")
    calls = {}
    for record in records:
        if record.kind == "C":
            calls[record.pc] = calls.get(record.pc, 0) + 1
    require(any(count >= 40 for count in calls.values()), "no call site runs 40 times")


def purpose_strided_sum(records, stats, deepest):
    require(longest_stride_run(records) >= 1_000, "no load keeps one stride for 1,000 instances")
    require(stats["narrow"] and stats["wide"], "needs both narrow and wide load values")


def purpose_hash_probe(records, stats, deepest):
    require(stats["loads"] * 10 >= stats["instructions"], "fewer than 10% loads")
    require(stats["branches"] * 10 >= stats["instructions"], "fewer than 10% conditional branches")


def purpose_counter_loop(records, stats, deepest):
    require(one_block_loops(records) >= 6_000, "fewer than 6,000 one-block loop iterations")
    require(longest_stride_run(records) >= 2_000, "no load keeps one stride for 2,000 instances")

    # Match values that the source fixes: the memory counter and the constant
    sequences = values_by_pc(records).values()
    require(list(range(2048)) * 4 in sequences, "no load sees the counter run 0 to 2047 four times")
    require([(-77) & MASK64] * 8192 in sequences, "no load sees the constant -77 8,192 times")


def purpose_narrow_wide(records, stats, deepest):
    wanted = {(direction, sign) for direction in ("to_wide", "to_narrow") for sign in ("positive", "negative")}
    missing = wanted - crossings(records)
    require(not missing, f"missing value crossings {sorted(missing)}")


def purpose_window_straddle(records, stats, deepest):
    wanted = {(4, "B", 0), (4, "B", 1), (4, "J", 1), (4, "C", 1), (4, "R", 1), (2, "B", 0), (2, "B", 1), (4, "L", 0)}
    missing = wanted - last_halfword_cfis(records)
    require(not missing, f"missing (size, kind, taken) at offset 30: {sorted(missing)}")
    straddling = [value for pc, values in values_by_pc(records).items() if pc % WINDOW_BYTES == WINDOW_BYTES - 2
                  for value in values]
    require(straddling and set(straddling) == {9}, "the load at offset 30 must always read 9")


def purpose_ubtb_loop(records, stats, deepest):
    require(stats["distinct"] <= MICRO_BTB_ENTRIES, f"{stats['distinct']} distinct blocks exceed {MICRO_BTB_ENTRIES}")


def purpose_many_functions(records, stats, deepest):
    require(stats["distinct"] > 4 * MICRO_BTB_ENTRIES, f"only {stats['distinct']} distinct blocks")
    require(stats["indirect"] >= 1_000, "fewer than 1,000 indirect calls")


PURPOSES = {name.removeprefix("purpose_"): value for name, value in globals().items() if name.startswith("purpose_")}


def check_program(name, elf, trace, objdump):
    records = read_trace(trace)
    code = disassemble(objdump, elf)
    deepest = check_records(records, code)
    stats = statistics(records)
    require(MIN_INSTRUCTIONS <= stats["instructions"] <= MAX_INSTRUCTIONS,
            f"{stats['instructions']} instructions, outside {MIN_INSTRUCTIONS} to {MAX_INSTRUCTIONS}")
    purpose = PURPOSES.get(name)
    require(purpose is not None, "no purpose check is defined for this program")
    purpose(records, stats, deepest)
    return stats, deepest


def check_repeatable(name, elf, trace, converter, qemu):
    """Convert one program again and require the same bytes."""
    with tempfile.TemporaryDirectory() as scratch:
        again = os.path.join(scratch, f"{name}.trace")
        result = subprocess.run([sys.executable, converter, "--qemu", qemu, elf, again],
                                capture_output=True, text=True, check=False)
        if result.returncode != 0:
            raise CheckError(f"second conversion failed: {result.stderr.strip()}")
        if not filecmp.cmp(trace, again, shallow=False):
            raise CheckError("a second conversion differs from the trace")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("programs", nargs="+")
    parser.add_argument("--elf-dir", default=os.path.join("build", "workloads"))
    parser.add_argument("--trace-dir", default=os.path.join("build", "traces"))
    parser.add_argument("--objdump", default="riscv64-unknown-elf-objdump")
    parser.add_argument("--qemu", default="qemu-riscv64")
    parser.add_argument("--repeat", default="ubtb_loop", help="program converted twice to check repeatability")
    args = parser.parse_args()

    converter = os.path.join(os.path.dirname(os.path.abspath(__file__)), "qemu_to_trace.py")
    failed = 0
    for name in args.programs:
        elf = os.path.join(args.elf_dir, f"{name}.elf")
        trace = os.path.join(args.trace_dir, f"{name}.trace")
        try:
            stats, deepest = check_program(name, elf, trace, args.objdump)
            if name == args.repeat:
                check_repeatable(name, elf, trace, converter, args.qemu)
        except (CheckError, FormatError, OSError) as error:
            failed += 1
            print(f"selfcheck: {name}: FAIL: {error}", flush=True)
            continue
        print(f"selfcheck: {name}: pass ({stats['instructions']} instructions, {stats['distinct']} distinct blocks, "
              f"call depth {deepest})", flush=True)
    if args.repeat not in args.programs:
        failed += 1
        print(f"selfcheck: repeatability program {args.repeat} is not in the list", flush=True)
    print(f"selfcheck: {len(args.programs) - failed} of {len(args.programs)} programs pass", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
