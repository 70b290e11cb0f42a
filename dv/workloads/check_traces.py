#!/usr/bin/env python3
"""Check that each workload trace holds what the top-level tests use it for."""

import sys
from collections import Counter, defaultdict
from pathlib import Path

WINDOW = 32
MICRO_BTB_ENTRIES = 64
MASK64 = (1 << 64) - 1


class Trace:
    def __init__(self, path):
        self.rows = []
        for line in Path(path).read_text().splitlines():
            pc, size, kind, taken, target, load, value = line.split()
            self.rows.append((int(pc, 16), int(size), kind, taken == "1", int(target, 16), load == "1",
                              int(value, 16)))
        self.kinds = Counter(row[2] for row in self.rows)
        self.values = defaultdict(list)
        for pc, _, _, _, _, load, value in self.rows:
            if load:
                self.values[pc].append(value)
        self.loads = sum(len(values) for values in self.values.values())
        self.wide = sum(not narrow(value) for values in self.values.values() for value in values)

    def blocks(self):
        """Distinct fetch block start PCs on the committed path."""
        starts, start = set(), None
        for pc, _, _, taken, _, _, _ in self.rows:
            if start is None or pc // WINDOW != start // WINDOW:
                start = pc
                starts.add(pc)
            if taken:
                start = None
        return len(starts)

    def call_depth(self):
        depth = deepest = 0
        for _, _, kind, _, _, _, _ in self.rows:
            depth += {"C": 1, "K": 1, "R": -1}.get(kind, 0)
            deepest = max(deepest, depth)
        return deepest

    def stride_run(self):
        """Longest run of equal steps seen by one load PC."""
        best = 0
        for values in self.values.values():
            run, step = 0, None
            for before, after in zip(values, values[1:]):
                delta = (after - before) & MASK64
                run, step = (run + 1 if delta == step else 1), delta
                best = max(best, run)
        return best

    def strided_walks(self, length):
        """Most runs of at least length equal non-zero steps over wide values, at any one load PC."""
        best = 0
        for values in self.values.values():
            walks, run, step = 0, 0, None
            for before, after in zip(values, values[1:]):
                delta = (after - before) & MASK64
                steady = delta == step and delta != 0 and not narrow(before) and not narrow(after)
                run, step = (run + 1 if steady else 1), delta
                walks += run == length
            best = max(best, walks)
        return best

    def short_cycles(self, instances):
        """Load PCs whose wide values repeat with a period of 2 or 3 over 2 to 4 values, for instances or more."""
        found = 0
        for values in self.values.values():
            if len(values) < instances or len(set(values)) not in range(2, 5) or any(map(narrow, values)):
                continue
            found += any(all(values[i] == values[i - period] for i in range(period, len(values)))
                         for period in (2, 3))
        return found

    def at_window_end(self):
        """(size, kind or L for a load, taken) of instructions at offset 30 of a window."""
        return {(size, "L" if load else kind, taken) for pc, size, kind, taken, _, load, _ in self.rows
                if pc % WINDOW == WINDOW - 2 and (kind != "N" or load)}


def narrow(value):
    return value < 0x8000 or value >= (1 << 64) - 0x8000


def crossings(trace):
    seen = set()
    for values in trace.values.values():
        for before, after in zip(values, values[1:]):
            if narrow(before) != narrow(after):
                seen.add(("to_wide" if narrow(before) else "to_narrow", "negative" if after >> 63 else "positive"))
    return seen


# Each program's purpose, as the tests and documents rely on it
PURPOSES = {
    "pointer_chase": [
        ("at least 20% loads", lambda t: t.loads * 5 >= len(t.rows)),
        ("at least 10,000 wide load values", lambda t: t.wide >= 10_000)],
    "bump_list": [
        ("a wide load keeping one stride for 300 instances, 40 times", lambda t: t.strided_walks(300) >= 40)],
    "hot_chain": [
        ("two wide loads cycling with a period of 2 or 3 for 2,000 instances",
         lambda t: t.short_cycles(2_000) >= 2)],
    "jump_table": [
        ("a table jump reaching 8 targets", lambda t: max(Counter(
            pc for pc, _ in {(row[0], row[4]) for row in t.rows if row[2] == "I"}).values(), default=0) >= 8),
        ("at least 1,000 indirect jumps", lambda t: t.kinds["I"] + t.kinds["K"] >= 1_000)],
    "recursion": [
        ("a call stack 42 deep", lambda t: t.call_depth() >= 42),
        ("a call site run 40 times", lambda t: max(Counter(
            pc for pc, _, kind, _, _, _, _ in t.rows if kind == "C").values()) >= 40)],
    "strided_sum": [
        ("a load keeping one stride for 1,000 instances", lambda t: t.stride_run() >= 1_000),
        ("narrow and wide load values", lambda t: 0 < t.wide < t.loads)],
    "hash_probe": [
        ("at least 10% loads", lambda t: t.loads * 10 >= len(t.rows)),
        ("at least 10% conditional branches", lambda t: t.kinds["B"] * 10 >= len(t.rows))],
    "counter_loop": [
        ("6,000 taken branches back into their own block", lambda t: sum(
            1 for pc, _, kind, taken, target, _, _ in t.rows
            if kind == "B" and taken and target <= pc and target // WINDOW == pc // WINDOW) >= 6_000),
        ("a load keeping one stride for 2,000 instances", lambda t: t.stride_run() >= 2_000),
        ("the counter 0 to 2047 four times", lambda t: list(range(2048)) * 4 in t.values.values()),
        ("the constant -77 8,192 times", lambda t: [(-77) & MASK64] * 8192 in t.values.values())],
    "narrow_wide": [
        ("all four narrow and wide crossings", lambda t: len(crossings(t)) == 4)],
    "window_straddle": [
        ("every listed CFI and a load at offset 30", lambda t: t.at_window_end() >= {
            (4, "B", 0), (4, "B", 1), (4, "J", 1), (4, "C", 1), (4, "R", 1), (2, "B", 0), (2, "B", 1),
            (4, "L", 0)}),
        ("the load at offset 30 reading 9", lambda t: {value for pc, values in t.values.items()
                                                       if pc % WINDOW == WINDOW - 2 for value in values} == {9})],
    "ubtb_loop": [
        ("at most 64 distinct blocks", lambda t: t.blocks() <= MICRO_BTB_ENTRIES)],
    "many_functions": [
        ("more than 256 distinct blocks", lambda t: t.blocks() > 4 * MICRO_BTB_ENTRIES),
        ("at least 1,000 indirect transfers", lambda t: t.kinds["I"] + t.kinds["K"] >= 1_000)],
}


def main():
    failed = 0
    for path in sys.argv[1:]:
        name = Path(path).stem
        trace = Trace(path)
        checks = [("20,000 to 300,000 instructions", lambda t: 20_000 <= len(t.rows) <= 300_000)]
        checks += PURPOSES.get(name, [])
        print(f"workloads: {name}: {len(trace.rows)} instructions, {trace.blocks()} distinct blocks, "
              f"{trace.loads} loads of which {trace.wide} wide")
        if name not in PURPOSES:
            print(f"workloads: {name}: no purpose is listed, only its length is checked")
        for text, check in checks:
            ok = check(trace)
            failed += not ok
            print(f"workloads: {name}: {'pass' if ok else 'FAIL'}: {text}", flush=True)
    print(f"workloads: {'FAILED' if failed or len(sys.argv) < 2 else 'PASSED'}, {failed} checks failed")
    return 1 if failed or len(sys.argv) < 2 else 0


if __name__ == "__main__":
    sys.exit(main())
