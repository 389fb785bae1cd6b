#!/usr/bin/env python3
"""Committed channel cases check."""
import filecmp
import os
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
CASES = os.path.join(ROOT, "dv", "tests", "cases")


def read_meta(folder):
    meta = {}
    with open(os.path.join(folder, "meta.txt")) as handle:
        for line in handle:
            key, _, value = line.partition(" = ")
            meta[key.strip()] = value.strip()
    return meta


def check_crossover(name, folder):
    """A 100BASE-TX case carries the far end only from its pair A to the receive pair B."""
    if read_meta(folder).get("crossover") != "1":
        return 0
    files = set(os.listdir(folder))
    failures = 0
    for required in ("cross_1_0.txt", "next_1_0.txt"):
        if required not in files:
            print(f"check_cases: {name}: crossover case lacks {required}")
            failures += 1
    for file in sorted(files):
        if file.startswith("through_") or (file.startswith("cross_") and file != "cross_1_0.txt"):
            print(f"check_cases: {name}: crossover case holds the extra far-end path {file}")
            failures += 1
    print(f"check_cases: {name}: crossover paths checked", flush=True)
    return failures


def main():
    failures = 0
    with tempfile.TemporaryDirectory() as scratch:
        # Regenerate every case into a scratch folder
        print("check_cases: regenerating", flush=True)
        subprocess.run([sys.executable, os.path.join(ROOT, "dv", "channel", "gen_channels.py"), "--out", scratch],
                       check=True)

        # Compare the generated and the committed folders file by file
        names = sorted(os.listdir(scratch))
        committed = sorted(name for name in os.listdir(CASES) if os.path.isdir(os.path.join(CASES, name)))
        for name in sorted(set(committed) - set(names)):
            print(f"check_cases: committed case {name} is not generated")
            failures += 1
        for name in names:
            fresh = sorted(os.listdir(os.path.join(scratch, name)))
            folder = os.path.join(CASES, name)
            if not os.path.isdir(folder):
                print(f"check_cases: {name}: missing in dv/tests/cases")
                failures += 1
                continue
            extra = sorted(set(os.listdir(folder)) - set(fresh))
            _, mismatch, errors = filecmp.cmpfiles(os.path.join(scratch, name), folder, fresh, shallow=False)
            for file in mismatch + errors + extra:
                print(f"check_cases: {name}/{file} differs from the generator")
            failures += len(mismatch) + len(errors) + len(extra)
            print(f"check_cases: {name}: {len(fresh)} files compared", flush=True)
            failures += check_crossover(name, folder)

    print("PASS" if failures == 0 else f"FAIL: {failures} files differ")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
