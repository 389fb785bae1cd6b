#!/usr/bin/env python3
"""Run the registered tests and print a pass/fail summary.

Each dv/tests/*.tests file holds one test per line as "name: command",
run from the repository root. A test passes when its command exits 0.
Known failures are listed in dv/tests/known_failures.txt as
"name: reason"; they run and are reported, but do not fail the suite.
Tests that call the same script share its build folder, so they run one
after another; different scripts run in parallel.
"""
import argparse
import glob
import os
import shlex
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor


def read_tests(root, suite="tests"):
    tests = []
    pattern = "*.tests" if suite == "tests" else "long.list"
    for path in sorted(glob.glob(os.path.join(root, "dv", "tests", pattern))):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                if ":" not in line:
                    sys.exit(f"{path}:{number}: unparsed line: {line}")
                name, command = line.split(":", 1)
                tests.append((name.strip(), command.strip()))
    return tests


def read_known(root):
    known = {}
    path = os.path.join(root, "dv", "tests", "known_failures.txt")
    if os.path.exists(path):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                if ":" not in line:
                    sys.exit(f"{path}:{number}: unparsed line: {line}")
                name, reason = line.split(":", 1)
                known[name.strip()] = reason.strip()
    return known


def group_key(command):
    words = shlex.split(command)
    for word in words:
        # Each mutant group builds its copies in folders of its own, so the groups run in parallel
        if word == "dv/mutants/run.py":
            return command
        if word.endswith((".sh", ".py")):
            return word
    return command


def run_one(name, command, log_path, timeout):
    start = time.time()
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(command, shell=True, stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
    return code, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("patterns", nargs="*", help="run only tests whose name contains one of these")
    parser.add_argument("--long", action="store_true", help="run the long list instead of the CI suite")
    parser.add_argument("--log-dir", default="build/logs")
    parser.add_argument("--timeout", type=int, default=1500, help="seconds per test")
    parser.add_argument("--jobs", type=int, default=max(1, min(4, (os.cpu_count() or 2) // 2)),
                        help="groups run at the same time")
    args = parser.parse_args()

    root = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
    os.chdir(root)
    suite = "long" if args.long else "tests"
    tests = read_tests(root, suite)
    known = read_known(root)
    if args.patterns:
        tests = [t for t in tests if any(p in t[0] for p in args.patterns)]
    if not tests:
        print("no tests selected")
        print("0 passed, 1 failed")
        return 1
    for name in known:
        if name not in [t[0] for t in read_tests(root) + read_tests(root, "long")]:
            print(f"known_failures.txt names a test that does not exist: {name}")
            print("0 passed, 1 failed")
            return 1

    os.makedirs(args.log_dir, exist_ok=True)
    passed, failed, known_failed, known_passed = [], [], [], []
    lock = threading.Lock()
    groups = {}
    for index, (name, command) in enumerate(tests, 1):
        groups.setdefault(group_key(command), []).append((index, name, command))
    print(f"running {len(tests)} tests in {len(groups)} groups, {args.jobs} at a time", flush=True)

    def run_group(members):
        for index, name, command in members:
            log_path = os.path.join(args.log_dir, name + ".log")
            with lock:
                print(f"[{index}/{len(tests)}] {name} ...", flush=True)
            code, seconds = run_one(name, command, log_path, args.timeout)
            ok = code == 0
            with lock:
                if name in known:
                    status = "known failure, passed" if ok else "known failure"
                    (known_passed if ok else known_failed).append(name)
                else:
                    status = "pass" if ok else f"FAIL ({code})"
                    (passed if ok else failed).append(name)
                print(f"[{index}/{len(tests)}] {name}: {status} in {seconds:.1f} s", flush=True)
                if not ok and name not in known:
                    with open(log_path) as log:
                        tail = log.readlines()[-25:]
                    sys.stdout.write("".join("    " + line for line in tail))
                    sys.stdout.flush()

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for future in [pool.submit(run_group, members) for members in groups.values()]:
            future.result()

    for name in known_failed:
        print(f"known failure: {name}: {known[name]}")
    for name in known_passed:
        print(f"listed as known failure but passed: {name}")
    for name in failed:
        print(f"failed: {name}")
    print(f"known failures that ran and failed, not counted below: {len(known_failed)}")
    print(f"{len(passed) + len(known_passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
