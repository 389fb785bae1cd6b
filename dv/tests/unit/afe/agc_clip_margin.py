#!/usr/bin/env python3
"""ADC headroom on PAM-5 data after an AGC step set on the training signal."""
import argparse
import os
import sys

import numpy as np

OSR = 128
SCALE = 65536.0
PAIRS = 4
SHAPE = (72, 24)
ADC_MAX = 511
MEAN_FRAC = 64
ROUND_CODES = 1.0


def load_case(folder):
    meta = {}
    with open(os.path.join(folder, "meta.txt")) as handle:
        for line in handle:
            key, value = (part.strip() for part in line.split("=", 1))
            meta[key] = value
    paths = {}
    for name in os.listdir(folder):
        if name.endswith(".txt") and name != "meta.txt":
            path = name[:-4]
            taps = np.loadtxt(os.path.join(folder, name)) / SCALE
            paths[path] = (int(meta[path + "_start"]), taps)
    return paths


def dac_codes(symbols):
    """Shaping FIR of the transmitter with the register default taps."""
    total = SHAPE[0] * symbols
    total[:, 1:] += SHAPE[1] * symbols[:, :-1]
    return np.clip(total >> 1, -128, 127).astype(np.float64)


def received(path, codes, phase):
    """Symbol-spaced samples of one path at one phase of its pulse grid."""
    start, taps = path
    offset = (phase - start) % OSR
    first = (start + offset) // OSR
    poly = taps[offset::OSR]
    out = np.zeros(codes.size + first + poly.size)
    out[first:first + codes.size + poly.size - 1] += np.convolve(codes, poly)
    return out[:codes.size]


def pair_signals(paths, pair, near, far, phase):
    """Own echo and NEXT, and the far end's signal, at the ADC of one pair."""
    own = received(paths[f"echo_{pair}"], near[pair], phase)
    for other in range(PAIRS):
        if other != pair:
            own += received(paths[f"next_{pair}_{other}"], near[other], phase)
    return own, received(paths[f"through_{pair}"], far[pair], phase)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", default="dv/tests/cases")
    parser.add_argument("--target", type=int, default=0x4000)
    parser.add_argument("--symbols", type=int, default=1 << 17)
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--names", default="short_5m,long_100m")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    count = args.symbols
    worst_margin = None

    for case in args.names.split(","):
        paths = load_case(os.path.join(args.cases, case))
        print(f"agc_clip_margin: case {case}, target {args.target}")

        # Training symbols -2, 0, +2 with zero at probability 1/2, data uniform PAM-5
        train = [dac_codes(2 * (rng.integers(0, 2, (PAIRS, count)) - rng.integers(0, 2, (PAIRS, count))))
                 for _ in range(2)]
        data = [dac_codes(rng.integers(-2, 3, (PAIRS, count))) for _ in range(2)]
        for pair in range(PAIRS):
            for phase in range(0, OSR, 16):
                echo, far = pair_signals(paths, pair, train[0], train[1], phase)
                level = np.hypot(np.mean(np.abs(echo)), np.mean(np.abs(far)))

                # Code chosen for the summed level, one code above the ideal for the rounding
                gain = np.sqrt(args.target) / level * 2.0 ** (ROUND_CODES / 8.0)
                own, other = pair_signals(paths, pair, data[0], data[1], phase)
                peak = gain * np.max(np.abs(own + other))

                # Bound over every symbol sequence
                bound = 0.0
                for path in [f"echo_{pair}", f"through_{pair}"] + [f"next_{pair}_{o}" for o in range(PAIRS) if o != pair]:
                    start, taps = paths[path]
                    offset = (phase - start) % OSR
                    poly = taps[offset::OSR]
                    shaped = np.convolve(poly, np.array(SHAPE) / 2.0)
                    bound += 2.0 * np.sum(np.abs(shaped))
                bound *= gain
                margin = 20.0 * np.log10(ADC_MAX / peak)
                if worst_margin is None or margin < worst_margin[0]:
                    worst_margin = (margin, case, pair, phase, peak, bound)
            print(f"agc_clip_margin: {case} pair {pair}: echo/far level ratio "
                  f"{np.mean(np.abs(echo)) / np.mean(np.abs(far)):.2f}, data peak {peak:.0f} LSB, bound {bound:.0f} LSB")

    margin, case, pair, phase, peak, bound = worst_margin
    print(f"agc_clip_margin: least headroom {margin:.1f} dB ({case} pair {pair} phase {phase}: "
          f"peak {peak:.0f} LSB over {count} symbols, bound {bound:.0f} LSB)")
    print("agc_clip_margin: " + ("PASS, no clipping on data" if peak < ADC_MAX else "FAIL, data clips"))
    return 0 if peak < ADC_MAX else 1


if __name__ == "__main__":
    sys.exit(main())
