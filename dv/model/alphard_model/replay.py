"""Replay of a logged run through the pair-slice models."""
import numpy as np

from .afe import AfeRx
from .canceller import CancellerUnit
from .equalizer import Dfe, Ffe
from .fixed import lfsr17_step
from .tx import SymbolLines

PAIRS = 4
ENDS = 2
CONTROLS = {
    "grp_phase": 0,
    "ec_mu": 0,
    "next_mu": 0,
    "ffe_mu": 15,
    "dfe_mu": 15,
    "canc_adapt": 0,
    "canc_clear": 0,
    "canc_off": 0,
    "eq_adapt": 0,
    "eq_clear": 0,
    "err_shift": 4,
    "bulk_delay": 0,
    "blw_run": 0,
    "blw_mu": 8,
    "fine_gain": 1024,
    "ffe_cursor": 2,
    "ffe_init": 2048,
}
OUTPUTS = ("ec_est", "next_est", "canc_err", "ffe_x", "y", "dec_sym", "dec_soft", "eq_err")


class LogError(Exception):
    pass


def read_log(path):
    """Yield (clock, records) with records a dict of lists per record kind."""
    clock = None
    records = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields or fields[0] == "#":
                continue
            kind = fields[0]
            try:
                if kind == "clk":
                    if clock is not None:
                        yield clock, records
                    clock = int(fields[1])
                    records = {"adc": [], "txsym": [], "ctl": [], "out": [], "apb": []}
                elif kind in ("adc", "txsym"):
                    end, pair, even, odd = (int(value) for value in fields[1:5])
                    records[kind].append((end, pair, even, odd))
                elif kind == "ctl":
                    records["ctl"].append((int(fields[1]), fields[2], int(fields[3])))
                elif kind == "out":
                    records["out"].append((int(fields[1]), int(fields[2]), fields[3], int(fields[4]), int(fields[5])))
                elif kind == "apb":
                    records["apb"].append((int(fields[1]), int(fields[2], 0), int(fields[3], 0)))
                else:
                    raise LogError(f"{path}:{number}: unknown record {kind}")
                if kind == "ctl" and fields[2] not in CONTROLS:
                    raise LogError(f"{path}:{number}: unknown control {fields[2]}")
                if kind == "out" and fields[3] not in OUTPUTS:
                    raise LogError(f"{path}:{number}: unknown output {fields[3]}")
            except (IndexError, ValueError) as error:
                raise LogError(f"{path}:{number}: unparsed line: {line.strip()}") from error
            if records is None:
                raise LogError(f"{path}:{number}: record before the first clk line")
    if clock is not None:
        yield clock, records


class SliceModel:
    """Both ends' four pair slices, one batch row per end and pair (row = 4 * end + pair)."""

    def __init__(self, exact=False):
        rows = ENDS * PAIRS
        self.controls = [dict(CONTROLS) for _ in range(ENDS)]
        self.afe = AfeRx(rows, exact)
        self.ec = CancellerUnit(rows, 1, 96, 16, exact)
        self.next = CancellerUnit(rows, 3, 40, 13, exact)
        self.ffe = Ffe(rows, exact=exact)
        self.dfe = Dfe(rows, exact=exact)
        self.lines = [SymbolLines(PAIRS) for _ in range(ENDS)]
        self.dither = 1
        self.canc_off_reg = np.zeros(rows, dtype=bool)

    def per_row(self, name):
        return np.repeat([controls[name] for controls in self.controls], PAIRS)

    def clock(self, adc, txsym):
        """adc, txsym: (ENDS, PAIRS, 2). Returns the port values of this clock per output name."""
        control = self.controls[0]
        group = control["grp_phase"]
        if any(controls["grp_phase"] != group for controls in self.controls):
            raise LogError("the ends have different grp_phase, which the replay does not support")
        for end in range(ENDS):
            self.lines[end].bulk_delay = self.controls[end]["bulk_delay"]
        lines = np.stack([self.lines[end].clock(txsym[end]) for end in range(ENDS)])
        own = lines.reshape(ENDS * PAIRS, 1, -1)
        others = np.stack([lines[end, [q for q in range(PAIRS) if q != pair]]
                           for end in range(ENDS) for pair in range(PAIRS)])

        # Take the port values of this clock
        ports = {
            "canc_err": self.afe.cerr_reg,
            "ffe_x": self.afe.ffe_x_reg,
            "y": self.ffe.pipe[0],
        }
        dec, soft, err = self.dfe.out
        ports.update(dec_sym=dec, dec_soft=soft, eq_err=err)

        # Step the units, the controls of end 0 apply to every row except the per-end steps and shifts
        # Open no bank gate while canc_off is high, and zero the estimate one clock after it
        canc_off = self.per_row("canc_off").astype(bool)
        canc_adapt = self.per_row("canc_adapt").astype(bool) & ~canc_off
        canc_clear = self.per_row("canc_clear").astype(bool) & ~canc_off
        ec_est = self.ec.clock(own, ports["canc_err"], self.per_row("ec_mu"), group, self.dither,
                               adapt=canc_adapt, clear=canc_clear)
        next_est = self.next.clock(others, ports["canc_err"], self.per_row("next_mu"), group, self.dither,
                                   adapt=canc_adapt, clear=canc_clear)
        ec_est = np.where(self.canc_off_reg[:, None], 0, ec_est)
        next_est = np.where(self.canc_off_reg[:, None], 0, next_est)
        self.canc_off_reg = canc_off
        ports.update(ec_est=ec_est, next_est=next_est)
        self.afe.clock(adc.reshape(ENDS * PAIRS, 2), ec_est, next_est, err, self.per_row("err_shift"),
                       blw_run=bool(control["blw_run"]), blw_mu=control["blw_mu"], fine_gain=control["fine_gain"])
        self.ffe.cursor = control["ffe_cursor"]
        self.ffe.init = control["ffe_init"]
        eq_adapt = self.per_row("eq_adapt").astype(bool)
        eq_clear = self.per_row("eq_clear").astype(bool)
        self.ffe.clock(ports["ffe_x"], err, self.per_row("ffe_mu"), group, adapt=eq_adapt, clear=eq_clear)
        self.dfe.clock(ports["y"], self.per_row("dfe_mu"), group, adapt=eq_adapt, clear=eq_clear)
        self.dither = lfsr17_step(self.dither, 4)
        return ports


def replay(path, history=4):
    """Run a log through the model; return None or the first mismatch as a dict."""
    model = SliceModel()
    recent = []
    for clock, records in read_log(path):
        adc = np.zeros((ENDS, PAIRS, 2), dtype=np.int64)
        txsym = np.zeros((ENDS, PAIRS, 2), dtype=np.int64)
        for end, pair, even, odd in records["adc"]:
            adc[end, pair] = (even, odd)
        for end, pair, even, odd in records["txsym"]:
            txsym[end, pair] = (even, odd)
        for end, name, value in records["ctl"]:
            model.controls[end][name] = value
        recent = (recent + [(clock, adc.copy(), txsym.copy())])[-history:]
        ports = model.clock(adc, txsym)
        for end, pair, unit, even, odd in records["out"]:
            expected = ports[unit][PAIRS * end + pair]
            if expected[0] != even or expected[1] != odd:
                return dict(clock=clock, end=end, pair=pair, unit=unit, expected=(int(expected[0]), int(expected[1])),
                            seen=(even, odd),
                            stimulus=[(c, a[end, pair].tolist(), s[end, pair].tolist()) for c, a, s in recent])
    return None


def write_log(path, clocks, seed=5, fault=None):
    """Write a log of a run of the model itself, for the replay self-test; fault=(clock, unit) corrupts one value."""
    rng = np.random.default_rng(seed)
    model = SliceModel()
    with open(path, "w") as handle:
        handle.write("# replay log written by the reference model\n")
        for clock in range(clocks):
            handle.write(f"clk {clock}\n")
            control = {"grp_phase": clock % 4, "canc_adapt": int(clock >= 8), "canc_clear": int(clock < 8),
                       "eq_adapt": int(clock >= 8), "eq_clear": int(clock < 8), "ec_mu": 9, "next_mu": 9,
                       "ffe_mu": 12, "dfe_mu": 12, "err_shift": 3}
            for end in range(ENDS):
                for name, value in control.items():
                    if clock == 0 or name in ("grp_phase", "canc_adapt", "canc_clear", "eq_adapt", "eq_clear"):
                        handle.write(f"ctl {end} {name} {value}\n")
                    model.controls[end][name] = value
            adc = rng.integers(-300, 300, size=(ENDS, PAIRS, 2))
            txsym = rng.integers(-2, 3, size=(ENDS, PAIRS, 2))
            for end in range(ENDS):
                for pair in range(PAIRS):
                    handle.write(f"adc {end} {pair} {adc[end, pair, 0]} {adc[end, pair, 1]}\n")
                    handle.write(f"txsym {end} {pair} {txsym[end, pair, 0]} {txsym[end, pair, 1]}\n")
            ports = model.clock(adc, txsym)
            for end in range(ENDS):
                for pair in range(PAIRS):
                    for unit in OUTPUTS:
                        even, odd = (int(value) for value in ports[unit][PAIRS * end + pair])
                        if fault == (clock, unit) and end == 1 and pair == 2:
                            odd += 1
                        handle.write(f"out {end} {pair} {unit} {even} {odd}\n")
