#!/usr/bin/env python3
"""Twisted-pair channel generator."""
import argparse
import os
import sys

import numpy as np
from scipy import signal

OSR = 128
SYMBOL_RATE = 125e6
STEP = 1.0 / (OSR * SYMBOL_RATE)
FFT_LEN = 1 << 16
SCALE_LOG2 = 16
FLOOR_Q16 = 128
PAIRS = 4

# Line voltage per DAC LSB and ADC LSB at PGA gain 1.0, in volts
DAC_LSB_V = 1.0 / 64
ADC_LSB_V = 1.0 / 256

# Cable per 100 m: skin and dielectric loss, delay at 62.5 MHz
SKIN_DB_PER_SQRT_MHZ = 1.967
DIELECTRIC_DB_PER_MHZ = 0.023
DELAY_NS_PER_M = 5.0
PAIR_SKEW_NS_PER_100M = (0.0, 25.0, 45.0, 10.0)
PAIR_LENGTH_RATIO = (1.00, 1.01, 1.02, 1.005)

# Analog front end filters
TX_CORNER_HZ = 150e6
TX_ORDER = 1
RX_CORNER_HZ = 80e6
RX_ORDER = 3

# Hybrid leakage as two short terms, gain and delay in seconds
HYBRID_TERMS = ((0.25, 0.0), (-0.08, 3e-9))

# Impedance steps along the cable reflect in proportion to frequency, given at the reference
RETURN_LOSS_SIGMA = 0.004
RETURN_LOSS_REF_HZ = 100e6
RETURN_LOSS_SEGMENT_M = 0.5
FAR_TERMINATION = 0.002

# Distributed and connector NEXT coupling
NEXT_SIGMA = 2.5e-12
NEXT_CONNECTOR = 1.6e-11
NEXT_SEGMENT_M = 0.5

CASES = {
    "short_5m": dict(length_m=5.0, connectors=(), noise_lsb=0.10, seed=11),
    "long_100m": dict(length_m=100.0, connectors=(), noise_lsb=0.10, seed=12),
    "long_100m_refl": dict(
        length_m=100.0,
        connectors=((2.0, 0.08), (12.0, -0.06), (88.0, 0.07), (98.0, -0.05)),
        noise_lsb=0.10,
        seed=13,
    ),
    # The near connectors set the largest echo and NEXT amplitude over the far end, taken as
    # sqrt((far + echo + NEXT) / far) in power, to the default r_max of 1.18 (pair C)
    "long_100m_rmax": dict(
        length_m=100.0,
        connectors=((2.0, 0.118), (12.0, -0.089), (88.0, 0.07), (98.0, -0.05)),
        noise_lsb=0.10,
        seed=14,
    ),
    # The long_100m cable with the wires of pair C crossed, so its far-end signal arrives inverted
    "long_100m_inv": dict(length_m=100.0, connectors=(), noise_lsb=0.10, seed=12, inverted=(2,)),
    # 100BASE-TX over 100 m of category-5 cable, wired as a crossover: the far end's transmit pair A
    # arrives on receive pair B, and the own transmit pair A reaches pair B through NEXT
    "tx100_100m": dict(length_m=100.0, connectors=(), noise_lsb=0.10, seed=15, crossover=True),
}

# A noise-free cable of four symbol-spaced taps behind a raised-cosine pulse, with a fractional delay of
# its own on every pair, an echo of the same pulse and equal NEXT from every other pair
RAISED_COSINE_CASES = {
    "rc_frac_delay": dict(
        rolloff=0.5,
        taps=(1.0, 0.35, 0.12, 0.04),
        delays=(40.626, 40.974, 40.098, 40.090),
        echo=0.3,
        next=0.03,
        near_delay=6.0,
        span=16,
    ),
    # The same cable with every pair a quarter symbol shorter
    "rc_frac_delay_shorter": dict(
        rolloff=0.5,
        taps=(1.0, 0.35, 0.12, 0.04),
        delays=(40.376, 40.724, 39.848, 39.840),
        echo=0.3,
        next=0.03,
        near_delay=6.0,
        span=16,
    ),
    # A mode change on one link: the 100BASE-TX cable is a crossover of the far end's pair A to pair B at
    # three times the far-end scale, with NEXT from the own other pairs and no hybrid echo, and the
    # gigabit cable carries every pair straight through
    "rc_tx100": dict(
        rolloff=0.5,
        taps=(1.0, 0.25),
        far_scale=3.0,
        delays=(40.0, 40.0, 40.0, 40.0),
        echo=0.0,
        next=0.05,
        near_delay=7.0,
        span=16,
        crossover=True,
    ),
    "rc_gigabit": dict(
        rolloff=0.5,
        taps=(1.0, 0.4, 0.15, 0.05),
        delays=(40.0, 40.0, 40.0, 40.0),
        echo=0.3,
        next=0.03,
        near_delay=6.0,
        next_delay=7.0,
        span=16,
    ),
}


def frequency_axis():
    return np.fft.rfftfreq(FFT_LEN, STEP)


def propagation(freq, delay_ns_per_m):
    """Log response of one metre: causal skin-effect and dielectric loss and delay."""
    freq_mhz = np.maximum(freq, 1.0) / 1e6
    nepers_skin = SKIN_DB_PER_SQRT_MHZ / 100.0 / 8.686
    nepers_dielectric = DIELECTRIC_DB_PER_MHZ / 100.0 / 8.686

    # Keep the skin term minimum phase through sqrt(j f) and the dielectric term causal with its log phase
    skin = -nepers_skin * np.sqrt(1j * freq_mhz) * np.sqrt(2.0)
    dielectric = -nepers_dielectric * freq_mhz * (1.0 - 2j / np.pi * np.log(freq_mhz / 62.5))
    delay = -2j * np.pi * freq * delay_ns_per_m * 1e-9
    per_metre = skin + dielectric + delay
    per_metre[0] = 0.0
    return per_metre


def cable_response(freq, length_m, delay_ns_per_m):
    return np.exp(length_m * propagation(freq, delay_ns_per_m))


def distributed(freq, segment_m, weights, delay_ns_per_m):
    """Sum of round-trip terms weights[k] at (k + 1) segments, by Horner's rule."""
    step = np.exp(2 * segment_m * propagation(freq, delay_ns_per_m))
    total = np.zeros_like(step)
    for weight in weights[::-1]:
        total = (total + weight) * step
    return total


def butter_response(freq, corner_hz, order):
    numerator, denominator = signal.butter(order, 2 * np.pi * corner_hz, analog=True)
    _, response = signal.freqs(numerator, denominator, worN=2 * np.pi * freq)
    return response


def pulse_spectrum(freq):
    """DAC hold of one symbol through the transmit and receive filters, in ADC LSB per DAC LSB."""
    hold = np.zeros(FFT_LEN)
    hold[:OSR] = 1.0
    spectrum = np.fft.rfft(hold)
    spectrum *= butter_response(freq, TX_CORNER_HZ, TX_ORDER)
    spectrum *= butter_response(freq, RX_CORNER_HZ, RX_ORDER)
    return spectrum * (DAC_LSB_V / ADC_LSB_V)


def pulse_peak(pulse):
    """Time of the largest sample of the pulse after the DAC instant, in symbols."""
    return float(np.argmax(np.fft.irfft(pulse, FFT_LEN))) / OSR


def delay_term(freq, seconds):
    return np.exp(-2j * np.pi * freq * seconds)


def pair_delay_ns_per_m(pair):
    return DELAY_NS_PER_M + PAIR_SKEW_NS_PER_100M[pair] / 100.0


def through_spectrum(freq, pulse, case, pair):
    length = case["length_m"] * PAIR_LENGTH_RATIO[pair]
    delay = pair_delay_ns_per_m(pair)
    spectrum = cable_response(freq, length, delay)

    # Add double reflections between every pair of connectors
    connectors = case["connectors"]
    for i, (near_m, near_gamma) in enumerate(connectors):
        for far_m, far_gamma in connectors[i + 1:]:
            gap = (far_m - near_m) * PAIR_LENGTH_RATIO[pair]
            spectrum = spectrum + near_gamma * far_gamma * cable_response(freq, length + 2 * gap, delay)
    if pair in case.get("inverted", ()):
        spectrum = -spectrum
    return pulse * spectrum


def echo_spectrum(freq, pulse, case, pair, rng, fault):
    spectrum = np.zeros_like(freq, dtype=complex)
    for gain, seconds in HYBRID_TERMS:
        spectrum += gain * delay_term(freq, seconds)

    # Add return loss of the cable up to the far end or the fault
    end_m = case["length_m"] if fault is None else fault[1]
    delay = pair_delay_ns_per_m(pair)
    positions = np.arange(RETURN_LOSS_SEGMENT_M, end_m, RETURN_LOSS_SEGMENT_M)
    gammas = rng.normal(0.0, RETURN_LOSS_SIGMA, positions.size)
    spectrum += distributed(freq, RETURN_LOSS_SEGMENT_M, gammas, delay) * (1j * freq / RETURN_LOSS_REF_HZ)

    # Add connector reflections before the end
    for position, gamma in case["connectors"]:
        if position < end_m:
            spectrum += gamma * cable_response(freq, 2 * position, delay)

    # Add the far termination or the fault
    if fault is None:
        spectrum += FAR_TERMINATION * cable_response(freq, 2 * end_m, delay)
    else:
        gamma = 1.0 if fault[0] == "open" else -1.0
        spectrum += gamma * cable_response(freq, 2 * end_m, delay)
    return pulse * spectrum


def next_spectrum(freq, pulse, case, rng):
    """Coupling that grows with frequency, distributed along the cable plus the near connector."""
    end_m = case["length_m"]
    derivative = 2j * np.pi * freq
    spectrum = NEXT_CONNECTOR * rng.choice((-1.0, 1.0)) * np.ones_like(freq, dtype=complex)
    positions = np.arange(NEXT_SEGMENT_M, end_m, NEXT_SEGMENT_M)
    kappas = rng.normal(0.0, NEXT_SIGMA, positions.size)
    spectrum += distributed(freq, NEXT_SEGMENT_M, kappas, DELAY_NS_PER_M)
    for position, _ in case["connectors"]:
        if position < end_m:
            spectrum += NEXT_CONNECTOR * rng.choice((-1.0, 1.0)) * cable_response(freq, 2 * position, DELAY_NS_PER_M)
    return pulse * spectrum * derivative


def to_samples(spectrum):
    """Return (start, integer samples) truncated at the floor."""
    response = np.fft.irfft(spectrum, FFT_LEN)
    scaled = np.rint(response * (1 << SCALE_LOG2)).astype(np.int64)
    above = np.flatnonzero(np.abs(scaled) >= FLOOR_Q16)
    if above.size == 0:
        return 0, np.zeros(1, dtype=np.int64)
    start, stop = above[0], above[-1] + 1

    # Wrap-around would mean that FFT_LEN is too short
    if stop > FFT_LEN - 4 * OSR:
        raise RuntimeError("response reaches the end of the FFT window")
    return int(start), scaled[start:stop]


def build_case(name, case, fault=None):
    """Return (meta lines, {path: samples}) for one case."""
    freq = frequency_axis()
    pulse = pulse_spectrum(freq)
    rng = np.random.default_rng(case["seed"])
    paths = {}

    # Build every path, or the three paths of a crossover case
    if case.get("crossover"):
        paths["cross_1_0"] = to_samples(through_spectrum(freq, pulse, case, 1))
        paths["echo_0"] = to_samples(echo_spectrum(freq, pulse, case, 0, rng, fault))
        paths["next_1_0"] = to_samples(next_spectrum(freq, pulse, case, rng))
    else:
        if fault is None:
            for pair in range(PAIRS):
                paths[f"through_{pair}"] = to_samples(through_spectrum(freq, pulse, case, pair))
        for pair in range(PAIRS):
            paths[f"echo_{pair}"] = to_samples(echo_spectrum(freq, pulse, case, pair, rng, fault))
        if fault is None:
            for victim in range(PAIRS):
                for aggressor in range(PAIRS):
                    if victim != aggressor:
                        paths[f"next_{victim}_{aggressor}"] = to_samples(next_spectrum(freq, pulse, case, rng))

    # Write the parameters
    meta = [
        ("generated_by", "dv/channel/gen_channels.py"),
        ("case", name),
        ("format", "1"),
        ("osr", str(OSR)),
        ("scale_log2", str(SCALE_LOG2)),
        ("floor_q16", str(FLOOR_Q16)),
        ("length_cm", str(int(round(case["length_m"] * 100)))),
        ("reflections", "1" if case["connectors"] else "0"),
        ("fault", "none" if fault is None else fault[0]),
        ("fault_cm", "0" if fault is None else str(int(round(fault[1] * 100)))),
        ("noise_rms_q16", str(int(round(case["noise_lsb"] * (1 << SCALE_LOG2))))),
    ]
    if case.get("crossover"):
        meta.append(("crossover", "1"))
    if case.get("inverted"):
        meta.append(("inverted_pairs", ",".join(str(pair) for pair in case["inverted"])))
    delays = [
        int(round(case["length_m"] * PAIR_LENGTH_RATIO[pair] * pair_delay_ns_per_m(pair) * 1e-9 / STEP))
        for pair in range(PAIRS)
    ]
    for pair in range(PAIRS):
        meta.append((f"delay_{pair}", str(delays[pair])))
    for pair in range(PAIRS):
        meta.append((f"skew_{pair}", str(delays[pair] - min(delays))))
    # Give the fault's round trip on each pair and the peak of the pulse, in hundredths of a symbol
    if fault is not None:
        meta.append(("pulse_peak", str(int(round(pulse_peak(pulse) * 100)))))
        for pair in range(PAIRS):
            trip = 2 * fault[1] * pair_delay_ns_per_m(pair) * 1e-9 * SYMBOL_RATE
            meta.append((f"fault_delay_{pair}", str(int(round(trip * 100)))))
    for path, (start, samples) in paths.items():
        meta.append((f"{path}_start", str(start)))
        meta.append((f"{path}_len", str(samples.size)))
    return meta, paths


def raised_cosine(t, rolloff):
    """Raised-cosine pulse of peak 1 at t = 0, t in symbols."""
    edge = np.isclose(np.abs(2 * rolloff * t), 1.0)
    safe = np.where(edge, 0.0, t)
    pulse = np.sinc(safe) * np.cos(np.pi * rolloff * safe) / (1.0 - (2 * rolloff * safe) ** 2)
    return np.where(edge, np.pi / 4 * np.sinc(1.0 / (2 * rolloff)), pulse)


def symbol_spaced(taps, delay, case):
    """Return (start, integer samples) of the taps at one-symbol spacing behind the pulse, delayed in symbols."""
    steps = np.arange(int(np.floor((delay - case["span"]) * OSR)),
                      int(np.ceil((delay + len(taps) + case["span"]) * OSR)))
    t = steps / OSR - delay
    response = sum(tap * raised_cosine(t - k, case["rolloff"]) for k, tap in enumerate(taps))
    scaled = np.rint(response * (1 << SCALE_LOG2)).astype(np.int64)
    above = np.flatnonzero(np.abs(scaled) >= FLOOR_Q16)
    return int(steps[above[0]]), scaled[above[0]:above[-1] + 1]


def build_raised_cosine_case(name, case):
    """Return (meta lines, {path: samples}) for a raised-cosine case."""
    paths = {}
    far_taps = tuple(case.get("far_scale", 1.0) * tap for tap in case["taps"])
    next_delay = case.get("next_delay", case["near_delay"])

    # Carry pair A to pair B alone in a crossover case
    if case.get("crossover"):
        paths["cross_1_0"] = symbol_spaced(far_taps, case["delays"][1], case)
    else:
        for pair in range(PAIRS):
            paths[f"through_{pair}"] = symbol_spaced(far_taps, case["delays"][pair], case)
    if case["echo"]:
        for pair in range(PAIRS):
            paths[f"echo_{pair}"] = symbol_spaced((case["echo"],), case["near_delay"], case)

    # Couple NEXT into the receive pair only in a crossover case
    victims = (1,) if case.get("crossover") else range(PAIRS)
    for victim in victims:
        for aggressor in range(PAIRS):
            if victim != aggressor:
                paths[f"next_{victim}_{aggressor}"] = symbol_spaced((case["next"],), next_delay, case)

    # Write the parameters, with the delays rounded to the grid
    delays = [int(round(delay * OSR)) for delay in case["delays"]]
    meta = [
        ("generated_by", "dv/channel/gen_channels.py"),
        ("case", name),
        ("format", "1"),
        ("osr", str(OSR)),
        ("scale_log2", str(SCALE_LOG2)),
        ("floor_q16", str(FLOOR_Q16)),
        ("length_cm", "0"),
        ("reflections", "0"),
        ("fault", "none"),
        ("fault_cm", "0"),
        ("noise_rms_q16", "0"),
        ("rolloff_percent", str(int(round(case["rolloff"] * 100)))),
    ]
    if case.get("crossover"):
        meta.append(("crossover", "1"))
    for pair in range(PAIRS):
        meta.append((f"delay_{pair}", str(delays[pair])))
    for pair in range(PAIRS):
        meta.append((f"skew_{pair}", str(delays[pair] - min(delays))))
    for path, (start, samples) in paths.items():
        meta.append((f"{path}_start", str(start)))
        meta.append((f"{path}_len", str(samples.size)))
    return meta, paths


def fault_cases():
    base = dict(connectors=(), noise_lsb=0.10)
    cases = {}
    for kind, seed in (("open", 21), ("short", 22)):
        # 36 m puts the reflection of pair A at the first position of the second diagnostic pass
        for distance in (10.0, 36.0, 50.0, 75.0, 100.0):
            name = f"fault_{kind}_{int(distance)}m"
            cases[name] = (dict(base, length_m=distance, seed=seed + int(distance)), (kind, distance))
    return cases


def all_cases():
    cases = {name: (case, None) for name, case in CASES.items()}
    cases.update(fault_cases())
    cases.update({name: (case, "raised_cosine") for name, case in RAISED_COSINE_CASES.items()})
    return cases


def write_case(folder, meta, paths):
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "meta.txt"), "w") as handle:
        for key, value in meta:
            handle.write(f"{key} = {value}\n")
    for path, (_, samples) in paths.items():
        with open(os.path.join(folder, path + ".txt"), "w") as handle:
            handle.write("\n".join(str(value) for value in samples) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=os.path.join(os.path.dirname(__file__), "..", "tests", "cases"))
    parser.add_argument("cases", nargs="*", help="case names, all when none is given")
    args = parser.parse_args()

    cases = all_cases()
    names = args.cases or list(cases)
    for name in names:
        if name not in cases:
            sys.exit(f"unknown case {name}")
        case, fault = cases[name]
        if fault == "raised_cosine":
            meta, paths = build_raised_cosine_case(name, case)
        else:
            meta, paths = build_case(name, case, fault)
        write_case(os.path.join(args.out, name), meta, paths)
        lines = sum(samples.size for _, samples in paths.values())
        print(f"gen_channels: {name}: {len(paths)} paths, {lines} samples", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
