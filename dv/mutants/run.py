#!/usr/bin/env python3
"""Run one mutant of the mutant table against its test."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
ADDED = ROOT / "dv" / "mutants" / "added_tests.tsv"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.tsv"
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]
DEFAULT_TIMEOUT = 600
# Proofs of the flattened update engine take about 500 s, so they get more time
# but stay under the regression runner's limit
PROOF_TIMEOUT = 840

# Lines that show a test failed by its own check, an assertion or its watchdog
CHECK_FAILED = re.compile(r"%Error: \S+\.sv:\d+|%Fatal: |Assertion failed|\bFAIL\b|\bERROR\b|watchdog")
# Lines that show the simulator itself broke
SIM_BROKEN = re.compile(r"didn't converge|Segmentation fault|core dumped|Internal Error|std::bad_alloc")

# A proved equivalent mutant passes like a killed one
EXIT_KILLED, EXIT_SURVIVED, EXIT_ERROR = 0, 1, 2


def read_row(mutant_id):
    for raw in TABLE.read_text().splitlines():
        if not raw or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if fields[0] == mutant_id:
            if len(fields) != len(COLUMNS):
                sys.exit(f"mutant {mutant_id}: row has {len(fields)} fields, expected {len(COLUMNS)}")
            return dict(zip(COLUMNS, fields))
    sys.exit(f"mutant {mutant_id}: not in {TABLE.relative_to(ROOT)}")


def added_test(mutant_id):
    """Test added for a mutant that its drawn test missed, if there is one."""
    if not ADDED.exists():
        return None
    for raw in ADDED.read_text().splitlines():
        if not raw or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if len(fields) < 2:
            sys.exit(f"{ADDED.relative_to(ROOT)}: expected 'id<tab>test<tab>reason', got '{raw}'")
        if fields[0] == mutant_id:
            return fields[1]
    return None


def equivalence_entry(mutant_id):
    """Top module, sources and unmatched signal names of a mutant to prove equivalent."""
    if not EQUIVALENT.exists():
        return None
    for raw in EQUIVALENT.read_text().splitlines():
        if not raw or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if len(fields) != 5:
            sys.exit(f"{EQUIVALENT.relative_to(ROOT)}: expected 'id<tab>top<tab>sources<tab>unmatched"
                     f"<tab>reason', got '{raw}'")
        if fields[0] == mutant_id:
            return {"top": fields[1], "sources": fields[2].split(), "unmatched": fields[3].split()}
    return None


def prove(copy_dir, row, entry, timeout, log_path):
    """Prove the mutant equivalent with the Yosys equivalence passes."""
    work = copy_dir / "equiv"
    work.mkdir(parents=True, exist_ok=True)
    (work / "unmatched.txt").write_text("".join(f"{name}\n" for name in entry["unmatched"]))
    script = []
    for side, root in (("gold", ROOT), ("gate", copy_dir)):
        sources = " ".join(str(root / name) for name in entry["sources"])
        script += [
            f"read_slang -I {root / 'rtl' / 'include'} {sources} --top {entry['top']}",
            f"hierarchy -top {entry['top']}",
            "proc",
            "flatten",
            "memory",
            "async2sync",
            "opt_clean",
            f"rename {entry['top']} {side}",
        ]
        script.append("design -stash gold" if side == "gold" else "design -copy-from gold -as gold gold")
    script += [
        "equiv_make -blacklist unmatched.txt gold gate equiv",
        "hierarchy -top equiv",
        "equiv_struct",
        "equiv_simple -short",
        "equiv_induct",
        "equiv_status -assert",
    ]
    (work / "equiv.ys").write_text("\n".join(script) + "\n")
    print(f"mutant {row['id']}: proving {entry['top']} equivalent to the design")
    env = dict(os.environ, TMPDIR="/tmp")
    with open(log_path, "w") as log:
        proc = subprocess.Popen(["yosys", "-q", "-l", "equiv.log", "equiv.ys"], cwd=work, env=env,
                                stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return "error", "wall-clock time-out, proof undecided"
    status = (work / "equiv.log").read_text(errors="replace") if (work / "equiv.log").exists() else ""
    if code == 0 and "Equivalence successfully proven!" in status:
        return "equivalent", "every matched signal proved equal"
    unproven = re.findall(r"Found (\d+) unproven \$equiv cells", status)
    if unproven:
        return "error", f"proof failed with {unproven[-1]} unproven signals"
    return "error", f"yosys exited with {code} before the proof ended"


def project_files():
    """Files of the working tree that git tracks or does not ignore, or every file outside build/."""
    try:
        out = subprocess.run(["git", "ls-files", "-z", "--cached", "--others", "--exclude-standard"], cwd=ROOT, check=True, capture_output=True).stdout
        return [name for name in out.decode().split("\0") if name and (ROOT / name).is_file()]
    except (OSError, subprocess.CalledProcessError):
        return [str(path.relative_to(ROOT)) for path in ROOT.rglob("*")
                if path.is_file() and path.relative_to(ROOT).parts[0] not in ("build", ".git")]


def make_copy(copy_dir):
    if copy_dir.exists():
        shutil.rmtree(copy_dir)
    for name in project_files():
        target = copy_dir / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / name, target)


def apply_mutant(copy_dir, row):
    path = copy_dir / row["file"]
    lines = path.read_text().split("\n")
    places = [index for index, text in enumerate(lines) if text == row["old"]]
    if len(places) != 1:
        print(f"mutant {row['id']}: old text found {len(places)} times in {row['file']}, expected once")
        return False
    lines[places[0]] = row["new"]
    path.write_text("\n".join(lines))
    print(f"mutant {row['id']}: {row['file']}:{places[0] + 1} (drawn at line {row['line']})")
    print(f"  old: {row['old'].strip()}")
    print(f"  new: {row['new'].strip()}")
    return True


def run_test(copy_dir, test, timeout, log_path):
    env = dict(os.environ)
    for key in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        env.pop(key, None)
    with open(log_path, "w") as log:
        proc = subprocess.Popen(["make", "-s", f"test-{test}"], cwd=copy_dir, env=env, stdout=log,
                                stderr=subprocess.STDOUT, start_new_session=True)
        try:
            return proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return None


def built(copy_dir, output):
    """True when the test printed its build directory and a simulator is in it."""
    match = re.search(r"building in (\S+)", output)
    if not match:
        return None
    build_dir = copy_dir / match.group(1)
    return any(path.is_file() and os.access(path, os.X_OK) for path in build_dir.glob("V*"))


def classify(copy_dir, code, output):
    if code is None:
        return "error", "wall-clock time-out"
    if code == 0:
        return "survived", "the test passed"
    if built(copy_dir, output) is False:
        return "error", "does not build"
    broken = SIM_BROKEN.search(output)
    if broken:
        return "error", f"simulator failure: {broken.group(0)}"
    for line in output.splitlines():
        if CHECK_FAILED.search(line):
            return "killed", line.strip()[:160]
    return "error", f"test exited with {code} without a check message"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id", help="mutant id from the table")
    parser.add_argument("--timeout", type=int, default=DEFAULT_TIMEOUT,
                        help="wall-clock limit in seconds; reaching it is an error, never a kill")
    parser.add_argument("--keep", action="store_true", help="keep the copy after a kill")
    parser.add_argument("--drawn", action="store_true",
                        help="run the test named in the table even when a test was added")
    args = parser.parse_args()

    row = read_row(args.id)
    extra = added_test(args.id)
    if extra and not args.drawn:
        print(f"mutant {row['id']}: {row['test']} missed it, so the added test {extra} runs")
        row["test"] = extra
    copy_dir = WORK / args.id
    print(f"mutant {row['id']}: copying the project to {copy_dir.relative_to(ROOT)}")
    make_copy(copy_dir)
    if not apply_mutant(copy_dir, row):
        print(f"mutant {row['id']}: error, old text not found exactly once")
        return EXIT_ERROR

    # Prove the mutant equivalent, or run the test on the copy
    start = time.monotonic()
    log_path = WORK / f"{row['id']}.log"
    entry = equivalence_entry(args.id)
    if entry and not args.drawn:
        result, reason = prove(copy_dir, row, entry, max(args.timeout, PROOF_TIMEOUT), log_path)
    else:
        print(f"mutant {row['id']}: running {row['test']} on the copy")
        code = run_test(copy_dir, row["test"], args.timeout, log_path)
        output = log_path.read_text(errors="replace")
        result, reason = classify(copy_dir, code, output)
    seconds = time.monotonic() - start
    print(f"mutant {row['id']}: {result} ({reason}) after {seconds:.0f} s, log {log_path.relative_to(ROOT)}")
    (WORK / f"{row['id']}.result").write_text(f"{result}\t{reason}\t{seconds:.0f}\n")

    if result in ("killed", "equivalent") and not args.keep:
        shutil.rmtree(copy_dir, ignore_errors=True)
    return {"killed": EXIT_KILLED, "equivalent": EXIT_KILLED,
            "survived": EXIT_SURVIVED}.get(result, EXIT_ERROR)


if __name__ == "__main__":
    sys.exit(main())
