#!/usr/bin/env python3
"""Echo target check on the 100 m-class channel."""
import argparse
import os
import sys
import time
from multiprocessing import Pool

# Keep NumPy on one thread, the arrays are too small to gain from more
for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from alphard_model.afe import FINE_ONE, pga_gain  # noqa: E402
from alphard_model.canceller import tap_widths  # noqa: E402
from alphard_model.channel import Case  # noqa: E402
from alphard_model.link import DFE_INPUT_LAG, PAD, Geometry, Link, Schedule, convolve_at, gear_at  # noqa: E402
from alphard_model.pairslice import Controls, PairSlice  # noqa: E402
from alphard_model.tx import LINE_SYMS, shape, training_symbols  # noqa: E402

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
CASE = os.path.join(ROOT, "dv", "tests", "cases", "long_100m")
TARGET_DB = 45.0
PAIRS = 4
# Shorten W1 and W2 so the master's W3 starts early; W3 keeps its 2^18 symbols
SHORT = dict(t_w1=1 << 13, t_w2=1 << 12)
# Settings of tb_echo_target: manual PGA code, shaping FIR of one tap, phase codes at reset, the master's
# fine gain of 1
FORCED_PGA = 28
FORCED_SHAPE = (64, 0, 0, 0)
FORCED_PHASE = 0
CLEAR_CLOCKS = 8
# Symbols from a line's newest symbol to the DFE input sample of the estimate that uses it, bulk delay apart
LINE_LAG = 8
WINDOW = 1 << 13


def link_job(exact):
    label = "twin" if exact else "fixed point"
    schedule = Schedule(**SHORT)
    link = Link([Case(CASE)], schedule, exact=exact, progress=1 << 15)
    print(f"check_echo: {label}, master W3 of {2 * schedule.t_w3} symbols on long_100m", flush=True)
    link.run(until=link.timeline.m_w4)
    figures = link.echo_figure("master W3 end")[:4]
    return label, figures.tolist()


def forced_job(job):
    """The master of tb_echo_target: W3 from cleared banks with the far end absent, register defaults."""
    exact, settings, ec_widths, next_widths, next_offset = job
    label = "twin" if exact else "fixed point"
    schedule = Schedule(**settings)
    case = Case(CASE)
    geometry = Geometry(case)
    clocks = schedule.t_w3 + CLEAR_CLOCKS
    count = 2 * clocks
    print(f"check_echo: {label}, forced W3 of {2 * schedule.t_w3} symbols on long_100m, PGA code {FORCED_PGA}",
          flush=True)

    # Form the echo and NEXT at the ADC, and the lines
    rng = np.random.default_rng(7)
    symbols = training_symbols("master", PAIRS, clocks)
    dac = shape(symbols, FORCED_SHAPE)
    gain = pga_gain(FORCED_PGA)
    near = np.zeros((PAIRS, count))
    for pair in range(PAIRS):
        near[pair] = convolve_at(*geometry.path(f"echo_{pair}", FORCED_PHASE), dac[pair], count)
        for other in range(PAIRS):
            if other != pair:
                near[pair] += convolve_at(*geometry.path(f"next_{pair}_{other}", FORCED_PHASE), dac[other], count)
    near *= gain
    analog = near + gain * rng.normal(0.0, case.noise_rms, (PAIRS, count))
    padded = np.concatenate([np.zeros((PAIRS, PAD), dtype=np.int64), symbols], axis=1)
    others = np.array([[other for other in range(PAIRS) if other != pair] for pair in range(PAIRS)])

    # Hold the FFE and DFE at their clear values and train the cancellers with the decisions forced to zero
    units = PairSlice(PAIRS, exact, ec_widths, next_widths, schedule.ffe_cursor, schedule.ffe_init, schedule.dc_frac,
                      schedule.ffe_post, schedule.dfe_extra, schedule.x_frac)
    ctl = Controls(PAIRS)
    ctl.fine_gain[:] = FINE_ONE
    ctl.far_silent[:] = True
    ctl.dc_hold[:] = True
    ctl.canc_adapt[:] = True
    y_log = np.zeros((PAIRS, count))
    residual_log = np.zeros((PAIRS, count))
    started = time.time()
    for clock in range(clocks):
        gear = gear_at(schedule, 0, max(clock - CLEAR_CLOCKS, 0))
        ctl.ec_mu[:] = schedule.ec_mu[gear]
        ctl.next_mu[:] = schedule.next_mu[gear]
        ctl.err_shift[:] = schedule.err_shift[gear]
        ctl.canc_clear[:] = clock < CLEAR_CLOCKS
        ctl.eq_clear[:] = clock < CLEAR_CLOCKS
        index = 2 * clock
        adc = np.clip(np.rint(analog[:, index:index + 2]), -512, 511).astype(np.int64)
        head = PAD + index - 3 - schedule.bulk_delay
        line = padded[:, head - LINE_SYMS + 1:head + 1][:, ::-1]
        other_lines = line[others]

        # Start the NEXT taps later on their lines, a study of the NEXT span only
        if next_offset:
            other_lines = np.concatenate([other_lines[..., next_offset:], np.zeros_like(other_lines[..., :next_offset])],
                                         axis=-1)
        ports = units.clock(adc, line[:, None, :], other_lines, ctl)
        y_log[:, index:index + 2] = ports["y"]
        residual_log[:, index:index + 2] = units.dfe.last[0]
        if (clock + 1) % (1 << 15) == 0:
            print(f"  {label} clock {clock + 1} of {clocks}, gear {gear}, {time.time() - started:.0f} s", flush=True)

    # Measure over the last window without the noise that passed the FFE
    samples = np.arange(count - 2 * WINDOW, count)
    figures = []
    for pair in range(PAIRS):
        ffe = units.ffe.coef[pair] / 2048.0
        x = near[pair]
        clean = sum(ffe[k] * x[samples - DFE_INPUT_LAG - k] for k in range(ffe.size))
        noise = y_log[pair, samples] / 4 - clean
        residual = residual_log[pair, samples] / 16 - noise
        figures.append(float(10 * np.log10(np.mean(clean ** 2) / np.mean(residual ** 2))))
    return label, figures


def settings_of(pairs):
    """Schedule fields from KEY=VALUE texts, tuples as comma-separated integers."""
    settings = {}
    defaults = Schedule()
    for pair in pairs or []:
        key, value = pair.split("=", 1)
        current = getattr(defaults, key)
        settings[key] = tuple(int(item) for item in value.split(",")) if isinstance(current, tuple) \
            else type(current)(value)
    return settings


def span_limits(settings, next_offset):
    """Best figure per pair with exact taps over the canceller spans, and the largest exact tap per segment."""
    schedule = Schedule(**settings)
    geometry = Geometry(Case(CASE))
    start, count = 64, 512
    ffe = np.zeros(12)
    ffe[schedule.ffe_cursor] = schedule.ffe_init / 2048.0
    ffe[schedule.ffe_cursor + 1] = schedule.ffe_post / 2048.0
    scale = 16 * pga_gain(FORCED_PGA)
    limits = []
    largest = {96: np.zeros(12), 40: np.zeros(5)}
    for pair in range(PAIRS):
        total = outside = 0.0
        for other in range(PAIRS):
            # Take one symbol through the shaping FIR, the path and the FFE to the subtraction point
            dac = np.zeros(count)
            dac[start:start + len(FORCED_SHAPE)] = np.asarray(FORCED_SHAPE) / 2
            name = f"echo_{pair}" if other == pair else f"next_{pair}_{other}"
            x = convolve_at(*geometry.path(name, FORCED_PHASE), dac, count)
            y = np.convolve(x, ffe)[:count]
            taps = scale * y
            position = np.arange(count) - (start + LINE_LAG + schedule.bulk_delay - DFE_INPUT_LAG)
            first = 0 if other == pair else next_offset
            span = 96 if other == pair else 40
            power = 2.0 * taps ** 2
            inside = np.abs(taps[(position >= first) & (position < first + span)])
            largest[span] = np.maximum(largest[span], inside.reshape(-1, 8).max(axis=1))
            total += power.sum()
            outside += power[(position < first) | (position >= first + span)].sum()
        limits.append(float(10 * np.log10(total / max(outside, 1e-30))))
    return limits, largest


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--forced", action="store_true",
                        help="run the conditions of tb_echo_target instead of the link's master W3")
    parser.add_argument("--set", nargs="*", metavar="KEY=VALUE", help="schedule fields to change (with --forced)")
    parser.add_argument("--ec-widths", help="used widths of the 12 EC segments (with --forced)")
    parser.add_argument("--next-widths", help="used widths of the 5 NEXT segments (with --forced)")
    parser.add_argument("--next-offset", type=int, default=0, help="line positions to skip before NEXT tap 0")
    args = parser.parse_args()
    with Pool(2) as pool:
        if args.forced:
            widths = [None if text is None else tap_widths([int(item) for item in text.split(",")], taps)
                      for text, taps in ((args.ec_widths, 96), (args.next_widths, 40))]
            jobs = [(exact, settings_of(args.set), widths[0], widths[1], args.next_offset) for exact in (False, True)]
            results = pool.map(forced_job, jobs)
            limits, largest = span_limits(settings_of(args.set), args.next_offset)
            for taps, name in ((96, "EC"), (40, "NEXT")):
                shown = " ".join(f"{value:.1f}" for value in largest[taps])
                print(f"check_echo: largest exact {name} coefficient per segment, 1/16 slicer unit: {shown}")
            shown = " ".join(f"{value:.1f}" if value < 99 else "none" for value in limits)
            print(f"check_echo: span limit of pairs A to D in dB: {shown}")
        else:
            results = pool.map(link_job, (False, True))
    failures = 0
    for label, figures in results:
        for pair, figure in enumerate(figures):
            met = figure >= TARGET_DB
            failures += not met
            print(f"check_echo: {label}, pair {'ABCD'[pair]}: {figure:.1f} dB, target {TARGET_DB:.0f} dB: "
                  f"{'met' if met else 'MISSED'}")
    print("PASS" if failures == 0 else f"FAIL: {failures} of the figures miss the echo target")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
