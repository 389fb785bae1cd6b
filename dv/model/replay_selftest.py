#!/usr/bin/env python3
"""Self-test of the probe-log replay on logs written from the reference model itself."""
import os
import sys
import tempfile

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from alphard_model.pairslice import Controls, PairSlice  # noqa: E402
from replay_probe import PAIRS, ProbeLog, ProbeWriter  # noqa: E402
from replay_top import EndReplay, Mismatch  # noqa: E402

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
            "op_preload"]
RESET_CLOCKS = 3
UNITS = ("ffe_x", "y", "ec_est", "next_est", "dec_sym", "dec_soft", "eq_err", "canc_err")


def controls_of(step):
    """Control values of one clock after reset: clear, then far end silent, then five levels."""
    values = dict.fromkeys(CONTROLS, 0)
    values.update(ec_mu=12, next_mu=12, ffe_mu=8, dfe_mu=8, err_shift=3, cfg_ffe_cursor=2, cfg_ffe_init=2048)
    if 4 <= step < 12:
        values["coef_clear"] = 0x3F
    if step >= 12:
        values.update(ec_adapt=1, next_adapt=1, ffe_adapt=1, dfe_adapt=1)
    values["far_silent"] = int(step < 200)
    values["five_level"] = 3 if step >= 400 else 0
    values["dc_hold"] = int(step < 300)
    return values


def write_log(path, clocks, seed=3, fault=None):
    """One end of the model, its own outputs logged; fault=(clock, unit) adds 1 to one odd value of pair 2."""
    rng = np.random.default_rng(seed)
    writer = ProbeWriter(path, END_FIELDS, PAIR_FIELDS, CONTROLS)
    model = PairSlice(PAIRS)
    lines = np.zeros((PAIRS, 112), dtype=np.int64)
    previous = None
    for clock in range(clocks + RESET_CLOCKS):
        step = clock - RESET_CLOCKS
        if step < 0:
            writer.clock(0, clock, dict(core_rst_n=0), [{} for _ in range(PAIRS)])
            continue
        values = controls_of(step)
        if values != previous:
            for pair in range(PAIRS):
                writer.control(0, clock, pair, [values[name] for name in CONTROLS])
            previous = values
        # Give the model new arrays every clock, because its pipelines keep the ones it was given
        ctl = Controls(PAIRS)
        ctl.canc_adapt = np.full(PAIRS, values["ec_adapt"] != 0)
        ctl.canc_clear = np.full(PAIRS, values["coef_clear"] != 0)
        ctl.eq_clear = np.full(PAIRS, values["coef_clear"] != 0)
        ctl.ffe_adapt = np.full(PAIRS, values["ffe_adapt"] != 0)
        ctl.dfe_adapt = np.full(PAIRS, values["dfe_adapt"] != 0)
        ctl.dc_hold = np.full(PAIRS, values["dc_hold"] != 0)
        ctl.far_silent = np.full(PAIRS, values["far_silent"] != 0)
        ctl.five_level = np.full((PAIRS, 2), values["five_level"] != 0)
        for name in ("ec_mu", "next_mu", "ffe_mu", "dfe_mu", "err_shift"):
            setattr(ctl, name, np.full(PAIRS, values[name], dtype=np.int64))
        ctl.fine_gain = np.full(PAIRS, 1024.0)
        heads = rng.integers(-2, 3, size=(PAIRS, 2))
        lines = np.concatenate([heads[:, ::-1], lines[:, :-2]], axis=1)
        others = np.stack([lines[[q for q in range(PAIRS) if q != p]] for p in range(PAIRS)])
        adc = rng.integers(-300, 300, size=(PAIRS, 2))
        group = model.group
        ports = model.clock(adc, lines[:, None, :], others, ctl)
        pairs = []
        for pair in range(PAIRS):
            fields = dict(adc_even=adc[pair, 0], adc_odd=adc[pair, 1], line_even=heads[pair, 0],
                          line_odd=heads[pair, 1], fine=1024)
            for unit in UNITS:
                even, odd = (int(v) for v in ports[unit][pair])
                if fault == (step, unit) and pair == 2:
                    odd += 1
                fields[f"{unit}_even"] = even
                fields[f"{unit}_odd"] = odd
            pairs.append(fields)
        writer.clock(0, clock, dict(core_rst_n=1, state=3, grp_phase=group), pairs)
    writer.close()


def replay(path):
    log = ProbeLog(path)
    try:
        EndReplay(log, 0).run()
    except Mismatch as mismatch:
        return mismatch.case
    return None


def main():
    failures = 0
    with tempfile.TemporaryDirectory() as scratch:
        clean = os.path.join(scratch, "clean.bin")
        print("replay self-test: writing a model log of 600 clocks", flush=True)
        write_log(clean, 600)
        case = replay(clean)
        print(f"replay self-test: clean log: {'no mismatch' if case is None else case}", flush=True)
        failures += case is not None

        faulty = os.path.join(scratch, "faulty.bin.gz")
        print("replay self-test: the same log with y of pair 2 corrupted in clock 450", flush=True)
        write_log(faulty, 600, fault=(450, "y"))
        case = replay(faulty)
        found = case is not None and case["unit"] == "y" and case["pair"] == 2 \
            and case["clock"] == 450 + RESET_CLOCKS
        print(f"replay self-test: faulty log: {case['unit'] if case else 'no'} mismatch at clock "
              f"{case['clock'] if case else '-'}", flush=True)
        failures += not found
    print("PASS" if failures == 0 else "FAIL")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
