#!/usr/bin/env python3
"""Echo target check on the 100 m-class channel."""
import os
import sys
from multiprocessing import Pool

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from study import CASE, candidates, settings_of  # noqa: E402
from alphard_model.channel import Case  # noqa: E402
from alphard_model.receiver import run_echo  # noqa: E402

TARGET_DB = 45.0
SYMBOLS = 1 << 18
PGA_CODE = 28
FORMATS = ("specified", "F6 S12 EC10 N8")
# The RTL implements the proposed format; the starting format is run for comparison only
CHECKED = ("F6 S12 EC10 N8",)


def job(exact):
    rows = [row for row in candidates() if row["name"] in FORMATS]
    label = "double" if exact else "fixed"
    print(f"check_echo: {label} run of {SYMBOLS} symbols at PGA code {PGA_CODE}", flush=True)
    figures = run_echo(Case(CASE), settings_of(rows, exact), symbols=SYMBOLS, pga_code=PGA_CODE, exact=exact,
                       progress=1 << 15)
    return [(f"{row['name']}, {label}", float(value)) for row, value in zip(rows, figures)]


def main():
    with Pool(2) as pool:
        results = pool.map(job, (False, True))
    failures = 0
    for name, figure in (item for result in results for item in result):
        passed = figure >= TARGET_DB
        if not name.startswith(CHECKED):
            print(f"check_echo: {name}: {figure:.1f} dB (starting format, not checked)")
            continue
        failures += not passed
        print(f"check_echo: {name}: {figure:.1f} dB, target {TARGET_DB:.0f} dB: {'met' if passed else 'MISSED'}")
    print("PASS" if failures == 0 else f"FAIL: {failures} of the figures miss the echo target")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
