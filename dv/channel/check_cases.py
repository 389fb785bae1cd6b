#!/usr/bin/env python3
"""Committed channel cases check."""
import filecmp
import os
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
CASES = os.path.join(ROOT, "dv", "tests", "cases")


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

    print("PASS" if failures == 0 else f"FAIL: {failures} files differ")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
