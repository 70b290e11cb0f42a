#!/usr/bin/env python3
"""Run make test-<name> for each named test and summarize."""

import argparse
import os
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


def read_known(path):
    """Map each listed name to its reason, from 'name: reason' lines."""
    known = {}
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if line.strip() and not line.startswith("#"):
            name, sep, reason = line.partition(":")
            if not sep or not reason.strip() or " " in name.strip():
                sys.exit(f"{path}:{number}: expected 'name: reason'")
            known[name.strip()] = reason.strip()
    return known


def known_matches(log, reason):
    """A reason that starts with a mutant result holds only when the log ends in that result."""
    result = reason.split(",")[0].strip()
    if result not in ("survived", "equivalent"):
        return True
    text = log.read_text(errors="replace") if log.exists() else ""
    return any(line.startswith("mutant ") and f": {result} (" in line for line in text.splitlines())


def run(name, logs, timeout, env):
    start = time.monotonic()
    status = launch(name, logs, timeout, env)
    return name, status, time.monotonic() - start


def launch(name, logs, timeout, env):
    with open(logs / f"{name}.log", "w") as log:
        proc = subprocess.Popen(["make", "-s", f"test-{name}"], cwd=ROOT, env=env, stdout=log,
                                stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # Kill the whole group, because make leaves its children behind
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return f"time-out after {timeout} s"
    return "pass" if code == 0 else f"exit {code}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tests", nargs="*")
    parser.add_argument("--known", type=Path, default=ROOT / "dv" / "known_failures.txt")
    parser.add_argument("--logs", type=Path, default=ROOT / "build" / "infra" / "tests")
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)), help="tests at a time, one per core")
    parser.add_argument("-t", "--timeout", type=int, default=900, help="limit per test in seconds")
    parser.add_argument("-k", "--only", action="append", default=[], help="run tests whose name contains this")
    args = parser.parse_args()

    # Check the list
    tests = [name for name in args.tests if not args.only or any(part in name for part in args.only)]
    if len(set(args.tests)) != len(args.tests) or not tests:
        print("test list is empty or names a test twice")
        print("0 passed, 1 failed")
        return 1
    known = read_known(args.known)
    for name in sorted(set(known) - set(args.tests)):
        print(f"note: {name} is listed in {args.known.name} but not registered here")

    # Run the tests, keeping command-line variables but not the parent's jobserver
    env = dict(os.environ)
    flags = env.pop("MAKEFLAGS", "").split()
    env["MAKEFLAGS"] = " ".join(word for word in flags if not word.startswith(("-j", "--jobserver")))
    for key in ("MFLAGS", "MAKELEVEL"):
        env.pop(key, None)
    args.logs.mkdir(parents=True, exist_ok=True)
    print(f"running {len(tests)} tests, {args.jobs} at a time, {args.timeout} s each, logs in {args.logs}",
          flush=True)
    passed, failed, known_failed = [], [], []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run, name, args.logs, args.timeout, env) for name in tests]
        for job in as_completed(jobs):
            name, status, seconds = job.result()
            if status == "pass":
                passed.append(name)
                print(f"PASS   {name} {seconds:.0f} s" + (" (listed as a known failure)" if name in known else ""),
                      flush=True)
            elif name in known and known_matches(args.logs / f"{name}.log", known[name]):
                known_failed.append(name)
                print(f"KNOWN  {name} {seconds:.0f} s ({status})", flush=True)
            else:
                failed.append(name)
                print(f"FAIL   {name} {seconds:.0f} s ({status}), log {args.logs / name}.log", flush=True)
                tail = (args.logs / f"{name}.log").read_text(errors="replace").splitlines()[-30:]
                print("\n".join("    " + line for line in tail), flush=True)

    # Summarize
    for name in sorted(known_failed):
        print(f"known failure: {name}: {known[name]}")
    for name in sorted(failed):
        print(f"failed: {name}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
