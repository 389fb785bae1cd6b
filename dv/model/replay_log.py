#!/usr/bin/env python3
"""Replay a logged run through the reference model."""
import argparse
import os
import sys
import tempfile

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from alphard_model.replay import LogError, replay, write_log  # noqa: E402


def report(path, mismatch):
    if mismatch is None:
        print(f"replay: {path}: every logged output matches")
        return 0
    print(f"replay: {path}: first mismatch")
    print(f"  clock     {mismatch['clock']}")
    print(f"  unit      {mismatch['unit']} of end {mismatch['end']} pair {mismatch['pair']}")
    for clock, adc, symbols in mismatch["stimulus"]:
        print(f"  stimulus  clock {clock}: adc {adc[0]} {adc[1]}, symbols {symbols[0]} {symbols[1]}")
    print(f"  expected  {mismatch['expected'][0]} {mismatch['expected'][1]}")
    print(f"  seen      {mismatch['seen'][0]} {mismatch['seen'][1]}")
    return 1


def self_test():
    """Replay a log of the model itself, then the same log with one corrupted value."""
    failures = 0
    with tempfile.TemporaryDirectory() as scratch:
        clean = os.path.join(scratch, "clean.log")
        print("replay self-test: writing a clean log of 400 clocks", flush=True)
        write_log(clean, 400)
        mismatch = replay(clean)
        print(f"replay self-test: clean log: {'no mismatch' if mismatch is None else 'mismatch'}", flush=True)
        failures += mismatch is not None

        faulty = os.path.join(scratch, "faulty.log")
        print("replay self-test: writing a log with eq_err corrupted in clock 250", flush=True)
        write_log(faulty, 400, fault=(250, "eq_err"))
        mismatch = replay(faulty)
        found = mismatch is not None and mismatch["clock"] == 250 and mismatch["unit"] == "eq_err"
        report(faulty, mismatch)
        failures += not found
    print("PASS" if failures == 0 else "FAIL")
    return 0 if failures == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log", nargs="?", help="replay log written by the top-level testbench")
    parser.add_argument("--self-test", action="store_true", help="check the replay on logs of the model itself")
    args = parser.parse_args()
    if args.self_test:
        return self_test()
    if not args.log:
        parser.error("give a log or --self-test")
    try:
        return report(args.log, replay(args.log))
    except (LogError, OSError) as error:
        print(f"replay: FAIL: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
