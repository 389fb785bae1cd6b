#!/usr/bin/env python3
# Line, branch and cover-point coverage of the RTL over the registered tests

import argparse
import concurrent.futures
import os
import re
import shutil
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import process_tree  # noqa: E402
import run_tests  # noqa: E402

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
COPY_FOLDERS = ["rtl", "dv", "sw"]
AIM = 90.0

# Scripts that build and run a Verilator testbench of the RTL
SIMULATION_SCRIPTS = {
    "dv/tests/unit/afe/run.sh", "dv/tests/unit/timing/run.sh", "dv/tests/unit/canc/run.sh",
    "dv/tests/unit/eq/run.sh", "dv/tests/unit/seq/run.sh", "dv/tests/unit/diag/run.sh",
    "dv/tests/regs/run.sh", "dv/tests/unit/tx/run_tx.sh", "dv/tests/unit/deskew/run_deskew.sh",
    "dv/tests/unit/deskew/run_chain.sh", "dv/mutants/tests/run_seq.sh", "dv/tb/run.sh",
    "dv/model/replay_run.py",
}

# Tests left out, each with its reason
LEFT_OUT = {
    "replay_b2b_long_100m": "the simulation of top_b2b_long_100m again, with snapshots, and 25 minutes of replay",
}

POINT = re.compile(r"^C '(.*)' (\d+)$")


def selected_tests():
    tests = []
    for name, command in run_tests.read_tests(ROOT):
        scripts = set()
        for words in run_tests.simple_commands(command):
            scripts.update(os.path.normpath(word) for word in words if word.endswith((".sh", ".py")))
        if name not in LEFT_OUT and scripts & SIMULATION_SCRIPTS:
            tests.append((name, command))
    return tests


def make_copy(path):
    if os.path.exists(path):
        shutil.rmtree(path)
    os.makedirs(path)
    for folder in COPY_FOLDERS:
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(path, folder))


def collect(copy, data, name):
    """Move every coverage file that the test wrote into the data folder."""
    found = 0
    for folder, _, files in os.walk(copy):
        for file in files:
            if file == "coverage.dat":
                found += 1
                shutil.move(os.path.join(folder, file), os.path.join(data, f"{name}.{found}.dat"))
    return found


def run_group(number, group, work, env, timeout, lock, results):
    copy = os.path.join(work, f"copy{number}")
    make_copy(copy)
    for name, command in group:
        log_path = os.path.join(work, "logs", name + ".log")
        start = time.time()
        with open(log_path, "w") as log:
            code = process_tree.run(command, log, timeout, cwd=copy, env=env)
        files = collect(copy, os.path.join(work, "data"), name)
        with lock:
            results[name] = (code, files)
            status = "pass" if code == 0 else f"fail ({code})"
            print(f"coverage: {name}: {status}, {files} coverage files, {time.time() - start:.0f} s", flush=True)
    shutil.rmtree(copy, ignore_errors=True)


def read_points(data):
    """Sum the counts of every point over all files, merged across testbenches and instances."""
    points = {}
    for file in sorted(os.listdir(data)):
        with open(os.path.join(data, file), errors="replace") as handle:
            for line in handle:
                match = POINT.match(line.rstrip("\n"))
                if not match:
                    continue
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
                path = fields.get("f", "")
                # Name the file from rtl/ on, because each copy has its own root
                if "rtl/" not in path:
                    continue
                path = path[path.rfind("rtl/"):]
                key = (path, int(fields.get("l", 0)), fields.get("n", ""), fields.get("t", ""), fields.get("o", ""))
                points[key] = points.get(key, 0) + int(match.group(2))
    return points


def report(points, out):
    lines = []
    files = sorted({key[0] for key in points})
    totals = {"line": [0, 0], "branch": [0, 0]}
    lines.append(f"{'file':40s} {'lines':>14s} {'branches':>14s}")
    for path in files:
        row = {}
        for kind in ("line", "branch"):
            counts = [count for key, count in points.items() if key[0] == path and key[3] == kind]
            hit = sum(1 for count in counts if count)
            totals[kind][0] += hit
            totals[kind][1] += len(counts)
            row[kind] = f"{hit}/{len(counts)}" + (f" {100 * hit / len(counts):5.1f}%" if counts else "       ")
        lines.append(f"{path:40s} {row['line']:>14s} {row['branch']:>14s}")
    figures = {kind: 100 * hit / total if total else 0.0 for kind, (hit, total) in totals.items()}
    lines.append(f"{'total':40s} {totals['line'][0]}/{totals['line'][1]} {figures['line']:5.1f}%"
                 f"  {totals['branch'][0]}/{totals['branch'][1]} {figures['branch']:5.1f}%")

    # List the points never reached, for the annotation of the misses
    lines.append("")
    lines.append("points never reached:")
    for key in sorted(key for key, count in points.items() if not count and key[3] in ("line", "branch")):
        lines.append(f"  {key[0]}:{key[1]} {key[3]} {key[4]}")
    with open(out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return figures, lines


def cover_points(data):
    """Counts of the cover properties of the bound checkers, merged over instances."""
    counts = {}
    for file in sorted(os.listdir(data)):
        with open(os.path.join(data, file), errors="replace") as handle:
            for line in handle:
                match = POINT.match(line.rstrip("\n"))
                if not match:
                    continue
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
                if fields.get("t") != "user":
                    continue
                path = fields.get("f", "")
                path = path[path.rfind("dv/"):] if "dv/" in path else path
                key = f"{path}:{fields.get('l')}"
                counts[key] = counts.get(key, 0) + int(match.group(2))
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2, help="groups run at the same time")
    parser.add_argument("--timeout", type=int, default=3000, help="seconds per test")
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--report-only", action="store_true", help="report the data of the last run")
    args = parser.parse_args()
    run_tests.use_venv()
    work = os.path.abspath(args.work)
    data = os.path.join(work, "data")

    if not args.report_only:
        if os.path.exists(work):
            shutil.rmtree(work)
        os.makedirs(os.path.join(work, "logs"))
        os.makedirs(data)

        # Put a verilator in front that adds the coverage options to every build
        verilator = shutil.which("verilator")
        if not verilator:
            print("coverage: verilator not found")
            print("coverage: FAIL")
            return 1
        shim = os.path.join(work, "bin")
        os.makedirs(shim)
        with open(os.path.join(shim, "verilator"), "w") as handle:
            handle.write(f"#!/bin/sh\nexec {verilator} --coverage-line --coverage-user \"$@\"\n")
        os.chmod(os.path.join(shim, "verilator"), 0o755)
        env = run_tests.test_environment()
        env["PATH"] = shim + os.pathsep + env.get("PATH", "")
        # Compile the top-level testbench with one job, because the unit tests run beside it
        env.setdefault("TB_JOBS", "1")

        # Group the tests by build folder, and run the top-level tests in one copy after one build
        tests = selected_tests()
        entries = []
        for index, (name, command) in enumerate(tests, 1):
            folders, targets, undeclared = run_tests.footprint(command)
            if undeclared:
                print(f"coverage: {name}: no build folder declared for {', '.join(undeclared)}")
                print("coverage: FAIL")
                return 1
            entries.append(dict(index=index, name=name, command=command, folders=folders | targets,
                                targets=targets))
        groups = [[(test["name"], test["command"]) for test in group] for group in run_tests.make_groups(entries)]
        top = [group for group in groups if any(run_tests.footprint(command)[1] for _, command in group)]
        groups = [[test for group in top for test in group]] + [group for group in groups if group not in top]
        for name, reason in LEFT_OUT.items():
            print(f"coverage: {name} left out: {reason}")
        print(f"coverage: {len(tests)} tests in {len(groups)} copies, {args.jobs} at a time", flush=True)

        lock = threading.Lock()
        results = {}
        start = time.time()
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = [pool.submit(run_group, number, group, work, env, args.timeout, lock, results)
                       for number, group in enumerate(groups)]
            for future in futures:
                future.result()
        print(f"coverage: tests ran in {time.time() - start:.0f} s", flush=True)
        failed = [name for name, _ in tests if results.get(name, (1, 0))[0] != 0]
        missing = [name for name, _ in tests if not results.get(name, (1, 0))[1] and name not in failed]
    else:
        missing, failed = [], []

    points = read_points(data)
    if not points:
        print("coverage: no coverage data")
        print("coverage: FAIL")
        return 1
    figures, lines = report(points, os.path.join(work, "report.txt"))
    for line in lines[:lines.index("")]:
        print(f"coverage: {line}")
    covers = cover_points(data)
    for key, count in sorted(covers.items()):
        print(f"coverage: cover point {key}: {count}")

    # Fail below the aim, on a cover point never hit and on a test without data
    ok = True
    for name in failed:
        print(f"coverage: {name} failed, and what it wrote still counts")
    for name in missing:
        print(f"coverage: {name} wrote no coverage data")
        ok = False
    for kind, figure in figures.items():
        if figure < AIM:
            print(f"coverage: {kind} coverage {figure:.1f}% is below the {AIM:.0f}% aim")
            ok = False
    if not covers:
        print("coverage: no cover point data")
        ok = False
    for key, count in covers.items():
        if not count:
            print(f"coverage: cover point {key} never hit")
            ok = False
    print(f"coverage: report in {os.path.relpath(os.path.join(work, 'report.txt'), ROOT)}")
    print("coverage: PASS" if ok else "coverage: FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
