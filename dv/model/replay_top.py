#!/usr/bin/env python3
"""Replay a top-level probe log through the reference model, end by end and clock by clock."""
import argparse
import concurrent.futures
import multiprocessing
import os
import resource
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from alphard_model.afe import BLW_GAIN, BLW_GAIN_100TX, AfeRx  # noqa: E402
from alphard_model.canceller import CancellerUnit  # noqa: E402
from alphard_model.equalizer import DFE_SEED, FFE_SEED, Dfe, Ffe, dfe_preload  # noqa: E402
from alphard_model.fixed import lfsr17_step  # noqa: E402
from replay_probe import ENDS, PAIRS, ProbeError, ProbeLog  # noqa: E402
from replay_timing import (CLOCKED_FIELDS, SEEN_ACQ, SEEN_TIMING, AcquisitionCheck, GearCheck, SpecTiming,  # noqa: E402
                           codes_of, ffe_tilt)

LINE_SYMS = 112
EC_TAPS = 96
NEXT_TAPS = 40
FFE_TAPS = 12
DFE_TAPS = 16
FFE_C_BITS = 14
GROUPS = 4
TAG_PRELOAD = 0
TAG_CHECK_FROM = 200
# Words records of a bank read back through COEF_DATA while it adapts, one tag per filter index, logged at the
# snapshot's first transfer clock
TAG_READBACK = 300
FILTERS = 24
SHADOW_WORDS = 96
SETTLE_CLOCKS = 64
CLEAR_CLOCKS = 8
# Clocks after a core reset before the outputs are compared again, through the AFE and FFE pipelines
RESET_SETTLE = 16
UNITS = ("ffe_x", "y", "ec_est", "next_est", "dec_sym", "dec_soft", "eq_err", "canc_err")
CONTROLS = ("ec_adapt", "next_adapt", "ffe_adapt", "dfe_adapt", "canc_off", "coef_clear", "ec_mu", "next_mu",
            "ffe_mu", "dfe_mu", "blw_run", "blw_mu", "dc_hold", "far_silent", "five_level", "err_shift", "cfg_mode_100tx",
            "cfg_ffe_cursor", "cfg_ffe_init", "op_sel", "op_snapshot", "op_preload", "ffe_hold", "preset_load",
            "preset_use_far", "cfg_ffe_far", "preset_shift")
# Controls that logs of earlier designs lack, taken as 0 there. Logs that still carry the blind controls of the
# removed blind start are replayed without them.
OPTIONAL_CONTROLS = ("ffe_hold", "preset_load", "preset_use_far", "cfg_ffe_far", "preset_shift")
# Ratios 2^(11 - j/8) of one PGA code step, rounded, as the converter control page gives them
STEP_RATIO = (2048, 1878, 1722, 1579, 1448, 1328, 1218, 1117)
# Bits of coef_clear and op_sel in a pair slice, in filter index order
SEL_EC, SEL_NEXT, SEL_FFE, SEL_DFE = 0x1, 0xE, 0x10, 0x20
ALL_BANKS = 0x3F
WINDOWS = ("idle", "quiet", "listen", "W1", "W2", "W3", "W4", "ready", "link", "diagnostic")
# Port widths of the specification, checked against the header of the log
WIDTHS = dict(ffe_x=10, y=14, ec_est=16, next_est=16, dec_soft=8, eq_err=12, canc_err=6)
# Seen bits of the probe points that a pair slice must deliver
SEEN_ALL = 1 | 2 | 4 | 8 | 16 | 32
OTHERS = np.array([[q for q in range(PAIRS) if q != p] for p in range(PAIRS)])
# Unit groups that can be replayed in processes of their own, because each unit takes its inputs from the log:
# the echo cancellers, the NEXT cancellers, the DFE, the converter control with the FFE, and the timing unit
# with the sequencer checks
GROUP_NAMES = ("ec", "next", "dfe", "front", "timing")
# The same groups, the one with the most processor time per clock first
GROUPS_BY_WORK = ("dfe", "timing", "front", "next", "ec")
# Reading a log that the testbench still writes: clocks taken at once, seconds between reads, and seconds
# without growth after which the writer is taken as gone
FOLLOW_ROWS = 16384
FOLLOW_POLL = 2.0
FOLLOW_STALL = 600.0
GROUP_OF_BANK = dict(ec="ec", next0="next", next1="next", next2="next", ffe="front", dfe="dfe")
FIRST_NEXT, FIRST_FFE, FIRST_DFE = 4, 16, 20


def signed_coef(value):
    """A logged FFE coefficient field as a signed value."""
    value = int(value) & ((1 << FFE_C_BITS) - 1)
    return value - (1 << FFE_C_BITS) if value >= 1 << (FFE_C_BITS - 1) else value


def cursor_preset(base, shift):
    """Base preset times 2^(-shift/8): the floor of the product with the step ratio, then the octave shift."""
    return (base * STEP_RATIO[shift % 8]) >> (11 + shift // 8)


class Mismatch(Exception):
    def __init__(self, case):
        super().__init__(case["unit"])
        self.case = case


def filter_group(index):
    """Unit group that holds the bank of a filter index."""
    if index < FIRST_NEXT:
        return "ec"
    if index < FIRST_FFE:
        return "next"
    return "front" if index < FIRST_DFE else "dfe"


def filter_pair(index):
    if index < FIRST_NEXT:
        return index
    if index < FIRST_FFE:
        return (index - FIRST_NEXT) // 3
    return (index - FIRST_FFE) % PAIRS


def filter_of_select(pair, select):
    """Filter index of a pair slice's op_sel, or None unless exactly one bank is selected."""
    banks = {SEL_EC: pair, 0x2: FIRST_NEXT + 3 * pair, 0x4: FIRST_NEXT + 3 * pair + 1, 0x8: FIRST_NEXT + 3 * pair + 2,
             SEL_FFE: FIRST_FFE + pair, SEL_DFE: FIRST_DFE + pair}
    return banks.get(select)


def window_name(state):
    return WINDOWS[state] if 0 <= state < len(WINDOWS) else f"state {state}"


def check_header(log, end, part=False):
    """Fail when a probe point is missing or a port width is not the specified one. With part set, the clocks
    of the log are a part of its clocks, and a part wholly in reset is not a failure."""
    for pair in range(PAIRS):
        widths = log.widths.get((end, pair))
        if widths is None:
            raise ProbeError(f"end {end} pair {pair}: the log has no widths line")
        # Take a width of 0 as not reported, because the header can be written before a unit probe has run
        for name, width in WIDTHS.items():
            if int(widths.get(name, -1)) not in (0, width):
                raise ProbeError(f"end {end} pair {pair}: {name} is {widths.get(name)} bits wide, "
                                 f"the specification gives {width}")
        seen = log.pair_field(end, pair, "seen")
        running = log.end_field(end, "core_rst_n") != 0
        if part and not running.any():
            continue
        missing = SEEN_ALL & ~int(np.bitwise_and.reduce(seen[running])) if running.any() else SEEN_ALL
        if missing:
            raise ProbeError(f"end {end} pair {pair}: probe points missing in some clocks (seen bits 0x{missing:x})")


class EndReplay:
    """The pair slices of one end, each unit driven from the logged values of its inputs.

    With chained set, the units feed each other as in the design and only the ADC samples, the line
    symbols, the fine gain and the controls come from the log.
    """

    def __init__(self, log, end, chained=False, skip=(), every_unit=False, timing=True, groups=GROUP_NAMES):
        self.log = log
        self.groups = frozenset(GROUP_NAMES if chained else groups)
        self.skip = set(skip)
        self.end = end
        self.chained = chained
        self.every_unit = every_unit
        self.first_cases = {}
        self.timing_on = timing
        self.last_tilt = None
        self.load()
        self.compared = 0
        self.timing_compared = 0
        self.tilt_compared = 0
        self.captured = 0
        self.capture_skipped = 0
        self.canc_err_from = 0
        self.model_group = 0
        self.snapshot_open = {}
        self.snapshot_banks = {}
        self.readbacks = 0
        self.readbacks_after = 0

    def load(self):
        """Take the logged values of the clocks that the log holds. A log that the testbench still writes holds
        the clocks read since the last call, and they are appended."""
        log, end = self.log, self.end
        part = log.follow
        check_header(log, end, part)
        arrays = dict(clocks=log.clock_numbers(end))
        arrays["logged"] = np.stack([np.stack([log.pair_values(end, p, unit) for p in range(PAIRS)], 1)
                                     for unit in UNITS], 1).astype(np.int32)
        arrays["adc"] = np.stack([log.pair_values(end, p, "adc") for p in range(PAIRS)], 1).astype(np.int64)
        arrays["heads"] = np.stack([log.pair_values(end, p, "line") for p in range(PAIRS)], 1).astype(np.int64)
        arrays["fine"] = np.stack([log.pair_field(end, p, "fine") for p in range(PAIRS)], 1).astype(np.int64)
        arrays["state"] = log.end_field(end, "state")
        arrays["gear"] = log.end_field(end, "gear")
        arrays["grp_phase"] = log.end_field(end, "grp_phase")
        arrays["reset"] = log.end_field(end, "core_rst_n") == 0
        controls = {}
        for name in CONTROLS:
            if name in OPTIONAL_CONTROLS and name not in log.control_names[(end, 0)]:
                controls[name] = np.zeros((len(arrays["clocks"]), PAIRS), dtype=np.int32)
                continue
            controls[name] = np.stack([log.control_timeline(end, p, name) for p in range(PAIRS)], 1)
        lists = {}
        if self.timing_on:
            self.read_timing(arrays, lists)

        # Append the part to the clocks taken before
        if part and hasattr(self, "clocks"):
            for name, values in arrays.items():
                arrays[name] = np.concatenate([getattr(self, name), values])
            for name, values in controls.items():
                controls[name] = np.concatenate([self.controls[name], values])
            for name, values in lists.items():
                before = getattr(self, name)
                if isinstance(values, dict):
                    for key in values:
                        before[key] += values[key]
                    values = before
                else:
                    values = before + values
                lists[name] = values
        for name, values in {**arrays, **lists}.items():
            setattr(self, name, values)
        self.controls = controls
        self.values = {unit: self.logged[:, number] for number, unit in enumerate(UNITS)}
        if part:
            log.consume(end)

        self.captures = {}
        self.preloads = {}
        for pair in range(PAIRS):
            for clock, group, words in log.captures[(end, pair)]:
                self.captures.setdefault(clock, []).append((pair, group, words))
            for clock, select, group, words in log.preloads[(end, pair)]:
                self.preloads.setdefault(clock, []).append((pair, select, group, words))
        self.logged_preloads = any(self.preloads)

    def control(self, name, index):
        return self.controls[name][index]

    def read_timing(self, arrays, lists):
        """Timing records of the clocks that the log holds, one per clock record, with both probe points seen."""
        log, end = self.log, self.end
        clocks = arrays["clocks"]
        if end not in log.timing:
            raise ProbeError(f"end {end}: the log has no timing records (written before the timing probe)")
        records = log.timing[end]
        if len(records) != len(clocks) or (records[:, 0] != clocks).any():
            raise ProbeError(f"end {end}: {len(records)} timing records for {len(clocks)} clock records")
        seen = log.timing_field(end, "seen")
        running = ~arrays["reset"]
        if running.any() and int(np.bitwise_and.reduce(seen[running])) & (SEEN_TIMING | SEEN_ACQ) != 3:
            raise ProbeError(f"end {end}: the timing or acquisition probe point is missing in some clocks")
        arrays["tilts"] = np.stack([log.timing_field(end, f"tilt_{'abcd'[p]}") for p in range(PAIRS)],
                                   1).astype(np.int64)
        if "timing" in self.groups:
            timing = {name: log.timing_field(end, name).astype(np.int64) for name in log.timing_fields}
            if hasattr(self, "timing"):
                timing = {name: np.concatenate([self.timing[name], values]) for name, values in timing.items()}
            self.timing = timing
            lists["timing_lists"] = {name: log.timing_field(end, name).tolist() for name in CLOCKED_FIELDS}
            lists["tilt_lists"] = arrays["tilts"].tolist()
            lists["phase_lists"] = np.stack([log.pair_field(end, p, "phase") for p in range(PAIRS)], 1).tolist()

        # The model's slicer values, of the clocks replayed so far
        arrays["model_dec"] = np.zeros((len(clocks), PAIRS, 2), dtype=np.int8)
        arrays["model_err"] = np.zeros((len(clocks), PAIRS, 2), dtype=np.int16)

    def start_model(self, index):
        """Fresh units at the first clock after the first core reset."""
        rows = PAIRS
        self.afe = AfeRx(rows)
        self.ec = CancellerUnit(rows, 1, EC_TAPS)
        self.next = CancellerUnit(rows, 3, NEXT_TAPS)
        self.ffe = Ffe(rows)
        self.set_ffe_clear(index)
        self.dfe = Dfe(rows)
        self.dither = 1
        self.lines = np.zeros((rows, LINE_SYMS), dtype=np.int64)

        # Fill the lines from the heads logged before, because the lines run through reset
        for before in range(max(0, index - LINE_SYMS // 2), index):
            self.lines = np.concatenate([self.heads[before][:, ::-1], self.lines[:, :-2]], axis=1)
        self.canc_off_reg = np.zeros(rows, dtype=bool)
        self.model_group = 0
        self.spec_timing = SpecTiming()

    def set_ffe_clear(self, index):
        """Cursor value and the -(init >>> 1) of the tap after it, which a clear loads: FFE_INIT.INIT, or in an
        acquisition clear the pair's base preset scaled down by its shift in PGA codes."""
        cursor = int(self.control("cfg_ffe_cursor", index)[0])
        init = np.array([signed_coef(v) for v in self.control("cfg_ffe_init", index)], dtype=np.int64)
        loads = self.control("preset_load", index)
        for pair in np.nonzero(loads)[0]:
            far = self.control("preset_use_far", index)[pair] != 0
            base = signed_coef(self.control("cfg_ffe_far", index)[pair]) if far else int(init[pair])
            init[pair] = cursor_preset(base, int(self.control("preset_shift", index)[pair]))
        self.ffe.cursor = cursor
        self.ffe.init = init
        self.ffe.post = -(init >> 1)

    def reset_state(self):
        """Load what a core reset loads; banks, lines, pipelines and decision history keep their values."""
        self.dither = 1
        self.ffe.lfsr.value = FFE_SEED
        self.dfe.lfsr.value = DFE_SEED
        self.afe.dc_acc = np.zeros_like(self.afe.dc_acc)
        self.afe.blw_acc = np.zeros_like(self.afe.blw_acc)

        # Take no sample of a reset clock into the DC estimate, as the input valid flag does
        self.afe.in_reg = np.zeros_like(self.afe.in_reg)
        self.model_group = 0

    def preload_from_words(self):
        """Banks preloaded by the test, taken from its words records (frozen runs)."""
        words = {tag: values for _, tag, values in self.log.words[self.end] if TAG_PRELOAD <= tag < 24}
        if len(words) != 24:
            return False
        for pair in range(PAIRS):
            self.ec.coef[pair, 0] = words[pair][:EC_TAPS]
            for k in range(3):
                self.next.coef[pair, k] = words[4 + 3 * pair + k][:NEXT_TAPS]
            self.ffe.coef[pair] = np.clip(words[16 + pair][:FFE_TAPS], -8192, 8191)
            self.dfe.coef[pair] = dfe_preload(words[20 + pair][:DFE_TAPS], np.arange(DFE_TAPS))
        return True

    def compare_from(self):
        """First clock index to compare: after the first bank clear or the test's preload, plus settling."""
        marks = self.log.words_by_tag(self.end, TAG_CHECK_FROM)
        if marks:
            return int(np.searchsorted(self.clocks, marks[0][0])) + SETTLE_CLOCKS, True
        # Count the gated canceller banks of 100BASE-TX mode as cleared, because they are never used there
        gated = np.where(self.controls["canc_off"] != 0, SEL_EC | SEL_NEXT, 0)
        clear = self.controls["coef_clear"] | gated
        cleared = np.nonzero((clear == ALL_BANKS).all(1))[0]
        if len(cleared) == 0:
            return None, False
        return int(cleared[0]) + CLEAR_CLOCKS + SETTLE_CLOCKS, False

    def step(self, index, check, in_reset=False, capture=False):
        """Advance the units of this replay's groups by the clock of one record and compare their outputs."""
        ctl = lambda name: self.control(name, index)
        group = self.model_group
        heads = self.heads[index]
        clear = ctl("coef_clear")
        op_sel = ctl("op_sel")
        preload = (ctl("op_preload") != 0) & (not in_reset)
        logged = {unit: self.values[unit][index].astype(np.int64) for unit in UNITS}
        expected = {}
        write = np.full(PAIRS, not in_reset)
        run_ec, run_next = ("ec" in self.groups), ("next" in self.groups)
        run_dfe, run_front = ("dfe" in self.groups), ("front" in self.groups)

        self.ffe_before = self.ffe.coef.copy()
        self.dfe_before = self.dfe.coef.copy()
        if not in_reset:
            self.note_snapshot(index, False)
        if run_dfe:
            dec, soft, err, cerr = self.dfe.outputs()
            expected.update(dec_sym=dec, dec_soft=soft, eq_err=err, canc_err=cerr)
        else:
            dec, err, cerr = logged["dec_sym"], logged["eq_err"], logged["canc_err"]
        if self.timing_on and "timing" in self.groups:
            self.step_timing(index, dec if run_dfe else None, err, check, in_reset)
        if self.timing_on and run_front:
            self.check_tilt(index, check)

        if run_ec or run_next:
            self.lines = np.concatenate([heads[:, ::-1], self.lines[:, :-2]], axis=1)
            canc_off = ctl("canc_off") != 0
            canc_write = write & ~canc_off
            canc_err_in = cerr if self.chained else logged["canc_err"]

        # Hold every bank in reset, and the canceller banks under canc_off
        if run_ec:
            ec_adapt = canc_write & (ctl("ec_adapt") != 0)
            ec_clear = canc_write & ((clear & SEL_EC) != 0)
            ec_est = self.ec.clock(self.lines[:, None, :], canc_err_in, ctl("ec_mu"), group, self.dither,
                                   adapt=ec_adapt, clear=ec_clear)
            expected["ec_est"] = np.where(self.canc_off_reg[:, None], 0, ec_est)

        # Hold the adaptation of all three NEXT cancellers in a slot that clears or preloads any of them
        if run_next:
            next_slot = ((clear & SEL_NEXT) != 0) | (preload & ((op_sel & SEL_NEXT) != 0))
            next_adapt = canc_write & (ctl("next_adapt") != 0) & ~next_slot
            next_clear = canc_write & ((clear & SEL_NEXT) != 0)
            next_before = self.next.coef[:, :, np.arange(group, NEXT_TAPS, GROUPS)].copy()
            next_est = self.next.clock(self.lines[OTHERS], canc_err_in, ctl("next_mu"), group, self.dither,
                                       adapt=next_adapt, clear=next_clear)
            self.clear_next_alone(group, clear, canc_write, next_before)
            expected["next_est"] = np.where(self.canc_off_reg[:, None], 0, next_est)
        if run_ec or run_next:
            self.canc_off_reg = canc_off

        if run_front:
            # Run baseline wander on the decisions and errors on the DFE ports, with the MLT-3 gain in 100BASE-TX
            blw_dec, blw_err = (dec, err) if self.chained else (logged["dec_sym"], logged["eq_err"])
            blw_gain = np.where(ctl("cfg_mode_100tx") != 0, BLW_GAIN_100TX, BLW_GAIN)
            negative = self.ffe.cursor_sign(int(ctl("cfg_ffe_cursor")[0]))
            ffe_x, _ = self.afe.clock(self.adc[index], ctl("dc_hold") != 0, self.fine[index], ctl("blw_run") != 0,
                                      ctl("blw_mu"), blw_dec, blw_err, blw_gain, negative)
            expected["ffe_x"] = ffe_x
            self.set_ffe_clear(index)
            ffe_in = ffe_x if self.chained else logged["ffe_x"]
            err_in = err if self.chained else logged["eq_err"]
            y = self.ffe.clock(ffe_in, err_in, ctl("ffe_mu"), group, adapt=write & (ctl("ffe_adapt") != 0),
                               clear=write & ((clear & SEL_FFE) != 0), hold=ctl("ffe_hold") != 0)
            expected["y"] = y

        if run_dfe:
            # Slice at three levels in 100BASE-TX mode
            five = ctl("five_level") & np.where(ctl("cfg_mode_100tx") != 0, 0, 3)
            five = np.stack([five & 1, (five >> 1) & 1], 1) != 0
            if self.chained:
                dfe_in = (y, expected["ec_est"], expected["next_est"])
            else:
                dfe_in = (logged["y"], logged["ec_est"], logged["next_est"])
            self.dfe.clock(*dfe_in, ctl("far_silent") != 0, five, ctl("err_shift"), ctl("dfe_mu"), group,
                           adapt=write & (ctl("dfe_adapt") != 0), clear=write & ((clear & SEL_DFE) != 0))
        self.dither = lfsr17_step(self.dither, 4)
        self.apply_preload(index, preload)
        if not in_reset:
            self.note_snapshot(index, True)

        if check:
            if run_front and int(self.grp_phase[index]) != group:
                self.mismatch(self.case(index, 0, "grp_phase", "", group, int(self.grp_phase[index])))

            # Expect legal symbols at the line heads, because alp_tx never sends the other codes
            illegal = np.argwhere(np.abs(heads) > 2) if run_ec else ()
            if len(illegal):
                pair, half = (int(v) for v in illegal[0])
                self.mismatch(self.case(index, pair, "line", ("even", "odd")[half], "-2 to 2",
                                        int(heads[pair, half])))
            units = [number for number, unit in enumerate(UNITS)
                     if unit in expected and unit not in self.skip and unit not in self.first_cases
                     and not (unit == "canc_err" and index < self.canc_err_from)]
            if units:
                model = np.stack([np.asarray(expected[UNITS[number]], dtype=np.int64) for number in units])
                seen = self.logged[index, units]
                differ = (model != seen).any(axis=(1, 2))
                for row in np.nonzero(differ)[0]:
                    unit = UNITS[units[row]]
                    pair, half = (int(v) for v in np.argwhere(model[row] != seen[row])[0])
                    self.mismatch(self.case(index, pair, unit, ("even", "odd")[half], model[row, pair].tolist(),
                                            seen[row, pair].tolist()))
                self.compared += 2 * PAIRS * int(np.count_nonzero(~differ))
        if capture:
            self.check_capture(index, group)
        elif self.captures.get(int(self.clocks[index]) + 1):
            self.capture_skipped += len(self.captures[int(self.clocks[index]) + 1])
        self.model_group = (group + 1) % GROUPS

    def step_timing(self, index, dec, err, check, in_reset):
        """Clock alp_timing on the slicer values and compare its outputs and the AFE phase codes.

        The detectors take the model's decisions and slicer errors where the DFE runs in the same process, and
        the logged ones otherwise and before the first compared clock, where the model's DFE is not yet in step
        with the design.
        """
        if dec is None or not (check or index >= self.compare_start):
            dec, err = self.values["dec_sym"][index], self.values["eq_err"][index]
        self.model_dec[index] = dec
        self.model_err[index] = err
        port = {name: values[index] for name, values in self.timing_lists.items()}
        port.update(dec=dec.tolist(), err=err.tolist(), tilt=self.tilt_lists[index])
        out = self.spec_timing.clock(port)
        if in_reset:
            self.spec_timing.reset(codes_of(out["phase_code"]))

        # Compare the unit outputs and the AFE port every clock after the first core reset
        for name, value in out.items():
            if value != port[name] and f"timing {name}" not in self.first_cases:
                self.mismatch(self.case(index, 0, f"timing {name}", "", value, port[name]))
        codes = codes_of(port["phase_code"])
        if codes != self.phase_lists[index] and "afe_phase_code" not in self.first_cases:
            self.mismatch(self.case(index, 0, "afe_phase_code", "", codes, self.phase_lists[index]))
        self.timing_compared += 1

    def check_tilt(self, index, check):
        """The registered tilt gives the model's FFE taps of the clock before."""
        if self.last_tilt is not None and check and "ffe_tilt" not in self.first_cases:
            seen = self.tilts[index]
            if (seen != self.last_tilt).any():
                pair = int(np.nonzero(seen != self.last_tilt)[0][0])
                self.mismatch(self.case(index, pair, "ffe_tilt", "", int(self.last_tilt[pair]), int(seen[pair])))
            self.tilt_compared += 1
        self.last_tilt = ffe_tilt(self.ffe.coef, int(self.control("cfg_ffe_cursor", index)[0]))

    def clear_next_alone(self, group, clear, canc_write, before):
        """A clear of some NEXT cancellers writes the value read back into the others."""
        taps = np.arange(group, NEXT_TAPS, GROUPS)
        for pair in range(PAIRS):
            bits = (int(clear[pair]) & SEL_NEXT) >> 1
            if not canc_write[pair] or bits in (0, 7):
                continue
            for k in range(3):
                if not bits & (1 << k):
                    self.next.coef[pair, k, taps] = before[pair, k]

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
        self.dfe.out = tuple(self.values[unit][index].astype(np.int64) for unit in ("dec_sym", "dec_soft", "eq_err"))

    def apply_preload(self, index, preload):
        """Preload words that the lanes took in this clock, in the banks from the next clock on."""
        for pair, select, group, words in self.preloads.get(int(self.clocks[index]), []):
            if not preload[pair]:
                continue
            words = np.asarray(words, dtype=np.int64)
            if select & SEL_EC and not self.control("canc_off", index)[pair]:
                taps = np.arange(group, EC_TAPS, GROUPS)
                self.ec.coef[pair, 0, taps] = words[: len(taps)]
            for k in range(3):
                if select & (2 << k) and not self.control("canc_off", index)[pair]:
                    taps = np.arange(group, NEXT_TAPS, GROUPS)
                    self.next.coef[pair, k, taps] = words[: len(taps)]
            if select & SEL_FFE:
                taps = np.arange(group, FFE_TAPS, GROUPS)
                self.ffe.coef[pair, taps] = np.clip(words[: len(taps)], -8192, 8191)
            if select & SEL_DFE:
                taps = np.arange(group, DFE_TAPS, GROUPS)
                self.dfe.coef[pair, taps] = dfe_preload(words[: len(taps)], taps)

    def check_capture(self, index, group):
        """Captured words of a snapshot slot against the model's banks.

        A canceller presents its lane write registers, so the words hold the update of their own slot. The FFE
        and DFE present the words that their lanes read in the slot, before its update.
        """
        clock = int(self.clocks[index])
        records = self.captures.get(clock + 1, [])
        snapshot = (self.control("op_snapshot", index) != 0) & (self.control("op_sel", index) != 0)
        for pair in np.nonzero(snapshot)[0]:
            if int(pair) not in [record[0] for record in records] and index + 1 < len(self.clocks) \
                    and "front" in self.groups:
                self.mismatch(self.case(index + 1, int(pair), "capture", "cap_valid", 1, 0))
        for pair, cap_group, words in records:
            select = int(self.control("op_sel", index)[pair])
            if "front" not in self.groups and not (select & SEL_EC and "ec" in self.groups) \
                    and not (select & SEL_NEXT and "next" in self.groups) and not (select & SEL_DFE and "dfe" in self.groups):
                continue
            if not self.control("op_snapshot", index)[pair]:
                self.mismatch(self.case(index + 1, pair, "capture", "cap_valid", 0, 1))
                continue
            if cap_group != group:
                self.mismatch(self.case(index + 1, pair, "capture", "cap_group", group, cap_group))
                continue
            banks = []
            if select & SEL_EC:
                banks.append(("ec", self.ec.coef[pair, 0]))
            for k in range(3):
                if select & (2 << k):
                    banks.append((f"next{k}", self.next.coef[pair, k]))
            if select & SEL_FFE:
                banks.append(("ffe", self.ffe_before[pair]))
            if select & SEL_DFE:
                banks.append(("dfe", self.dfe_before[pair]))
            if len(banks) != 1:
                raise ProbeError(f"end {self.end} pair {pair} clock {clock}: capture with op_sel 0x{select:x}")
            name, coef = banks[0]
            if GROUP_OF_BANK[name] not in self.groups:
                continue
            taps = np.arange(group, len(coef), GROUPS)
            model = np.zeros(len(words), dtype=np.int64)
            model[: len(taps)] = coef[taps]
            self.captured += 1
            if (model != words).any():
                lane = int(np.nonzero(model != words)[0][0])
                tap = f"tap {4 * lane + group}" if lane < len(taps) else f"unused lane {lane}"
                self.mismatch(self.case(index + 1, pair, f"snapshot of {name}", tap, int(model[lane]),
                                        int(words[lane])))

    def bank_copy(self, index):
        if index < FIRST_NEXT:
            return self.ec.coef[index, 0].copy()
        if index < FIRST_FFE:
            pair, k = divmod(index - FIRST_NEXT, 3)
            return self.next.coef[pair, k].copy()
        if index < FIRST_DFE:
            return self.ffe.coef[index - FIRST_FFE].copy()
        return self.dfe.coef[index - FIRST_DFE].copy()

    def note_snapshot(self, index, after):
        """Keep the model's bank of every snapshot of this replay's groups, for a test that reads it back.

        Called before the clock's bank updates and after them. A snapshot in clocks t0 to t0 + 3 holds, for a
        canceller, every update issued before t0 + 4, which is the bank after the update of t0 + 3, and for the
        FFE and DFE every update issued before t0. The bank before the update of t0 is kept too, to count the
        taps that the snapshot's own slots moved.
        """
        active = (self.control("op_snapshot", index) != 0) & (self.control("op_sel", index) != 0)
        if not active.any():
            return
        clock = int(self.clocks[index])
        for pair in np.nonzero(active)[0]:
            index_of_bank = filter_of_select(int(pair), int(self.control("op_sel", index)[pair]))
            if index_of_bank is None or filter_group(index_of_bank) not in self.groups:
                continue
            opened = self.snapshot_open.get(int(pair))
            if not after:
                # Start a new snapshot unless this clock continues the last one of the same bank
                if opened is None or opened[1] != index_of_bank or clock != opened[2] + 1 \
                        or clock - opened[0] >= GROUPS:
                    opened = [clock, index_of_bank, clock]
                    self.snapshot_open[int(pair)] = opened
                    self.snapshot_banks[(clock, index_of_bank)] = dict(before=self.bank_copy(index_of_bank),
                                                                       after=None, clocks=0)
                opened[2] = clock
                self.snapshot_banks[(opened[0], index_of_bank)]["clocks"] += 1
            elif opened is not None and clock == opened[0] + GROUPS - 1:
                self.snapshot_banks[(opened[0], index_of_bank)]["after"] = self.bank_copy(index_of_bank)

    def check_readbacks(self, start, last):
        """Every bank of this replay's groups that the test read back, tap for tap against the model's bank as
        the snapshot of its clock holds it. In each group the own slots of at least one canceller snapshot read
        back must also have moved a tap, or the comparison could not tell a snapshot that stopped the
        adaptation from one that did not. A slot in a tracking gear often moves none."""
        first_clock, last_clock = int(self.clocks[start]), int(self.clocks[last - 1])
        moving = []
        for clock, tag, words in self.log.words[self.end]:
            if not TAG_READBACK <= tag < TAG_READBACK + FILTERS or filter_group(tag - TAG_READBACK) not in self.groups:
                continue
            index_of_bank = tag - TAG_READBACK
            pair = filter_pair(index_of_bank)
            unit = f"read-back of filter {index_of_bank}"
            at = min(int(np.searchsorted(self.clocks, clock)), last - 1)
            if len(words) != SHADOW_WORDS:
                raise ProbeError(f"end {self.end}: {unit} at clock {clock} holds {len(words)} words, not "
                                 f"{SHADOW_WORDS}")
            if clock < first_clock:
                self.mismatch(self.case(at, pair, unit, "snapshot clock", f"clock {first_clock} or later", clock))
                continue
            if clock + GROUPS - 1 > last_clock:
                self.readbacks_after += 1
                continue
            record = self.snapshot_banks.get((clock, index_of_bank))
            if record is None or record["clocks"] != GROUPS:
                self.mismatch(self.case(at, pair, unit, "snapshot", f"{GROUPS} snapshot clocks from clock {clock}",
                                        0 if record is None else record["clocks"]))
                continue
            canceller = index_of_bank < FIRST_FFE
            bank = record["after"] if canceller else record["before"]
            model = np.zeros(SHADOW_WORDS, dtype=np.int64)
            model[: len(bank)] = bank
            self.readbacks += 1
            if (model != words).any():
                word = int(np.nonzero(model != words)[0][0])
                field = f"tap {word}" if word < len(bank) else f"word {word} beyond the taps"
                self.mismatch(self.case(at, pair, unit, field, int(model[word]), int(words[word])))
                continue
            moved = int(np.count_nonzero(record["after"] != record["before"])) if canceller else 0
            print(f"replay: end {self.end}, filter {index_of_bank} read back from snapshot clock {clock}: "
                  f"{len(bank)} taps equal the model"
                  + (f", {moved} moved by the updates of the snapshot's own slots" if canceller else ""), flush=True)
            if canceller:
                moving.append((moved, at, pair, unit))
        if moving and not any(moved for moved, _, _, _ in moving):
            _, at, pair, unit = moving[-1]
            self.mismatch(self.case(at, pair, unit, "adaptation", "a tap moved in the slots of some snapshot",
                                    f"no tap moved in {len(moving)} snapshots"))

    def mismatch(self, case):
        if not self.every_unit:
            raise Mismatch(case)
        self.first_cases.setdefault(case["unit"], case)

    def case(self, index, pair, unit, field, expected, seen):
        index = min(index, len(self.clocks) - 1)
        stimulus = []
        for i in range(max(0, index - 3), index + 1):
            stimulus.append(f"clock {self.clocks[i]}: adc {self.adc[i, pair].tolist()}, "
                            f"line {self.heads[i, pair].tolist()}, ffe_x {self.values['ffe_x'][i, pair].tolist()}, "
                            f"y {self.values['y'][i, pair].tolist()}, est {self.values['ec_est'][i, pair].tolist()} "
                            f"{self.values['next_est'][i, pair].tolist()}")
        return dict(clock=int(self.clocks[index]), state=int(self.state[index]), gear=int(self.gear[index]),
                    window=window_name(int(self.state[index])), end=self.end, pair=pair, unit=unit, field=field,
                    expected=expected, seen=seen, stimulus=stimulus)

    def run(self, limit=None):
        """Replay the end; return False when the log gives nothing to compare."""
        start, preloaded = self.compare_from()
        while not self.log.complete and (start is None or start >= len(self.clocks)):
            self.wait_for()
            start, preloaded = self.compare_from()
        if start is None:
            print(f"replay: end {self.end}: no bank clear and no preload, nothing to compare", flush=True)
            return False
        released = np.nonzero(self.reset[:-1] & ~self.reset[1:])[0] + 1
        if len(released) == 0 or released[0] >= start:
            raise ProbeError(f"end {self.end}: the log holds no core reset before its first compared clock")
        first = int(released[0])
        self.compare_start = start
        self.start_model(first)
        last = len(self.clocks) if limit is None else min(len(self.clocks), start + limit)
        followed = not self.log.complete
        if not followed:
            if start >= last:
                raise ProbeError(f"end {self.end}: the log ends before its first compared clock")
            print(f"replay: end {self.end}, model from clock {self.clocks[first]}, compared from clock "
                  f"{self.clocks[start]} to {self.clocks[last - 1]}", flush=True)
        else:
            print(f"replay: end {self.end}, model from clock {self.clocks[first]}, compared from clock "
                  f"{self.clocks[start]} while the log is written", flush=True)
        quiet_until = 0
        index = first
        while True:
            while index < last:
                if preloaded and not self.logged_preloads and index == start - SETTLE_CLOCKS:
                    self.preload_from_words()
                if self.reset[index]:
                    self.step(index, False, in_reset=True)
                    self.reset_state()
                    quiet_until = index + 1 + RESET_SETTLE
                    index += 1
                    continue
                if index == start:
                    self.sync_decisions(index)
                    self.canc_err_from = index + 2
                self.step(index, index >= start and index >= quiet_until, capture=index >= start)
                if (index - first) % 65536 == 0 and index > first:
                    print(f"replay: end {self.end}, clock {self.clocks[index]}, {self.compared} values and "
                          f"{self.captured} captured groups match", flush=True)
                index += 1
            if self.log.complete or (limit is not None and last >= start + limit):
                break

            # Take the clocks that the testbench has written meanwhile
            self.wait_for()
            last = len(self.clocks) if limit is None else min(len(self.clocks), start + limit)
        if followed:
            if start >= last:
                raise ProbeError(f"end {self.end}: the log ends before its first compared clock")
            print(f"replay: end {self.end}, compared to clock {self.clocks[last - 1]}", flush=True)
        self.check_readbacks(start, last)
        if self.timing_on and "timing" in self.groups:
            self.check_sequencer(start, last)
        return True

    def wait_for(self):
        """Read the log until it holds the next clocks of the end or is complete, then take them."""
        wait_for_rows(self.log, self.end, FOLLOW_ROWS)
        self.load()

    def check_sequencer(self, start, last):
        """Acquisition checks and gears over the compared clocks, from the model's slicer values."""
        end = self.end
        checks, cases = AcquisitionCheck(self.timing, self.model_dec, self.model_err).run(start, last)
        decided = [item for item in checks if item["decided"]]
        latencies = sorted({item["latency"] for item in decided})
        print(f"replay: end {end}, acquisition: {len(decided)} checks decided "
              f"({sum(item['seen'] == 'passed' for item in decided)} passed), "
              f"{len(checks) - len(decided)} starts ended undecided, decision latencies {latencies} clocks",
              flush=True)
        for item in decided:
            print(f"replay: end {end}, pair {'ABCD'[item['pair']]}, start at clock {self.clocks[item['start']]}: "
                  f"error power {item['power']} (other symbol order {item['power_other_order']}) against "
                  f"{item['limit']}, {item['zeros']} zeros of {item['symbols']} (band {item['band']}), "
                  f"model {'pass' if item['expected'] else 'fail'}, design {item['seen']} at clock "
                  f"{self.clocks[item['clock']]}", flush=True)
        self.acq_checks = len(decided)
        for item in cases:
            self.mismatch(self.case(item["window_end"], item["pair"], "acquisition check", "pass",
                                    f"{'pass' if item['expected'] else 'fail'} (error power {item['power']} "
                                    f"against {item['limit']}, {item['zeros']} zeros of {item['symbols']})",
                                    item["seen"]))
        gears = GearCheck(self.timing, self.controls, self.gear, self.state, self.log.apb[end])
        cases, compared = gears.exponent_cases(start, last, self.clocks)
        dwell_cases, dwells = gears.dwell_cases(start, last, self.clocks)
        print(f"replay: end {end}, gears: {compared} exponent values and {len(dwells)} gear times compared "
              f"{sorted(set(dwells))}", flush=True)
        for item in sorted(cases + dwell_cases, key=lambda item: item["index"]):
            self.mismatch(self.case(item["index"], item["pair"], item["unit"], "", item["expected"], item["seen"]))


def report(case):
    print(f"replay: mismatch at clock {case['clock']}, {case['window']} (state {case['state']}), gear {case['gear']}")
    print(f"  end       {case['end']} ({('master', 'slave')[case['end']]}), pair {'ABCD'[case['pair']]}")
    print(f"  unit      {case['unit']}, {case['field']}")
    for line in case["stimulus"]:
        print(f"  stimulus  {line}")
    print(f"  expected  {case['expected']}")
    print(f"  seen      {case['seen']}")


def wait_for_rows(log, end, rows):
    """Read a log that is still being written until it holds this many new clocks of the end or is complete."""
    grew = time.monotonic()
    while not log.complete and len(log.clocks.get(end, ())) < rows:
        if log.refresh():
            grew = time.monotonic()
        elif time.monotonic() - grew > FOLLOW_STALL:
            raise ProbeError(f"{log.path}: the log has not grown for {FOLLOW_STALL} s")
        else:
            time.sleep(FOLLOW_POLL)


def replay_end(log, end, chained, skip, limit, every_unit, timing, groups=GROUP_NAMES):
    """Replay one end's unit groups; return (cases, whether it had anything to compare, banks read back and
    compared).

    With a path in place of the log, the process reads the log itself while the testbench writes it.
    """
    if isinstance(log, str):
        log = ProbeLog(log, follow=True, ends=[end])
        wait_for_rows(log, end, FOLLOW_ROWS)
        if end not in log.clocks:
            raise ProbeError(f"the log holds no clock of end {end}")
    replay = EndReplay(log, end, chained, skip, every_unit, timing, groups)
    label = "" if replay.groups == frozenset(GROUP_NAMES) else f" ({', '.join(sorted(replay.groups))})"
    cases = []
    try:
        ran = replay.run(limit)
    except Mismatch as mismatch:
        cases.append(mismatch.case)
        ran = True
    cases += list(replay.first_cases.values())
    print(f"replay: end {end}{label}, {replay.compared} unit output values and {replay.captured} captured bank "
          f"groups compared, {replay.capture_skipped} captured groups before the compared clocks", flush=True)
    if replay.readbacks or replay.readbacks_after:
        print(f"replay: end {end}{label}, {replay.readbacks} banks read back compared with the model, "
              f"{replay.readbacks_after} after the compared clocks", flush=True)
    if timing and "timing" in replay.groups:
        print(f"replay: end {end}{label}, timing outputs compared in {replay.timing_compared} clocks", flush=True)
    if timing and "front" in replay.groups:
        print(f"replay: end {end}{label}, FFE tilt compared in {replay.tilt_compared} clocks", flush=True)
    usage = resource.getrusage(resource.RUSAGE_SELF)
    print(f"replay: end {end}{label}, {usage.ru_utime + usage.ru_stime:.0f} s of processor time", flush=True)
    return cases, ran, replay.readbacks


def replay_log(path, chained=False, skip=(), ends=None, limit=None, every_unit=False, jobs=1, timing=True,
               groups=GROUP_NAMES, follow=False, beside=None, readbacks=0):
    """Replay every requested end; return the list of mismatch cases. Raises ProbeError when it cannot run.

    With readbacks above 0, every replayed end must compare at least that many banks read back by the test.

    With more jobs than ends, and the units fed from the log, every end runs as five processes, one per unit
    group, and the first mismatch of an end is the earliest that any of its groups reports. With follow set,
    the log is still being written, and every unit group runs in a process of its own that reads it as it
    grows; only the groups that have a process from the start keep up with the testbench. beside() is called
    once the processes run, and its work goes on beside them.
    """
    if follow:
        log = path
        ends = list(range(ENDS)) if ends is None else sorted(set(ends))
    else:
        log = ProbeLog(path)
        ends = sorted(log.clocks) if ends is None else sorted(set(ends))
        for end in ends:
            if end not in log.clocks:
                raise ProbeError(f"the log holds no clock of end {end}")

    # Start the groups with the most work first, so that the last ones to start are short
    split = (jobs > len(ends) or follow) and not chained
    ordered = [group for group in GROUPS_BY_WORK if group in groups]
    tasks = [(end, (group,) if split else tuple(groups)) for group in (ordered if split else [0]) for end in ends]
    arguments = [(log, end, chained, tuple(skip), limit, every_unit, timing, groups) for end, groups in tasks]

    # Run the tasks in their own processes, which inherit the log by fork; a process that dies stops the replay.
    # The pool forks every process at its first task, before beside() runs, so no other thread is forked.
    if jobs > 1 and len(tasks) > 1:
        context = multiprocessing.get_context("fork")
        with concurrent.futures.ProcessPoolExecutor(min(jobs, len(tasks)), mp_context=context) as pool:
            futures = [pool.submit(replay_end, *item) for item in arguments]
            if beside:
                beside()
            try:
                results = [future.result() for future in futures]
            except concurrent.futures.process.BrokenProcessPool as error:
                raise ProbeError(f"a replay process ended without its result ({error})") from error
    else:
        if beside:
            beside()
        results = [replay_end(*item) for item in arguments]
    cases = []
    idle = []
    for end in ends:
        found = [case for (task_end, _), (end_cases, _, _) in zip(tasks, results) if task_end == end
                 for case in end_cases]
        if not every_unit:
            found = sorted(found, key=lambda case: case["clock"])[:1]
        cases += found
        if not all(ran for (task_end, _), (_, ran, _) in zip(tasks, results) if task_end == end):
            idle.append(end)
        compared = sum(count for (task_end, _), (_, _, count) in zip(tasks, results) if task_end == end)
        if compared < readbacks and not found:
            raise ProbeError(f"end {end}: {compared} banks read back were compared with the model, the test "
                             f"reads back {readbacks}")
    if idle:
        raise ProbeError(f"nothing to compare at end {', '.join(str(end) for end in idle)}")
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log", help="probe log of a top-level run")
    parser.add_argument("--chained", action="store_true", help="feed the units from each other, not from the log")
    parser.add_argument("--clocks", type=int, default=None, help="compare at most this many clocks per end")
    parser.add_argument("--end", type=int, choices=range(ENDS), action="append", default=None,
                        help="replay this end only (repeatable), every end of the log by default")
    parser.add_argument("--skip", action="append", default=[], choices=UNITS,
                        help="leave one unit output out of the comparison (repeatable)")
    parser.add_argument("--jobs", type=int, default=2,
                        help="processes; with more than the number of ends, each end's unit groups run apart")
    parser.add_argument("--group", action="append", default=None, choices=GROUP_NAMES,
                        help="replay only this unit group (repeatable), every group by default")
    parser.add_argument("--no-timing", action="store_true",
                        help="replay a log without timing records, leaving the timing unit out")
    parser.add_argument("--follow", action="store_true",
                        help="read the log while the testbench still writes it, every unit group in its own process")
    parser.add_argument("--every-unit", action="store_true",
                        help="go on past a mismatch and report the first mismatch of every unit")
    parser.add_argument("--readbacks", type=int, default=0,
                        help="banks read back by the test that every replayed end must compare")
    args = parser.parse_args()
    try:
        cases = replay_log(args.log, args.chained, args.skip, args.end, args.clocks, args.every_unit, args.jobs,
                           not args.no_timing, args.group or GROUP_NAMES, args.follow, readbacks=args.readbacks)
    except (ProbeError, OSError, KeyError, ValueError) as error:
        print(f"FAIL: replay cannot run: {error}")
        return 1
    if args.skip:
        print(f"replay: not compared: {', '.join(args.skip)}")
    if args.no_timing:
        print("replay: not compared: the timing unit, the FFE tilt and the acquisition check")
    if args.group:
        print(f"replay: only the unit groups {', '.join(args.group)} were replayed")
    for case in cases:
        report(case)
    if cases:
        print("FAIL: the design differs from the reference model")
        return 1
    if args.group:
        print("PASS: every compared value of the replayed unit groups equals the reference model")
    elif args.no_timing:
        print("PASS: every logged unit output and captured word equals the reference model")
    else:
        print("PASS: every logged unit output, captured word, timing output and acquisition decision equals the "
              "reference model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
