#!/usr/bin/env python3
"""Self-test of the probe-log replay on logs written from the reference model itself."""
import argparse
import os
import sys
import tempfile

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from alphard_model.afe import AfeRx  # noqa: E402
from alphard_model.equalizer import DFE_SEED, FFE_SEED, dfe_preload  # noqa: E402
from alphard_model.pairslice import Controls, PairSlice  # noqa: E402
from replay_probe import ENDS, PAIRS, REC_TIMING, ProbeError, ProbeWriter  # noqa: E402
from replay_timing import TIMING_FIELDS, SpecTiming, codes_of, ffe_tilt  # noqa: E402
from replay_top import TAG_READBACK, WIDTHS, replay_log  # noqa: E402

END_FIELDS = ["core_rst_n", "state", "gear", "reason", "link_up", "tx_mode", "rx_valid", "seen", "grp_phase"]
PAIR_FIELDS = ["adc_even", "adc_odd", "line_even", "line_odd", "ffe_x_even", "ffe_x_odd", "y_even", "y_odd",
               "ec_est_even", "ec_est_odd", "next_est_even", "next_est_odd", "dec_sym_even", "dec_sym_odd",
               "dec_soft_even", "dec_soft_odd", "eq_err_even", "eq_err_odd", "canc_err_even", "canc_err_odd",
               "pga", "fine", "phase", "seen"]
CONTROLS = ["ec_adapt", "next_adapt", "ffe_adapt", "dfe_adapt", "canc_off", "coef_clear", "ec_mu", "next_mu",
            "ffe_mu", "dfe_mu", "agc_mu", "blw_mu", "agc_clear", "agc_meas_echo", "agc_meas_far", "agc_set",
            "blw_run", "dc_hold", "gain_hold", "far_silent", "five_level", "err_shift", "held_load", "held_pga",
            "held_fine", "cfg_loopback", "cfg_mode_100tx", "cfg_agc_target", "cfg_fine_init",
            "cfg_pga_manual_en", "cfg_pga_manual", "cfg_ffe_cursor", "cfg_ffe_init", "op_sel", "op_snapshot",
            "op_preload", "ffe_hold"]
# Controls of logs written before the blind start was removed
EARLIER_CONTROLS = CONTROLS[:-1] + ["blind", "ffe_hold", "blind_mu"]
UNITS = ("ffe_x", "y", "ec_est", "next_est", "dec_sym", "dec_soft", "eq_err", "canc_err")
CLOCKS = 1000
# Power-up reset length of each end, so the ends run with different group phases
RESET_CLOCKS = (3, 6)
# Core reset of the slave in mid-run, after which the banks must keep their values
MID_RESET = (690, 3)
SNAPSHOT_FROM = 100
SNAPSHOT_EVERY = 24
FFE_INIT = 4608
FFE_CURSOR = 2
LANES = 24
LINE_SYMS = 112
# Preloads of one end: start step, pair, op_sel bits
PRELOADS = {0: ((154, 1, 0x01), (162, 0, 0x10)), 1: ((154, 3, 0x04), (162, 2, 0x20))}
OTHERS = np.array([[q for q in range(PAIRS) if q != p] for p in range(PAIRS)])
# Gear 0 word with the exponents of controls_of and the loop gains of the timing schedule
GEAR_0 = 12 | 12 << 4 | 8 << 8 | 8 << 12 | 2 << 20 | 5 << 24 | 1 << 28
GEAR_KO = 6


def filter_select(index):
    """Pair and op_sel bits of a filter index."""
    if index < 4:
        return index, 0x01
    if index < 16:
        return (index - 4) // 3, 2 << ((index - 4) % 3)
    if index < 20:
        return index - 16, 0x10
    return index - 20, 0x20


def controls_of(step, pair, snapshot, preload):
    """Control values of one pair after reset: clear, far end silent, then five levels."""
    values = dict.fromkeys(CONTROLS, 0)
    values.update(ec_mu=12, next_mu=12, ffe_mu=8, dfe_mu=8, err_shift=3, cfg_ffe_cursor=FFE_CURSOR,
                  cfg_ffe_init=FFE_INIT, cfg_fine_init=768)
    if 4 <= step < 12:
        values["coef_clear"] = 0x3F
    if step >= 12:
        values.update(ec_adapt=1, next_adapt=1, ffe_adapt=1, dfe_adapt=1)
    values["far_silent"] = int(step < 200)
    values["five_level"] = 3 if step >= 400 else (1 if step >= 390 else 0)
    values["dc_hold"] = int(step < 300)
    values.update(blw_run=int(step >= 350), blw_mu=2)

    # Hold the cursor of some pairs for a while
    values["ffe_hold"] = int(100 <= step < 300 and pair in (1, 2))
    if snapshot is not None and snapshot[0] == pair:
        values.update(op_sel=snapshot[1], op_snapshot=1)
    if preload is not None and preload[0] == pair:
        values.update(op_sel=preload[1], op_preload=1)
    return values


def timing_of(end, step):
    """Timing ports of one end: the slave's loop on pair A, offset loops, starts, retries and a held load."""
    values = dict.fromkeys(TIMING_FIELDS, 0)
    values.update(seen=3, role_master=int(end == 0), kp=5, ki=1, ko=GEAR_KO, ka=6, energy_det=0xF, gear_0=GEAR_0,
                  gear_ko=GEAR_KO, acq_log2=4, acq_dd_windows=1, acq_check=26, acq_zero_band=3)
    if step < 0:
        return values
    values["loop_run"] = int(end == 1 and step >= 60)
    values["common_mask"] = 0x1 if step < 400 else 0xF
    values["offset_run"] = 0xE if 150 <= step < 400 else (0xF if end == 0 and 100 <= step < 300 else 0)
    values["pair_start"] = 0x1 if step == 50 else (0xE if step == 150 else 0)
    values["cursor_hold"] = (0x1 if 50 <= step < 120 else 0) | (0x6 if 150 <= step < 300 else 0)
    values["pair_retry"] = 0x4 if step == 250 else (0x1 if step == 450 else 0)
    values["loop_hold"] = int(520 <= step < 560)
    values["energy_det"] = 0xB if 600 <= step < 620 else 0xF
    values["held_load"] = int(step == 800)
    values["held_phase"] = 5 | 100 << 7 | 64 << 14 | 127 << 21
    values["held_freq"] = -300
    return values


def timing_port(**values):
    """Inputs of alp_timing for one clock, zero unless given."""
    port = dict(role_master=0, mode_100tx=0, rx_pair=0, kp=5, ki=1, ko=6, ka=6, loop_run=0, loop_hold=0,
                common_mask=0, offset_run=0, pair_start=0, pair_retry=0, energy_det=0xF, loop_clear=0, held_load=0,
                held_phase=0, held_freq=0, cursor_hold=0, dec=[[1, 1]] * PAIRS, err=[[0, 0]] * PAIRS,
                tilt=[0] * PAIRS)
    port.update(values)
    return port


def run_timing(unit, clocks, **values):
    """Clock the timing unit on constant inputs and return the outputs of the clock after the last."""
    for _ in range(clocks):
        unit.clock(timing_port(**values))
    return unit.outputs()


def code_of(out, pair):
    return (out["phase_code"] >> (7 * pair)) & 127


def check_timing_rules():
    """Directed checks of the replay's timing unit against the loop hold, loop clear and anchor rules."""
    results = []

    # Turn the slave's phase at the held frequency with loop_run low, and stop it with loop_hold low
    unit = SpecTiming()
    unit.clock(timing_port(held_load=1, held_freq=4096))
    out = run_timing(unit, 100, loop_hold=1)
    moved = code_of(out, 0)
    out = run_timing(unit, 100)
    results.append(("held loop turns with loop_run low", moved == 6 and code_of(out, 0) == 6))

    # Clear F and P on a retry of pair A, keeping the code step of the same clock
    other = SpecTiming()
    other.clock(timing_port(held_load=1, held_freq=4096))
    run_timing(other, 15, loop_hold=1)
    out = run_timing(other, 1, loop_hold=1, pair_retry=0x1)
    results.append(("retry of pair A clears loop_freq and keeps the step",
                     code_of(out, 0) == 1 and out["loop_freq"] == 0))
    out = run_timing(unit, 1, pair_retry=0x2)
    results.append(("retry of pair B keeps loop_freq", out["loop_freq"] == 4096))
    out = run_timing(unit, 1, pair_retry=0x1, pair_start=0x1)
    results.append(("retry of pair A with its start keeps loop_freq", out["loop_freq"] == 4096))
    out = run_timing(unit, 1, pair_retry=0x1, role_master=1)
    results.append(("retry of pair A in master role keeps loop_freq", out["loop_freq"] == 4096))

    # Clear F on loop_clear in either role, unless a held load comes in the same clock
    out = run_timing(unit, 1, loop_clear=1, held_load=1, held_freq=2048)
    results.append(("held load with loop_clear loads loop_freq", out["loop_freq"] == 2048))
    out = run_timing(unit, 1, loop_clear=1, role_master=1)
    results.append(("loop_clear clears loop_freq", out["loop_freq"] == 0))

    # Take the sign of the cursor out of the tilt
    coef = np.array([[100, 3000, -1500, 0], [-100, -3000, 1500, 0]], dtype=np.int64)
    tilt = ffe_tilt(coef, 1)
    results.append((f"tilt {tilt.tolist()} keeps its sign on a negative cursor", tilt.tolist() == [1600, 1600]))

    # Start a hold at the running average of loop_freq, not at the integral term's last value
    unit = SpecTiming()
    unit.clock(timing_port(held_load=1, held_freq=4096))
    unit.freq = 5000 * 256
    out = run_timing(unit, 1, loop_hold=1)
    results.append(("hold starts at the running average of loop_freq", out["loop_freq"] == 4096))

    # Hold off the anchor of an offset pair for 1,024 clocks from its start
    master = dict(role_master=1, offset_run=0x8)
    unit = SpecTiming()
    unit.clock(timing_port(pair_start=0x8, **master))
    run_timing(unit, 100, **master)
    out = run_timing(unit, 1000, tilt=[0, 0, 0, 640], **master)
    results.append(("tilt step in the hold-off leaves code D", code_of(out, 3) == 0))
    out = run_timing(unit, 200, **master)
    down = (-code_of(out, 3)) % 128
    results.append((f"tilt step after the hold-off moves code D down by {down}", 20 <= down <= 40))

    # Drop the anchor in a clock with two zero decisions
    zero = [[0, 0]] * PAIRS
    before = code_of(out, 3)
    out = run_timing(unit, 300, dec=zero, **master)
    results.append(("anchor with zero decisions leaves code D", code_of(out, 3) == before))

    # Keep the anchor at zero after a core reset until the first start
    out = unit.clock(timing_port(**master))
    unit.reset(codes_of(out["phase_code"]))
    run_timing(unit, 1200, **master)
    out = run_timing(unit, 300, tilt=[0, 0, 0, -640], **master)
    results.append(("anchor before the first start leaves code D", code_of(out, 3) == 0))

    # Stop an offset loop 112 steps from its start, and take the anchor reference again there
    unit = SpecTiming()
    unit.clock(timing_port(pair_start=0x8, **master))
    run_timing(unit, 1100, **master)
    out = run_timing(unit, 600, tilt=[0, 0, 0, -3000], **master)
    results.append((f"anchor against an unreached tilt stops code D at {code_of(out, 3)}", code_of(out, 3) == 16))
    out = run_timing(unit, 300, tilt=[0, 0, 0, -3000], **master)
    results.append(("reference taken at the bound holds code D", code_of(out, 3) == 16))
    out = run_timing(unit, 200, tilt=[0, 0, 0, -2360], **master)
    up = code_of(out, 3) - 16
    results.append((f"tilt step from the bound's reference moves code D up by {up}", 20 <= up <= 40))

    # Leak the reference of pair A in slave role while its cursor is held, so a tilt step moves code A and stops
    slave = dict(loop_run=1, common_mask=0x1, ki=15, cursor_hold=0x1)
    unit = SpecTiming()
    unit.clock(timing_port(pair_start=0x1, **slave))
    run_timing(unit, 100, **slave)
    out = run_timing(unit, 3000, tilt=[-160, 0, 0, 0], **slave)
    down = (-code_of(out, 0)) % 128
    out = run_timing(unit, 1000, tilt=[-160, 0, 0, 0], **slave)
    still = (-code_of(out, 0)) % 128 - down
    results.append((f"leaked reference of pair A stops code A {down} codes down, then {still}",
                    8 <= down <= 20 and abs(still) <= 1))
    return results


class EndWriter:
    """One end of the model with its own reset, snapshots and preloads, logging what the probes would."""

    def __init__(self, end, writer, rng, fault, controls):
        self.end = end
        self.controls = controls
        self.writer = writer
        self.rng = rng
        self.fault = fault
        self.model = PairSlice(PAIRS, ffe_cursor=FFE_CURSOR, ffe_init=FFE_INIT, ffe_post=-(FFE_INIT >> 1))

        # Use the converter control format that the replay takes, the model's default
        self.model.afe = AfeRx(PAIRS)
        self.lines = np.zeros((PAIRS, LINE_SYMS), dtype=np.int64)
        self.previous = [None] * PAIRS
        self.step = -RESET_CLOCKS[end] - 1
        self.snapshot_index = 0
        self.timing = SpecTiming()
        self.tilt = np.zeros(PAIRS, dtype=np.int64)
        self.readbacks = 0

    def schedule(self, step):
        """Snapshot (pair, select) and preload (pair, select) of this step, if any."""
        snapshot = None
        if step >= SNAPSHOT_FROM and (step - SNAPSHOT_FROM) % SNAPSHOT_EVERY < 4:
            snapshot = filter_select(((step - SNAPSHOT_FROM) // SNAPSHOT_EVERY + 5 * self.end) % 24)
        preload = None
        for start, pair, select in PRELOADS[self.end]:
            if start <= step < start + 4:
                preload = (pair, select)
        return snapshot, preload

    def reset_load(self):
        """What a core reset loads; banks and pipelines keep their values."""
        model = self.model
        model.dither = 1
        model.group = 0
        model.ffe.lfsr.value = FFE_SEED
        model.dfe.lfsr.value = DFE_SEED
        model.afe.dc_acc = np.zeros_like(model.afe.dc_acc)
        model.afe.blw_acc = np.zeros_like(model.afe.blw_acc)
        model.afe.in_reg = np.zeros_like(model.afe.in_reg)

    def clock(self, clock):
        self.step += 1
        step = self.step
        in_reset = step < 0 or (self.end == 1 and MID_RESET[0] <= step < MID_RESET[0] + MID_RESET[1])
        snapshot, preload = (None, None) if in_reset else self.schedule(step)
        values = [controls_of(step, pair, snapshot, preload) for pair in range(PAIRS)]
        if in_reset:
            values = [dict.fromkeys(CONTROLS, 0) | dict(cfg_ffe_cursor=FFE_CURSOR, cfg_ffe_init=FFE_INIT,
                                                          dc_hold=1, far_silent=1) for _ in range(PAIRS)]
        for pair in range(PAIRS):
            if values[pair] != self.previous[pair]:
                self.writer.control(self.end, clock, pair, [values[pair].get(name, 0) for name in self.controls])
                self.previous[pair] = values[pair]

        # Keep the bank at the first snapshot clock, before its update, for the words read back
        slot = (step - SNAPSHOT_FROM) % SNAPSHOT_EVERY
        if snapshot is not None and slot == 0:
            self.bank_before = self.bank_copy(*snapshot)

        # Give the model new arrays every clock, because its pipelines keep the ones it was given
        ctl = Controls(PAIRS)
        column = lambda name: np.array([values[p][name] for p in range(PAIRS)])
        ctl.canc_adapt = column("ec_adapt") != 0
        ctl.canc_clear = column("coef_clear") != 0
        ctl.eq_clear = column("coef_clear") != 0
        ctl.ffe_adapt = column("ffe_adapt") != 0
        ctl.dfe_adapt = column("dfe_adapt") != 0
        ctl.ffe_hold = column("ffe_hold") != 0
        ctl.dc_hold = column("dc_hold") != 0
        ctl.far_silent = column("far_silent") != 0
        five = column("five_level")
        ctl.five_level = np.stack([five & 1, five >> 1], 1) != 0
        ctl.blw_run = column("blw_run") != 0
        for name in ("ec_mu", "next_mu", "ffe_mu", "dfe_mu", "err_shift", "blw_mu"):
            setattr(ctl, name, column(name).astype(np.int64))
        fine = self.rng.choice([896, 1024]) if step < 0 else 1024
        ctl.fine_gain = np.full(PAIRS, float(fine))

        # Hold the other NEXT cancellers of a pair while one of them is preloaded
        model = self.model
        group = model.group
        next_taps = np.arange(group, 40, 4)
        next_before = model.next.coef[:, :, next_taps].copy()
        ffe_before = model.ffe.coef.copy()
        dfe_before = model.dfe.coef.copy()
        ec_read = model.ec.coef[:, 0, np.arange(group, 96, 4)].copy()

        heads = self.rng.integers(-2, 3, size=(PAIRS, 2))
        self.lines = np.concatenate([heads[:, ::-1], self.lines[:, :-2]], axis=1)
        adc = self.rng.integers(-300, 300, size=(PAIRS, 2))
        ports = model.clock(adc, self.lines[:, None, :], self.lines[OTHERS], ctl)
        self.write_timing(clock, step, in_reset, ports, ffe_before)
        if preload is not None:
            self.apply_preload(clock, group, preload, next_before)
        if in_reset:
            self.reset_load()
        if snapshot is not None:
            self.capture(clock, group, snapshot, ffe_before, dfe_before, ec_read)
            if slot == 3:
                self.read_back(clock - 3, step - 3, snapshot)
        self.write_clock(clock, step, in_reset, group, adc, heads, fine, ports)

    def bank_copy(self, pair, select):
        model = self.model
        if select & 0x01:
            return model.ec.coef[pair, 0].copy()
        if select & 0x0E:
            return model.next.coef[pair, (select >> 1).bit_length() - 1].copy()
        return (model.ffe.coef[pair] if select & 0x10 else model.dfe.coef[pair]).copy()

    def read_back(self, first, step, snapshot):
        """Words of a whole snapshot as the test reads them back: a canceller bank with the updates of the four
        snapshot slots, an FFE or DFE bank as it stood before them."""
        pair, select = snapshot
        index = (step - SNAPSHOT_FROM) // SNAPSHOT_EVERY
        filter_index = (index + 5 * self.end) % 24
        bank = self.bank_copy(pair, select) if select & 0x0F else self.bank_before
        words = np.zeros(96, dtype=np.int64)
        words[: len(bank)] = bank
        clock = first
        if self.fault == ("readback", self.end, index):
            words[4 * 3 + 1] += 1
            self.fault_clock = first
        if self.fault == ("readback_stopped", self.end, index):
            words[: len(bank)] = self.bank_before
            self.fault_clock = first
        if self.fault == ("readback_clock", self.end, index):
            clock = first + 1
            self.fault_clock = first + 1
        self.writer.words(self.end, clock, TAG_READBACK + filter_index, words)
        self.readbacks += 1

    def write_timing(self, clock, step, in_reset, ports, ffe_before):
        """The timing record of this clock from the timing unit of the specification, on the model's slicer values."""
        values = timing_of(self.end, step)
        values.update(dec=ports["dec_sym"], err=ports["eq_err"], tilt=self.tilt)
        out = self.timing.clock(values)
        if in_reset:
            self.timing.reset(codes_of(out["phase_code"]))
        values.update(out)
        if self.fault == ("timing", self.end, step):
            values["phase_code"] ^= 1 << 14
            self.fault_clock = clock
        tilt = self.tilt.copy()
        if self.fault == ("tilt", self.end, step):
            tilt[3] += 1
            self.fault_clock = clock
        values.update({f"tilt_{'abcd'[p]}": int(tilt[p]) for p in range(PAIRS)})
        self.phase_code = values["phase_code"]
        self.writer.record(REC_TIMING, self.end, [clock] + [int(values[name]) for name in TIMING_FIELDS])
        self.tilt = ffe_tilt(ffe_before, FFE_CURSOR)

    def apply_preload(self, clock, group, preload, next_before):
        pair, select = preload
        model = self.model
        words = self.rng.integers(-32768, 32768, size=LANES)
        self.writer.preload(self.end, clock, pair, select, group, words)
        if select & 0x01:
            model.ec.coef[pair, 0, np.arange(group, 96, 4)] = words
        if select & 0x0E:
            model.next.coef[pair, :, np.arange(group, 40, 4)] = next_before[pair].T
            k = (select >> 1).bit_length() - 1
            model.next.coef[pair, k, np.arange(group, 40, 4)] = words[:10]
        if select & 0x10:
            model.ffe.coef[pair, np.arange(group, 12, 4)] = np.clip(words[:3], -8192, 8191)
        if select & 0x20:
            model.dfe.coef[pair, np.arange(group, 16, 4)] = dfe_preload(words[:4], np.arange(group, 16, 4))

    def capture(self, clock, group, snapshot, ffe_before, dfe_before, ec_read):
        """Capture words of a snapshot slot, shown in the next clock."""
        pair, select = snapshot
        model = self.model
        words = np.zeros(LANES, dtype=np.int64)
        if select & 0x01:
            words[:24] = model.ec.coef[pair, 0, np.arange(group, 96, 4)]
            if self.fault == ("read_value", self.end) and (words != ec_read[pair]).any():
                words[:24] = ec_read[pair]
                self.fault_clock = clock + 1
                self.fault = None
        elif select & 0x0E:
            k = (select >> 1).bit_length() - 1
            words[:10] = model.next.coef[pair, k, np.arange(group, 40, 4)]
        elif select & 0x10:
            words[:3] = ffe_before[pair, np.arange(group, 12, 4)]
            after = model.ffe.coef[pair, np.arange(group, 12, 4)]
            if self.fault == ("written_value", self.end) and (words[:3] != after).any():
                words[:3] = after
                self.fault_clock = clock + 1
                self.fault = None
        else:
            words[:4] = dfe_before[pair, np.arange(group, 16, 4)]
        self.writer.capture(self.end, clock + 1, pair, group, words)

    def write_clock(self, clock, step, in_reset, group, adc, heads, fine, ports):
        pairs = []
        for pair in range(PAIRS):
            fields = dict(adc_even=adc[pair, 0], adc_odd=adc[pair, 1], line_even=heads[pair, 0],
                          line_odd=heads[pair, 1], fine=fine, pga=16, seen=0x3F,
                          phase=(self.phase_code >> (7 * pair)) & 0x7F)
            if self.fault == ("line", self.end, pair, step):
                fields["line_even"] = 3
                self.fault_clock = clock
            for unit in UNITS:
                even, odd = (int(v) for v in ports[unit][pair])
                if self.fault == ("unit", self.end, pair, unit, step):
                    odd += 1
                    self.fault_clock = clock
                fields[f"{unit}_even"] = even
                fields[f"{unit}_odd"] = odd
            if self.fault == ("seen", self.end, pair) and step == 500:
                fields["seen"] = 0x3F & ~0x04
            pairs.append(fields)
        logged_group = 0 if in_reset else group
        if self.fault == ("grp_phase", self.end, step):
            logged_group = (group + 1) % 4
            self.fault_clock = clock
        state = 1 if step < 12 else 3 + min(step // 250, 3)
        self.writer.clock(self.end, clock, dict(core_rst_n=int(not in_reset), state=state, grp_phase=logged_group,
                                                seen=1), pairs)


def write_log(path, fault=None, seed=3, controls=CONTROLS, readbacks=None):
    """Both ends of the model, their own outputs logged; return the clock of the fault, if one was placed. The
    count of banks read back at each end goes into readbacks, if given."""
    rng = np.random.default_rng(seed)
    writer = ProbeWriter(path, END_FIELDS, PAIR_FIELDS, controls, WIDTHS)
    writer.text(255, "timing_fields " + " ".join(TIMING_FIELDS))
    ends = [EndWriter(end, writer, rng, fault, controls) for end in range(ENDS)]
    for clock in range(CLOCKS):
        for end in ends:
            end.clock(clock)
    writer.close()
    if readbacks is not None:
        readbacks.extend(end.readbacks for end in ends)
    placed = [getattr(end, "fault_clock", None) for end in ends]
    return next((clock for clock in placed if clock is not None), None)


def replay(path, chained, readbacks=0):
    return replay_log(path, chained=chained, jobs=1 if chained else 10, readbacks=readbacks)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--chained", action="store_true", help="replay with the units feeding each other")
    args = parser.parse_args()
    mode = "chained" if args.chained else "unit by unit"
    failures = 0

    # Check the timing unit's rules on directed inputs
    for name, passed in check_timing_rules():
        print(f"replay self-test: timing unit: {name}: {'ok' if passed else 'FAIL'}", flush=True)
        failures += not passed
    with tempfile.TemporaryDirectory() as scratch:
        clean = os.path.join(scratch, "clean.bin.gz")
        print(f"replay self-test ({mode}): writing a model log of {CLOCKS} clocks of both ends", flush=True)
        counts = []
        write_log(clean, readbacks=counts)
        cases = replay(clean, args.chained, readbacks=min(counts))
        print(f"replay self-test: clean log: {len(cases)} mismatches, {counts} banks read back", flush=True)
        failures += len(cases) != 0

        # Replay a log with the blind controls of earlier designs, which stay at 0
        earlier = os.path.join(scratch, "earlier.bin.gz")
        write_log(earlier, controls=EARLIER_CONTROLS)
        cases = replay(earlier, args.chained)
        print(f"replay self-test: log with the earlier blind controls: {len(cases)} mismatches", flush=True)
        failures += len(cases) != 0

        # Place one fault per log and expect the replay to name it
        faults = [
            (("unit", 0, 2, "y", 450), dict(end=0, pair=2, unit="y", field="odd")),
            (("unit", 1, 1, "canc_err", 520), dict(end=1, pair=1, unit="canc_err", field="odd")),
            (("unit", 1, 0, "ec_est", MID_RESET[0] + MID_RESET[1] + 20), dict(end=1, pair=0, unit="ec_est")),
            (("unit", 0, 3, "ffe_x", 610), dict(end=0, pair=3, unit="ffe_x")),
            (("unit", 1, 2, "dec_sym", 430), dict(end=1, pair=2, unit="dec_sym")),
            (("grp_phase", 1, 333), dict(end=1, unit="grp_phase")),
            (("line", 0, 1, 505), dict(end=0, pair=1, unit="line", field="even")),
            (("read_value", 1), dict(end=1, unit="snapshot of ec")),
            (("written_value", 0), dict(end=0, unit="snapshot of ffe")),
            (("timing", 1, 470), dict(end=1, unit="timing phase_code")),
            (("timing", 0, 210), dict(end=0, unit="timing phase_code")),
            (("tilt", 0, 350), dict(end=0, pair=3, unit="ffe_tilt")),
            (("readback", 0, 2), dict(end=0, pair=2, unit="read-back of filter 2", field="tap 13")),
            (("readback_stopped", 1, 1), dict(end=1, pair=0, unit="read-back of filter 6")),
            (("readback_clock", 0, 3), dict(end=0, pair=3, unit="read-back of filter 3", field="snapshot")),
        ]
        for number, (fault, want) in enumerate(faults):
            path = os.path.join(scratch, f"fault{number}.bin")
            clock = write_log(path, fault)
            if clock is None:
                print(f"replay self-test: FAIL: fault {fault} could not be placed", flush=True)
                failures += 1
                continue
            cases = replay(path, args.chained)
            case = cases[0] if cases else None
            found = case is not None and case["clock"] == clock and all(case[k] == v for k, v in want.items())
            seen = f"{case['unit']} {case['field']} of end {case['end']} pair {case['pair']} at clock " \
                f"{case['clock']}" if case else "no mismatch"
            print(f"replay self-test: {fault} at clock {clock}: {seen}: {'found' if found else 'FAIL'}", flush=True)
            failures += not found

        # Expect a log that is cut off or lacks a probe point to stop the replay
        for name, fault in (("cut off", None), ("missing probe point", ("seen", 0, 1))):
            path = os.path.join(scratch, f"{name.replace(' ', '_')}.bin.gz")
            write_log(path, fault)
            if fault is None:
                with open(path, "rb") as handle:
                    data = handle.read()
                with open(path, "wb") as handle:
                    handle.write(data[: len(data) // 2])
            try:
                replay(path, args.chained)
                print(f"replay self-test: {name} log: replayed, FAIL", flush=True)
                failures += 1
            except ProbeError as error:
                print(f"replay self-test: {name} log: refused ({error})", flush=True)
    print("PASS" if failures == 0 else f"FAIL: {failures} self-test checks failed")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
