#!/usr/bin/env python3
"""Check a dump of the transmitter testbench against a reference model.

The model follows the transmitter and datapath pages of the specification and
is written without the RTL. Every clock of the dump is compared.
"""
import argparse
import sys

import numpy as np

PAIRS = 4
LINE_SYMS = 112
HIST_SYMS = 17
EXT_CLKS = 24
FRAME_CLKS = 128
PRBS_DEGREE = 20
PRBS_PERIOD = (1 << PRBS_DEGREE) - 1
PAIR_PHASE_BITS = 1 << 18
TAPS = {1: (20, 17), 0: (20, 19, 16, 14)}
TXM_SILENT, TXM_TRAIN, TXM_DATA = 0, 1, 2
ILLEGAL = (-4, -3, 3)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def prbs_sequence(master):
    """One period plus a margin of the role's sequence a[k], from the all-ones seed."""
    taps = TAPS[1 if master else 0]
    length = PRBS_PERIOD + 64
    bits = np.zeros(length, dtype=np.uint8)
    bits[:PRBS_DEGREE] = 1
    block = min(taps[1:])
    k = PRBS_DEGREE
    while k < length:
        end = min(k + block, length)
        value = np.zeros(end - k, dtype=np.uint8)
        for tap in taps:
            value ^= bits[k - tap:end - tap]
        bits[k:end] = value
        k = end
    return bits


SEQUENCES = {}


def training_symbols(master, t, pair):
    """PRBS symbols (even, odd) of a pair in training clock t."""
    if master not in SEQUENCES:
        SEQUENCES[master] = prbs_sequence(master)
    bits = SEQUENCES[master]
    base = (4 * t + pair * PAIR_PHASE_BITS) % PRBS_PERIOD
    b = [int(bits[(base + i) % PRBS_PERIOD]) for i in range(4)]
    return b[0] - b[1], b[2] - b[3]


def fir(taps, symbols):
    total = sum(h * s for h, s in zip(taps, symbols))
    return max(-128, min(127, total >> 1))


class TxModel:
    """Clock-by-clock model; None marks a symbol the testbench cannot know."""

    def __init__(self):
        self.frame_clk = 0
        self.train_t = 0
        self.fixed_index = 0
        self.sym = [[None, None] for _ in range(PAIRS)]
        self.silent = [True] * PAIRS
        self.history = [[None] * HIST_SYMS for _ in range(PAIRS)]
        self.lines = [[None] * LINE_SYMS for _ in range(PAIRS)]
        self.ext = [[None, None] for _ in range(EXT_CLKS)]
        self.dac = [[None, None] for _ in range(PAIRS)]

    def outputs(self, inp):
        ready = inp["rst_n"] and inp["tx_mode"] == TXM_DATA
        take = ready and inp["valid"]
        illegal = 0
        if take:
            for p in range(PAIRS):
                if inp["mode100"] and p != 0:
                    continue
                for s in inp["pcs"][p]:
                    if s in ILLEGAL or (inp["mode100"] and abs(s) == 2):
                        illegal += 1
        return ready, illegal

    def step(self, inp):
        rst_n = inp["rst_n"]
        sel = inp["sel"]
        fixed_on = rst_n and sel == 1
        raw_train = rst_n and sel == 2
        normal = not fixed_on and not raw_train
        seq_train = normal and inp["tx_mode"] == TXM_TRAIN
        data_on = normal and inp["tx_mode"] == TXM_DATA
        train_on = raw_train or seq_train
        ready, _ = self.outputs(inp)
        take = ready and inp["valid"]

        new_sym = []
        new_silent = []
        for p in range(PAIRS):
            pair_off = inp["mode100"] and p != 0
            silent = (not rst_n) or inp["cfg_silence"][p] or pair_off or \
                (normal and (inp["seq_silence"][p] or not (seq_train or data_on)))
            if fixed_on:
                pair = [inp["fixed"][(2 * self.fixed_index) % 8], inp["fixed"][(2 * self.fixed_index + 1) % 8]]
            elif train_on:
                c = self.frame_clk
                if c in (0, 1):
                    pair = [2, -2]
                elif c == 2:
                    ready_flag = 2 if (seq_train and inp["ready_flag"]) else -2
                    short_flag = 2 if (seq_train and inp["short_flag"]) else -2
                    pair = [ready_flag, short_flag]
                else:
                    pair = list(training_symbols(inp["role"], self.train_t, p))
            elif take:
                pair = []
                for s in inp["pcs"][p]:
                    bad = s in ILLEGAL or (p == 0 and inp["mode100"] and abs(s) == 2)
                    pair.append(0 if bad else s)
            else:
                pair = [0, 0]
            pair = [0 if (silent or s in ILLEGAL) else s for s in pair]
            new_sym.append(pair)
            new_silent.append(silent)

        # Registered stages use the old symbol register
        heads = []
        new_dac = []
        for p in range(PAIRS):
            h = [self.sym[p][1], self.sym[p][0]] + self.history[p][:HIST_SYMS - 2]
            b = inp["bulk"]
            heads.append([h[b], h[b + 1]])
            if not rst_n:
                new_dac.append([0, 0])
            elif self.silent[p]:
                new_dac.append([0, 0])
            else:
                taps = inp["taps"]
                even_syms = h[1:5]
                odd_syms = h[0:4]
                even = None if None in even_syms else fir(taps, even_syms)
                odd = None if None in odd_syms else fir(taps, odd_syms)
                new_dac.append([even, odd])
            self.history[p] = h[:HIST_SYMS - 2]
        ext_out = self.ext[-1]
        self.ext = [heads[inp["ext_pair"]]] + self.ext[:-1]
        for p in range(PAIRS):
            head = ext_out if (inp["ext_en"] and inp["ext_pair"] == p) else heads[p]
            self.lines[p] = [head[0], head[1]] + self.lines[p][:LINE_SYMS - 2]
        self.dac = new_dac
        self.sym = new_sym
        self.silent = [True] * PAIRS if not rst_n else new_silent
        self.frame_clk = (self.frame_clk + 1) % FRAME_CLKS if (rst_n and train_on) else 0
        self.train_t = self.train_t + 1 if (rst_n and train_on) else 0
        self.fixed_index = (self.fixed_index + 1) % 4 if fixed_on else 0


def unpack(value, count, width):
    return [signed(value >> (i * width), width) for i in range(count)]


def parse_full(line):
    f = line.split()
    pcs = unpack(int(f[1], 16), 8, 3)
    inp = {
        "rst_n": f[0] == "1",
        "pcs": [pcs[2 * p:2 * p + 2] for p in range(PAIRS)],
        "valid": f[2] == "1",
        "tx_mode": int(f[3]),
        "ready_flag": f[4] == "1",
        "short_flag": f[5] == "1",
        "seq_silence": [(int(f[6], 16) >> p) & 1 == 1 for p in range(PAIRS)],
        "role": int(f[7]),
        "sel": int(f[8]),
        "fixed": unpack(int(f[9], 16), 8, 3),
        "cfg_silence": [(int(f[10], 16) >> p) & 1 == 1 for p in range(PAIRS)],
        "taps": unpack(int(f[11], 16), 4, 8),
        "bulk": int(f[12], 16),
        "ext_en": f[13] == "1",
        "ext_pair": int(f[14]),
        "mode100": f[15] == "1",
    }
    out = {
        "ready": f[16] == "1",
        "illegal": int(f[17], 16),
        "dac": unpack(int(f[18], 16), 8, 8),
        "lines": unpack(int(f[19], 16), PAIRS * LINE_SYMS, 3),
    }
    return inp, out


def check_full(path, build_t, datapath):
    model = TxModel()
    errors = 0
    clocks = 0
    compared_lines = 0
    dac_stream = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            inp, out = parse_full(line)
            if not build_t:
                inp["mode100"] = False
            clocks += 1
            ready, illegal = model.outputs(inp)
            problems = []
            if out["ready"] != ready:
                problems.append(f"ready {out['ready']} expected {ready}")
            if out["illegal"] != illegal:
                problems.append(f"illegal_inc {out['illegal']} expected {illegal}")
            for p in range(PAIRS):
                for slot in range(2):
                    want = model.dac[p][slot]
                    got = out["dac"][2 * p + slot]
                    if want is not None and got != want:
                        problems.append(f"pair {p} dac[{slot}] {got} expected {want}")
                for i in range(LINE_SYMS):
                    want = model.lines[p][i]
                    got = out["lines"][p * LINE_SYMS + i]
                    if want is not None:
                        compared_lines += 1
                        if got != want:
                            problems.append(f"pair {p} line[{i}] {got} expected {want}")
                            break
            if datapath:
                errors += check_datapath(dac_stream, inp, out, number)
            if problems:
                errors += 1
                if errors <= 10:
                    print(f"check_tx: clock {number}: " + "; ".join(problems[:4]))
            model.step(inp)
            if number % 2000 == 0:
                print(f"check_tx: {number} clocks compared, {errors} mismatching", flush=True)
    print(f"check_tx: {clocks} clocks, {compared_lines} line symbols compared, {errors} mismatching clocks")
    if datapath:
        print(f"check_tx: {CHECK_STATE['checked']} clocks checked against the line positions of the datapath page")
        if CHECK_STATE["checked"] < 1000:
            print("check_tx: too few clocks checked against the datapath page")
            return False
    return errors == 0 and clocks > 0


def check_datapath(dac_stream, inp, out, number):
    """With taps (2, 0, 0, 0) the DAC codes are the symbols, so check the line positions
    of the datapath page straight from the ports: position i holds s[n - b - i], and
    s[n - b - 48 - i] on the extended line."""
    for p in range(PAIRS):
        if len(dac_stream) <= p:
            dac_stream.append([])
        dac_stream[p].extend([out["dac"][2 * p], out["dac"][2 * p + 1]])
    key = (inp["bulk"], inp["ext_en"], inp["ext_pair"])
    if CHECK_STATE["key"] != key:
        CHECK_STATE["key"] = key
        CHECK_STATE["since"] = 0
    CHECK_STATE["since"] += 1
    # A new setting fills the compared positions within 60 clocks
    if CHECK_STATE["since"] < 60:
        return 0
    bulk = inp["bulk"]
    mismatches = 0
    for p in range(PAIRS):
        stream = dac_stream[p]
        n = len(stream) - 1
        extra = 48 if (inp["ext_en"] and inp["ext_pair"] == p) else 0
        for i in range(0, 60):
            if out["lines"][p * LINE_SYMS + i] != stream[n - bulk - extra - i]:
                mismatches += 1
                break
    CHECK_STATE["checked"] += 1
    if mismatches:
        print(f"check_tx: clock {number}: line position differs from the datapath page at bulk {bulk}")
    return 1 if mismatches else 0


CHECK_STATE = {"key": None, "since": 0, "checked": 0}


def largest_correlation(sequences, window, span, progress):
    """Largest normalized correlation over all sequence pairs and offsets up to span."""
    worst = 0.0
    worst_case = ""
    size = 1 << int(np.ceil(np.log2(window + 2 * span + 1)))
    for i in range(len(sequences)):
        name_i, x = sequences[i]
        xa = x[span:span + window]
        xa_energy = np.dot(xa, xa)
        xa_spectrum = np.conj(np.fft.rfft(xa, size))
        for j in range(i, len(sequences)):
            name_j, y = sequences[j]
            yb = y[:window + 2 * span]
            # Correlate at every offset at once, then normalize by each window's energy
            raw = np.fft.irfft(np.fft.rfft(yb, size) * xa_spectrum, size)[:2 * span + 1]
            energy = np.cumsum(np.concatenate(([0.0], yb * yb)))
            window_energy = energy[window:window + 2 * span + 1] - energy[:2 * span + 1]
            values = np.abs(raw) / np.sqrt(xa_energy * window_energy)
            if i == j:
                values[span] = 0.0
            index = int(np.argmax(values))
            if values[index] > worst:
                worst = float(values[index])
                worst_case = f"{name_i} against {name_j} at offset {index - span}"
        if progress:
            print(f"check_tx: correlations of {name_i} done, largest so far {worst:.5f}", flush=True)
    return worst, worst_case


def check_corr(path, bound):
    """Check the raw training pattern and measure the cross-correlations."""
    rows = {0: [], 1: []}
    with open(path) as handle:
        previous_sel = 0
        for line in handle:
            f = line.split()
            role = int(f[0])
            sel = int(f[5])
            if sel == 2:
                if previous_sel != 2 and rows[role]:
                    raise ValueError(f"second training burst of role {role}")
                # Line position 0 holds the odd symbol, position 1 the even one
                rows[role].append([unpack(int(f[1 + p], 16), 2, 3)[::-1] for p in range(PAIRS)])
            previous_sel = sel
    patterns = {}
    full_patterns = {}
    ok = True
    for role in (1, 0):
        name = "master" if role else "slave"
        # The head of a line shows the symbols chosen two clocks earlier
        data = np.array(rows[role][2:], dtype=np.int64)
        clocks = data.shape[0]
        print(f"check_tx: {name}: {clocks} training clocks recorded")
        bits = prbs_sequence(role == 1)
        expected = np.zeros((clocks, PAIRS, 2), dtype=np.int64)
        t = np.arange(clocks)
        for p in range(PAIRS):
            base = (4 * t + p * PAIR_PHASE_BITS) % PRBS_PERIOD
            b = [bits[(base + i) % PRBS_PERIOD].astype(np.int64) for i in range(4)]
            expected[:, p, 0] = b[0] - b[1]
            expected[:, p, 1] = b[2] - b[3]
        frame_clk = t % FRAME_CLKS
        expected[frame_clk < 2, :, 0] = 2
        expected[frame_clk < 2, :, 1] = -2
        expected[frame_clk == 2, :, :] = -2
        mismatch = np.argwhere(data != expected)
        if mismatch.size:
            c, p, s = mismatch[0]
            print(f"check_tx: {name}: training clock {c} pair {p} slot {s}: "
                  f"{data[c, p, s]} expected {expected[c, p, s]}")
            ok = False
        else:
            print(f"check_tx: {name}: frame, marker, flags and PRBS match the specification")
        symbols = np.zeros((PAIRS, clocks * 2), dtype=np.float64)
        for p in range(PAIRS):
            symbols[p] = data[:, p, :].reshape(-1)
        full_patterns[role] = symbols.copy()
        # Leave out the marker and the flags, which are the same on every pair
        position = np.arange(clocks * 2) % (2 * FRAME_CLKS)
        symbols[:, position < 6] = 0.0
        patterns[role] = symbols
    window = 1 << 17
    span = 96
    sequences = []
    for role in (1, 0):
        for p in range(PAIRS):
            sequences.append((("master" if role else "slave") + " " + "ABCD"[p], patterns[role][p]))
    worst, worst_case = largest_correlation(sequences, window, span, True)
    print(f"check_tx: largest normalized cross-correlation {worst:.5f} ({worst_case}), "
          f"bound {bound}, over {window} symbols and offsets up to {span}")
    full = []
    for role in (1, 0):
        for p in range(PAIRS):
            full.append((("master" if role else "slave") + " " + "ABCD"[p], full_patterns[role][p]))
    marker_worst, marker_case = largest_correlation(full, window, span, False)
    print(f"check_tx: for information, with the marker and flags kept the largest value is "
          f"{marker_worst:.5f} ({marker_case}); it is not bounded")
    if worst >= bound:
        ok = False
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump")
    parser.add_argument("--corr", action="store_true")
    parser.add_argument("--bound", type=float, default=0.02)
    parser.add_argument("--build-t", action="store_true")
    parser.add_argument("--datapath", action="store_true")
    args = parser.parse_args()
    try:
        if args.corr:
            ok = check_corr(args.dump, args.bound)
        else:
            ok = check_full(args.dump, args.build_t, args.datapath)
    except (OSError, ValueError, IndexError) as error:
        print(f"check_tx: cannot check the dump: {error}")
        ok = False
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
