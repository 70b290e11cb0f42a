#!/usr/bin/env python3
"""Regression runner."""

import argparse
import os
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
LOG_DIR = ROOT / "build" / "infra" / "tests"
DEFAULT_TIMEOUT = 900
TAIL_LINES = 40

print_lock = threading.Lock()


def report(line):
    with print_lock:
        print(line, flush=True)


def read_known_failures(path):
    """Return {name: reason}. A line that does not parse stops the run."""
    known = {}
    if not path.exists():
        return known
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        name, sep, reason = line.partition(":")
        name = name.strip()
        reason = reason.strip()
        if not sep or not name or not reason or " " in name:
            sys.exit(f"{path.name}:{number}: expected 'name: reason', got '{raw}'")
        if name in known:
            sys.exit(f"{path.name}:{number}: {name} listed twice")
        known[name] = reason
    return known


def make_environment():
    # Drop the parent make's flags so each test runs as a fresh top-level make
    # and does not look for a jobserver that the runner cannot pass on.
    env = dict(os.environ)
    for key in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        env.pop(key, None)
    return env


def run_one(name, timeout, env):
    log_path = LOG_DIR / f"{name}.log"
    start = time.monotonic()
    with open(log_path, "w") as log:
        proc = subprocess.Popen(
            ["make", "-s", f"test-{name}"],
            cwd=ROOT,
            env=env,
            stdout=log,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            code = proc.wait(timeout=timeout)
            status = "pass" if code == 0 else f"exit {code}"
        except subprocess.TimeoutExpired:
            # Kill the whole process group because make leaves its children behind
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            status = f"timeout after {timeout} s"
    return name, status, time.monotonic() - start, log_path


def tail(path, count):
    try:
        lines = path.read_text(errors="replace").splitlines()
    except OSError as error:
        return [f"(log unreadable: {error})"]
    return lines[-count:]


def main():
    parser = argparse.ArgumentParser(
        description="Run make test-<name> for each test and summarize.")
    parser.add_argument("tests", nargs="*", help="test names (from TESTS)")
    parser.add_argument("-j", "--jobs", type=int,
                        default=max(1, (os.cpu_count() or 2) // 2),
                        help="tests run in parallel (default nproc/2)")
    parser.add_argument("-t", "--timeout", type=int,
                        default=int(os.environ.get("SBP_TEST_TIMEOUT", DEFAULT_TIMEOUT)),
                        help="wall-clock limit per test in seconds")
    parser.add_argument("-k", "--only", action="append", default=[],
                        help="run only tests whose name contains this text")
    args = parser.parse_args()

    # Check the test list
    tests = list(args.tests)
    duplicates = sorted({name for name in tests if tests.count(name) > 1})
    if duplicates:
        sys.exit(f"tests registered more than once: {' '.join(duplicates)}")
    if args.only:
        tests = [name for name in tests if any(part in name for part in args.only)]
    if not tests:
        print("no tests registered or selected")
        print("0 passed, 0 failed")
        return 1

    known = read_known_failures(KNOWN_FAILURES)
    for name in sorted(set(known) - set(args.tests)):
        report(f"note: {name} is listed in known_failures.txt but not registered")

    # Run the tests
    LOG_DIR.mkdir(parents=True, exist_ok=True)
    env = make_environment()
    report(f"running {len(tests)} tests, {args.jobs} at a time, "
           f"{args.timeout} s limit each, logs in build/infra/tests/")
    passed, failed, known_failed = [], [], []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, name, args.timeout, env) for name in tests]
        for future in as_completed(futures):
            name, status, seconds, log_path = future.result()
            if status == "pass":
                passed.append(name)
                note = " (listed as a known failure)" if name in known else ""
                report(f"PASS   {name} ({seconds:.0f} s){note}")
            elif name in known:
                known_failed.append(name)
                report(f"KNOWN  {name} ({status}, {seconds:.0f} s)")
            else:
                failed.append(name)
                report(f"FAIL   {name} ({status}, {seconds:.0f} s), last lines of the log:")
                report("\n".join("    " + line for line in tail(log_path, TAIL_LINES)))

    # Summarize
    for name in sorted(known_failed):
        print(f"known failure: {name}: {known[name]}")
    for name in sorted(failed):
        print(f"failed: {name} (log build/infra/tests/{name}.log)")
    print(f"{len(passed)} passed, {len(failed)} failed", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
