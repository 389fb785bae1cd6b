#!/usr/bin/env python3
"""Replay a top-level probe log through the reference model, end by end and clock by clock."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from alphard_model.afe import AfeRx  # noqa: E402
from alphard_model.canceller import CancellerUnit  # noqa: E402
from alphard_model.equalizer import Dfe, Ffe  # noqa: E402
from alphard_model.fixed import lfsr17_step  # noqa: E402
from replay_probe import PAIRS, ProbeError, ProbeLog  # noqa: E402

LINE_SYMS = 112
EC_TAPS = 96
NEXT_TAPS = 40
TAG_PRELOAD = 0
TAG_CHECK_FROM = 200
SETTLE_CLOCKS = 64
UNITS = ("ffe_x", "y", "ec_est", "next_est", "dec_sym", "dec_soft", "eq_err", "canc_err")
BANK_EC, BANK_NEXT, BANK_FFE, BANK_DFE = 0, 1, 4, 5


class Mismatch(Exception):
    def __init__(self, case):
        super().__init__(case["unit"])
        self.case = case


class EndReplay:
    """The pair slices of one end, each unit driven from the logged values of its inputs.

    With chained set, the units feed each other as in the design and only the ADC samples, the line
    symbols and the controls come from the log.
    """

    def __init__(self, log, end, chained=False, skip=()):
        self.log = log
        self.skip = set(skip)
        self.end = end
        self.chained = chained
        self.clocks = log.clock_numbers(end)
        self.values = {unit: np.stack([log.pair_values(end, p, unit) for p in range(PAIRS)], 1).astype(np.int64)
                       for unit in UNITS}
        self.adc = np.stack([log.pair_values(end, p, "adc") for p in range(PAIRS)], 1).astype(np.int64)
        self.heads = np.stack([log.pair_values(end, p, "line") for p in range(PAIRS)], 1).astype(np.int64)
        self.fine = np.stack([log.pair_field(end, p, "fine") for p in range(PAIRS)], 1).astype(np.int64)
        self.state = log.end_field(end, "state")
        self.gear = log.end_field(end, "gear")
        self.grp_phase = log.end_field(end, "grp_phase")
        self.reset = log.end_field(end, "core_rst_n") == 0
        self.controls = {}
        for name in log.control_names[(end, 0)]:
            self.controls[name] = np.stack([log.control_timeline(end, p, name) for p in range(PAIRS)], 1)
        self.captures = {}
        self.preloads = {}
        for pair in range(PAIRS):
            for clock, group, words in log.captures[(end, pair)]:
                self.captures.setdefault(clock, []).append((pair, group, words))
            for clock, select, group, words in log.preloads[(end, pair)]:
                self.preloads.setdefault(clock, []).append((pair, select, group, words))
        self.logged_preloads = any(self.preloads)
        self.compared = 0
        self.captured = 0
        self.canc_err_from = 0

    def control(self, name, index):
        return self.controls[name][index]

    def start_model(self, index):
        """Fresh units at the first clock after a core reset."""
        rows = PAIRS
        self.afe = AfeRx(rows)
        self.ec = CancellerUnit(rows, 1, EC_TAPS)
        self.next = CancellerUnit(rows, 3, NEXT_TAPS)
        self.ffe = Ffe(rows, int(self.control("cfg_ffe_cursor", index)[0]), int(self.control("cfg_ffe_init", index)[0]))
        self.dfe = Dfe(rows)
        self.dither = 1
        self.lines = np.zeros((rows, LINE_SYMS), dtype=np.int64)
        self.canc_off_reg = np.zeros(rows, dtype=bool)

    def preload_from_words(self):
        """Banks preloaded by the test, taken from its words records (frozen runs)."""
        words = {tag: values for _, tag, values in self.log.words[self.end] if TAG_PRELOAD <= tag < 24}
        if len(words) != 24:
            return False
        for pair in range(PAIRS):
            self.ec.coef[pair, 0] = words[pair][:EC_TAPS]
            for k in range(3):
                self.next.coef[pair, k] = words[4 + 3 * pair + k][:NEXT_TAPS]
            self.ffe.coef[pair] = np.clip(words[16 + pair][:12], -8192, 8191)
            self.dfe.coef[pair] = np.clip(words[20 + pair][:16], -2048, 2047)
        return True

    def compare_from(self):
        """First clock index to compare: after the first bank clear or the test's preload, plus settling."""
        marks = self.log.words_by_tag(self.end, TAG_CHECK_FROM)
        if marks:
            return int(np.searchsorted(self.clocks, marks[0][0])) + SETTLE_CLOCKS, True
        clear = self.controls["coef_clear"]
        cleared = np.nonzero((clear == 0x3F).all(1))[0]
        if len(cleared) == 0:
            raise ProbeError(f"end {self.end}: no bank clear and no preload in the log")
        return int(cleared[0]) + 8 + SETTLE_CLOCKS, False

    def step(self, index, check):
        """Advance every unit by the clock of one record and compare its outputs."""
        ctl = lambda name: self.control(name, index)
        group = int(self.grp_phase[index])
        heads = self.heads[index]
        self.lines = np.concatenate([heads[:, ::-1], self.lines[:, :-2]], axis=1)
        own = self.lines[:, None, :]
        others = np.stack([self.lines[[q for q in range(PAIRS) if q != p]] for p in range(PAIRS)])
        clear = ctl("coef_clear")
        canc_off = ctl("canc_off") != 0
        logged = {unit: self.values[unit][index] for unit in UNITS}
        expected = {}

        self.ffe_before = self.ffe.coef.copy()
        self.dfe_before = self.dfe.coef.copy()
        dec, soft, err, cerr = self.dfe.outputs()
        expected.update(dec_sym=dec, dec_soft=soft, eq_err=err, canc_err=cerr)
        canc_err_in = cerr if self.chained else logged["canc_err"]
        ec_est = self.ec.clock(own, canc_err_in, ctl("ec_mu"), group, self.dither,
                               adapt=(ctl("ec_adapt") != 0) & ~canc_off, clear=((clear & 1) != 0) & ~canc_off)
        next_est = self.next.clock(others, canc_err_in, ctl("next_mu"), group, self.dither,
                                   adapt=(ctl("next_adapt") != 0) & ~canc_off,
                                   clear=((clear & 0xE) != 0) & ~canc_off)
        ec_est = np.where(self.canc_off_reg[:, None], 0, ec_est)
        next_est = np.where(self.canc_off_reg[:, None], 0, next_est)
        self.canc_off_reg = canc_off
        expected.update(ec_est=ec_est, next_est=next_est)
        ffe_x, _ = self.afe.clock(self.adc[index], ctl("dc_hold") != 0, self.fine[index])
        expected["ffe_x"] = ffe_x
        self.ffe.cursor = int(ctl("cfg_ffe_cursor")[0])
        self.ffe.init = int(ctl("cfg_ffe_init")[0])
        ffe_in = ffe_x if self.chained else logged["ffe_x"]
        err_in = err if self.chained else logged["eq_err"]
        y = self.ffe.clock(ffe_in, err_in, ctl("ffe_mu"), group, adapt=ctl("ffe_adapt") != 0,
                           clear=(clear & 0x10) != 0)
        expected["y"] = y
        five = ctl("five_level")
        five = np.stack([five & 1, (five >> 1) & 1], 1) != 0
        if self.chained:
            dfe_in = (y, ec_est, next_est)
        else:
            dfe_in = (logged["y"], logged["ec_est"], logged["next_est"])
        self.dfe.clock(*dfe_in, ctl("far_silent") != 0, five, ctl("err_shift"), ctl("dfe_mu"), group,
                       adapt=ctl("dfe_adapt") != 0, clear=(clear & 0x20) != 0)
        self.dither = lfsr17_step(self.dither, 4)
        self.apply_preload(index)

        if check:
            for unit in UNITS:
                if unit in self.skip or (unit == "canc_err" and index < self.canc_err_from):
                    continue
                bad = np.nonzero((np.asarray(expected[unit], dtype=np.int64) != logged[unit]).any(1))[0]
                if len(bad):
                    raise Mismatch(self.case(index, int(bad[0]), unit, expected[unit], logged[unit]))
                self.compared += 2 * PAIRS
            self.check_capture(index)

    def sync_decisions(self, index):
        """Take the DFE decision history and port values from the log, because the design's history has no reset.

        The model slices the inputs of clock t - 2 in its step of clock t and shows them on the ports in clock
        t + 1, so before the step of clock t its history holds the decisions on the ports up to clock t.
        """
        history = self.dfe.decisions
        dec = self.values["dec_sym"]
        newest_first = []
        for i in range(index, max(index - history.shape[1], 0) - 1, -1):
            newest_first += [dec[i][:, 1], dec[i][:, 0]]
        newest_first = np.stack(newest_first[: history.shape[1]], 1)
        self.dfe.decisions = newest_first.astype(history.dtype)
        self.dfe.out = (dec[index].copy(), self.values["dec_soft"][index].copy(), self.values["eq_err"][index].copy())

    def apply_preload(self, index):
        """Preload words that the lanes took in this clock, in the banks from the next clock on."""
        for pair, select, group, words in self.preloads.get(int(self.clocks[index]), []):
            words = np.asarray(words, dtype=np.int64)
            if select & 1:
                taps = np.arange(group, EC_TAPS, 4)
                self.ec.coef[pair, 0, taps] = words[: len(taps)]
            for k in range(3):
                if select & (2 << k):
                    taps = np.arange(group, NEXT_TAPS, 4)
                    self.next.coef[pair, k, taps] = words[: len(taps)]
            if select & 0x10:
                taps = np.arange(group, 12, 4)
                self.ffe.coef[pair, taps] = np.clip(words[: len(taps)], -8192, 8191)
            if select & 0x20:
                taps = np.arange(group, 16, 4)
                self.dfe.coef[pair, taps] = np.clip(words[: len(taps)], -2048, 2047)

    def check_capture(self, index):
        """Captured words of a snapshot against the model's banks."""
        clock = int(self.clocks[index])
        for pair, group, words in self.captures.get(clock + 1, []):
            select = int(self.control("op_sel", index)[pair])
            banks = []
            if select & 1:
                banks.append(("ec", self.ec.coef[pair, 0]))
            for k in range(3):
                if select & (2 << k):
                    banks.append((f"next{k}", self.next.coef[pair, k]))
            if select & 0x10:
                banks.append(("ffe", self.ffe_before[pair]))
            if select & 0x20:
                banks.append(("dfe", self.dfe_before[pair]))
            for name, coef in banks:
                self.captured += 1
                taps = np.arange(group, len(coef), 4)
                model = np.asarray(coef[taps], dtype=np.int64)
                if (model != words[: len(taps)]).any():
                    lane = int(np.nonzero(model != words[: len(taps)])[0][0])
                    raise Mismatch(dict(clock=clock + 1, state=int(self.state[index]), gear=int(self.gear[index]),
                                        end=self.end, pair=pair, unit=f"snapshot of {name}",
                                        expected=f"tap {taps[lane]}: {int(model[lane])}",
                                        seen=f"{int(words[lane])}", stimulus=[]))

    def case(self, index, pair, unit, expected, seen):
        first = max(0, index - 3)
        stimulus = []
        for i in range(first, index + 1):
            stimulus.append(f"clock {self.clocks[i]}: adc {self.adc[i, pair].tolist()}, "
                            f"line {self.heads[i, pair].tolist()}, ffe_x {self.values['ffe_x'][i, pair].tolist()}, "
                            f"y {self.values['y'][i, pair].tolist()}, est {self.values['ec_est'][i, pair].tolist()} "
                            f"{self.values['next_est'][i, pair].tolist()}")
        return dict(clock=int(self.clocks[index]), state=int(self.state[index]), gear=int(self.gear[index]),
                    end=self.end, pair=pair, unit=unit, expected=np.asarray(expected[pair]).tolist(),
                    seen=np.asarray(seen[pair]).tolist(), stimulus=stimulus)

    def run(self, limit=None):
        start, preloaded = self.compare_from()
        released = np.nonzero(self.reset[:-1] & ~self.reset[1:])[0] + 1
        if len(released) == 0:
            raise ProbeError(f"end {self.end}: the log holds no core reset")
        first = int(released[released <= max(start - SETTLE_CLOCKS, 0)][-1]) if (released <= start).any() \
            else int(released[0])
        self.start_model(first)
        last = len(self.clocks) if limit is None else min(len(self.clocks), start + limit)
        print(f"replay: end {self.end}, model from clock {self.clocks[first]}, compared from clock "
              f"{self.clocks[min(start, last - 1)]} to {self.clocks[last - 1]}", flush=True)
        for index in range(first, last):
            if index in set(released.tolist()) and index != first:
                self.start_model(index)
                start = max(start, index + SETTLE_CLOCKS)
            if preloaded and not self.logged_preloads and index == start - SETTLE_CLOCKS:
                self.preload_from_words()
            if self.reset[index]:
                continue
            if index == start:
                self.sync_decisions(index)
                self.canc_err_from = index + 2
            self.step(index, index >= start)
            if (index - first) % 65536 == 0 and index > first:
                print(f"replay: end {self.end}, clock {self.clocks[index]}, {self.compared} values match",
                      flush=True)


def report(case):
    print(f"replay: first mismatch at clock {case['clock']}, state {case['state']}, gear {case['gear']}")
    print(f"  unit      {case['unit']} of end {case['end']} pair {case['pair']}")
    for line in case["stimulus"]:
        print(f"  stimulus  {line}")
    print(f"  expected  {case['expected']}")
    print(f"  seen      {case['seen']}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log", help="probe log of a top-level run")
    parser.add_argument("--chained", action="store_true", help="feed the units from each other, not from the log")
    parser.add_argument("--clocks", type=int, default=None, help="compare at most this many clocks per end")
    parser.add_argument("--end", type=int, choices=(0, 1), default=None, help="replay one end only")
    parser.add_argument("--skip", action="append", default=[], choices=UNITS,
                        help="leave one unit output out of the comparison (repeatable)")
    args = parser.parse_args()
    try:
        log = ProbeLog(args.log)
        total = 0
        for end in sorted(log.clocks):
            if args.end is not None and end != args.end:
                continue
            replay = EndReplay(log, end, args.chained, args.skip)
            replay.run(args.clocks)
            total += replay.compared
            print(f"replay: end {end}, {replay.captured} captured bank groups match the model's banks")
    except Mismatch as mismatch:
        report(mismatch.case)
        print("FAIL: the design differs from the reference model")
        return 1
    except (ProbeError, OSError, KeyError, ValueError) as error:
        print(f"FAIL: replay cannot run: {error}")
        return 1
    if args.skip:
        print(f"replay: not compared: {', '.join(args.skip)}")
    print(f"replay: {total} unit output values match")
    print("PASS: every logged unit output equals the reference model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
