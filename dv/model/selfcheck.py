#!/usr/bin/env python3
"""Reference model self-checks."""
import os
import sys

# Keep NumPy on one thread, the arrays are too small to gain from more
for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from alphard_model.afe import (BLW_BITS, AfeRx, AgcLevel, level_log, load_fine, scale_fine, step_fine,  # noqa: E402
                               summed_log)
from alphard_model.canceller import CancellerUnit  # noqa: E402
from alphard_model.equalizer import Dfe, Ffe, dfe_serial, dfe_unrolled, ffe_direct, ffe_fast  # noqa: E402
from alphard_model.fixed import dither_masks, dither_values, lfsr17_step, sat  # noqa: E402
from alphard_model.channel import CLOCK_FS, PPB_SCALE, EndClock  # noqa: E402
from alphard_model.link import far_level, ratio_codes, scaled_preset  # noqa: E402
from alphard_model.timing import ANCHOR_DELAY, LEAK_EXTRA, RETRY_CODES, TimingLoop, floor_shift  # noqa: E402
from alphard_model.tx import FRAME_SYMS, PRBS_START, SymbolLines, training_symbols  # noqa: E402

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


def zeros():
    return np.zeros((1, 2), dtype=np.int64)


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
        y = ffe.clock(x[None, 2 * clock:2 * clock + 2], zeros(), 15, clock % 4, adapt=False)
        if clock >= 3:
            seen[2 * (clock - 3):2 * (clock - 3) + 2] = y[0]
    expected = sat(ffe_direct(x, coef) >> 9, 14)
    valid = 2 * (clocks - 3)
    check("frozen FFE equals convolution", np.array_equal(expected[:valid], seen[:valid]), f"{valid} symbols")


def check_dfe(rng):
    for five in (True, False):
        label = "five" if five else "three"
        for trial in range(10):
            u = full_scale_samples(rng, 400, -32768, 32767)
            coef = full_scale_samples(rng, 16, -32768, 32767)
            history = list(2 * rng.integers(-1, 2, size=18) if not five else rng.integers(-2, 3, size=18))
            serial_d, serial_z = dfe_serial(u, coef, history, five)
            unrolled_d, unrolled_z = dfe_unrolled(u, coef, history, five)
            if not (np.array_equal(serial_d, unrolled_d) and np.array_equal(serial_z, unrolled_z)):
                check(f"unrolled DFE equals serial ({label} levels)", False, f"trial {trial}")
                break
        else:
            check(f"unrolled DFE equals serial ({label} levels)", True, "10 trials of 400 full-scale symbols")


def check_dfe_clocked(rng):
    """The clocked DFE with frozen taps equals the serial DFE on y minus the estimates, three clocks late."""
    for five in (True, False):
        dfe = Dfe(1)
        coef = rng.integers(-9600, 9600, size=16)
        dfe.coef[0] = coef
        clocks = 300
        y = full_scale_samples(rng, 2 * clocks, -1600, 1600)
        ec = rng.integers(-3000, 3000, size=2 * clocks)
        nx = rng.integers(-300, 300, size=2 * clocks)
        seen = np.zeros(2 * clocks, dtype=np.int64)
        for clock in range(clocks):
            part = slice(2 * clock, 2 * clock + 2)
            dec, _, _, _ = dfe.clock(y[None, part], ec[None, part], nx[None, part], False, [[five, five]], 4, 15,
                                     clock % 4, adapt=False)
            if clock >= 3:
                seen[2 * (clock - 3):2 * (clock - 2)] = dec[0]
        expected, _ = dfe_serial((4 * y - ec - nx) >> 2, coef, [0] * 18, five)
        valid = 2 * (clocks - 3)
        check(f"frozen DFE equals serial DFE ({'five' if five else 'three'} levels)",
              np.array_equal(expected[:valid], seen[:valid]), f"{valid} symbols")


def check_canceller_frozen(rng):
    """With adaptation off, the echo estimate equals the rounded integer convolution at the datapath alignment."""
    unit = CancellerUnit(1, 1, 96)
    unit.coef[0, 0] = rng.integers(-32768, 32768, size=96)
    read = unit.read()[0, 0]
    half = (1 << unit.fine) >> 1
    lines = SymbolLines(1)
    clocks = 400
    symbols = rng.integers(-2, 3, size=2 * clocks)
    dither = 1
    seen = {}
    for clock in range(clocks):
        line = lines.clock(symbols[None, 2 * clock:2 * clock + 2])
        est = unit.clock(line[None], zeros(), 10, clock % 4, dither, adapt=False)
        seen[clock] = est[0]
        dither = lfsr17_step(dither, 4)
    mismatches = 0
    for clock in range(80, clocks):
        # The estimate of clock t uses the line of clock t - 2, whose odd head symbol was chosen in t - 4
        newest = 2 * (clock - 4) + 1
        odd = (sum(int(read[k]) * symbols[newest - k] for k in range(96)) + half) >> unit.fine
        even = (sum(int(read[k]) * symbols[newest - 1 - k] for k in range(96)) + half) >> unit.fine
        mismatches += int(not np.array_equal(sat(np.array([even, odd]), 16), seen[clock]))
    check("frozen EC equals convolution", mismatches == 0, f"{clocks - 80} clocks, {mismatches} mismatches")


def check_canceller_loop(rng):
    """EC and NEXT acquire a synthetic echo through the DFE's error path, which checks the update alignment."""
    for exact in (True, False):
        clocks = 4096
        symbols = 2 * (rng.integers(0, 2, size=(4, 2 * clocks + 256)) - rng.integers(0, 2, size=(4, 2 * clocks + 256)))
        ec = CancellerUnit(1, 1, 96, exact)
        nx = CancellerUnit(1, 3, 40, exact)
        target = np.zeros((4, 111))
        target[0, :96] = rng.normal(0, 0.25, 96) * (1 << (ec.widths - 1))
        target[1:, :40] = rng.normal(0, 0.25, (3, 40)) * (1 << (nx.widths - 1))
        target = np.rint(target)
        dfe = Dfe(1, exact)
        history = []
        dither = 1
        power = []
        for clock in range(clocks):
            head = 200 + 2 * clock
            lines = symbols[:, head - 111:head + 1][:, ::-1]
            _, _, _, cerr = dfe.outputs()
            gear = min(clock // 1024, 3)
            mu, shift = (12, 11, 10, 8)[gear], (5, 4, 3, 2)[gear]
            est = ec.clock(lines[None, 0:1], cerr, mu, clock % 4, dither)
            nest = nx.clock(lines[None, 1:4], cerr, mu, clock % 4, dither)
            history.append(lines)
            old = history.pop(0) if len(history) > 2 else lines * 0
            echo = np.array([np.sum(target * old[:, 1:112]), np.sum(target * old[:, 0:111])])
            y = np.floor(echo / 4)[None] if not exact else (echo / 4)[None]
            dfe.clock(y.astype(ec.coef.dtype), est, nest, True, [[False, False]], shift, 15, clock % 4, adapt=False)
            power.append(np.sum((y * 4 - est - nest) ** 2) / 256)
            dither = lfsr17_step(dither, 4)
        figure = 10 * np.log10(np.mean(power[:64]) / np.mean(power[-512:]))
        label = "twin" if exact else "fixed point"
        check(f"canceller loop acquires through the DFE error ({label})", figure > 12,
              f"residual {figure:.1f} dB below the echo after {clocks} clocks")


def lfsr17_period():
    """Every state of the dither register over one period, in order."""
    states = np.zeros((1 << 17) - 1, dtype=np.int64)
    register = 1
    for index in range(states.size):
        states[index] = register
        register = lfsr17_step(register)
    return states


def check_canceller_rounding():
    """Over one dither period the rounded update of every fraction width has the mean of the exact one."""
    states = lfsr17_period()
    worst = 0.0
    for fraction in range(1, 11):
        dither = states & ((1 << fraction) - 1)
        for magnitude in (1, -1, 3, -3, 300, -300, 1023, -1023, 5001, -5001):
            rounded = (magnitude >> fraction) + ((magnitude & ((1 << fraction) - 1)) > dither)
            worst = max(worst, abs(np.mean(rounded) - magnitude / (1 << fraction)))
    check("canceller dithered rounding unbiased", worst < 1e-3,
          f"fraction widths 1 to 10, 10 update sizes, largest mean error {worst:.2e} state LSB")

    # Run one unit and compare each tap's drift with the exact update, within four standard deviations
    unit = CancellerUnit(2, 1, 96)
    line = np.ones((2, 1, 112), dtype=np.int64)
    errors = np.array([[1, 1], [-1, -1]])
    dither = 1
    clocks = 1 << 13
    mu = 4
    for clock in range(clocks):
        unit.clock(line, errors, mu, clock % 4, dither)
        dither = lfsr17_step(dither, 4)
    updates = clocks // 4
    step = 2.0 ** (mu - unit.fraction)
    part = step - np.floor(step)
    bound = 4 * np.sqrt(updates * part * (1 - part)) + step + 1
    deviation = np.abs(unit.coef[:, 0, :] - errors[:, 0:1] * step * updates)
    check("canceller drift from sub-LSB updates", bool(np.all(deviation <= bound)),
          f"{updates} updates of 2^{mu - 14} used LSB per tap, largest deviation "
          f"{np.max(deviation / bound):.2f} of four standard deviations")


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


def check_afe(rng):
    """ADC to ffe_x takes three clocks, with the fine gain rounded half up and the DC estimate held on request."""
    afe = AfeRx(1)
    clocks = 200
    adc = rng.integers(-512, 512, size=2 * clocks)
    seen = np.zeros(2 * clocks, dtype=np.int64)
    fine = 700
    for clock in range(clocks):
        ffe_x, _ = afe.clock(adc[None, 2 * clock:2 * clock + 2], dc_hold=True, fine_gain=fine)
        if clock >= 3:
            seen[2 * (clock - 3):2 * (clock - 2)] = ffe_x[0]
    expected = (adc * fine + 512) >> 10
    valid = 2 * (clocks - 3)
    check("AFE latency and fine gain", np.array_equal(expected[:valid], seen[:valid]), f"{valid} samples")
    moves = np.arange(-20, 21)
    scaled = scale_fine(np.full(moves.size, 400), moves)
    ideal = np.minimum(400 * 2.0 ** (-moves / 8), 1024)
    worst = np.max(np.abs(scaled - ideal) / ideal)
    check("fine gain follows a PGA move", worst < 0.015, f"moves -20 to 20 codes, largest error {100 * worst:.2f} %")


def check_agc():
    """The AGC's logs follow 16 log2, the code rule sets a level at the target to its code, clipping limits the
    code, and a compensated step scales the fine gain by the inverse of the move."""
    values = np.arange(16, 1 << 17)
    error = np.abs(level_log(values) - 16 * np.log2(values))
    check("AGC log table", error.max() <= 1.5 and level_log(1024) == 161 and level_log(8192) == 209,
          f"x 16 to 2^17, largest error {error.max():.2f} in 1/16 octave")
    first, second = np.meshgrid(np.arange(200, 600, 3), np.arange(200, 600, 5))
    exact = 16 * np.log2(2.0 ** (first / 16) + 2.0 ** (second / 16))
    worst = np.abs(summed_log(first, second) - exact).max()
    cleared = summed_log([0, 300], [420, 0]).tolist()
    check("AGC summed log", worst <= 2 and cleared == [420, 300],
          f"largest error {worst:.2f} in 1/16 octave, with a cleared log {cleared}")

    # Settle the mean on 90 LSB at code 16 in both forms, then step on it with and without a clip
    codes = []
    for exact_form in (False, True):
        agc = AgcLevel(2, exact_form)
        rows = np.array([True, True])
        base = np.array([-360, 360]) / (1.0 if not exact_form else 4.0)
        for clock in range(1 << 10):
            agc.measure(rows, base if exact_form else base.astype(np.int64), 7, np.array([False, clock == 5]),
                        np.full(2, 16))
        agc.capture(rows, "far", np.full(2, 16))
        codes.append((agc.log["far"].tolist(), agc.code(rows, 8192).tolist()))
    check("AGC level and code rule", codes[0] == codes[1] and codes[0][1] == [16, 15],
          f"fixed point and twin logs and codes {codes}, 90 LSB at code 16 against the target 8192")
    moves = np.arange(-20, 21)
    fine = load_fine(870)
    scaled = step_fine(np.full(moves.size, fine), moves)
    ideal = np.minimum(fine * 2.0 ** (-moves / 8), 1024)
    # Allow one LSB of the 8-bit gain, which the floors of the scale and octave clocks can lose
    worst = np.max(np.abs(scaled - ideal) - 0.001 * ideal)
    check("AGC fine gain of a compensated step", fine == 864 and worst <= 8 and scaled.max() <= 1024,
          f"FINE_INIT 870 loads {fine}, moves -20 to 20 codes, largest error {worst:.2f} beyond 0.1 %")


def check_preset():
    """Level rule, master ratio in PGA codes and the scaled preset."""
    chosen = far_level([0, 469, 470, 500], 470).tolist()
    check("preset level rule", chosen == [True, True, False, False], f"log_far 0, 469, 470, 500 at 470: {chosen}")
    codes = ratio_codes(np.array([442, 446, 450, 480]), np.array([442, 442, 442, 442]), 870).tolist()
    check("preset ratio codes", codes == [2, 1, 0, 0], f"ratios 0, 4, 8 and 38 units at r_max 1.18: {codes}")
    steps = np.arange(0, 24)
    fixed = scaled_preset(np.full(steps.size, 6451), steps)
    ideal = 6451 * 2.0 ** (-steps / 8)
    twin = scaled_preset(np.full(steps.size, 6451), steps, True)
    worst = np.max(np.abs(ideal - fixed))
    check("preset ratio scaling", worst < 2 and fixed.max() <= 6451 and np.allclose(twin, ideal),
          f"0 to 23 codes from 6451, largest error {worst:.2f} LSB")


def check_blw():
    """The baseline integrator takes zero-decision errors only while it runs, reaches ffe_x three clocks later,
    saturates at its width and removes a constant offset in a closed loop."""
    afe = AfeRx(1)
    zero = np.zeros((1, 2), dtype=np.int64)
    seen = []
    for clock in range(20):
        run = clock in (8, 12)
        dec = np.array([[0, 0]]) if clock == 8 else np.array([[2, -1]])
        err = np.array([[100, 28]]) if clock == 8 else np.array([[900, -700]])
        ffe_x, _ = afe.clock(np.full((1, 2), 40), dc_hold=True, blw_run=run, blw_mu=0, dec_sym=dec, eq_err=err)
        seen.append(int(ffe_x[0, 0]))
    check("BLW step reaches ffe_x 3 clocks after its update", seen[3:11] == [40] * 8 and seen[11:] == [39] * 9,
          f"ffe_x {seen[3:]}")

    afe = AfeRx(1)
    for clock in range(12):
        ffe_x, _ = afe.clock(zero, dc_hold=True, blw_run=True, blw_mu=0, dec_sym=zero,
                             eq_err=np.array([[2047, 2047]]))
    limit = (1 << (BLW_BITS - 1)) - 1
    check("BLW integrator saturates", int(afe.blw_acc[0]) == limit and int(ffe_x[0, 0]) == -256,
          f"blw_acc {int(afe.blw_acc[0])}, ffe_x {int(ffe_x[0, 0])}")

    # Close the loop with 3 slicer units per LSB of either sign and the FFE and DFE latency
    for gain, label in ((3, "a positive"), (-3, "a negative")):
        mean, estimate = blw_closed_loop(gain, gain < 0)
        check(f"BLW loop removes a 20 LSB offset behind {label} FFE", abs(mean) < 0.5 and abs(estimate - 20) < 0.5,
              f"mean ffe_x {mean:.3f} LSB, estimate {estimate:.3f} LSB")

    # Show that the sign matters: a negative FFE with the sign ignored drives the integrator to its limit
    mean, estimate = blw_closed_loop(-3, False)
    check("BLW loop with the cursor sign ignored runs away", abs(estimate) > 255,
          f"mean ffe_x {mean:.3f} LSB, estimate {estimate:.3f} LSB")


def blw_closed_loop(gain, negative):
    """Mean ffe_x over the last 10,000 of 40,000 clocks and the estimate in LSB, with a 20 LSB offset at the ADC
    and a slicer error of gain slicer units per ffe_x LSB, six clocks later."""
    afe = AfeRx(1)
    zero = np.zeros((1, 2), dtype=np.int64)
    delay = [zero] * 6
    tail = []
    for clock in range(40000):
        ffe_x, _ = afe.clock(np.full((1, 2), 20), dc_hold=True, blw_run=True, blw_mu=6, dec_sym=zero,
                             eq_err=np.clip(gain * delay[0], -2048, 2047), ffe_negative=negative)
        delay = delay[1:] + [ffe_x]
        if clock >= 30000:
            tail.append(ffe_x[0])
    return float(np.mean(tail)), int(afe.blw_acc[0]) / 2 ** 15


def check_frame():
    """The training frame has zero mean, and the four pairs' PRBS symbols are uncorrelated."""
    clocks = 1 << 15
    worst_mean = 0.0
    worst = 0.0
    for role in ("master", "slave"):
        flags = dict(ready=np.arange(clocks // 128) % 3 == 0, eot=np.arange(clocks // 128) % 5 == 0)
        symbols = training_symbols(role, 4, clocks, flags)
        frames = symbols.reshape(4, -1, FRAME_SYMS)
        worst_mean = max(worst_mean, np.abs(frames[:, :, :PRBS_START].sum(axis=2)).max())
        prbs = frames[:, :, PRBS_START:].reshape(4, -1).astype(np.float64)
        prbs -= prbs.mean(axis=1, keepdims=True)
        for first in range(4):
            for second in range(4):
                for lag in range(0, 97):
                    if first == second and lag == 0:
                        continue
                    a, b = prbs[first, lag:], prbs[second, :prbs.shape[1] - lag]
                    worst = max(worst, abs(np.dot(a, b)) / np.sqrt(np.dot(a, a) * np.dot(b, b)))
    check("training frame marker and flags balanced", worst_mean == 0, "sum of the first 12 symbols of every frame")
    check("training PRBS of the pairs uncorrelated", worst < 0.02, f"largest correlation {worst:.4f} up to lag 96")


def check_timing(rng):
    """The loop follows the integer formulas of the timing page, and the clock model the testbench periods."""
    loop = TimingLoop(1)
    freq = phase = code = average = 0
    kp_reg = ki_reg = 15
    worst_step = 0
    for clock in range(20000):
        detector = int(rng.integers(-400, 400)) if clock % 7 else int(rng.integers(-8000, 8000))
        kp, ki = (5, 1) if clock < 10000 else (8, 5)
        hold = 3000 <= clock < 3500

        # Reference: F, P and the running average M from the page, with the detector and gains registered
        prop = max(-32768, min(32767, floor_shift(loop.detector[0, 0], 16 - kp_reg)))
        moved = phase + (0 if hold else prop) + (freq >> 8)
        new_freq = freq if hold else max(-(1 << 23), min((1 << 23) - 1, freq + floor_shift(loop.detector[0, 0], 12 - ki_reg)))
        if not hold:
            average += (((freq >> 8) << 12) - average) >> 12
        if clock == 3000:
            new_freq = average >> 4
        step = 1 if moved >= 65536 else -1 if moved <= -65536 else 0
        phase, freq, code = moved - 65536 * step, new_freq, (code + step) % 128
        out = loop.clock(np.zeros((1, 4, 2), dtype=np.int64), np.zeros((1, 4, 2)), np.zeros((1, 4)),
                         np.array([[True, False, False, False]]), False, False, False, True, hold, True,
                         kp, ki, 15, 15)
        worst_step = max(worst_step, abs(int(loop.code[0, 0]) - int(out[0, 0])) % 127)
        loop.detector[0] = [detector, 7, -7, 7]
        kp_reg, ki_reg = kp, ki
        if (int(loop.freq[0]), int(loop.phase[0]), int(loop.code[0, 0])) != (freq, phase, code):
            check("timing loop follows the page", False, f"clock {clock}")
            return
    check("timing loop follows the page", True,
          "20,000 clocks of random detector values, two gears and a hold from the running average")
    check("timing code moves one step at most", worst_step <= 1, f"largest step {worst_step}")

    # Clock periods of the testbench's ppb remainder
    clock_model = EndClock(2, 1000, 0, [200000, -199999], True)
    same = True
    for row, ppb in enumerate((200000, -199999)):
        remainder = 0
        for index in range(1000):
            remainder += CLOCK_FS * ppb
            delta = int(remainder / PPB_SCALE)
            remainder -= delta * PPB_SCALE
            same &= clock_model.period[row, index] == CLOCK_FS - delta
    check("clock periods equal the testbench's", same, "+200 and -199.999 ppm, 1,000 clocks")

    # Offset loop of pair B, a retry walk of pair C and the anchor of pair D
    loop = TimingLoop(1)
    fraction = code = 0
    worst_step = 0
    walked = []
    for clock in range(3000):
        detector = int(rng.integers(-3000, 3000))
        prop = 16 * max(-4096, min(4095, floor_shift(loop.detector[0, 1], 12 - 6))) if clock else 0
        moved = fraction + prop
        step = 1 if moved >= 65536 else -1 if moved <= -65536 else 0
        fraction, code = moved - 65536 * step, (code + step) % 128
        run = np.array([[False, True, False, False]])
        out = loop.clock(np.zeros((1, 4, 2), dtype=np.int64), np.zeros((1, 4, 2)), np.zeros((1, 4)),
                         np.zeros((1, 4), dtype=bool), run, False, np.array([[False, False, clock == 100, False]]),
                         False, False, True, 15, 15, 6, 15)
        loop.detector[0, 1] = detector
        worst_step = max(worst_step, max(abs(int(a) - int(b)) % 127 for a, b in zip(loop.code[0], out[0])))
        walked.append(int(loop.code[0, 2]))
        if (int(loop.offset[0, 1]), int(loop.code[0, 1])) != (fraction, code):
            check("offset loop follows its formula", False, f"clock {clock}")
            return
    check("offset loop follows its formula", worst_step <= 1, f"largest step {worst_step}")
    check("retry walk", walked[100 + RETRY_CODES] == RETRY_CODES and walked[-1] == RETRY_CODES
          and walked[100 + RETRY_CODES // 2] == RETRY_CODES // 2, f"code C {walked[-1]} after the walk")
    zeros = (np.zeros((1, 4, 2), dtype=np.int64), np.zeros((1, 4, 2)))
    decided = (np.full((1, 4, 2), 2, dtype=np.int64), np.zeros((1, 4, 2)))
    pair_d = np.array([[False, False, False, True]])

    # Anchor of a pair without its offset loop acts from the clock after its start, and drops with zero decisions
    loop = TimingLoop(1)
    loop.clock(*decided, np.array([[0, 0, 0, 1000]]), False, False, pair_d, False, False, False, True, 15, 15, 15, 6)
    loop.clock(*decided, np.array([[0, 0, 0, 700]]), False, False, False, False, False, False, True, 15, 15, 15, 6)
    check("anchor term", int(loop.detector[0, 3]) == (-300 + 32) >> 6, f"detector {loop.detector[0, 3]}")
    loop.clock(*zeros, np.array([[0, 0, 0, 700]]), False, False, False, False, False, False, True, 15, 15, 15, 6)
    check("anchor dropped with zero decisions", int(loop.detector[0, 3]) == 0, f"detector {loop.detector[0, 3]}")

    # Anchor reference of pair D follows the tilt while its offset loop runs in the first ANCHOR_DELAY clocks
    loop = TimingLoop(1)
    quiet = True
    for clock in range(ANCHOR_DELAY):
        loop.clock(*decided, np.array([[0, 0, 0, 1000 + clock]]), False, pair_d, pair_d & (clock == 0), False, False,
                   False, True, 15, 15, 15, 6)
        quiet &= int(loop.detector[0, 3]) == 0
    loop.clock(*decided, np.array([[0, 0, 0, 1000 + ANCHOR_DELAY - 1 - 280]]), False, pair_d, False, False, False,
               False, True, 15, 15, 15, 6)
    check("anchor reference of an offset loop follows, then holds",
          quiet and int(loop.detector[0, 3]) == (-280 + 32) >> 6,
          f"detector {loop.detector[0, 3]} after {ANCHOR_DELAY} clocks")

    # Anchor of pair A on the common loop acts from the clock after its start
    loop = TimingLoop(1)
    pair_a = np.array([[True, False, False, False]])
    loop.clock(*decided, np.array([[1000, 0, 0, 0]]), pair_a, False, pair_a, False, False, False, True, 15, 15, 15, 6)
    loop.clock(*decided, np.array([[720, 0, 0, 0]]), pair_a, False, False, False, False, False, True, 15, 15, 15, 6)
    check("anchor of the common loop's pair from its start", int(loop.detector[0, 0]) == (-280 + 32) >> 6,
          f"detector {loop.detector[0, 0]}")

    # Reference of pair A leaks toward the tilt while its cursor is held in slave role, after the detector has
    # used it, and holds after the release; pair D's held cursor and master role leave their references alone
    held_all = np.ones((1, 4), dtype=bool)
    references = {}
    for slave in (True, False):
        loop = TimingLoop(1)
        reference = 1000
        exact = True
        for clock in range(3000):
            held = clock < 2600
            tilt = 1000 if clock == 0 else 1400
            loop.clock(*decided, np.array([[tilt, 0, 0, 1000]]), pair_a, False, pair_a & (clock == 0) | pair_d &
                       (clock == 0), False, False, False, slave, 15, 15, 15, 6, cursor_hold=held_all & held)
            anchor = (tilt - reference + 32) >> 6 if clock else 0
            exact &= int(loop.detector[0, 0]) == anchor
            if slave and held and clock:
                reference += ((((tilt - reference) << 1) >> 6) + clock % (1 << (LEAK_EXTRA + 1))) >> (LEAK_EXTRA + 1)
            exact &= int(loop.tilt_ref[0, 0]) == reference and int(loop.tilt_ref[0, 3]) == 1000
        references[slave] = (exact, int(loop.tilt_ref[0, 0]))
    check("anchor reference of pair A leaks with its cursor held in slave role only",
          references[True][0] and 1369 <= references[True][1] <= 1400 and references[False] == (True, 1000),
          f"slave {references[True]}, master {references[False]}")
    twin = TimingLoop(1, exact=True)
    for clock in range(2):
        twin.clock(*decided, np.array([[1000 + 400 * clock, 0, 0, 0]]), pair_a, False, pair_a & (clock == 0), False,
                   False, False, True, 15, 15, 15, 6, cursor_hold=pair_a)
    check(f"twin leaks by 2^-(ka + {LEAK_EXTRA}) of the difference",
          abs(float(twin.tilt_ref[0, 0]) - 1000 - 400 * 2.0 ** -(6 + LEAK_EXTRA)) < 1e-9,
          f"reference {twin.tilt_ref[0, 0]}")

    # Retry of pair A clears the common loop in slave role only
    cleared = []
    for slave in (True, False):
        loop = TimingLoop(1)
        loop.freq[:] = 123456
        loop.phase[:] = 777
        loop.clock(*zeros, np.zeros((1, 4)), False, False, False, np.array([[True, False, False, False]]), True,
                   False, slave, 5, 6, 15, 15)
        cleared.append((int(loop.freq[0]), int(loop.phase[0])))
    check("retry of pair A clears the common loop", cleared[0] == (0, 0) and cleared[1] == (123456, 777),
          f"slave {cleared[0]}, master {cleared[1]}")

def main():
    rng = np.random.default_rng(2026)
    print("selfcheck: timing loops and clock model", flush=True)
    check_timing(rng)
    print("selfcheck: fast FIR and FFE", flush=True)
    check_fast_fir(rng)
    check_ffe_clocked(rng)
    print("selfcheck: DFE", flush=True)
    check_dfe(rng)
    check_dfe_clocked(rng)
    print("selfcheck: converter control and training frame", flush=True)
    check_afe(rng)
    check_agc()
    check_preset()
    check_blw()
    check_frame()
    print("selfcheck: cancellers", flush=True)
    check_canceller_frozen(rng)
    check_canceller_loop(rng)
    check_canceller_rounding()
    check_equalizer_rounding()
    if FAILURES:
        print(f"FAIL: {', '.join(FAILURES)}")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
