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

# Unit of each RTL file and the test that must catch its mutants
UNITS = {
    "sbp_pipe": ("pipe", "unit_pipe"), "sbp_ubtb": ("ubtb", "unit_pipe"), "sbp_ubtb_hints": ("ubtb", "unit_pipe"),
    "sbp_btb": ("btb", "unit_btb"), "sbp_tage": ("tage", "unit_tage"), "sbp_ittage": ("ittage", "unit_ittage"),
    "sbp_bank_port": ("btb", "unit_btb"), "sbp_ras": ("ras", "unit_ras"), "sbp_hist": ("hist", "unit_hist"),
    "sbp_ftq": ("ftq", "unit_ftq"), "sbp_ftq_retire": ("ftq", "unit_ftq"), "sbp_ftq_redirect": ("ftq", "unit_ftq"),
    "sbp_upd": ("upd", "unit_upd"),
    "sbp_upd_pkg": ("upd", "unit_upd"), "sbp_upd_wbb": ("upd", "unit_upd"),
    "sbp_upd_decode": ("upd", "unit_upd"), "sbp_upd_queue": ("upd", "unit_upd"),
    "sbp_vp": ("vp", "unit_vp"), "sbp_vp_record": ("vp", "unit_vp"), "sbp_vp_store": ("vp", "unit_vp"),
    "sbp_vp_trainq": ("vp", "unit_vp"), "sbp_vpv": ("vpv", "unit_vp"), "sbp_pwr": ("pwr", "unit_pwr"),
    "sbp_pwr_pkg": ("pwr", "unit_pwr"),
}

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


def builds(path, number, new):
    """True when slang elaborates the design with the mutated line."""
    lines = path.read_text().split("\n")
    lines[number - 1] = new
    with tempfile.NamedTemporaryFile("w", suffix=".sv") as copy:
        copy.write("\n".join(lines))
        copy.flush()
        files = [copy.name if name == path else name for name in filelist()]
        return subprocess.run(["slang", "-q", "--top", "sbp_top", "-I", str(ROOT / "rtl" / "include"), *map(str, files)],
                              capture_output=True).returncode == 0


def filelist(name=ROOT / "rtl" / "sbp.f"):
    files = []
    for entry in name.read_text().split():
        if entry.endswith(".f"):
            files += filelist(name.parent / entry)
        elif not entry.startswith(("-", "+")):
            files.append(name.parent / entry)
    return files


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", required=True, help="text that the random source is made from")
    parser.add_argument("--control", type=int, default=0)
    parser.add_argument("--data", type=int, default=0)
    args = parser.parse_args()
    table = TABLE.read_text()
    if f"seed {args.seed}\n" in table:
        sys.exit(f"draw: seed {args.seed} was drawn already")
    taken = {(fields[2], fields[6]) for fields in (row.split("\t") for row in table.splitlines()) if len(fields) > 6}

    # Collect the candidates of each class
    pools = {"control": [], "data": []}
    for path in sorted((ROOT / "rtl" / "core").glob("sbp_*.sv")):
        name = str(path.relative_to(ROOT))
        for number, line, kind, found in candidates(path) if path.stem in UNITS else []:
            if (name, line) not in taken:
                pools[kind].append(f"{name}\t{number}\t{kind}")
    print(f"draw: {len(pools['control'])} control and {len(pools['data'])} data candidate lines")

    # Order them with shuf and a source made from the seed
    with tempfile.NamedTemporaryFile() as source:
        source.write(b"".join(hashlib.sha256(f"{args.seed}:{i}".encode()).digest() for i in range(32768)))
        source.flush()
        order = {kind: subprocess.run(["shuf", f"--random-source={source.name}"], input="\n".join(pool) + "\n",
                                      capture_output=True, text=True, check=True).stdout.split("\n")[:-1]
                 for kind, pool in pools.items()}

    # Take the first fault that builds, rotating the operators by the line text
    rows = []
    next_id = max(int(row.split("\t")[0]) for row in table.splitlines() if row[:1].isdigit()) + 1
    for kind, wanted in (("control", args.control), ("data", args.data)):
        for key in order[kind]:
            if sum(row[4] == kind for row in rows) == wanted:
                break
            name, number, _ = key.split("\t")
            path = ROOT / name
            line = path.read_text().split("\n")[int(number) - 1]
            found = mutations(line, path.read_text())
            shift = int(hashlib.sha256(f"{name}:{line}".encode()).hexdigest(), 16) % len(found)
            for operator, new in found[shift:] + found[:shift]:
                if builds(path, int(number), new):
                    unit, test = UNITS[path.stem]
                    rows.append([f"{next_id + len(rows):02d}", unit, name, number, kind, operator, line, new, test])
                    print(f"draw: {kind} {name}:{number} {operator}")
                    break
                print(f"draw: {name}:{number} {operator} does not elaborate, trying the next operator")
    if len(rows) != args.control + args.data:
        sys.exit(f"draw: FAILED, only {len(rows)} rows could be drawn")

    # Append the draw to the table
    commit = subprocess.run(["git", "describe", "--always", "--dirty"], cwd=ROOT, capture_output=True,
                            text=True, check=True).stdout.strip()
    with open(TABLE, "a") as out:
        out.write(f"# draw of {len(rows)} rows from {commit} with seed {args.seed}\n")
        out.writelines("\t".join(row) + "\n" for row in rows)
    print(f"draw: wrote {len(rows)} rows to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
