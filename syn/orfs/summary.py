#!/usr/bin/env python3
# Synthesis and timing summary

import argparse
import glob
import os
import re
import sys


def one_file(work, pattern):
    matches = glob.glob(os.path.join(work, pattern))
    if len(matches) != 1:
        raise SystemExit(f"summary.py: expected one {pattern} under {work}, found {len(matches)}")
    return matches[0]


def read_stat(path):
    # Take cells and area of every module, and the design total
    modules = {}
    name = None
    total = None
    text = open(path).read()
    for line in text.splitlines():
        header = re.match(r"^=== (.+) ===$", line.strip())
        if header:
            name = header.group(1)
            continue
        cells = re.match(r"^\s*(\d+)\s+(\S+)\s+cells$", line)
        if cells and name:
            modules.setdefault(name, {})["cells"] = int(cells.group(1))
        area = re.match(r"^\s*Chip area for (module|top module) '\\?(.+)': ([\d.]+)", line)
        if area:
            if area.group(1) == "top module":
                total = float(area.group(3))
            else:
                modules.setdefault(area.group(2), {})["area"] = float(area.group(3))
        sequential = re.match(r"^\s*of which used for sequential elements: ([\d.]+)", line)
        if sequential and name:
            modules.setdefault(name, {})["sequential"] = float(sequential.group(1))
    if total is None and len(modules) == 1:
        total = next(iter(modules.values())).get("area")
    return modules, total


def read_timing(path):
    summary = {}
    classes = []
    current = None
    lines = open(path).read().splitlines()
    for line in lines:
        for key in ("setup worst slack", "setup total negative slack", "hold worst slack"):
            if line.startswith(key + " "):
                summary[key] = float(line.split()[-2])
        for key in ("setup failing endpoints", "hold failing endpoints", "registers", "macros"):
            if line.startswith(key + " "):
                summary[key] = int(line.split()[-1])

        # Follow the worst path of each class
        if line.startswith("class "):
            name, rest = line[len("class "):].split(":", 1)
            current = {"name": name, "note": rest.strip(), "cells": 0, "units": []}
            classes.append(current)
            continue
        if current is None:
            continue
        if line.startswith("Startpoint:"):
            current["start"] = line.split()[1]
        elif line.startswith("Endpoint:"):
            current["end"] = line.split()[1]
        elif "No paths found" in line:
            current["slack"] = None
        elif re.search(r"slack \((MET|VIOLATED)\)", line):
            current["slack"] = float(line.split()[0])
            current = current if "slack" not in current else None
        elif re.match(r"^\s+\d+\s+-?[\d.]+\s+-?[\d.]+ [v^] \S+ \(\w+\)$", line) \
                and not line.endswith("(in)"):
            # Count the driving cells, from the launching register on
            current["cells"] += 1
            pin = line.split()[-2]
            unit = pin.split("/")[0]
            if pin.count("/") >= 2 and unit not in current["units"]:
                current["units"].append(unit)
    return summary, classes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work")
    parser.add_argument("top")
    parser.add_argument("--stage", default="2_1_floorplan")
    parser.add_argument("--timing-only", action="store_true",
                        help="report this stage's timing without judging it")
    args = parser.parse_args()
    work, top, stage = args.work, args.top, args.stage
    failures = []

    modules, total = read_stat(one_file(work, f"reports/asap7/{top}/base/synth_stat.txt"))
    summary, classes = read_timing(one_file(work, f"reports/asap7/{top}/base/sbp_timing_{stage}.rpt"))
    arrays_path = os.path.join(work, "flop_arrays.txt")
    arrays = open(arrays_path).read() if os.path.exists(arrays_path) else ""

    with open(os.path.join(work, f"summary_{stage}.txt"), "w") as out:
        def say(text):
            print(f"synth: {top}: {stage}: {text}")
            out.write(text + "\n")

        # Report cells and area per module
        if total is None or not modules:
            failures.append("no cell report")
        elif not args.timing_only:
            say(f"total area {total:.1f} um2")
            say(f"{'module':<44} {'cells':>8} {'area um2':>10} {'seq um2':>9}")
            for name, figures in sorted(modules.items()):
                say(f"{name:<44} {figures.get('cells', 0):>8} {figures.get('area', 0.0):>10.1f} "
                    f"{figures.get('sequential', 0.0):>9.1f}")

            # Roll the modules up into the units below the top
            units = {}
            for name, figures in modules.items():
                if "$" not in name:
                    continue
                path = name.split("$", 1)[1].split(".")
                unit = path[1] if len(path) > 1 else path[0]
                rollup = units.setdefault(unit, {"cells": 0, "macros": 0, "area": 0.0,
                                                 "sequential": 0.0})
                is_macro = name.startswith(("sbp_sram_sp$", "sbp_rf_1r1w$"))
                rollup["macros"] += 1 if is_macro else 0
                rollup["cells"] += figures.get("cells", 0) - (1 if is_macro else 0)
                rollup["area"] += figures.get("area", 0.0)
                rollup["sequential"] += figures.get("sequential", 0.0)
            if units:
                say(f"{'unit':<12} {'cells':>8} {'macros':>6} {'area um2':>10} {'seq um2':>9}")
                for unit, rollup in sorted(units.items()):
                    say(f"{unit:<12} {rollup['cells']:>8} {rollup['macros']:>6} "
                        f"{rollup['area']:>10.1f} {rollup['sequential']:>9.1f}")

        # Check the flop arrays
        over = re.search(r"flop arrays over (\d+) bits: (\d+)", arrays)
        if not over:
            failures.append("no flop array report")
        else:
            say(arrays.splitlines()[0])
            for line in arrays.splitlines():
                if "OVER LIMIT" in line:
                    say("over limit: " + " ".join(line.split()[:4]))
            if int(over.group(2)):
                failures.append(f"{over.group(2)} flop arrays over {over.group(1)} bits")

        # Check setup at the slow corner
        needed = ("setup worst slack", "setup total negative slack", "setup failing endpoints")
        if any(key not in summary for key in needed):
            failures.append("no timing summary")
        else:
            say(f"registers {summary.get('registers')}, macros {summary.get('macros')}")
            say(f"setup worst slack {summary['setup worst slack']:.1f} ps, "
                f"total negative slack {summary['setup total negative slack']:.1f} ps, "
                f"failing endpoints {summary['setup failing endpoints']} (slow corner)")
            say(f"hold worst slack {summary.get('hold worst slack', float('nan')):.1f} ps "
                f"with ideal clocks (fast corner)")
            if summary["setup worst slack"] < 0:
                failures.append(f"setup slack {summary['setup worst slack']:.1f} ps")

        # List the worst path of every class
        for entry in classes:
            if "slack" not in entry:
                say(f"class {entry['name']}: {entry['note']}")
                # A unit synthesized alone has no reset synchronizer to start from
                if not (top != "sbp_top" and "u_reset_sync" in entry["note"]):
                    failures.append(f"class {entry['name']} could not be timed")
                continue
            if entry["slack"] is None:
                say(f"class {entry['name']}: no path")
                continue
            say(f"class {entry['name']}: slack {entry['slack']:.1f} ps, {entry['cells']} cells, "
                f"{entry.get('start')} -> {entry.get('end')} through {' '.join(entry['units']) or '-'}")

    if args.timing_only:
        failures = [failure for failure in failures if not failure.startswith("setup slack")
                    and "flop arrays over" not in failure]
    if failures:
        print(f"synth: {top}: {stage}: FAILED: {'; '.join(failures)}")
        return 1
    print(f"synth: {top}: {stage}: {'reported' if args.timing_only else 'passed'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
