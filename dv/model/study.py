#!/usr/bin/env python3
"""Canceller and equalizer fixed-point study."""
import argparse
import json
import os
import sys
import time
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from alphard_model.channel import Case  # noqa: E402
from alphard_model.receiver import run_echo, run_link  # noqa: E402

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
CASE = os.path.join(ROOT, "dv", "tests", "cases", "long_100m")
HEAD_TAPS = 8

# Effective step per gear: the tap moves by 2^exponent ADC LSB per ADC LSB of residual and unit symbol
GEAR_EXPONENTS = (-6, -7, -9, -11)


def format_row(name, canc_frac, use_shift, ec_bits, next_bits, err_shift, head_shift=0, gears=GEAR_EXPONENTS):
    """One candidate format. The step exponent of each gear follows from the effective step."""
    mu = [exponent + 10 + err_shift + use_shift for exponent in gears]
    return dict(name=name, canc_frac=canc_frac, use_shift=use_shift, ec_bits=ec_bits, next_bits=next_bits,
                err_shift=err_shift, head_shift=head_shift, ec_mu=mu, next_mu=mu)


def candidates():
    rows = [format_row("specified", 3, 3, 13, 10, 3)]
    rows.append(format_row("F5 S11 EC10 N8", 5, 6, 10, 8, 4, 3))
    rows.append(format_row("F6 S12 EC10 N8", 6, 6, 10, 8, 4, 4))
    rows.append(format_row("F6 S12 EC10 N7", 6, 6, 10, 7, 4, 4))
    rows.append(format_row("F6 S12 EC9 N8", 6, 6, 9, 8, 4, 4))
    rows.append(format_row("F6 S13 EC9 N7", 6, 7, 9, 7, 3, 5))
    for gears in ((-6, -7, -9, -10), (-6, -7, -9, -12)):
        rows.append(format_row(f"F6 S12 EC10 N8 G{-gears[3]}", 6, 6, 10, 8, 4, 4, gears))
    return rows


def gear_candidates():
    rows = []
    for gears in ((-5, -6, -8, -11), (-6, -8, -10, -12), (-5, -7, -9, -12), (-6, -7, -8, -10), (-6, -7, -9, -13)):
        name = "F6 S12 EC10 N8 G" + ",".join(str(-exponent) for exponent in gears)
        rows.append(format_row(name, 6, 6, 10, 8, 4, 4, gears))
    return rows


def settings_of(rows, exact):
    keys = ("canc_frac", "use_shift", "ec_bits", "next_bits", "err_shift", "head_shift", "ec_mu", "next_mu")
    settings = {key: np.array([row[key] for row in rows]) for key in keys}
    settings["head_taps"] = HEAD_TAPS
    if exact:
        for key in ("ec_bits", "next_bits"):
            settings[key] = settings[key] + 8
    return settings


def echo_job(job):
    rows, exact, pga_code, symbols = job
    label = "double" if exact else "fixed"
    print(f"study: echo run, {label}, PGA code {pga_code}, {len(rows)} formats, {symbols} symbols", flush=True)
    figures = run_echo(Case(CASE), settings_of(rows, exact), symbols=symbols, pga_code=pga_code, exact=exact,
                       progress=1 << 15)
    return label, pga_code, [float(value) for value in figures]


EQ_SCHEDULES = (
    ("EQ default", (7, 9, 11, 13), (7, 9, 11, 13)),
    ("EQ A", (4, 5, 6, 8), (5, 6, 7, 9)),
    ("EQ B", (4, 5, 7, 10), (5, 6, 8, 11)),
)
SNR_FORMATS = ("specified", "F6 S12 EC10 N8")


def snr_rows():
    formats = {row["name"]: row for row in candidates()}
    rows = []
    for name in SNR_FORMATS:
        for label, ffe_mu, dfe_mu in EQ_SCHEDULES:
            rows.append(dict(formats[name], name=f"{name}, {label}", ffe_mu=list(ffe_mu), dfe_mu=list(dfe_mu)))
    return rows


def snr_job(job):
    rows, exact, pga_code, symbols = job
    label = "double" if exact else "fixed"
    print(f"study: link run, {label}, PGA code {pga_code}, {len(rows)} rows, 2 x {symbols} symbols", flush=True)
    settings = settings_of(rows, exact)
    settings["ffe_mu"] = np.array([row["ffe_mu"] for row in rows])
    settings["dfe_mu"] = np.array([row["dfe_mu"] for row in rows])
    figures = run_link(Case(CASE), settings, exact, echo_symbols=symbols, eq_symbols=symbols, pga_code=pga_code,
                       progress=1 << 15)
    return label, pga_code, [float(value) for value in figures]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--symbols", type=int, default=1 << 18)
    parser.add_argument("--pga", type=int, nargs="*", default=[17, 28])
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "model", "study.json"))
    parser.add_argument("--snr", action="store_true", help="run the slicer SNR study instead of the echo study")
    parser.add_argument("--gears", action="store_true", help="run the echo study over gear schedules")
    args = parser.parse_args()

    if args.snr:
        rows = snr_rows()
    else:
        rows = gear_candidates() if args.gears else candidates()
    jobs = [(rows, exact, pga, args.symbols) for pga in args.pga for exact in (False, True)]
    start = time.time()
    with Pool(min(len(jobs), os.cpu_count() or 1)) as pool:
        results = pool.map(snr_job if args.snr else echo_job, jobs)

    # Print the table
    print(f"study: {time.time() - start:.0f} s")
    header = "format".ljust(32) + "".join(f"{label} {pga}".rjust(14) for label, pga, _ in results)
    print(header)
    for index, row in enumerate(rows):
        print(row["name"].ljust(32) + "".join(f"{figures[index]:14.1f}" for _, _, figures in results))
    os.makedirs(os.path.dirname(args.out), exist_ok=True)
    with open(args.out, "w") as handle:
        json.dump(dict(rows=rows, results=results, symbols=args.symbols), handle, indent=1)
    return 0


if __name__ == "__main__":
    sys.exit(main())
