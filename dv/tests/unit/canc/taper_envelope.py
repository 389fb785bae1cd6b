#!/usr/bin/env python3
"""Canceller coefficient envelope per taper segment from the gigabit channel cases."""
import argparse
import math
import os

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", "..", ".."))
CASES = ("short_5m", "long_100m", "long_100m_refl")
OSR = 128
# Default shaping FIR (72, 24) after its shift by one: DAC code per symbol unit
SHAPE = (36.0, 12.0)
AGC_TARGET = 16384.0
TRAINING_POWER = 8.0 / 3.0
# Estimate LSB: 1/16 slicer unit, one slicer unit per ADC LSB with a unit FFE cursor
USED_PER_ADC_LSB = 16.0


def load(case, name):
    """Pulse response of one path in ADC LSB per DAC LSB, from the DAC output instant."""
    folder = os.path.join(ROOT, "dv", "tests", "cases", case)
    meta = {}
    with open(os.path.join(folder, "meta.txt")) as handle:
        for line in handle:
            if " = " in line:
                key, value = line.strip().split(" = ")
                meta[key] = value
    samples = np.loadtxt(os.path.join(folder, name + ".txt")) / 2.0**int(meta["scale_log2"])
    start = int(meta[name + "_start"])
    full = np.zeros(start + len(samples) + 4 * OSR)
    full[start:start + len(samples)] = samples
    return full


def per_symbol(full, phase, taps):
    """Symbol-spaced response at one sampling phase, per symbol unit through the shaping FIR."""
    dac = full[phase::OSR]
    dac = np.concatenate([dac, np.zeros(max(0, taps + 1 - len(dac)))])
    out = SHAPE[0] * dac
    out[1:] += SHAPE[1] * dac[:-1]
    return out


def envelope(kind, taps):
    """Largest used value per tap over cases, pairs and phases, with the PGA the AGC would set."""
    env = np.zeros(taps)
    for case in CASES:
        print(f"taper_envelope: {kind} {case}", flush=True)
        for pair in range(4):
            echo = load(case, f"echo_{pair}")
            through = load(case, f"through_{pair}")
            nexts = [load(case, f"next_{pair}_{other}") for other in range(4) if other != pair]
            for phase in range(OSR):
                echo_sym = per_symbol(echo, phase, 96)
                through_sym = per_symbol(through, phase, 96)
                next_sym = [per_symbol(path, phase, 40) for path in nexts]
                power = TRAINING_POWER * (np.sum(echo_sym**2) + np.sum(through_sym**2) +
                                          sum(np.sum(path**2) for path in next_sym))
                code = np.clip(np.round(16 + 8 * np.log2(math.sqrt(AGC_TARGET / power))), 0, 31)
                gain = 2.0**((code - 16) / 8)
                for path in ([echo_sym] if kind == "ec" else next_sym):
                    length = min(taps, len(path))
                    env[:length] = np.maximum(env[:length], USED_PER_ADC_LSB * gain * np.abs(path[:length]))
    return env


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--segment", type=int, default=8, help="taps per segment")
    parser.add_argument("--margin-db", type=float, default=6.0, help="range margin over the envelope")
    parser.add_argument("--cursor", type=int, nargs="+", default=[0, 2], help="FFE cursor taps to cover")
    args = parser.parse_args()
    margin = 10.0**(args.margin_db / 20.0)
    for kind, taps in (("ec", 96), ("next", 40)):
        env = envelope(kind, taps)
        # Cover every cursor position and one tap of slack either side
        cover = np.zeros(taps)
        for cursor in args.cursor:
            shifted = np.zeros(taps)
            shifted[cursor:] = env[:taps - cursor]
            cover = np.maximum(cover, shifted)
        wide = np.array([cover[max(0, k - 1):k + 2].max() for k in range(taps)])
        widths = []
        for first in range(0, taps, args.segment):
            peak = margin * wide[first:first + args.segment].max()
            width = math.ceil(math.log2(peak + 1.0)) + 1
            widths.append(width)
            print(f"taper_envelope: {kind} taps {first}-{first + args.segment - 1}: "
                  f"largest {peak / margin:.1f}, with margin {peak:.1f}, {width} bits")
        print(f"taper_envelope: {kind} widths from tap 0: {widths}")


if __name__ == "__main__":
    main()
