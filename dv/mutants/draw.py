#!/usr/bin/env python3
"""Draw one-line RTL mutants and write the mutant table."""

import argparse
import hashlib
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"

DEFAULT_SEED = "starboard-mutants-1"
CONTROL_COUNT = 15
DATA_COUNT = 15

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]

# Unit of each RTL file and the test that must catch its mutants
UNITS = {
    "sbp_pipe.sv": ("pipe", "unit_pipe"),
    "sbp_ubtb.sv": ("ubtb", "unit_pipe"),
    "sbp_ubtb_hints.sv": ("ubtb", "unit_pipe"),
    "sbp_btb.sv": ("btb", "unit_btb"),
    "sbp_tage.sv": ("tage", "unit_tage"),
    "sbp_ittage.sv": ("ittage", "unit_ittage"),
    "sbp_ras.sv": ("ras", "unit_ras"),
    "sbp_hist.sv": ("hist", "unit_hist"),
    "sbp_ftq.sv": ("ftq", "unit_ftq"),
    "sbp_ftq_retire.sv": ("ftq", "unit_ftq"),
    "sbp_upd.sv": ("upd", "unit_upd"),
    "sbp_upd_pkg.sv": ("upd", "unit_upd"),
    "sbp_upd_wbb.sv": ("upd", "unit_upd"),
    "sbp_vp.sv": ("vp", "unit_vp"),
    "sbp_vp_record.sv": ("vp", "unit_vp"),
    "sbp_vp_store.sv": ("vp", "unit_vp"),
    "sbp_vp_trainq.sv": ("vp", "unit_vp"),
    "sbp_vpv.sv": ("vpv", "unit_vp"),
    "sbp_pwr.sv": ("pwr", "unit_pwr"),
    "sbp_pwr_pkg.sv": ("pwr", "unit_pwr"),
}

# Name parts that make an assignment control logic
CONTROL_WORDS = {
    "valid", "ready", "fire", "kill", "full", "empty", "en", "enable", "gnt", "grant",
    "req", "ptr", "head", "tail", "count", "cnt", "state", "busy", "hold", "stall",
    "pending", "idle", "we", "ce", "flush", "retire", "redirect", "override", "alloc",
    "hit", "miss", "ack", "write", "read", "wr", "rd", "present", "bypass", "sel",
    "select", "drop", "clear", "sweep", "stop", "done", "room", "match", "age",
}

DECL_WORDS = {
    "logic", "wire", "reg", "bit", "int", "integer", "input", "output", "inout",
    "localparam", "parameter", "typedef", "genvar", "import", "module", "endmodule",
    "package", "endpackage", "function", "endfunction", "task", "endtask",
    "always_ff", "always_comb", "always_latch", "always", "initial", "generate",
    "endgenerate", "for", "foreach", "while", "repeat", "struct", "enum", "union",
    "default", "unique", "priority", "endcase", "end", "begin", "else", "return",
}

IDENT = r"[A-Za-z_][A-Za-z0-9_$]*"
SELECTS = r"(?:\.[A-Za-z_][A-Za-z0-9_]*|\[[^\[\]]*(?:\[[^\[\]]*\][^\[\]]*)*\])*"
OPERAND = re.compile(rf"[~!]?(?:{IDENT}(?:::{IDENT})?{SELECTS}|\d+'[sS]?[bdhoBDHO][0-9a-fA-F_xXzZ]+|'[01])")
ASSIGN = re.compile(rf"^(\s*(?:assign\s+)?{IDENT}{SELECTS}\s*)(<=|=)(?!=)")


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", default=DEFAULT_SEED, help="text that the random source is made from")
    parser.add_argument("--add", action="store_true",
                        help="append a further draw of control and data lines to an existing table")
    parser.add_argument("--control", type=int, default=CONTROL_COUNT)
    parser.add_argument("--data", type=int, default=DATA_COUNT)
    parser.add_argument("--rev", default="HEAD", help="git revision the lines are drawn from")
    return parser.parse_args()


def git_show(rev, path):
    return subprocess.run(["git", "show", f"{rev}:{path}"], cwd=ROOT, check=True,
                          capture_output=True, text=True).stdout


def git_files(rev):
    out = subprocess.run(["git", "ls-tree", "-r", "--name-only", rev, "rtl"], cwd=ROOT,
                         check=True, capture_output=True, text=True).stdout
    return out.split()


# Candidate lines

def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def is_candidate(code):
    """A statement line that holds an expression an operator can change."""
    stripped = code.strip()
    if not stripped:
        return False
    if stripped.startswith(("`", ".", "(", ")", "#", "@", "/*", "*")):
        return False
    words = re.findall(IDENT, stripped)
    first = words[0] if words else ""
    # A negated reset holds the whole unit in reset, which every test sees at once
    if re.match(r"^if\s*\(\s*!\s*rst_ni\s*\)", stripped):
        return False
    if first in ("if", "case", "assign"):
        return True
    if first in DECL_WORDS:
        return first in ("else", "return") and len(words) > 1 and words[1] != "begin"
    if re.fullmatch(r"(end|begin|else|endcase|default)(\s*[:]\s*)?(\s*(begin|end|else))*", stripped):
        return False
    # Declarations such as "ghist_t ghist_q;" or "row_state_e [N-1:0] state_q;"
    if re.match(rf"^{IDENT}(::{IDENT})?\s*(#\(.*\))?\s*(\[[^\]]*\]\s*)*{IDENT}\s*(\[[^\]]*\]\s*)*[;,]?$", stripped):
        return False
    if re.match(rf"^{IDENT}(::{IDENT})?\s+(\[[^\]]*\]\s*)*{IDENT}\s*(\[[^\]]*\]\s*)*=", stripped):
        return False
    # Case item labels alone
    if re.fullmatch(rf"[\w:',\s]+:\s*(begin)?", stripped):
        return False
    return True


def candidate_lines(text):
    """Yield (line number, line) for every candidate line of one file."""
    skip_depth = 0
    in_block_comment = False
    in_ports = False
    in_typedef = 0
    macro_depth = 0
    reset_depth = 0
    for number, line in enumerate(text.splitlines(), start=1):
        code = line
        if in_block_comment:
            if "*/" in code:
                in_block_comment = False
            continue
        if code.strip().startswith("/*") and "*/" not in code:
            in_block_comment = True
            continue
        code = re.sub(r"/\*.*?\*/", "", strip_comment(code))
        stripped = code.strip()

        # Skip assertion-only code
        if re.match(r"`ifn?def\b", stripped):
            skip_depth += 1
            continue
        if stripped.startswith("`endif"):
            skip_depth = max(0, skip_depth - 1)
            continue
        if skip_depth:
            continue

        # Skip assertion macros, including their continuation lines
        if macro_depth or stripped.startswith("`SBP_"):
            macro_depth += stripped.count("(") - stripped.count(")")
            macro_depth = max(macro_depth, 0)
            continue

        # Skip port lists and type bodies
        if re.match(r"^(module|package)\b", stripped):
            in_ports = stripped.startswith("module") and not stripped.endswith(";")
            continue
        if in_ports:
            if stripped.startswith(");"):
                in_ports = False
            continue
        if in_typedef or re.match(r"^typedef\b.*\{", stripped):
            in_typedef += stripped.count("{") - stripped.count("}")
            continue
        if re.search(r"\b(assert|assume|cover)\s+property\b", stripped):
            continue

        # Data flops in a reset branch hold don't-care values, because no logic may
        # rely on them, so only control flops of that branch are candidates
        in_reset = reset_depth > 0
        if reset_depth:
            for word in re.findall(r"\b(begin|end)\b", stripped):
                reset_depth += 1 if word == "begin" else -1
                if reset_depth == 0:
                    break
        if re.match(r"^if\s*\(\s*!\s*rst_ni\s*\)\s*begin", stripped):
            reset_depth = 1
            continue
        if in_reset and classify(code) == "data":
            continue
        if is_candidate(code):
            yield number, line


def lhs_name(code):
    match = ASSIGN.match(code)
    if not match:
        return None
    return re.sub(r"^\s*assign\s+", "", match.group(1)).strip()


def classify(code):
    stripped = code.strip()
    if re.match(r"^(end\s+)?(else\s+)?(if|unique\s+case|priority\s+case|case)\b", stripped):
        return "control"
    lhs = lhs_name(code)
    if lhs is None:
        return "data"
    parts = re.split(r"\[[^\]]*\]", lhs)
    names = [piece for piece in ".".join(parts).split(".") if piece]
    name = names[-1] if names else ""
    tokens = [token for token in name.split("_") if token not in ("q", "d", "o", "i", "n")]
    return "control" if any(token in CONTROL_WORDS for token in tokens) else "data"


# Fault operators, in a fixed order

def expression_start(line):
    """Index after the assignment operator or the keyword that opens the expression."""
    match = ASSIGN.match(line)
    if match:
        return match.end()
    match = re.match(r"^\s*(end\s+)?(else\s+)?(if|case|unique\s+case|priority\s+case|return)\b", line)
    if match:
        return match.end()
    return 0


def code_end(line):
    index = line.find("//")
    return len(line) if index < 0 else index


def replace_first(line, pattern, replacement):
    start = expression_start(line)
    end = code_end(line)
    match = re.compile(pattern).search(line, start, end)
    if not match:
        return None
    text = replacement(match) if callable(replacement) else replacement
    return line[:match.start()] + text + line[match.end():]


def op_negate_condition(line):
    match = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\(", line)
    if not match:
        return None
    open_index = match.end() - 1
    depth = 0
    for index in range(open_index, code_end(line)):
        if line[index] == "(":
            depth += 1
        elif line[index] == ")":
            depth -= 1
            if depth == 0:
                inner = line[open_index + 1:index]
                return line[:open_index] + "(!(" + inner + "))" + line[index + 1:]
    return None


def op_swap_and_or(line):
    return replace_first(line, r"&&|\|\|", lambda m: "||" if m.group(0) == "&&" else "&&")


def op_swap_eq_ne(line):
    return replace_first(line, r"(?<![=!<>])(==|!=)(?!=)",
                         lambda m: "!=" if m.group(0) == "==" else "==")


def op_shift_bound(line):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return replace_first(line, r"(?<![<>=\-!])(<=|>=|<|>)(?![<>=])", lambda m: swap[m.group(0)])


INCREMENT = r"\s*\+\s*(?:1|\d+'[dbh]1|'d1|1'b1)\b(?!')"


def op_increment_to_decrement(line):
    return replace_first(line, INCREMENT, lambda m: m.group(0).replace("+", "-"))


def op_drop_increment(line):
    return replace_first(line, INCREMENT, "")


def op_flip_constant_bit(line):
    def flip(match):
        text = match.group(0)
        if text in ("'0", "'1"):
            return "'1" if text == "'0" else "'0"
        width, base, digits = re.fullmatch(r"(\d+)'([bdhBDH])([0-9a-fA-F_]+)", text).groups()
        value = int(digits.replace("_", ""), {"b": 2, "d": 10, "h": 16}[base.lower()]) ^ 1
        if base.lower() == "b":
            return f"{width}'b{value:0{int(width)}b}"
        if base.lower() == "h":
            return f"{width}'h{value:x}"
        return f"{width}'d{value}"
    return replace_first(line, r"\d+'[bdhBDH][0-9a-fA-F_]+|(?<![\w'])'[01]\b", flip)


def op_reset_value(line):
    match = ASSIGN.match(line)
    if not match:
        return None
    rest = line[match.end():]
    body = re.match(r"^\s*(.*?);\s*(//.*)?$", rest)
    if not body or body.group(1).strip() in ("'0", "'1", "1'b0", "1'b1", ""):
        return None
    return line[:match.end()] + " '0;" + (f"  {body.group(2)}" if body.group(2) else "")


def op_drop_term(line):
    start = expression_start(line)
    end = code_end(line)
    best = None
    for match in re.finditer(r"\s*(\|\||&&|(?<![|&])\|(?!\|)|(?<![&|])&(?!&))\s*", line[start:end]):
        op_start = start + match.start()
        before = line[:op_start].rstrip()
        if not before or not re.search(r"[\w\])]$", before):
            continue
        after = start + match.end()
        if after < end and line[after] == "(":
            depth = 0
            close = None
            for index in range(after, end):
                if line[index] == "(":
                    depth += 1
                elif line[index] == ")":
                    depth -= 1
                    if depth == 0:
                        close = index + 1
                        break
            if close is None:
                continue
            best = (op_start, close)
        else:
            operand = OPERAND.match(line, after, end)
            if not operand:
                continue
            follow = line[operand.end():end].lstrip()
            if follow and follow[0] not in ";)|&,}:?":
                continue
            best = (op_start, operand.end())
    if best is None:
        return None
    return line[:best[0]] + line[best[1]:]


def op_swap_d_q(line, file_text):
    start = expression_start(line)
    end = code_end(line)
    target = line[:start]
    for match in re.finditer(rf"\b({IDENT})_(q|d)\b", line[start:end]):
        other = f"{match.group(1)}_{'d' if match.group(2) == 'q' else 'q'}"
        # Never read the signal being assigned, which would close a loop
        if re.search(rf"\b{other}\b", file_text) and not re.search(rf"\b{other}\b", target):
            index = start + match.start()
            return line[:index] + other + line[start + match.end():]
    return None


OPERATORS = [
    ("negate_condition", op_negate_condition),
    ("swap_and_or", op_swap_and_or),
    ("swap_eq_ne", op_swap_eq_ne),
    ("shift_bound", op_shift_bound),
    ("increment_to_decrement", op_increment_to_decrement),
    ("drop_increment", op_drop_increment),
    ("flip_constant_bit", op_flip_constant_bit),
    ("reset_value", op_reset_value),
    ("drop_term", op_drop_term),
    ("swap_d_q", op_swap_d_q),
]


def applicable(line, file_text):
    result = []
    for name, function in OPERATORS:
        new = function(line, file_text) if name == "swap_d_q" else function(line)
        if new is not None and new != line:
            result.append((name, new))
    return result


def rotated(options, key):
    shift = int(hashlib.sha256(key.encode()).hexdigest(), 16) % len(options)
    return options[shift:] + options[:shift]


# Elaboration check of one mutant

def elaborates(files, path, new_text_of_file):
    with tempfile.TemporaryDirectory(dir=WORK) as scratch:
        tree = Path(scratch)
        for name, text in files.items():
            target = tree / name
            target.parent.mkdir(parents=True, exist_ok=True)
            target.write_text(new_text_of_file if name == path else text)
        result = subprocess.run(["slang", "-q", "-F", str(tree / "rtl" / "sbp.f"), "--top", "sbp_top"],
                                capture_output=True, text=True)
        return result.returncode == 0


# Draw

def random_source(seed):
    path = WORK / f"random-{seed}.bin"
    chunks = [hashlib.sha256(f"{seed}:{index}".encode()).digest() for index in range(32768)]
    path.write_bytes(b"".join(chunks))
    return path


def shuffled(items, source):
    """Order items with GNU shuf and the fixed random source."""
    if not items:
        return []
    text = "".join(f"{item}\n" for item in items)
    out = subprocess.run(["shuf", f"--random-source={source}"], input=text, capture_output=True,
                         text=True, check=True).stdout
    return out.splitlines()


def read_table():
    rows = []
    if TABLE.exists():
        for raw in TABLE.read_text().splitlines():
            if not raw or raw.startswith("#"):
                continue
            fields = raw.split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    args = parse_args()
    WORK.mkdir(parents=True, exist_ok=True)
    existing = read_table()
    if existing and not args.add:
        sys.exit(f"{TABLE.relative_to(ROOT)} exists; the draw is kept, use --add to append rows")
    if args.add and any(f"seed {args.seed}" in raw for raw in TABLE.read_text().splitlines()
                        if raw.startswith("#")):
        sys.exit(f"seed {args.seed} was drawn already; give a new seed")

    # Read the design at the given revision
    commit = subprocess.run(["git", "rev-parse", "--short", args.rev], cwd=ROOT, check=True,
                            capture_output=True, text=True).stdout.strip()
    files = {name: git_show(args.rev, name) for name in git_files(args.rev)
             if name.endswith((".sv", ".svh", ".f"))}
    print(f"draw: reading rtl/core at {commit}, seed '{args.seed}'")

    # Collect candidates with their applicable faults
    taken_texts = {(row["file"], row["old"]) for row in existing}
    pools = {"control": [], "data": []}
    info = {}
    for name in sorted(files):
        base = Path(name).name
        if not name.startswith("rtl/core/") or base not in UNITS:
            continue
        text = files[name]
        lines = text.splitlines()
        counts = {}
        for line_text in lines:
            counts[line_text] = counts.get(line_text, 0) + 1
        for number, line_text in candidate_lines(text):
            if counts[line_text] != 1 or (name, line_text) in taken_texts:
                continue
            options = applicable(line_text, text)
            if not options:
                continue
            key = f"{name}:{number}"
            kind = classify(strip_comment(line_text))
            pools[kind].append(key)
            info[key] = (name, number, line_text, kind, options)
    print(f"draw: {len(pools['control'])} control and {len(pools['data'])} data candidate lines")

    source = random_source(args.seed)
    order = {kind: shuffled(pool, source) for kind, pool in pools.items()}
    wanted = {"control": args.control, "data": args.data}
    picked = []

    def try_pick(key):
        name, number, line_text, kind, options = info[key]
        for operator, new in rotated(options, f"{name}:{line_text}"):
            mutated = "\n".join(new if index == number else text
                                for index, text in enumerate(files[name].splitlines(), start=1)) + "\n"
            if elaborates(files, name, mutated):
                picked.append((key, operator, new))
                print(f"draw: {kind:7} {name}:{number} {operator}")
                return True
            print(f"draw: {name}:{number} {operator} does not elaborate, trying the next operator")
        return False

    def count(kind):
        return sum(1 for key, _, _ in picked if info[key][3] == kind)

    # Give every unit one line first, alternating the classes
    units = sorted({UNITS[Path(info[key][0]).name][0] for key in info})
    done = {UNITS[Path(row["file"]).name][0] for row in existing}
    for position, unit in enumerate(units):
        if unit in done:
            continue
        first = "control" if position % 2 == 0 else "data"
        for kind in (first, "data" if first == "control" else "control"):
            if count(kind) >= wanted[kind]:
                continue
            keys = [key for key in order[kind] if UNITS[Path(info[key][0]).name][0] == unit]
            if any(try_pick(key) for key in keys):
                break

    # Fill each class in shuffled order
    for kind in ("control", "data"):
        for key in order[kind]:
            if count(kind) >= wanted[kind]:
                break
            if any(key == chosen for chosen, _, _ in picked):
                continue
            try_pick(key)
        if count(kind) < wanted[kind]:
            sys.exit(f"draw: only {count(kind)} {kind} mutants could be drawn")

    # Write the table
    next_id = max((int(row["id"]) for row in existing), default=0) + 1
    picked.sort(key=lambda item: (info[item[0]][0], info[item[0]][1]))
    new_rows = []
    for offset, (key, operator, new) in enumerate(picked):
        name, number, line_text, kind, _ = info[key]
        unit, test = UNITS[Path(name).name]
        new_rows.append([f"{next_id + offset:02d}", unit, name, str(number), kind, operator,
                         line_text, new, test])
    header = [] if existing else [
        "# Deliberate test bugs: one-line RTL faults applied to copies, never to the design.",
        "# Generated by dv/mutants/draw.py; rows are added by later draws and never rewritten.",
        "\t".join(COLUMNS),
    ]
    header.append(f"# draw of {len(new_rows)} rows from {commit} with seed {args.seed}")
    with open(TABLE, "a") as table:
        for line in header:
            table.write(line + "\n")
        for row in new_rows:
            table.write("\t".join(row) + "\n")
    print(f"draw: wrote {len(new_rows)} rows to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
