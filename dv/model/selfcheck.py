#!/usr/bin/env python3
"""Reference model self-checks."""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from alphard_model.canceller import CancellerUnit  # noqa: E402
from alphard_model.equalizer import Dfe, Ffe, dfe_serial, dfe_unrolled, ffe_direct, ffe_fast  # noqa: E402
from alphard_model.fixed import dither_masks, dither_values, lfsr17_step, sat  # noqa: E402
from alphard_model.tx import SymbolLines  # noqa: E402

FAILURES = []


def check(name, passed, detail):
    print(f"{name}: {'ok' if passed else 'MISMATCH'}: {detail}", flush=True)
    if not passed:
        FAILURES.append(name)


def full_scale_samples(rng, count, low, high):
    """Random values with long runs at both limits."""
    values = rng.integers(low, high + 1, size=count)
    for start in range(0, count, 97):
        values[start:start + 12] = high if (start // 97) % 2 else low
    return values


def check_fast_fir(rng):
    for trial in range(40):
        x = full_scale_samples(rng, 512, -512, 511)
        coef = full_scale_samples(rng, 12, -8192, 8191)
        if trial == 0:
            coef[:] = -8192
            x[:] = -512
        if trial == 1:
            coef[:] = 8191
            x[0::2], x[1::2] = 511, -512
        direct = ffe_direct(x, coef)
        fast = ffe_fast(x, coef)
        if not np.array_equal(direct, fast):
            index = int(np.flatnonzero(direct != fast)[0])
            check("fast FIR equals direct form", False, f"trial {trial}, symbol {index}: {direct[index]} vs {fast[index]}")
            return
    check("fast FIR equals direct form", True, "40 trials of 512 full-scale symbols")


def check_ffe_clocked(rng):
    """The clocked FFE with frozen coefficients equals the shifted, saturated convolution, 3 clocks late."""
    coef = full_scale_samples(rng, 12, -8192, 8191)
    ffe = Ffe(1)
    ffe.coef[0] = coef
    clocks = 600
    x = full_scale_samples(rng, 2 * clocks, -512, 511)
    seen = np.zeros(2 * clocks, dtype=np.int64)
    for clock in range(clocks):
        y = ffe.clock(x[None, 2 * clock:2 * clock + 2], np.zeros((1, 2), dtype=np.int64), 15, clock % 4, adapt=False)
        if clock >= 3:
            seen[2 * (clock - 3):2 * (clock - 3) + 2] = y[0]
    expected = sat(ffe_direct(x, coef) >> 11, 12)
    valid = 2 * (clocks - 3)
    check("frozen FFE equals convolution", np.array_equal(expected[:valid], seen[:valid]), f"{valid} symbols")


def check_dfe(rng):
    for levels in (2, 1):
        for trial in range(30):
            y = full_scale_samples(rng, 400, -2048, 2047)
            coef = full_scale_samples(rng, 16, -2048, 2047)
            history = list(rng.integers(-levels, levels + 1, size=18))
            serial_d, serial_z = dfe_serial(y, coef, history, levels)
            unrolled_d, unrolled_z = dfe_unrolled(y, coef, history, levels)
            if not (np.array_equal(serial_d, unrolled_d) and np.array_equal(serial_z, unrolled_z)):
                check(f"unrolled DFE equals serial ({2 * levels + 1} levels)", False, f"trial {trial}")
                break
        else:
            check(f"unrolled DFE equals serial ({2 * levels + 1} levels)", True, "30 trials of 400 full-scale symbols")


def check_dfe_clocked(rng):
    """The clocked DFE with frozen taps equals the serial DFE, one clock late."""
    dfe = Dfe(1)
    coef = rng.integers(-600, 600, size=16)
    dfe.coef[0] = coef
    clocks = 300
    y = full_scale_samples(rng, 2 * clocks, -400, 400)
    seen = np.zeros(2 * clocks, dtype=np.int64)
    for clock in range(clocks):
        dec, _, _ = dfe.clock(y[None, 2 * clock:2 * clock + 2], 15, clock % 4, adapt=False)
        if clock >= 1:
            seen[2 * (clock - 1):2 * clock] = dec[0]
    expected, _ = dfe_serial(y, coef, [0] * 18)
    valid = 2 * (clocks - 1)
    check("frozen DFE equals serial DFE", np.array_equal(expected[:valid], seen[:valid]), f"{valid} symbols")


def check_canceller_frozen(rng):
    """With adaptation off, the echo estimate equals the integer convolution at the datapath alignment."""
    unit = CancellerUnit(1, 1, 96, 16)
    unit.coef[0, 0] = rng.integers(-32768, 32768, size=96)
    used = unit.coef[0, 0] >> 3
    lines = SymbolLines(1)
    clocks = 400
    symbols = rng.integers(-2, 3, size=2 * clocks)
    dither = 1
    seen = {}
    for clock in range(clocks):
        line = lines.clock(symbols[None, 2 * clock:2 * clock + 2])
        est = unit.clock(line[None], np.zeros((1, 2), dtype=np.int64), 10, clock % 4, dither, adapt=False)
        seen[clock] = est[0]
        dither = lfsr17_step(dither, 4)
    mismatches = 0
    for clock in range(80, clocks):
        # The estimate of clock t uses the line of clock t - 2, whose odd head symbol was chosen in t - 4
        newest = 2 * (clock - 4) + 1
        odd = sum(int(used[k]) * symbols[newest - k] for k in range(96))
        even = sum(int(used[k]) * symbols[newest - 1 - k] for k in range(96))
        expected = sat(np.array([even, odd]), 16)
        mismatches += int(not np.array_equal(expected, seen[clock]))
    check("frozen EC equals convolution", mismatches == 0, f"{clocks - 80} clocks, {mismatches} mismatches")


def lfsr17_period():
    """Every state of the dither register over one period, in order."""
    states = np.zeros((1 << 17) - 1, dtype=np.int64)
    register = 1
    for index in range(states.size):
        states[index] = register
        register = lfsr17_step(register)
    return states


def check_canceller_rounding():
    """Over one dither period, every lane's rounded update has the exact mean of the unrounded one."""
    states = lfsr17_period()
    positions = dither_masks(30)
    worst = 0.0
    for lane in range(30):
        dither = dither_values(states[:, None], positions[lane][None, :])
        for update in (1, -1, 16, -16, 300, -300, 1023, -1023, 5000, -5000):
            mean = np.mean((update + dither) >> 10)
            worst = max(worst, abs(mean - update / 1024))
    check("canceller dithered rounding unbiased", worst < 1e-3,
          f"30 lanes, 10 update sizes, largest mean error {worst:.2e} state LSB")

    # Run one unit and compare its drift with the exact update
    unit = CancellerUnit(2, 1, 96, 16)
    line = np.zeros((1, 112), dtype=np.int64)
    line[0, 10:] = 1
    errors = np.array([[1, 1], [-1, -1]])
    dither = 1
    clocks = 1 << 14
    for clock in range(clocks):
        unit.clock(line, errors, 4, clock % 4, dither)
        dither = lfsr17_step(dither, 4)
    mean = unit.coef[:, 0, :].mean(axis=1)
    expected = errors[:, 0] * 2.0 ** (4 - 10) * (clocks // 4)
    check("canceller drift from sub-LSB updates", bool(np.all(np.abs(mean - expected) < 0.25 * np.abs(expected))),
          f"mean tap {mean[0]:.1f} and {mean[1]:.1f}, exact {expected[0]:.1f} and {expected[1]:.1f}")


def check_equalizer_rounding():
    """The FFE and DFE dither makes (e + r) >>> mu unbiased."""
    ffe = Ffe(1)
    values = []
    mu = 6
    for _ in range(1 << 14):
        values.append(((-3 + (ffe.lfsr.value & ((1 << mu) - 1))) >> mu))
        ffe.lfsr.advance()
    mean = np.mean(values)
    expected = -3 / (1 << mu)
    check("equalizer dithered rounding unbiased", abs(mean - expected) < 0.1 * abs(expected),
          f"mean {mean:.5f}, expected {expected:.5f}")


def main():
    rng = np.random.default_rng(2026)
    print("selfcheck: fast FIR and FFE", flush=True)
    check_fast_fir(rng)
    check_ffe_clocked(rng)
    print("selfcheck: DFE", flush=True)
    check_dfe(rng)
    check_dfe_clocked(rng)
    print("selfcheck: cancellers", flush=True)
    check_canceller_frozen(rng)
    check_canceller_rounding()
    check_equalizer_rounding()
    if FAILURES:
        print(f"FAIL: {', '.join(FAILURES)}")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
