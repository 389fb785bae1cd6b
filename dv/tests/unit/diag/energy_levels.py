#!/usr/bin/env python3
"""Energy detect levels of the far end and of silence at the slicer input."""
import argparse
import math
import os
import sys

import numpy as np

OSR = 128
SCALE = 65536.0
PAIRS = 4
SHAPE = (72, 24)
FINE_ONE = 1024
FFE_ONE = 2048
STEP = 128
GAUSS_MEAN = math.sqrt(2.0 / math.pi)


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
    return paths, int(meta["noise_rms_q16"]) / SCALE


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


def soft_level(z):
    """Window level of alp_diag for slicer inputs z: one's complement magnitude of the soft value, times 4."""
    soft = np.clip(np.floor(z / 4.0), -128, 127)
    return 4.0 * np.mean(np.where(soft < 0, -1 - soft, soft))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", default="dv/tests/cases")
    parser.add_argument("--names", default="short_5m,long_100m,long_100m_refl")
    parser.add_argument("--fine-init", type=int, default=0x2AB)
    parser.add_argument("--ffe-init", type=int, default=0x800)
    parser.add_argument("--symbols", type=int, default=1 << 15)
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    count = args.symbols

    # Far end after a trained FFE, one level step at 128 slicer units
    train = 2 * (rng.integers(0, 2, count) - rng.integers(0, 2, count))
    data = rng.integers(-2, 3, count)
    header = np.array([2, -2, 2, -2, -2, 2, -2, 2, -2, 2, -2, 2])
    frames = np.tile(header, (count // 256, 1))
    body = 2 * (rng.integers(0, 2, (count // 256, 256 - header.size))
                - rng.integers(0, 2, (count // 256, 256 - header.size)))
    frame = np.concatenate([frames, body], axis=1).ravel()
    print("energy_levels: far end with a trained FFE, level in slicer units")
    print(f"energy_levels:   training PRBS {soft_level(STEP * train):.1f}, training frame "
          f"{soft_level(STEP * frame):.1f}, PAM-5 data {soft_level(STEP * data):.1f}")

    worst_far = None
    worst_ratio = 0.0
    worst_noise = 0.0
    for case in args.names.split(","):
        paths, noise_rms = load_case(os.path.join(args.cases, case))
        near = dac_codes(2 * (rng.integers(0, 2, (PAIRS, count)) - rng.integers(0, 2, (PAIRS, count))))
        far = dac_codes(2 * (rng.integers(0, 2, (PAIRS, count)) - rng.integers(0, 2, (PAIRS, count))))
        for pair in range(PAIRS):
            for phase in range(0, OSR, 16):
                own = received(paths[f"echo_{pair}"], near[pair], phase)
                for other in range(PAIRS):
                    if other != pair:
                        own += received(paths[f"next_{pair}_{other}"], near[other], phase)
                through = received(paths[f"through_{pair}"], far[pair], phase)

                # Cleared FFE (INIT on the cursor, -(INIT >>> 1) on the tap after it) at PGA code 16
                x = np.round(through * args.fine_init / FINE_ONE)
                z = (args.ffe_init * x - (args.ffe_init >> 1) * np.concatenate([[0.0], x[:-1]])) / FFE_ONE
                level = soft_level(np.floor(z))
                if worst_far is None or level < worst_far[0]:
                    worst_far = (level, case, pair, phase)

                # Echo and NEXT and the noise relative to the far end, which the trained FFE scales alike
                worst_ratio = max(worst_ratio, np.mean(np.abs(own)) / np.mean(np.abs(through)))
                worst_noise = max(worst_noise, noise_rms / np.mean(np.abs(through)))
        print(f"energy_levels: case {case} done")

    level, case, pair, phase = worst_far
    print(f"energy_levels: far end before FFE training (cleared FFE, INIT {args.ffe_init}, PGA code 16, "
          f"fine gain {args.fine_init}/1024): lowest level {level:.1f} ({case} pair {pair} phase {phase})")
    echo = STEP * worst_ratio
    noise = GAUSS_MEAN * STEP * worst_noise
    print(f"energy_levels: silence with a trained FFE: echo and NEXT uncancelled {echo:.1f}, "
          f"noise {noise:.2f}")
    for cancel_db in (30.0, 45.0):
        print(f"energy_levels:   echo and NEXT cancelled by {cancel_db:.0f} dB: "
              f"{echo * 10.0 ** (-cancel_db / 20.0):.1f}")
    for mse in (100, 328, 1024):
        print(f"energy_levels:   Gaussian residual of MSE {mse}: {GAUSS_MEAN * math.sqrt(mse):.1f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
