#!/usr/bin/env python3
# Flop array and memory sizes

import argparse
import json
import re
import sys

FLOP_TYPES = {
    "$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce",
    "$aldff", "$aldffe", "$dffsr", "$dffsre", "$aldff",
}
MEMORY_TYPES = {"$mem", "$mem_v2"}


def parameter(cell, name):
    value = cell["parameters"][name]
    return int(value, 2) if isinstance(value, str) else int(value)


def bit_names(module):
    # Prefer visible names, then flop names (_q), then internal ones over
    # ports, then short ones
    ports = set(module.get("ports", {}))
    names = {}
    for name, net in module["netnames"].items():
        is_flop = re.search(r"_q(\[\d+\])*$", name) is not None
        rank = (net.get("hide_name", 0), not is_flop, name in ports, len(name))
        for bit in net["bits"]:
            if isinstance(bit, int) and (bit not in names or rank < names[bit][0]):
                names[bit] = (rank, name)
    return {bit: name for bit, (rank, name) in names.items()}


def array_name(name):
    # Fold the elements of an unpacked array into the array
    return re.sub(r"(\[\d+\])+$", "", name.lstrip("\\"))


def module_arrays(module):
    names = bit_names(module)
    arrays = {}
    for cell_name, cell in module["cells"].items():
        if cell["type"] in FLOP_TYPES:
            for bit in cell["connections"]["Q"]:
                name = array_name(names.get(bit, cell_name))
                kind, bits = arrays.get(name, ("flops", 0))
                arrays[name] = (kind, bits + 1)
        elif cell["type"] in MEMORY_TYPES:
            name = array_name(cell["parameters"].get("MEMID", cell_name))
            bits = parameter(cell, "WIDTH") * parameter(cell, "SIZE")
            arrays[name] = ("memory", arrays.get(name, ("memory", 0))[1] + bits)
    return arrays


def walk(modules, module_name, path, rows):
    module = modules[module_name]
    for name, (kind, bits) in module_arrays(module).items():
        rows.append((path, name, kind, bits))
    for cell_name, cell in module["cells"].items():
        if cell["type"] in modules and not modules[cell["type"]]["attributes"].get("blackbox"):
            walk(modules, cell["type"], f"{path}/{cell_name.lstrip(chr(92))}", rows)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("json")
    parser.add_argument("top")
    parser.add_argument("--limit", type=int, default=4096)
    parser.add_argument("--show", type=int, default=1024)
    args = parser.parse_args()

    with open(args.json) as handle:
        modules = json.load(handle)["modules"]
    if args.top not in modules:
        sys.exit(f"flop_arrays.py: top {args.top} is not in {args.json}")

    rows = []
    walk(modules, args.top, args.top, rows)
    if not rows:
        sys.exit("flop_arrays.py: no registers found")
    rows.sort(key=lambda row: (-row[3], row[0], row[1]))

    over = [row for row in rows if row[3] > args.limit]
    print(f"{len(rows)} flop arrays and memories, largest {rows[0][3]} bits, limit {args.limit} bits")
    print(f"{'Bits':>6}  {'Kind':<7} {'Instance':<40} Array")
    for path, name, kind, bits in rows:
        if bits >= args.show or bits > args.limit:
            flag = "  OVER LIMIT" if bits > args.limit else ""
            print(f"{bits:>6}  {kind:<7} {path:<40} {name}{flag}")
    print(f"flop arrays over {args.limit} bits: {len(over)}")
    return 1 if over else 0


if __name__ == "__main__":
    sys.exit(main())
