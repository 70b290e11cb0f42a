#!/usr/bin/env python3
"""Check line and branch coverage of the shipped RTL and the cover points of the test plan."""

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
HERE = ROOT / "dv" / "coverage"
UNITS = ("btb", "ftq", "hist", "ittage", "pipe", "pwr", "ras", "tage", "ubtb", "upd", "vp", "vpv")
COVER_LINE = re.compile(r"^(\S+): cover (\S+) = (-?\d+) \(at least (\d+)\)$")


def shipped(filelist):
    """Source files named by a Verilator file list and the lists it includes."""
    files = []
    for word in filelist.read_text().split("\n"):
        word = word.strip()
        if not word or word.startswith(("//", "#", "+")):
            continue
        if word.startswith("-F "):
            files += shipped(filelist.parent / word[3:].strip())
        else:
            files.append((filelist.parent / word).resolve().relative_to(ROOT).as_posix())
    return files


def unit_of(path):
    """The unit a file belongs to, from its name, or the file's own name."""
    stem = Path(path).stem.removeprefix("sbp_")
    owners = [unit for unit in UNITS if stem == unit or stem.startswith(unit + "_")]
    return max(owners, key=len) if owners else stem


def read_points(path):
    """Coverage points of a Verilator data file as (fields, count)."""
    points = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if line.startswith("#") or not line.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed line")
        fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if part)
        if not {"f", "l", "t"} <= fields.keys():
            raise ValueError(f"{path}:{number}: point without file, line or type")
        points.append((fields, int(match.group(2))))
    return points


def excluded_lines(table, files):
    """Map each file to the lines the exclusion table takes out, list the files
    expected to hold no point, and print the rules."""
    excluded = defaultdict(set)
    pointless = set()
    for number, line in enumerate(table.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith(("#", "file\t")):
            continue
        pattern, region, reason = (line.split("\t") + ["", ""])[:3]
        if not reason.strip():
            raise ValueError(f"{table}:{number}: exclusion without a reason")
        matched = [name for name in files if fnmatch.fnmatch(name, pattern)]
        if not matched:
            raise ValueError(f"{table}:{number}: {pattern} names no shipped file")
        for name in matched:
            text = (ROOT / name).read_text().split("\n")
            if region == "no points":
                pointless.add(name)
            elif region.startswith("`ifdef "):
                # Every line from the ifdef to its matching endif
                depth, inside = 0, False
                for index, source in enumerate(text, start=1):
                    word = source.strip()
                    if not inside and word == region:
                        inside, depth = True, 0
                    if inside:
                        excluded[name].add(index)
                        if word.startswith(("`ifdef", "`ifndef")):
                            depth += 1
                        elif word.startswith("`endif"):
                            depth -= 1
                            inside = depth > 0
            else:
                first, _, last = region.partition("-")
                excluded[name].update(range(int(first), int(last or first) + 1))
        print(f"exclusion: {pattern} {region}: {reason}")
    return excluded, pointless


def ranges(numbers):
    """Compress sorted line numbers into 'a-b' ranges."""
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure(hit, total):
    return f"{hit:6} of {total:5} {percent(hit, total):6.1f}%" if total else f"{'none':>21}"


def cover_points(table, tests, logs):
    """Counts of the listed cover points and of every other cover line, as
    (test, point, count, least, note). A cover line gives its own least count,
    and every other source needs at least one."""
    found = []
    listed = set()
    rows = [line.split("\t") for line in table.read_text().splitlines()
            if line.strip() and not line.startswith(("#", "test\t"))]
    for test_pattern, point, source in rows:
        names = [name for name in tests if fnmatch.fnmatch(name, test_pattern)]
        if not names:
            found.append((test_pattern, point, None, 1, "test not registered"))
        for name in names:
            listed.add((name, point))
            log = logs / f"{name}.log"
            if not log.is_file():
                found.append((name, point, None, 1, "no log"))
                continue
            text = log.read_text(errors="replace").splitlines()
            least = 1
            if source == "cover":
                counts = [(int(m.group(3)), int(m.group(4))) for m in map(COVER_LINE.match, text)
                          if m and m.group(1) == name and m.group(2) == point]
                count, least = counts[-1] if counts else (None, 1)
            elif source.startswith("count:"):
                count = sum(1 for line in text if re.search(source[6:], line))
            elif source.startswith("regex:"):
                counts = [int(m.group(1)) for m in (re.search(source[6:], line) for line in text) if m]
                count = min(counts) if counts else None
            else:
                raise ValueError(f"{table}: unknown source {source}")
            found.append((name, point, count, max(least, 1), "" if count is not None else "not printed"))

    # Cover lines that the table does not list are reported too
    for name in tests:
        log = logs / f"{name}.log"
        if log.is_file():
            for match in map(COVER_LINE.match, log.read_text(errors="replace").splitlines()):
                if match and match.group(1) == name and (name, match.group(2)) not in listed:
                    listed.add((name, match.group(2)))
                    found.append((name, match.group(2), int(match.group(3)), max(int(match.group(4)), 1),
                                  "not in the table"))
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", type=Path, required=True, help="merged coverage data")
    parser.add_argument("--runs", type=Path, required=True, help="folder of the data files of every run")
    parser.add_argument("--logs", type=Path, required=True, help="folder of the test logs")
    parser.add_argument("--tests", nargs="+", required=True)
    parser.add_argument("--no-data", nargs="*", default=[], help="tests that simulate no RTL")
    parser.add_argument("--filelist", type=Path, default=ROOT / "rtl" / "sbp.f")
    parser.add_argument("--exclusions", type=Path, default=HERE / "exclusions.tsv")
    parser.add_argument("--cover-points", type=Path, default=HERE / "cover_points.tsv")
    parser.add_argument("--gaps", type=Path, help="write every line and branch not reached to this file")
    parser.add_argument("--least", type=float, default=90.0, help="least line and branch coverage in percent")
    args = parser.parse_args()
    checks = []

    # Check that every test that simulates RTL left data
    missing = [name for name in args.tests if name not in args.no_data
               and not any(args.runs.glob(f"{name}.dat")) and not any(args.runs.glob(f"{name}.*.dat"))]
    for name in missing:
        print(f"coverage: FAIL no data from {name}")
    checks.append(("data from every test", not missing))

    # Read the points of the shipped files
    files = shipped(args.filelist)
    try:
        excluded, pointless = excluded_lines(args.exclusions, files)
        points = read_points(args.data)
    except (OSError, ValueError) as error:
        print(f"coverage: FAIL {error}")
        print("0 passed, 1 failed")
        return 1
    totals = defaultdict(int)
    spans = {}
    for fields, count in points:
        name = fields["f"]
        if name in files and int(fields["l"]) not in excluded[name] and fields["t"] in ("line", "branch"):
            key = (fields["t"], name, int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
            totals[key] += count
            spans[key] = fields.get("S", "")
    if not totals:
        print("coverage: FAIL the data holds no point of a shipped file")
        print("0 passed, 1 failed")
        return 1

    # Check that only the files listed as such hold no point
    with_points = {name for (_, name, *_) in totals}
    silent = [name for name in files if name not in with_points and name not in pointless]
    listed = sorted(pointless & with_points)
    for name in silent:
        print(f"coverage: FAIL no point from {name}")
    for name in listed:
        print(f"coverage: FAIL {name} is listed as holding no point but has points")
    checks.append(("a point from every shipped file not listed as holding none", not silent))
    checks.append(("no point from the files listed as holding none", not listed))

    # Sum per unit, lines first and branches second
    per_unit = defaultdict(lambda: [0, 0, 0, 0])
    for (kind, name, *_), count in totals.items():
        figures = per_unit[unit_of(name)]
        first = 0 if kind == "line" else 2
        figures[first] += 1 if count else 0
        figures[first + 1] += 1
    total = [sum(figures[i] for figures in per_unit.values()) for i in range(4)]

    print(f"\n{'unit':14} {'line points':>22} {'branch points':>22}")
    low_units = []
    for unit, (line_hit, line_all, branch_hit, branch_all) in sorted(per_unit.items()):
        low = (line_all and percent(line_hit, line_all) < args.least) or \
            (branch_all and percent(branch_hit, branch_all) < args.least)
        if low:
            low_units.append(unit)
        note = f"  under {args.least:.0f}%" if low else ""
        print(f"{unit:14} {figure(line_hit, line_all)} {figure(branch_hit, branch_all)}{note}")
    print(f"{'total':14} {figure(total[0], total[1])} {figure(total[2], total[3])}\n")
    checks.append((f"line coverage at least {args.least:.0f}%", percent(total[0], total[1]) >= args.least))
    checks.append((f"branch coverage at least {args.least:.0f}%", percent(total[2], total[3]) >= args.least))
    checks.append((f"line and branch coverage at least {args.least:.0f}% in every unit"
                   + (f" (under: {', '.join(low_units)})" if low_units else ""), not low_units))

    # List what was not reached
    gaps = defaultdict(list)
    for (kind, name, line, _, arm), count in sorted(totals.items()):
        if not count:
            where = f"line {spans[(kind, name, line, _, arm)] or line}" if kind == "line" else f"line {line}"
            gaps[(unit_of(name), name)].append(f"  {kind} {arm} at {where}")
    text = "".join(f"{name} ({unit}):\n" + "\n".join(items) + "\n" for (unit, name), items in sorted(gaps.items()))
    if args.gaps:
        args.gaps.write_text(text)
        print(f"coverage: points not reached written to {args.gaps}")

    # Cover points
    for test, point, count, least, note in cover_points(args.cover_points, args.tests, args.logs):
        hit = count is not None and count >= least
        shown = ("missing" if count is None else str(count)) + (f" of at least {least}" if least > 1 else "")
        print(f"cover {test} {point} = {shown}{' (' + note + ')' if note else ''}{'' if hit else '  FAIL'}")
        checks.append((f"cover {test} {point}", hit))

    # Summarize
    for what, passed in checks:
        if not passed:
            print(f"failed: {what}")
    passed = sum(1 for _, ok in checks if ok)
    print(f"{passed} passed, {len(checks) - passed} failed")
    return 0 if passed == len(checks) else 1


if __name__ == "__main__":
    sys.exit(main())
