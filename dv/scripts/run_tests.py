#!/usr/bin/env python3
"""Run the registered tests and print a pass/fail summary.

Each dv/tests/*.tests file holds one test per line as "name: command",
run from the repository root. A test passes when its command exits 0.
Known failures are listed in dv/tests/known_failures.txt as
"name: reason"; they run and are reported, but do not fail the suite.
Tests that call the same script share its build folder, so they run one
after another; different scripts run in parallel. The top-level
testbench is built once per target before its tests, which then run in
parallel.
"""
import argparse
import glob
import heapq
import os
import shlex
import signal
import subprocess
import sys
import threading
import time

TOP_SCRIPT = "dv/tb/run.sh"
MUTANT_SCRIPT = "dv/mutants/run.py"
# Scripts that run the probe testbench through the top-level script
PROBE_USERS = ("dv/model/replay_run.py",)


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


def read_timeouts(root):
    """Per-test time limits in seconds from dv/tests/timeouts.txt, for tests past the default."""
    limits = {}
    path = os.path.join(root, "dv", "tests", "timeouts.txt")
    if os.path.exists(path):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                name, _, value = line.partition(":")
                if not value.strip().isdigit():
                    sys.exit(f"{path}:{number}: unparsed line: {line}")
                limits[name.strip()] = int(value)
    return limits


def group_key(command):
    words = shlex.split(command)
    for index, word in enumerate(words):
        # Each mutant group builds its copies in folders of its own, so the groups run in parallel
        if word == MUTANT_SCRIPT:
            return command
        if word == TOP_SCRIPT and index + 1 < len(words):
            return f"{word} {words[index + 1]}"
        if word in PROBE_USERS:
            return f"{TOP_SCRIPT} probe"
        if word.endswith((".sh", ".py")):
            return word
    return command


def priority(key):
    """Start the top-level builds first, then the mutant groups, then the rest in listed order."""
    if key.startswith(TOP_SCRIPT):
        return 0
    if MUTANT_SCRIPT in key:
        return 1
    return 2


def run_one(command, log_path, timeout):
    start = time.time()
    with open(log_path, "w") as log:
        # Kill the whole process group on a time-out, so that no simulator is left running
        with subprocess.Popen(command, shell=True, stdout=log, stderr=subprocess.STDOUT,
                              start_new_session=True) as process:
            try:
                code = process.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                code = "timeout"
    return code, time.time() - start


class Scheduler:
    """A fixed number of workers that take the most urgent job first; a job may add jobs."""

    def __init__(self, workers):
        self.workers = workers
        self.queue = []
        self.count = 0
        self.busy = 0
        self.condition = threading.Condition()

    def add(self, rank, job):
        with self.condition:
            heapq.heappush(self.queue, (rank, self.count, job))
            self.count += 1
            self.condition.notify()

    def worker(self):
        while True:
            with self.condition:
                while not self.queue and self.busy:
                    self.condition.wait()
                if not self.queue:
                    self.condition.notify_all()
                    return
                _, _, job = heapq.heappop(self.queue)
                self.busy += 1
            try:
                job()
            finally:
                with self.condition:
                    self.busy -= 1
                    self.condition.notify_all()

    def run(self):
        threads = [threading.Thread(target=self.worker) for _ in range(self.workers)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("patterns", nargs="*", help="run only tests whose name contains one of these")
    parser.add_argument("--long", action="store_true", help="run the long list instead of the CI suite")
    parser.add_argument("--log-dir", default="build/logs")
    parser.add_argument("--timeout", type=int, default=1500, help="seconds per test")
    parser.add_argument("--jobs", type=int, default=max(2, os.cpu_count() or 2),
                        help="tests run at the same time")
    args = parser.parse_args()

    root = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
    os.chdir(root)
    suite = "long" if args.long else "tests"
    tests = read_tests(root, suite)
    known = read_known(root)
    limits = read_timeouts(root)
    if args.patterns:
        tests = [t for t in tests if any(p in t[0] for p in args.patterns)]
    if not tests:
        print("no tests selected")
        print("0 passed, 1 failed")
        return 1
    every_name = [t[0] for t in read_tests(root) + read_tests(root, "long")]
    for source, names in (("known_failures.txt", known), ("timeouts.txt", limits)):
        for name in names:
            if name not in every_name:
                print(f"{source} names a test that does not exist: {name}")
                print("0 passed, 1 failed")
                return 1

    os.makedirs(args.log_dir, exist_ok=True)
    passed, failed, known_failed, known_passed = [], [], [], []
    seconds_of = {}
    build_seconds = {}
    lock = threading.Lock()
    groups = {}
    for index, (name, command) in enumerate(tests, 1):
        groups.setdefault(group_key(command), []).append((index, name, command))
    print(f"running {len(tests)} tests in {len(groups)} groups, {args.jobs} at a time", flush=True)
    suite_start = time.time()

    def run_test(member):
        index, name, command = member
        log_path = os.path.join(args.log_dir, name + ".log")
        with lock:
            print(f"[{index}/{len(tests)}] {name} ...", flush=True)
        code, seconds = run_one(command, log_path, limits.get(name, args.timeout))
        ok = code == 0
        with lock:
            seconds_of[name] = (seconds, ok)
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
        return ok

    def run_serial(members):
        for member in members:
            run_test(member)

    def run_top(key, members):
        # Build the target once, then run its tests in parallel; without a build every one fails
        target = key.split()[1]
        log_path = os.path.join(args.log_dir, f"build_{target}.log")
        with lock:
            print(f"[build] {key} ...", flush=True)
        code, seconds = run_one(f"bash {TOP_SCRIPT} {target} --build-only", log_path, args.timeout)
        with lock:
            print(f"[build] {key}: {'done' if code == 0 else f'FAIL ({code})'} in {seconds:.1f} s", flush=True)
            build_seconds[target] = seconds
        if code == 0:
            for member in members:
                scheduler.add(priority(key), lambda member=member: run_test(member))
            return
        with open(log_path) as log:
            tail = log.readlines()[-25:]
        with lock:
            sys.stdout.write("".join("    " + line for line in tail))
            for index, name, _ in members:
                seconds_of[name] = (0.0, False)
                if name in known:
                    known_failed.append(name)
                else:
                    failed.append(name)
                print(f"[{index}/{len(tests)}] {name}: FAIL (no build of {target})", flush=True)

    scheduler = Scheduler(args.jobs)
    for key, members in groups.items():
        if key.startswith(TOP_SCRIPT):
            scheduler.add(priority(key), lambda key=key, members=members: run_top(key, members))
        else:
            scheduler.add(priority(key), lambda members=members: run_serial(members))
    scheduler.run()

    # Keep the build and run times for the test-time table
    with open(os.path.join(args.log_dir, "times.txt"), "w") as handle:
        for target, seconds in build_seconds.items():
            handle.write(f"{seconds:8.1f} build {TOP_SCRIPT} {target}\n")
        for name, (seconds, ok) in sorted(seconds_of.items(), key=lambda item: -item[1][0]):
            handle.write(f"{seconds:8.1f} {'pass' if ok else 'fail'} {name}\n")

    for name in known_failed:
        print(f"known failure: {name}: {known[name]}")
    for name in known_passed:
        print(f"listed as known failure but passed: {name}")
    for name in failed:
        print(f"failed: {name}")
    missing = [name for name, _ in tests if name not in seconds_of]
    for name in missing:
        print(f"failed: {name} did not run")
    print(f"known failures that ran and failed, not counted below: {len(known_failed)}")
    print(f"{len(passed) + len(known_passed)} passed, {len(failed) + len(missing)} failed "
          f"in {time.time() - suite_start:.0f} s")
    return 1 if failed or missing else 0


if __name__ == "__main__":
    sys.exit(main())
