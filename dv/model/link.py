#!/usr/bin/env python3
"""Back-to-back link run of the reference model."""
import argparse
import dataclasses
import json
import os
import sys
import time

# Keep NumPy on one thread, the arrays are too small to gain from more
for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from alphard_model.afe import BLW_BITS, BLW_FRAC, BLW_UNIT_FRAC  # noqa: E402
from alphard_model.canceller import tap_widths  # noqa: E402
from alphard_model.channel import Case  # noqa: E402
from alphard_model.link import ROWS, Link, Schedule  # noqa: E402
from alphard_model.channel import GRID_FS  # noqa: E402
from alphard_model.timedlink import MASTER_START_FS, Acquisition, TimedLink  # noqa: E402
from alphard_model.timing import CODES  # noqa: E402

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
GIGABIT = ("short_5m", "long_100m", "long_100m_refl")
BLW_LIMIT = (1 << (BLW_BITS - 1)) - 1
BLW_PER_LSB = 1 << (BLW_FRAC + BLW_UNIT_FRAC)


def parse_schedule(pairs):
    schedule = Schedule()
    for pair in pairs or []:
        key, value = pair.split("=", 1)
        current = getattr(schedule, key)
        if isinstance(current, tuple):
            value = tuple(type(current[0])(item) for item in value.split(","))
        else:
            value = type(current)(value)
        setattr(schedule, key, value)
    return schedule


def case_folder(name):
    return name if os.path.isdir(name) else os.path.join(ROOT, "dv", "tests", "cases", name)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("cases", nargs="*", default=list(GIGABIT), help="channel case names or folders")
    parser.add_argument("--twin", action="store_true", help="run the double-precision twin")
    parser.add_argument("--set", nargs="*", metavar="KEY=VALUE", help="schedule fields to change")
    parser.add_argument("--data", type=int, default=(1 << 15) + 2048,
                        help="clocks of PCS data after the later switch")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ec-widths", help="used widths of the 12 EC segments, comma separated")
    parser.add_argument("--next-widths", help="used widths of the 5 NEXT segments, comma separated")
    parser.add_argument("--out", help="JSON result file")
    parser.add_argument("--ppm", type=float, nargs="*",
                        help="slave frequency offsets in ppm: run the timed link with the slave's loop")
    parser.add_argument("--phases", type=int, default=8, help="initial slave phases per case and offset")
    parser.add_argument("--w1-only", action="store_true", help="stop the timed link at the end of the slave's W1")
    parser.add_argument("--acq", nargs="*", metavar="KEY=VALUE", help="acquisition fields of the timed link to change")
    parser.add_argument("--min-passed", type=int, metavar="N",
                        help="pass the timed link when at least N runs pass instead of every run")
    parser.add_argument("--levels", action="store_true",
                        help="stop at the master's W2 start and give both ends' level logs")
    args = parser.parse_args()
    if args.min_passed is not None and (args.ppm is None or args.min_passed < 1):
        parser.error("--min-passed needs --ppm and a count of at least 1")
    if args.ppm is not None:
        return timed(args)
    if args.levels:
        return levels(args)

    schedule = parse_schedule(args.set)
    start = time.time()
    widths = [None if text is None else tap_widths([int(item) for item in text.split(",")], taps)
              for text, taps in ((args.ec_widths, 96), (args.next_widths, 40))]
    link = Link([Case(case_folder(name)) for name in args.cases], schedule, exact=args.twin,
                data_clocks=args.data, seed=args.seed, ec_widths=widths[0], next_widths=widths[1])
    label = "twin" if args.twin else "fixed point"
    print(f"link: {', '.join(args.cases)}, {label}, {link.clocks} clocks", flush=True)
    results = link.run()
    elapsed = time.time() - start
    failures = 0

    # Give the FFE's gain at DC over its cursor tap, whose sign the baseline loop takes
    coef = np.asarray(link.slice.ffe.coef, dtype=np.float64)
    dc_ratio = coef.sum(axis=1) / coef[:, link.slice.ffe.cursor]
    for index, result in enumerate(results):
        result["ffe dc over cursor, %"] = (100 * dc_ratio[ROWS * index:ROWS * index + ROWS]).tolist()
    for result in results:
        print(f"link: {result['case']} ({label}), rows master A-D then slave A-D")
        for key, value in result.items():
            if key in ("case", "exact"):
                continue
            shown = np.round(value, 1).tolist() if isinstance(value, list) and value and \
                isinstance(value[0], float) else value
            print(f"link:   {key} = {shown}")
        # Count a baseline integrator that reached its limit as a failure, because the loop then ran away
        peak = max(result["peak blw_acc"])
        bounded = peak < BLW_LIMIT
        print(f"link: {result['case']}: baseline loop {'bounded' if bounded else 'AT ITS LIMIT'}, "
              f"largest estimate {peak / BLW_PER_LSB:.2f} ADC LSB")
        failures += not (result["linked"] and bounded)
        print(f"link: {result['case']}: {'linked' if result['linked'] else 'NOT LINKED'}")
    print(f"link: {elapsed:.0f} s")
    if args.out:
        os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
        with open(args.out, "w") as handle:
            json.dump(dict(schedule=dataclasses.asdict(schedule), results=results, seconds=elapsed), handle,
                      indent=1)
    print("PASS" if failures == 0 else f"FAIL: {failures} of {len(results)} cases did not link")
    return 0 if failures == 0 else 1


def levels(args):
    """Far-end and echo logs of both ends at the first equalizer start of each, from the fixed-phase link."""
    schedule = parse_schedule(args.set)
    start = time.time()
    link = Link([Case(case_folder(name)) for name in args.cases], schedule, exact=args.twin, seed=args.seed,
                data_clocks=0)
    label = "twin" if args.twin else "fixed point"
    stop = link.timeline.m_w2_train + 1
    print(f"link: {', '.join(args.cases)}, {label}, level logs at clock {stop - 1}", flush=True)
    link.run(until=stop)
    failures = 0
    for index, name in enumerate(args.cases):
        rows = slice(ROWS * index, ROWS * index + ROWS)
        far = link.agc.log["far"][rows]
        echo = link.agc.log["echo"][rows]
        print(f"link: {name} ({label}): log_far master {far[:4].tolist()} slave {far[4:].tolist()}, "
              f"log_echo master {echo[:4].tolist()} slave {echo[4:].tolist()}, PGA {link.pga[rows].tolist()}")
        # A log that no measurement wrote means the windows missed it
        failures += int((far == 0).any() or (echo[:4] == 0).any())
    print(f"link: {time.time() - start:.0f} s")
    print("PASS" if failures == 0 else f"FAIL: {failures} cases without a measured log")
    return 0 if failures == 0 else 1


def timed(args):
    """Timed link of every case, offset and initial slave phase in one batch."""
    schedule = parse_schedule(args.set)
    if args.w1_only:
        # Shorten the later windows to save memory, because nothing after the slave's W1 is run
        given = {pair.split("=", 1)[0] for pair in args.set or []}
        for name in ("t_w2", "t_w3", "t_w4"):
            if name not in given:
                setattr(schedule, name, 4096)
    started = time.time()
    cases = [Case(case_folder(name)) for name in args.cases]
    instances = []
    for index, case in enumerate(cases):
        best = case.best_phase("through_0")
        for ppm in args.ppm:
            for k in range(args.phases):
                # Start the slave so its pair A samples half a symbol from the best phase, then on a grid
                phase = (64 + k * CODES // args.phases) % CODES
                start_fs = MASTER_START_FS + ((best + phase) % CODES) * GRID_FS
                instances.append((index, int(round(ppm * 1000)), start_fs))
    acquisition = Acquisition()
    for pair in args.acq or []:
        key, value = pair.split("=", 1)
        current = getattr(acquisition, key)
        if isinstance(current, tuple):
            kind = type(current[0]) if current else int
            value = tuple(kind(item) for item in value.split(","))
        elif isinstance(current, bool):
            value = value in ("1", "true", "True")
        else:
            value = type(current)(value)
        setattr(acquisition, key, value)
    link = TimedLink(cases, instances, schedule, exact=args.twin, acquisition=acquisition, data_clocks=args.data,
                     seed=args.seed)
    label = "twin" if args.twin else "fixed point"
    print(f"link: {', '.join(args.cases)}, {label}, offsets {args.ppm} ppm, {args.phases} phases, "
          f"{len(instances)} instances, {link.clocks} clocks", flush=True)
    if args.w1_only:
        link.run(until=link.timeline.s_tx2 + 2, w1_only=True)
        results = link.w1_results()
    else:
        results = link.timed_results(link.run())
    failures = 0
    for entry in results:
        print("link: " + ", ".join(f"{key} {value}" for key, value in entry.items()), flush=True)
        failures += not entry["passed"]
    elapsed = time.time() - started
    print(f"link: {elapsed:.0f} s")
    if args.out:
        os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
        with open(args.out, "w") as handle:
            json.dump(dict(schedule=dataclasses.asdict(schedule), acquisition=dataclasses.asdict(link.acq),
                           results=results, seconds=elapsed), handle, indent=1)
    if args.min_passed is None:
        print("PASS" if failures == 0 else f"FAIL: {failures} of {len(results)} runs")
        return 0 if failures == 0 else 1

    # Count the passed runs against the floor
    passed = len(results) - failures
    verdict = "PASS" if passed >= args.min_passed else "FAIL"
    print(f"{verdict}: {passed} of {len(results)} runs passed, at least {args.min_passed} required")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
