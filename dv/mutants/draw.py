#!/usr/bin/env python3
"""Draw one-line RTL mutants with shuf and append them to the mutant table."""

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
REPORTED = ROOT / "dv" / "mutants" / "reported.tsv"

# Unit of each RTL file of rtl/sbp.f and the test that must catch its mutants.
# The packages and the top level go to a top-level test, because the unit
# testbenches reuse the package functions in their own models.
UNITS = {
    "sbp_pkg": ("pkg", "top_random_1"), "sbp_hash_pkg": ("pkg", "top_random_1"), "sbp_top": ("top", "top_random_1"),
    "sbp_reset_sync": ("top", "top_reset"), "sbp_clock_gate": ("pwr", "unit_pwr"),
    "sbp_sram_sp": ("btb", "unit_btb"), "sbp_rf_1r1w": ("ftq", "unit_ftq"),
    "sbp_pipe": ("pipe", "unit_pipe"), "sbp_ubtb": ("ubtb", "unit_ubtb"), "sbp_ubtb_hints": ("ubtb", "unit_ubtb"),
    "sbp_btb": ("btb", "unit_btb"), "sbp_tage": ("tage", "unit_tage"), "sbp_ittage": ("ittage", "unit_ittage"),
    "sbp_bank_port": ("btb", "unit_btb"), "sbp_ras": ("ras", "unit_ras"), "sbp_hist": ("hist", "unit_hist"),
    "sbp_ftq": ("ftq", "unit_ftq"), "sbp_ftq_pkg": ("ftq", "unit_ftq"), "sbp_ftq_retire": ("ftq", "unit_ftq"),
    "sbp_ftq_redirect": ("ftq", "unit_ftq"),
    "sbp_upd": ("upd", "unit_upd"), "sbp_upd_pkg": ("upd", "unit_upd"), "sbp_upd_wbb": ("upd", "unit_upd"),
    "sbp_upd_decode": ("upd", "unit_upd"), "sbp_upd_queue": ("upd", "unit_upd"),
    "sbp_vp": ("vp", "unit_vp"), "sbp_vp_pkg": ("vp", "unit_vp"), "sbp_vp_pattern": ("vp", "unit_vp"),
    "sbp_vp_record": ("vp", "unit_vp"), "sbp_vp_store": ("vp", "unit_vp"), "sbp_vp_trainq": ("vp", "unit_vp"),
    "sbp_vpv": ("vpv", "unit_vp"),
    "sbp_pwr": ("pwr", "unit_pwr"), "sbp_pwr_pkg": ("pwr", "unit_pwr"), "sbp_pwr_filter": ("pwr", "unit_pwr"),
}

# Files of rtl/sbp.f that hold only assertions and are never drawn from
ASSERTION_ONLY = re.compile(r"rtl/sva/.*\.sv|rtl/core/sbp_top_sva\.sv")

# Name parts that make an assignment control logic
CONTROL_WORDS = set("valid ready fire kill full empty en enable gnt grant req ptr head tail count cnt state busy "
                    "hold stall pending idle we ce flush retire redirect override alloc hit miss ack write read wr "
                    "rd present bypass sel select drop clear sweep stop done room match age".split())

ASSIGN = re.compile(r"^(\s*(?:assign\s+)?[A-Za-z_][\w.\[\]+\-: ]*?\s*)(<=|=)(?!=)(.*;)\s*$")
CONDITION = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?\s*$")
DECLARATION = re.compile(r"^\s*(logic|localparam|parameter|typedef|int|bit|wire|input|output|genvar|for)\b|::\w+\s*\w+\s*=")


def first(pattern, swap):
    """Operator that rewrites the first match of pattern in the expression."""
    return lambda head, expr, text: head + re.sub(pattern, lambda m: swap(m.group(0)), expr, count=1)


def flip_constant(text):
    if text in ("'0", "'1"):
        return "'1" if text == "'0" else "'0"
    width, base, digits = re.fullmatch(r"(\d+)'([bdh])(\w+)", text).groups()
    value = int(digits.replace("_", ""), {"b": 2, "d": 10, "h": 16}[base]) ^ 1
    return f"{width}'{base}" + {"b": f"{value:0{width}b}", "d": f"{value}", "h": f"{value:x}"}[base]


def negate_condition(head, expr, text):
    return head + re.sub(r"^\((.*)\)", r"(!(\1))", expr) if head.rstrip().endswith("if") else None


def reset_value(head, expr, text):
    constant = re.fullmatch(r"\s*('[01]|1'b[01])\s*;", expr)
    return head + " '0;" if head.endswith("=") and not constant else None


def swap_d_q(head, expr, text):
    # Never read the signal being assigned, which would close a loop
    match = re.search(r"\b(\w+)_(q|d)\b", expr)
    other = match and f"{match.group(1)}_{'d' if match.group(2) == 'q' else 'q'}"
    if not other or not re.search(rf"\b{other}\b", text) or other in head:
        return None
    return head + expr[:match.start()] + other + expr[match.end():]


# Fault operators, in a fixed order
OPERATORS = [
    ("negate_condition", negate_condition),
    ("swap_and_or", first(r"&&|\|\|", lambda op: "||" if op == "&&" else "&&")),
    ("swap_eq_ne", first(r"(?<![=!<>])(==|!=)(?!=)", lambda op: "!=" if op == "==" else "==")),
    ("shift_bound", first(r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}.get)),
    ("increment_to_decrement", first(r"\+\s*(1|1'b1)\b(?!')", lambda op: op.replace("+", "-"))),
    ("drop_increment", first(r"\s*\+\s*(1|1'b1)\b(?!')", lambda op: "")),
    ("flip_constant_bit", first(r"\d+'[bdh][0-9a-fA-F_]+|(?<![\w'])'[01]\b", flip_constant)),
    ("reset_value", reset_value),
    ("drop_term", first(r"\s*(&&|\|\|)\s*!?[\w.\[\]]+(?=\s*;$)", lambda op: "")),
    ("swap_d_q", swap_d_q),
]


def mutations(line, text):
    """Every (operator, new line) that changes the line, in the fixed order."""
    condition, assign = CONDITION.match(line), ASSIGN.match(line)
    if DECLARATION.match(line) or not (condition or assign):
        return []
    if condition:
        head, expr = condition.group(1), f"({condition.group(2)}){condition.group(3) or ''}"
    else:
        head, expr = assign.group(1) + assign.group(2), assign.group(3)
    found = []
    for name, operator in OPERATORS:
        new = operator(head, expr, text)
        if new and new != line:
            found.append((name, new))
    return found


def candidates(path):
    """Lines outside ports, assertions and reset branches that an operator can change."""
    text = path.read_text()
    lines = text.split("\n")
    skip = ports = reset = 0
    for number, line in enumerate(lines, start=1):
        code = line.split("//")[0].rstrip()
        skip += bool(re.match(r"\s*`ifn?def", code)) - bool(re.match(r"\s*`endif", code))
        ports = (ports or code.startswith("module")) and not code.startswith(");")

        # Only control flops of a reset branch count, because data flops there hold don't-care values
        in_reset = reset > 0
        for word in re.findall(r"\b(begin|end)\b", code) if reset else []:
            reset += 1 if word == "begin" else -1
            if not reset:
                break
        if re.match(r"\s*if \(!rst_ni\) begin", code):
            reset = 1
            continue
        if skip or ports or "`SBP_" in code or lines.count(line) != 1 or line != code:
            continue
        found = mutations(code, text)
        kind = classify(code) if found else None
        if found and not (in_reset and kind == "data"):
            yield number, line, kind, found


def classify(code):
    if CONDITION.match(code):
        return "control"
    name = re.sub(r"\[[^\]]*\]", "", ASSIGN.match(code).group(1).replace("assign", "")).strip().split(".")[-1]
    return "control" if set(name.split("_")) & CONTROL_WORDS else "data"


def builds(tree, path, number, new):
    """True when slang elaborates the design with the mutated line."""
    lines = path.read_text().split("\n")
    lines[number - 1] = new
    with tempfile.NamedTemporaryFile("w", suffix=".sv") as copy:
        copy.write("\n".join(lines))
        copy.flush()
        files = [copy.name if name == path else name for name in filelist(tree / "rtl" / "sbp.f")]
        return subprocess.run(["slang", "-q", "--top", "sbp_top", "-I", str(tree / "rtl" / "include"), *map(str, files)],
                              capture_output=True).returncode == 0


def filelist(name):
    files = []
    for entry in name.read_text().split():
        if entry.endswith(".f"):
            files += filelist(name.parent / entry)
        elif not entry.startswith(("-", "+")):
            files.append(name.parent / entry)
    return files


def shuffle(keys, source):
    """Keys in the order that shuf gives with the seeded random source."""
    if not keys:
        return []
    return subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(keys) + "\n",
                          capture_output=True, text=True, check=True).stdout.split("\n")[:-1]


def source_tree(commit, folder):
    """Root of the RTL to draw from: the working tree, or the files of a commit."""
    if commit is None:
        state = subprocess.run(["git", "describe", "--always", "--dirty"], cwd=ROOT, capture_output=True,
                               text=True, check=True).stdout.strip()
        return ROOT, state
    state = subprocess.run(["git", "rev-parse", "--short", commit], cwd=ROOT, capture_output=True,
                           text=True, check=True).stdout.strip()
    archive = subprocess.run(["git", "archive", commit, "rtl"], cwd=ROOT, capture_output=True, check=True).stdout
    subprocess.run(["tar", "-x", "-C", folder], input=archive, check=True)
    return Path(folder), state


def changed_lines(commit):
    """Line numbers that a commit adds or changes in each RTL file, in the commit's own text."""
    diff = subprocess.run(["git", "diff", "-U0", f"{commit}^", commit, "--", "rtl"], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    changed = {}
    name = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            name = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and name:
            match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
            first, count = int(match.group(1)), int(match.group(2) or 1)
            changed.setdefault(name, set()).update(range(first, first + count))
    return changed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", required=True, help="text that the random source is made from")
    parser.add_argument("--control", type=int, default=0)
    parser.add_argument("--data", type=int, default=0)
    parser.add_argument("--commit", help="draw from the RTL of this commit instead of the working tree")
    parser.add_argument("--new-files", action="store_true",
                        help="draw the files first from those with no row, then one line in each")
    parser.add_argument("--changed-by", metavar="COMMIT",
                        help="draw only from the lines that this commit adds or changes, in its own RTL")
    args = parser.parse_args()
    if args.changed_by:
        if args.commit and args.commit != args.changed_by:
            sys.exit("draw: FAILED, --changed-by draws from the RTL of its own commit")
        args.commit = args.changed_by
    table = TABLE.read_text()
    if f"seed {args.seed}\n" in table:
        sys.exit(f"draw: seed {args.seed} was drawn already")
    # Reported faults take ids and lines as drawn rows do
    known = table + REPORTED.read_text()
    fields = [row.split("\t") for row in known.splitlines() if row[:1].isdigit()]
    taken = {(row[2], row[6]) for row in fields}
    rowed = {row[2] for row in fields}
    work = tempfile.TemporaryDirectory()
    tree, state = source_tree(args.commit, work.name)
    print(f"draw: reading the RTL of {state}")

    # Check that every file of the file list has a test or holds only assertions
    paths = sorted(filelist(tree / "rtl" / "sbp.f"))
    names = {path: str(path.relative_to(tree)) for path in paths}
    unmapped = [name for path, name in names.items() if path.stem not in UNITS and not ASSERTION_ONLY.fullmatch(name)]
    if unmapped:
        sys.exit(f"draw: FAILED, no unit or test for {' '.join(unmapped)}")

    # Collect the candidates of each file
    changed = changed_lines(args.changed_by) if args.changed_by else None
    lines = {}
    for path in paths:
        if ASSERTION_ONLY.fullmatch(names[path]):
            continue
        lines[path] = [(number, line, kind) for number, line, kind, _ in candidates(path)
                       if (names[path], line) not in taken and
                       (changed is None or number in changed.get(names[path], ()))]
    count = {kind: sum(kind == line[2] for found in lines.values() for line in found) for kind in ("control", "data")}
    print(f"draw: {count['control']} control and {count['data']} data candidate lines in {len(lines)} files")

    # Take the first fault that builds, rotating the operators by the line text
    next_id = max(int(row[0]) for row in fields) + 1
    rows = []

    def pick(path, number, kind):
        name = names[path]
        line = path.read_text().split("\n")[number - 1]
        found = mutations(line, path.read_text())
        shift = int(hashlib.sha256(f"{name}:{line}".encode()).hexdigest(), 16) % len(found)
        for operator, new in found[shift:] + found[:shift]:
            if builds(tree, path, number, new):
                unit, test = UNITS[path.stem]
                rows.append([f"{next_id + len(rows):02d}", unit, name, str(number), kind, operator, line, new, test])
                print(f"draw: {kind} {name}:{number} {operator}")
                return True
            print(f"draw: {name}:{number} {operator} does not elaborate, trying the next operator")
        return False

    def wanted(kind):
        return sum(row[4] == kind for row in rows) < {"control": args.control, "data": args.data}[kind]

    # Order with shuf and a source made from the seed
    with tempfile.NamedTemporaryFile() as source:
        source.write(b"".join(hashlib.sha256(f"{args.seed}:{i}".encode()).digest() for i in range(32768)))
        source.flush()
        if args.new_files:
            # Draw the files with no row, then the lines of each until one builds in a class still open
            fresh = [names[path] for path, found in lines.items() if found and names[path] not in rowed]
            print(f"draw: {len(fresh)} files with candidates and no row")
            for name in shuffle(fresh, source.name):
                if not (wanted("control") or wanted("data")):
                    break
                path = tree / name
                keys = [f"{number}\t{kind}" for number, _, kind in lines[path]]
                for key in shuffle(keys, source.name):
                    number, kind = key.split("\t")
                    if wanted(kind) and pick(path, int(number), kind):
                        break
        else:
            for kind in ("control", "data"):
                keys = [f"{names[path]}\t{number}" for path, found in lines.items() for number, _, what in found
                        if what == kind]
                for key in shuffle(keys, source.name):
                    if not wanted(kind):
                        break
                    name, number = key.split("\t")
                    pick(tree / name, int(number), kind)
    if len(rows) != args.control + args.data:
        sys.exit(f"draw: FAILED, only {len(rows)} rows could be drawn")

    # Append the draw to the table
    with open(TABLE, "a") as out:
        where = " in files with no row" if args.new_files else ""
        where += f" on the lines that {state} changes" if args.changed_by else ""
        out.write(f"# draw of {len(rows)} rows{where} from {state} with seed {args.seed}\n")
        out.writelines("\t".join(row) + "\n" for row in rows)
    print(f"draw: wrote {len(rows)} rows to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
