#!/usr/bin/env python3
"""Apply one mutant of the tables to a copy of the project and run its test or proof."""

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
HERE = ROOT / "dv" / "mutants"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]

# A kill is a check of the test, a design assertion or the cycle watchdog
CHECK_FAILED = re.compile(r"%Error: \S+\.sv:\d+|%Fatal: |Assertion failed|\bFAIL|\bERROR\b|watchdog")
SIM_BROKEN = re.compile(r"didn't converge|Segmentation fault|core dumped|Internal Error|std::bad_alloc")


def rows(name):
    """Tab-separated rows of one table under dv/mutants, without comments."""
    lines = (HERE / name).read_text().splitlines()
    return [line.split("\t") for line in lines if line and not line.startswith(("#", "id\t"))]


def run(command, cwd, log, limit):
    """Exit code of a command, or None when it ran past its limit."""
    env = {key: value for key, value in os.environ.items() if not key.startswith(("MAKE", "MFLAGS"))}
    env["TMPDIR"] = "/tmp"
    with open(log, "w") as out:
        proc = subprocess.Popen(command, cwd=cwd, env=env, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            return proc.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return None


def prove(copy, top, sources, unmatched, log, limit):
    """Prove the copy equal to the design with the Yosys equivalence passes."""
    script = []
    for side, tree in (("gold", ROOT), ("gate", copy)):
        files = " ".join(str(tree / name) for name in sources)
        script += [f"read_slang -I {tree / 'rtl' / 'include'} {files} --top {top}", f"hierarchy -top {top}",
                   "proc", "flatten", "memory", "async2sync", "opt_clean", f"rename {top} {side}"]
        script.append("design -stash gold" if side == "gold" else "design -copy-from gold -as gold gold")
    script += ["equiv_make -blacklist unmatched.txt gold gate equiv", "hierarchy -top equiv", "equiv_struct",
               "equiv_simple -short", "equiv_induct", "equiv_status -assert"]
    (copy / "unmatched.txt").write_text("\n".join(unmatched) + "\n")
    (copy / "equiv.ys").write_text("\n".join(script) + "\n")
    code = run(["yosys", "-q", "-l", "equiv.log", "equiv.ys"], copy, log, limit)
    text = (copy / "equiv.log").read_text(errors="replace") if (copy / "equiv.log").exists() else ""
    if code is None:
        return "error", f"proof undecided after the {limit} s limit"
    if code == 0 and "Equivalence successfully proven!" in text:
        return "equivalent", "every matched signal proved equal"
    return "error", f"proof failed, yosys exit {code}"


def judge(copy, code, log, limit):
    output = log.read_text(errors="replace")
    built = re.search(r"building in (\S+)", output)
    if code is None:
        return "error", f"wall-clock limit of {limit} s"
    if code == 0:
        return "survived", "the test passed"
    if "build failed: " in output or (built and not any(path.is_file() for path in (copy / built.group(1)).glob("V*"))):
        return "error", "does not build"
    if SIM_BROKEN.search(output):
        return "error", f"simulator failure: {SIM_BROKEN.search(output).group(0)}"
    check = next((line for line in output.splitlines() if CHECK_FAILED.search(line)), None)
    if check:
        return "killed", check.strip()[:160]
    return "error", f"test exited with {code} without a check message"


def run_top(copy, test, build_log, log, limit):
    """Build the harness in the copy, then run the top-level test within what is left of the limit."""
    (copy / "build").mkdir(exist_ok=True)
    (copy / "build" / "traces").symlink_to(ROOT / "build" / "traces")

    # Build first, so that a compile error is never taken for a check. The copy builds with the
    # coverage flags of the test step, whose objects ccache then serves for every unchanged file.
    print(f"  building the harness in the copy, limit {limit} s", flush=True)
    start = time.monotonic()
    code = run(["make", "-s", "harness-sim", "COVERAGE=1"], copy, build_log, limit)
    if code is None:
        return "error", f"wall-clock limit of {limit} s while building the harness"
    if code != 0:
        return "error", "does not build"
    left = max(1, int(limit - (time.monotonic() - start)))
    print(f"  running {test} on the copy, {left} s left", flush=True)
    code = run(["make", "-s", f"test-{test}", "COVERAGE=1"], copy, log, left)
    return judge(copy, code, log, limit)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id")
    parser.add_argument("--work", type=Path, default=ROOT / "build" / "infra" / "mutants")
    parser.add_argument("--test-limit", type=int, default=600, help="seconds for a test run")
    parser.add_argument("--proof-limit", type=int, default=1200, help="seconds for a proof")
    parser.add_argument("--drawn", action="store_true", help="run the drawn test even where a test was added")
    args = parser.parse_args()

    # Look up the row, its added test and its proof
    table = rows("mutants.tsv") + rows("reported.tsv")
    row = next((dict(zip(COLUMNS, fields)) for fields in table if fields[0] == args.id), None)
    if row is None:
        sys.exit(f"mutant {args.id}: FAILED, not in mutants.tsv or reported.tsv")
    added = {fields[0]: fields[1] for fields in rows("added_tests.tsv")}
    proofs = {fields[0]: fields[1:4] for fields in rows("equivalent.tsv")}
    test = row["test"] if args.drawn else added.get(args.id, row["test"])

    # Copy the project files and apply the mutant
    work = args.work.resolve()
    copy = work / args.id
    shutil.rmtree(copy, ignore_errors=True)
    listed = subprocess.run(["git", "ls-files", "-z", "--cached", "--others", "--exclude-standard"], cwd=ROOT,
                            check=True, capture_output=True).stdout.decode().split("\0")
    for name in filter(None, listed):
        if (ROOT / name).is_file():
            (copy / name).parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(ROOT / name, copy / name)
    target = copy / row["file"]
    lines = target.read_text().split("\n") if target.exists() else []
    if lines.count(row["old"]) != 1:
        print(f"mutant {args.id}: FAILED, old text found {lines.count(row['old'])} times in {row['file']}")
        return 1
    number = lines.index(row["old"])
    lines[number] = row["new"]
    target.write_text("\n".join(lines))
    print(f"mutant {args.id}: {row['file']}:{number + 1} {row['operator']}")
    print(f"  old: {row['old'].strip()}\n  new: {row['new'].strip()}", flush=True)

    # Prove or simulate
    log = work / f"{args.id}.log"
    start = time.monotonic()
    if args.id in proofs and not args.drawn:
        top, sources, unmatched = proofs[args.id]
        test = "proof"
        print(f"mutant {args.id}: proving {top} equivalent, limit {args.proof_limit} s", flush=True)
        result, reason = prove(copy, top, sources.split(), unmatched.split(), log, args.proof_limit)
    elif test.startswith("top_"):
        result, reason = run_top(copy, test, work / f"{args.id}.build.log", log, args.test_limit)
    else:
        print(f"mutant {args.id}: running {test} on the copy, limit {args.test_limit} s", flush=True)
        code = run(["make", "-s", f"test-{test}", "COVERAGE=1"], copy, log, args.test_limit)
        result, reason = judge(copy, code, log, args.test_limit)
    seconds = time.monotonic() - start
    print(f"mutant {args.id}: {result} ({reason}) after {seconds:.0f} s, log {log}")
    (work / f"{args.id}.result").write_text(f"{result}\t{test}\t{reason}\t{seconds:.0f}\n")
    if result in ("killed", "equivalent"):
        shutil.rmtree(copy, ignore_errors=True)
        return 0
    return 1


if __name__ == "__main__":
    sys.exit(main())
