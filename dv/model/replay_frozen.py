#!/usr/bin/env python3
"""Check frozen top-level filters against integer convolution of the probe log.

The expected values are computed here from the formats and timing of the datapath, format,
equalizer and canceller pages, with the coefficients that the test preloaded. Nothing is taken
from the design except the logged inputs of each unit.
"""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from replay_probe import PAIRS, ProbeError, ProbeLog  # noqa: E402

TAG_PRELOAD = 0
TAG_SNAPSHOT = 100
TAG_CHECK_FROM = 200
TAG_CHECK_TO = 201
FILT_EC = 0
FILT_NEXT = 4
FILT_FFE = 16
FILT_DFE = 20
SETTLE = 16
# Used widths of the 8-tap segments, from the taper table of the canceller page
SEGMENT_TAPS = 8
EC_TAPER = (13, 10, 10, 7, 6, 6, 6, 5, 5, 5, 5, 5)
NEXT_TAPER = (7, 6, 6, 5, 5)
# State bits below the used LSB that the echo filter reads before it rounds its sum
EC_FINE = 1
# DFE coefficient bits below the quarter slicer unit and used widths of taps 0-3, 4-7, 8-11 and 12-15, from the
# equalizer page, for logs with 16-bit DFE coefficients
DFE_C_FRAC = 4
DFE_TAPER = (16, 12, 12, 12)


def sat(value, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    return np.clip(value, low, high)


def interleave(pairs):
    """(clocks, 2) even and odd values to one symbol sequence."""
    return pairs.reshape(-1).astype(np.int64)


def convolve(sequence, taps):
    """Sum of taps[k] * sequence[n - k] for every n, zero before the start."""
    return np.convolve(sequence, np.asarray(taps, dtype=np.int64))[: len(sequence)]


def delayed(sequence, symbols):
    out = np.zeros_like(sequence)
    out[symbols:] = sequence[: len(sequence) - symbols]
    return out


class Formats:
    """Unit formats of the log's build, told apart by the FFE output width."""

    def __init__(self, log):
        defines = log.defines
        widths = log.widths.get((0, 0), {})
        self.y_w = int(widths.get("y", 12))
        self.revised = self.y_w != 12
        self.ffe_c_w = defines.get("FFE_C_W", 14)
        self.dfe_c_w = defines.get("DFE_C_W", 12)
        self.dfe_frac = DFE_C_FRAC if self.dfe_c_w == 16 else 0
        self.canc_w = defines.get("CANC_W", 16)
        self.cerr_w = defines.get("CERR_W", 6)
        self.eq_w = defines.get("EQ_W", 12)
        self.canc_lat = defines.get("CANC_LAT", 2)
        self.ec_taps = defines.get("EC_TAPS", 96)
        self.next_taps = defines.get("NEXT_TAPS", 40)
        self.dfe_taps = defines.get("DFE_TAPS", 16)
        self.ffe_taps = defines.get("FFE_TAPS", 12)
        if self.revised:
            self.ffe_shift = 11 - defines.get("FFE_Y_FRAC", 2)
            self.dfe_lat = defines.get("DFE_LAT", 3)
            self.cerr_lat = defines.get("CANC_ERR_LAT", 4)
            self.ec_state_w = 16
            self.next_state_w = 16
        else:
            self.ffe_shift = 11
            self.dfe_lat = 1
            self.cerr_lat = None
            self.ec_state_w = 16
            self.next_state_w = defines.get("NEXT_USE_W", 8) + 6
        self.ffe_lat = defines.get("FFE_LAT", 3)

    def ec_used(self, state):
        """Values that the echo filter reads, with its fine bits in the revised formats."""
        state = np.asarray(state, dtype=np.int64)
        if self.revised:
            return state >> (16 - EC_FINE - np.repeat(EC_TAPER, SEGMENT_TAPS))
        used = state >> 6
        used[:8] = state[:8] >> 2
        return used

    def next_used(self, state):
        state = np.asarray(state, dtype=np.int64)
        if self.revised:
            return state >> (16 - np.repeat(NEXT_TAPER, SEGMENT_TAPS))
        return state >> 6

    def state(self, filter_index, words):
        """Bank state after a preload of 16-bit words, as the snapshot reads it back."""
        words = np.asarray(words[:96], dtype=np.int64)
        if filter_index < FILT_NEXT:
            taps, width = self.ec_taps, self.ec_state_w
        elif filter_index < FILT_FFE:
            taps, width = self.next_taps, self.next_state_w
        elif filter_index < FILT_DFE:
            taps, width = self.ffe_taps, self.ffe_c_w
        else:
            taps = self.dfe_taps
            width = np.repeat(DFE_TAPER, 4)[:taps] if self.dfe_frac else self.dfe_c_w
        state = np.zeros(96, dtype=np.int64)
        state[:taps] = sat(words[:taps], width)
        return state


def slicer(z, levels):
    """Decision of the slicer: five levels, or the training alphabet -2, 0, +2."""
    if levels == 5:
        return np.clip((z + 64) >> 7, -2, 2)
    return np.where(z >= 128, 2, np.where(z < -128, -2, 0))


class Mismatch(Exception):
    pass


class FrozenCheck:
    def __init__(self, log):
        self.log = log
        self.formats = Formats(log)
        self.checked = {}
        self.failures = []

    def report(self, end, pair, unit, clock_index, expected, seen, stimulus):
        clocks = self.log.clock_numbers(end)
        state = self.log.end_field(end, "state")[clock_index]
        self.failures.append(
            f"end {end} pair {pair} {unit}: first mismatch at clock {clocks[clock_index]} (state {state}), "
            f"expected {expected}, seen {seen}; {stimulus}")

    def compare(self, end, pair, unit, expected, seen, valid, stimulus):
        """expected, seen: symbol sequences; valid: symbols to compare."""
        bad = np.nonzero(valid & (expected != seen))[0]
        self.checked[unit] = self.checked.get(unit, 0) + int(valid.sum())
        if len(bad):
            n = bad[0]
            clock_index = n // 2
            slot = n % 2
            self.report(end, pair, unit, clock_index, f"{int(expected[n])} ({'odd' if slot else 'even'})",
                        int(seen[n]), stimulus(n))
            return False
        return True

    def run(self):
        log = self.log
        for end in sorted(log.clocks):
            preload = {tag: words for _, tag, words in log.words[end] if tag < TAG_SNAPSHOT}
            marks_from = log.words_by_tag(end, TAG_CHECK_FROM)
            marks_to = log.words_by_tag(end, TAG_CHECK_TO)
            if len(preload) != 24 or not marks_from or not marks_to:
                raise ProbeError(f"end {end}: the log lacks the preload sets or the check window")
            clocks = log.clock_numbers(end)
            window = (clocks >= marks_from[0][0] + SETTLE) & (clocks < marks_to[0][0])
            if window.sum() < 100:
                raise ProbeError(f"end {end}: check window of {window.sum()} clocks")
            print(f"frozen: end {end}, clocks {clocks[window][0]} to {clocks[window][-1]}", flush=True)
            lines = [interleave(log.pair_values(end, q, "line")) for q in range(PAIRS)]
            for pair in range(PAIRS):
                self.check_pair(end, pair, preload, lines, np.repeat(window, 2))
            self.check_snapshots(end, preload)

    def check_pair(self, end, pair, preload, lines, valid):
        fm = self.formats
        log = self.log
        x = interleave(log.pair_values(end, pair, "ffe_x"))
        y = interleave(log.pair_values(end, pair, "y"))
        ec = interleave(log.pair_values(end, pair, "ec_est"))
        nx = interleave(log.pair_values(end, pair, "next_est"))
        dec = interleave(log.pair_values(end, pair, "dec_sym"))
        soft = interleave(log.pair_values(end, pair, "dec_soft"))
        err = interleave(log.pair_values(end, pair, "eq_err"))
        cerr = interleave(log.pair_values(end, pair, "canc_err"))

        # FFE: direct form on ffe_x, output three clocks later
        coef = fm.state(FILT_FFE + pair, preload[FILT_FFE + pair])[: fm.ffe_taps]
        expected = delayed(sat(convolve(x, coef) >> fm.ffe_shift, fm.y_w), 2 * fm.ffe_lat)
        ok = valid.copy()
        ok[: 2 * (fm.ffe_lat + 6)] = False
        self.compare(end, pair, "y", expected, y, ok,
                     lambda n: f"ffe_x {x[max(0, n - 2 * fm.ffe_lat - 11):n - 2 * fm.ffe_lat + 1].tolist()}, "
                               f"coefficients {coef.tolist()}")

        # Echo and NEXT cancellers: line symbols as the line stood two clocks earlier
        canc_off = np.repeat(log.control_timeline(end, pair, "canc_off"), 2)
        off = delayed(canc_off, 2) != 0
        state = fm.state(FILT_EC + pair, preload[FILT_EC + pair])[: fm.ec_taps]
        fine = EC_FINE if fm.revised else 0
        estimate = (convolve(lines[pair], fm.ec_used(state)) + (fine and 1 << (fine - 1))) >> fine
        expected = sat(delayed(estimate, 2 * fm.canc_lat), fm.canc_w)
        expected[off] = 0
        ok = valid.copy()
        self.compare(end, pair, "ec_est", expected, ec, ok,
                     lambda n: f"line symbols {lines[pair][max(0, n - 2 * fm.canc_lat - 7):n - 2 * fm.canc_lat + 1].tolist()}")
        total = np.zeros_like(x)
        others = [q for q in range(PAIRS) if q != pair]
        for k, q in enumerate(others):
            filt = FILT_NEXT + 3 * pair + k
            state = fm.state(filt, preload[filt])[: fm.next_taps]
            total += convolve(lines[q], fm.next_used(state))
        expected = sat(delayed(total, 2 * fm.canc_lat), fm.canc_w)
        expected[off] = 0
        self.compare(end, pair, "next_est", expected, nx, valid.copy(),
                     lambda n: "other lines " + ", ".join(
                         f"{q}: {lines[q][max(0, n - 2 * fm.canc_lat - 3):n - 2 * fm.canc_lat + 1].tolist()}"
                         for q in others))

        # DFE: one step of the serial recursion from the logged decisions
        b = fm.state(FILT_DFE + pair, preload[FILT_DFE + pair])[: fm.dfe_taps]
        lat = 2 * fm.dfe_lat
        past = np.zeros_like(dec)
        for k in range(fm.dfe_taps):
            past += b[k] * delayed(dec, 1 + k)
        y_in = delayed(y, lat)
        if fm.revised:
            ec_in = delayed(ec, lat)
            nx_in = delayed(nx, lat)
            silent = delayed(np.repeat(log.control_timeline(end, pair, "far_silent"), 2), lat) != 0
            five = log.control_timeline(end, pair, "five_level")
            five = delayed(np.stack([five & 1, (five >> 1) & 1], 1).reshape(-1), lat) != 0
            u = ((4 * y_in) - ec_in - nx_in) >> 2
            z_q = np.where(silent, u, ((u << fm.dfe_frac) - past) >> fm.dfe_frac)
        else:
            mode_100tx = np.repeat(log.control_timeline(end, pair, "cfg_mode_100tx"), 2) != 0
            silent = np.zeros_like(dec, dtype=bool)
            five = ~mode_100tx
            z_q = 4 * y_in - past
        z = sat(z_q >> 2, fm.eq_w)
        if fm.revised:
            d = np.where(five, slicer(z, 5), slicer(z, 3))
        else:
            d = np.where(five, slicer(z, 5), np.clip((z + 64) >> 7, -1, 1))
        d = np.where(silent, 0, d)
        ok = valid.copy()
        ok[: lat + 2 * fm.dfe_taps + 4] = False
        stimulus = lambda n: (f"y {y_in[n]}, ec_est {delayed(ec, lat)[n]}, next_est {delayed(nx, lat)[n]}, "
                              f"past decisions {dec[max(0, n - fm.dfe_taps):n][::-1].tolist()}, "
                              f"far_silent {int(silent[n])}, five_level {int(five[n])}")
        self.compare(end, pair, "dec_sym", d, dec, ok, stimulus)
        self.compare(end, pair, "dec_soft", sat(z >> 2, 8), soft, ok, stimulus)
        self.compare(end, pair, "eq_err", z - 128 * d, err, ok, stimulus)
        if fm.revised:
            # err_shift is taken in the clock in which the decision leaves, one clock before canc_err
            shift = np.repeat(log.control_timeline(end, pair, "err_shift"), 2)
            expected = delayed(sat((z_q - 512 * d) >> shift, fm.cerr_w), 2 * (fm.cerr_lat - fm.dfe_lat))
            ok = valid.copy()
            ok[: 2 * fm.cerr_lat + 2 * fm.dfe_taps + 4] = False
            self.compare(end, pair, "canc_err", expected, cerr, ok, stimulus)

    def check_snapshots(self, end, preload):
        snapshots = {tag - TAG_SNAPSHOT: words for _, tag, words in self.log.words[end]
                     if TAG_SNAPSHOT <= tag < TAG_CHECK_FROM}
        if len(snapshots) != 24:
            raise ProbeError(f"end {end}: {len(snapshots)} snapshots in the log, expected 24")
        for filt in range(24):
            expected = self.formats.state(filt, preload[filt])
            seen = np.asarray(snapshots[filt][:96], dtype=np.int64)
            self.checked["snapshot"] = self.checked.get("snapshot", 0) + 96
            bad = np.nonzero(expected != seen)[0]
            if len(bad):
                k = bad[0]
                self.failures.append(
                    f"end {end} filter {filt}: snapshot word {k} reads {seen[k]}, preloaded "
                    f"{int(preload[filt][k])} gives {expected[k]}; {len(bad)} words differ")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log", help="probe log of the replay_frozen test")
    args = parser.parse_args()
    try:
        log = ProbeLog(args.log)
        check = FrozenCheck(log)
        print(f"frozen: {args.log}, {'revised' if check.formats.revised else 'earlier'} receive formats, "
              f"FFE output {check.formats.y_w} bits", flush=True)
        check.run()
    except (ProbeError, OSError, KeyError, ValueError) as error:
        print(f"FAIL: frozen check cannot run: {error}")
        return 1
    for unit, count in sorted(check.checked.items()):
        print(f"frozen: {unit}: {count} values compared")
    for line in check.failures:
        print(f"frozen: {line}")
    if check.failures:
        print(f"FAIL: {len(check.failures)} unit outputs or banks differ from the integer convolution")
        return 1
    print("PASS: every frozen filter output equals the integer convolution")
    return 0


if __name__ == "__main__":
    sys.exit(main())
