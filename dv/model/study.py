#!/usr/bin/env python3
"""Fixed-point study of the revised receiver on the gigabit channels."""
import argparse
import dataclasses
import json
import os
import sys
import time
from multiprocessing import Pool

# Keep NumPy on one thread, the arrays are too small to gain from more
for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from alphard_model.channel import Case  # noqa: E402
from alphard_model.link import Link, Schedule  # noqa: E402

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
GIGABIT = ("short_5m", "long_100m", "long_100m_refl")
SEGMENT = 8
MARGIN_DB = 1.0
TARGET_DB = 45.0
# Shortened windows of the quantity runs, with the gear timers of the full schedule
SHORT = dict(t_w1=1 << 15, t_w2=1 << 16, t_w3=1 << 16, t_w4=1 << 15)
# Each quantity of the format table in double precision alone, then all of them, on long_100m
QUANTITIES = (
    ("fixed point", False, {}),
    ("twin", True, {}),
    ("ADC path, fine gain", False, dict(exact_units="afe")),
    ("FFE input", False, dict(ffe_x_frac=10)),
    ("FFE coefficient", False, dict(ffe_c_extra=12)),
    ("canceller", False, dict(exact_units="canceller")),
    ("canceller error", False, dict(cerr_extra=6)),
    ("DFE coefficient", False, dict(dfe_extra=8)),
    ("all of these", False, dict(exact_units="afe,canceller", ffe_x_frac=10, ffe_c_extra=12, cerr_extra=6,
                                 dfe_extra=8)),
)


def run(job):
    exact, ec_widths, next_widths, dfe_extra, label = job
    cases = [Case(os.path.join(ROOT, "dv", "tests", "cases", name)) for name in GIGABIT]
    print(f"study: {label} link run on {', '.join(GIGABIT)}", flush=True)
    link = Link(cases, Schedule(dfe_extra=dfe_extra), exact=exact, ec_widths=ec_widths, next_widths=next_widths)
    return label, link.run()


def run_quantity(job):
    label, exact, settings = job
    schedule = Schedule(**SHORT, **settings)
    print(f"study: {label} link run on long_100m", flush=True)
    started = time.time()
    link = Link([Case(os.path.join(ROOT, "dv", "tests", "cases", "long_100m"))], schedule, exact=exact,
                data_clocks=(1 << 15) + 2048, progress=0)
    result = link.run()[0]
    print(f"study: {label} done, {time.time() - started:.0f} s", flush=True)
    return label, settings, result


def quantities(choice, settings):
    """Slicer SNR on long_100m with each chosen quantity in double precision alone, one link run each."""
    jobs = [job for job in QUANTITIES if not choice or job[0] in choice]
    jobs += [(f"set {text}", False, dict(pair.split("=", 1) for pair in text.split())) for text in settings]
    jobs = [(label, exact, {key: type(getattr(Schedule(), key))(value) for key, value in fields.items()})
            for label, exact, fields in jobs]
    with Pool(2) as pool:
        done = pool.map(run_quantity, jobs)
    twin = next((result["snr"] for label, _, result in done if label == "twin"), None)
    fixed = next((result["snr"] for label, _, result in done if label == "fixed point"), None)
    print("study: slicer SNR on long_100m (master A-D, slave A-D), errors, worst pair below the twin, "
          "mean recovered over the fixed point")
    for label, settings, result in done:
        snr = np.asarray(result["snr"])
        line = f"  {label:22s} " + " ".join(f"{value:5.1f}" for value in snr) + f"   errors {sum(result['errors'])}"
        if twin is not None:
            line += f"   below twin {np.max(np.asarray(twin) - snr):5.1f} dB"
        if fixed is not None:
            line += f"   recovered {np.mean(snr - np.asarray(fixed)):5.1f} dB"
        print(line, flush=True)
    return done


def bits_for(value):
    """Two's complement width that holds +-value."""
    return int(np.ceil(np.log2(np.asarray(value) + 1))) + 1


def taper(results, taps, key):
    """Used width per segment of SEGMENT taps from the largest used value over the channels of the twin."""
    largest = np.max([np.reshape(result[key], (-1, taps)).max(axis=0) for result in results], axis=0)
    widths = []
    for start in range(0, taps, SEGMENT):
        widths.append(bits_for(largest[start:start + SEGMENT].max()))
    return largest, widths


def expand(widths, taps):
    return np.repeat(widths, SEGMENT)[:taps]


def table(runs):
    print("study: slicer SNR per pair in link (master A-D, slave A-D)")
    for label, results in runs.items():
        for result in results:
            snr = " ".join(f"{value:5.1f}" for value in result["snr"])
            print(f"  {label:14s} {result['case']:15s} {snr}   errors {sum(result['errors'])}")
    print("study: echo cancellation at the end of each canceller window")
    for label, results in runs.items():
        for result in results:
            master = " ".join(f"{value:5.1f}" for value in result["echo master W3 end"][:4])
            slave = " ".join(f"{value:5.1f}" for value in result["echo slave W2 end"][4:])
            print(f"  {label:14s} {result['case']:15s} master {master}   slave {slave}")
    print("study: peaks over the run (twin, unsaturated)")
    for result in runs.get("twin", []):
        peaks = {key[5:]: max(result[key]) for key in result if key.startswith("peak ")}
        print(f"  {result['case']:15s} " + ", ".join(f"{key} {value:.0f}" for key, value in peaks.items()))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--results", nargs="*", help="JSON files of link.py runs to use instead of new runs")
    parser.add_argument("--no-taper-run", action="store_true", help="skip the fixed-point run with the taper")
    parser.add_argument("--quantities", nargs="*", metavar="LABEL",
                        help="run the quantity study on long_100m (the labels given, or all)")
    parser.add_argument("--formats", nargs="*", default=[], metavar="SETTINGS",
                        help="extra quantity runs, each a quoted list of schedule KEY=VALUE fields")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "model", "study.json"))
    args = parser.parse_args()
    start = time.time()

    # Run the quantity study alone
    if args.quantities is not None:
        done = quantities(args.quantities, args.formats)
        os.makedirs(os.path.dirname(args.out), exist_ok=True)
        with open(args.out, "w") as handle:
            json.dump([dict(label=label, settings=settings, result=result) for label, settings, result in done],
                      handle, indent=1)
        failures = [label for label, _, result in done if not result["linked"]]
        print(f"study: {time.time() - start:.0f} s")
        print("PASS" if not failures else f"FAIL: no link in {', '.join(failures)}")
        return 1 if failures else 0

    # Run or load the twin and the fixed-point links
    runs = {}
    if args.results:
        for path in args.results:
            with open(path) as handle:
                data = json.load(handle)
            label = "twin" if data["results"][0]["exact"] else "fixed point"
            runs[label] = data["results"]
    else:
        with Pool(2) as pool:
            runs = dict(pool.map(run, ((False, None, None, 0, "fixed point"), (True, None, None, 0, "twin"))))
    table(runs)

    # Derive the taper from the twin, which neither rounds nor saturates
    ec_largest, ec_widths = taper(runs["twin"], 96, "ec used max")
    next_largest, next_widths = taper(runs["twin"], 40, "next used max")
    print("study: EC used width per segment of 8 taps, from the largest used value in 1/16 slicer unit")
    print("  " + " ".join(f"{width:3d}" for width in ec_widths))
    print("  " + " ".join(f"{ec_largest[s:s + SEGMENT].max():5.0f}" for s in range(0, 96, SEGMENT)))
    print("study: NEXT used width per segment of 8 taps, over the three cancellers")
    print("  " + " ".join(f"{width:3d}" for width in next_widths))
    print("  " + " ".join(f"{next_largest[s:s + SEGMENT].max():5.0f}" for s in range(0, 40, SEGMENT)))
    summary = dict(schedule=dataclasses.asdict(Schedule()), ec_widths=ec_widths, next_widths=next_widths,
                   runs=runs)

    # Check the echo target with the taper
    if not args.no_taper_run:
        label, results = run((False, expand(ec_widths, 96), expand(next_widths, 40), 0, "proposed formats"))
        runs[label] = results
        figures = [value for result in results if result["case"] == "long_100m"
                   for value in result["echo master W3 end"][:4] + result["echo slave W2 end"][4:]]
        worst = min(figures)
        print(f"study: echo on long_100m with the taper, worst pair {worst:.1f} dB, "
              f"target {TARGET_DB:.0f} dB plus {MARGIN_DB:.0f} dB margin: "
              f"{'met' if worst >= TARGET_DB + MARGIN_DB else 'MISSED'}")
        table({label: results})
    os.makedirs(os.path.dirname(args.out), exist_ok=True)
    with open(args.out, "w") as handle:
        json.dump(summary, handle, indent=1)
    print(f"study: {time.time() - start:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
