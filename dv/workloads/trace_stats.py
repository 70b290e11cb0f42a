#!/usr/bin/env python3
"""Commit trace statistics."""

import argparse
import glob
import os
import re
import sys
from collections import namedtuple

Record = namedtuple("Record", "pc size kind taken target is_load value")

KINDS = "NBJCRIK"
WINDOW_BYTES = 32


class FormatError(Exception):
    pass


LINE = re.compile(r"([0-9a-f]+) ([24]) ([NBJCRIK]) ([01]) ([0-9a-f]+) ([01]) ([0-9a-f]{16})\n")


def parse_line(text, line_number):
    match = LINE.fullmatch(text)
    if match is None:
        raise FormatError(f"line {line_number}: malformed record {text.rstrip()!r}")
    pc, size, kind, taken, target, is_load, value = match.groups()
    return Record(int(pc, 16), int(size), kind, int(taken), int(target, 16), int(is_load), int(value, 16))


def read_trace(path):
    records = []
    with open(path) as handle:
        for line_number, text in enumerate(handle, 1):
            records.append(parse_line(text, line_number))
    if not records:
        raise FormatError(f"{path}: empty trace")
    return records


def is_narrow(value):
    """True when a 64-bit register value sign-extends from 16 bits."""
    return value < 0x8000 or value >= (1 << 64) - 0x8000


def block_starts(records):
    """Start PC of each fetch block on the committed path, in order."""
    starts = []
    start = None
    for record in records:
        if start is None or record.pc // WINDOW_BYTES != start // WINDOW_BYTES:
            start = record.pc
            starts.append(start)
        if record.taken:
            start = None
    return starts


def statistics(records):
    counts = {kind: 0 for kind in KINDS}
    taken_branches = 0
    loads = 0
    narrow = 0
    for record in records:
        counts[record.kind] += 1
        if record.kind == "B" and record.taken:
            taken_branches += 1
        if record.is_load:
            loads += 1
            narrow += is_narrow(record.value)
    starts = block_starts(records)
    return {
        "instructions": len(records),
        "branches": counts["B"],
        "taken": taken_branches,
        "jumps": counts["J"],
        "calls": counts["C"] + counts["K"],
        "returns": counts["R"],
        "indirect": counts["I"] + counts["K"],
        "loads": loads,
        "narrow": narrow,
        "wide": loads - narrow,
        "blocks": len(starts),
        "distinct": len(set(starts)),
    }


COLUMNS = (
    ("instructions", "instr"),
    ("branches", "cond"),
    ("taken", "taken"),
    ("jumps", "jump"),
    ("calls", "call"),
    ("returns", "ret"),
    ("indirect", "indir"),
    ("loads", "loads"),
    ("narrow", "narrow"),
    ("wide", "wide"),
    ("blocks", "blocks"),
    ("distinct", "distinct"),
)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("traces", nargs="*", help="trace files (default: build/traces/*.trace)")
    args = parser.parse_args()
    paths = args.traces or sorted(glob.glob(os.path.join("build", "traces", "*.trace")))
    if not paths:
        print("trace_stats: no trace given or found", file=sys.stderr)
        return 1

    # Print one row per program
    width = max(len(os.path.basename(path)) for path in paths) - len(".trace")
    print(f"{'program':<{width}} " + " ".join(f"{title:>8}" for _, title in COLUMNS))
    for path in paths:
        try:
            stats = statistics(read_trace(path))
        except (FormatError, OSError) as error:
            print(f"trace_stats: {path}: {error}", file=sys.stderr)
            return 1
        name = os.path.basename(path).removesuffix(".trace")
        print(f"{name:<{width}} " + " ".join(f"{stats[key]:>8}" for key, _ in COLUMNS))
    print("Indirect counts jumps and calls (I and K). Blocks are fetch blocks on the committed path, "
          "distinct counts their start PCs.")
    return 0


if __name__ == "__main__":
    sys.exit(main())
