"""Back-to-back link of a master and a slave through a channel case."""
import dataclasses
import time

import numpy as np

from .afe import FINE_ONE, STEP_RATIO, AgcLevel, level_log, load_fine, pga_gain, scale_fine, step_fine
from .channel import OSR
from .equalizer import FFE_C_BITS
from .pairslice import Controls, PairSlice
from .tx import FRAME_SYMS, LINE_SYMS, MARKER, shape, training_symbols

PAIRS = 4
ENDS = 2
ROWS = ENDS * PAIRS
MASTER, SLAVE = 0, 1
FRAME_CLKS = FRAME_SYMS // 2
# Symbols from a chosen symbol to the ADC sample that holds its echo for a path of zero delay
ADC_LAG = 10
# Symbols from an ADC sample to the DFE input that carries it, through alp_afe_ctl and alp_ffe
DFE_INPUT_LAG = 12
PAD = 256
CLASSES = ("ec", "next", "ffe", "dfe")
SILENT, TRAIN, DATA = 0, 1, 2


@dataclasses.dataclass
class Schedule:
    """Window timers, gears and AGC settings, in clocks."""

    t_w1: int = 1 << 16
    t_w2: int = 1 << 17
    t_w3: int = 1 << 17
    t_w4: int = 1 << 16
    sub: int = 1 << 11
    agc_steps: int = 4
    energy_latency: int = 512
    guard: int = 1024
    settle: int = 64
    ready_frames: int = 4
    gear_timers: tuple = (8192, 16384, 16384)
    slave_w3_gear: int = 2
    w4_gear: int = 2
    # Step exponents per class and gear: larger is a smaller step for FFE and DFE, a larger one for EC and NEXT
    ec_mu: tuple = (13, 11, 9, 5)
    next_mu: tuple = (13, 11, 9, 5)
    ffe_mu: tuple = (1, 2, 4, 7)
    dfe_mu: tuple = (4, 4, 6, 8)
    err_shift: tuple = (6, 4, 2, 1)
    blw_mu: tuple = (6, 7, 8, 10)
    # AGC target as the square of the mean magnitude, and the averaging exponents of the steps and of the
    # master's W1 echo measurement (gears 0 and 3)
    agc_target: int = 8192
    agc_mu: int = 7
    agc_mu_track: int = 10
    fine_init: int = 870
    ffe_cursor: int = 2
    ffe_init: int = 4608
    # Far preset and the far-end log below which a pair takes it (FFE_PRESET)
    ffe_far: int = 6451
    preset_level: int = 461
    ffe_post: int = -2304
    dfe_extra: int = 0
    bulk_delay: int = 14
    dc_frac: int = 17
    x_frac: int = 2
    # Format study: units in double precision (afe, canceller) and bits added below specified LSBs
    exact_units: str = ""
    ffe_x_frac: int = 0
    ffe_c_extra: int = 0
    cerr_extra: int = 0


def far_level(log_far, level):
    """Rows that take the far preset: a far-end log below the level, or a log never measured."""
    log_far = np.asarray(log_far)
    return (log_far == 0) | (log_far < level)


def ratio_codes(summed, far, fine_init):
    """PGA codes by which the master's measured ratio of summed to far-end power falls short of r_max."""
    limit = 2 * (level_log(FINE_ONE) - level_log(fine_init))
    shortfall = np.clip(limit - (np.asarray(summed) - np.asarray(far)), 0, limit)
    return (shortfall + 2) >> 2


def scaled_preset(base, codes, exact=False):
    """Base preset times 2^(-codes/8), from the AGC's ratio table and an octave shift, floored."""
    codes = np.asarray(codes, dtype=np.int64)
    if exact:
        return np.asarray(base, dtype=np.float64) * 2.0 ** (-codes / 8)
    product = np.asarray(base, dtype=np.int64) * np.asarray(STEP_RATIO)[codes & 7]
    return product >> (11 + (codes >> 3))


def gear_at(schedule, start_gear, elapsed):
    gear = start_gear
    while gear < 3 and elapsed >= schedule.gear_timers[gear]:
        elapsed -= schedule.gear_timers[gear]
        gear += 1
    return gear


class Geometry:
    """Sampling phases of both ends and the symbol-rate responses of every path."""

    def __init__(self, case):
        self.case = case
        best = np.array([case.best_phase(f"through_{pair}") for pair in range(PAIRS)])
        self.best = best
        self.slave_clock = int(best[0])
        self.slave_offset = (best - best[0]) % OSR
        self.master_code = (best + self.slave_clock) % OSR

    def offset(self, end, pair, transmitter_end):
        """Steps from the transmitter's DAC instant to the receiver's sample of the same index."""
        receive = self.master_code[pair] if end == MASTER else self.slave_clock + self.slave_offset[pair]
        send = 0 if transmitter_end == MASTER else self.slave_clock
        return int(receive - send)

    def path(self, name, offset):
        """(taps, lag): ADC sample n holds sum over j of taps[j] * dac[n - lag - j]."""
        whole, phase = divmod(offset, OSR)
        return self.case.symbol_response(name, phase), ADC_LAG - whole


def receive_output(decisions, soft, inverted):
    """Decisions and soft values of one pair as alp_deskew delivers them: negated on an inverted pair,
    with a soft value of -128 saturating to +127."""
    if not inverted:
        return decisions, soft
    return -decisions, None if soft is None else np.minimum(-np.asarray(soft, dtype=np.int64), 127)


def convolve_at(taps, lag, dac, length):
    full = np.convolve(dac, taps)[:length]
    out = np.zeros(length)
    if lag >= 0:
        out[lag:] = full[:length - lag]
    else:
        out[:length + lag] = full[-lag:length]
    return out


class Timeline:
    """Window boundaries of both ends, transmit modes and flags, in clocks from the start of training."""

    def __init__(self, schedule, data_clocks):
        s = schedule
        self.s = s
        # Master W1 and the slave's listening
        self.m_w1 = (0, s.t_w1)
        self.s_meas = (s.energy_latency, s.energy_latency + s.sub)
        self.s_w1_train = self.s_meas[1] + s.settle
        # Slave W2
        s2 = s.t_w1 + s.energy_latency
        self.s_tx2 = s2 + s.guard
        self.s_echo = (self.s_tx2 + s.settle, self.s_tx2 + s.settle + s.sub)
        self.s_w2_train = self.s_echo[1] + s.settle
        self.s_w2_end = self.s_w2_train + s.t_w2
        # Master W2
        self.m_meas = (self.s_tx2 + s.energy_latency, self.s_tx2 + s.energy_latency + s.sub)
        self.m_w2_train = self.m_meas[1] + s.settle
        # W3
        self.m_w3 = self.s_w2_end + s.energy_latency
        self.m_w4 = self.m_w3 + s.t_w3
        self.s_w4 = self.s_w2_end + s.t_w3 + s.guard
        # Ready handshake and the end-of-training frame
        self.m_ready = self.m_w4 + s.t_w4
        self.s_ready = self.s_w4 + s.t_w4
        self.burst = {MASTER: self.m_w3, SLAVE: self.s_w4}
        ready = {MASTER: self.m_ready, SLAVE: self.s_ready}
        self.eot = {}
        for end in (MASTER, SLAVE):
            far = 1 - end
            heard = ready[far] + 3 * FRAME_CLKS
            first = max(ready[end] + s.ready_frames * FRAME_CLKS, heard)
            frames = -(-(first - self.burst[end]) // FRAME_CLKS)
            self.eot[end] = self.burst[end] + frames * FRAME_CLKS
        self.data = {end: self.eot[end] + FRAME_CLKS for end in (MASTER, SLAVE)}
        self.ready = ready
        self.clocks = max(self.data.values()) + data_clocks

    def transmit(self, end):
        """Mode per clock and the training bursts of one end."""
        mode = np.full(self.clocks, SILENT, dtype=np.int8)
        if end == MASTER:
            bursts = [(0, self.m_w1[1]), (self.m_w3, self.data[end])]
        else:
            bursts = [(self.s_tx2, self.s_w2_end), (self.s_w4, self.data[end])]
        for start, stop in bursts:
            mode[start:stop] = TRAIN
        mode[self.data[end]:] = DATA
        return mode, bursts


class Link:
    """Both ends' four pairs, stepped one clock at a time through a channel case."""

    def __init__(self, cases, schedule=None, exact=False, data_clocks=1 << 15, seed=1, ec_widths=None,
                 next_widths=None, noise=True, progress=1 << 15):
        self.cases = list(cases)
        self.rows = ROWS * len(self.cases)
        self.s = schedule or Schedule()
        self.exact = exact
        self.seed = seed
        self.progress = progress
        self.geometries = [Geometry(case) for case in self.cases]
        self.timeline = Timeline(self.s, data_clocks)
        self.clocks = self.timeline.clocks
        self.rng = np.random.default_rng(seed)
        self.end_of_row = (np.arange(self.rows) // PAIRS) % ENDS
        self.pair_of_row = np.arange(self.rows) % PAIRS
        self._transmit()
        self._receive(noise)
        self.slice = PairSlice(self.rows, exact, ec_widths, next_widths, self.s.ffe_cursor,
                               self.s.ffe_init, self.s.dc_frac, self.s.ffe_post, self.s.dfe_extra,
                               self.s.x_frac, tuple(self.s.exact_units.split(",")), self.s.ffe_x_frac,
                               self.s.ffe_c_extra, self.s.cerr_extra)

    # Stimulus

    def _transmit(self):
        """Symbols of every pair of both ends over the whole run: (ends, pairs, symbols)."""
        t = self.timeline
        count = 2 * self.clocks
        self.symbols = np.zeros((ENDS, PAIRS, count), dtype=np.int64)
        self.modes = []
        for end, role in ((MASTER, "master"), (SLAVE, "slave")):
            mode, bursts = t.transmit(end)
            self.modes.append(mode)
            for start, stop in bursts:
                frames = -(-(stop - start) // FRAME_CLKS)
                flags = dict(ready=np.zeros(frames, dtype=bool), eot=np.zeros(frames, dtype=bool))
                if stop == t.data[end]:
                    first_ready = max(0, (t.ready[end] - start) // FRAME_CLKS)
                    flags["ready"][first_ready:] = True
                    flags["eot"][(t.eot[end] - start) // FRAME_CLKS] = True
                self.symbols[end, :, 2 * start:2 * stop] = training_symbols(role, PAIRS, stop - start, flags)
            data = 2 * t.data[end]
            self.symbols[end, :, data:] = self.rng.integers(-2, 3, size=(PAIRS, count - data))

    def _receive(self, noise):
        """Analog ADC input of every row at PGA gain 1.0, with and without the far end and noise."""
        count = 2 * self.clocks
        dac = np.zeros((ENDS, PAIRS, count))
        for end in range(ENDS):
            silent = np.repeat(self.modes[end] == SILENT, 2)
            codes = shape(self.symbols[end])
            codes[:, silent] = 0
            dac[end] = codes
        self.near = np.zeros((self.rows, count), dtype=np.float32)
        self.analog = np.zeros((self.rows, count), dtype=np.float32)
        for index, (case, geometry) in enumerate(zip(self.cases, self.geometries)):
            for end in range(ENDS):
                far = 1 - end
                for pair in range(PAIRS):
                    row = ROWS * index + PAIRS * end + pair
                    offset = geometry.offset(end, pair, end)
                    near = convolve_at(*geometry.path(f"echo_{pair}", offset), dac[end, pair], count)
                    for aggressor in range(PAIRS):
                        if aggressor != pair:
                            near += convolve_at(*geometry.path(f"next_{pair}_{aggressor}", offset),
                                                dac[end, aggressor], count)
                    through = convolve_at(*geometry.path(f"through_{pair}", geometry.offset(end, pair, far)),
                                          dac[far, pair], count)
                    self.near[row] = near
                    noise_samples = self.rng.normal(0.0, case.noise_rms, count) if noise else 0.0
                    self.analog[row] = near + through + noise_samples

        # Lines of every row: position i in clock t holds s[2t - 3 - b - i]
        flat = np.tile(self.symbols.reshape(ROWS, count), (len(self.cases), 1))
        self.padded = np.concatenate([np.zeros((self.rows, PAD), dtype=np.int64), flat], axis=1)
        self.others = np.array([[PAIRS * (row // PAIRS) + q for q in range(PAIRS) if q != row % PAIRS]
                                for row in range(self.rows)])

    def lines(self, clock):
        head = PAD + 2 * clock - 3 - self.s.bulk_delay
        window = self.padded[:, head - LINE_SYMS + 1:head + 1][:, ::-1]
        return window[:, None, :], window[self.others]

    # Run

    def _end_rows(self, end):
        return self.end_of_row == end

    def _windows(self, clock):
        """Per end: (window name, gear start clock, start gear, adapting classes, far silent, dc hold)."""
        t = self.timeline
        s = self.s
        states = []
        # Master
        if clock < t.m_w2_train:
            states.append(("W1" if clock < t.m_w1[1] else "W2 gain", 0, 0, (), True, False))
        elif clock < t.m_w3:
            states.append(("W2 equalizers", t.m_w2_train, 0, ("ffe", "dfe"), False, False))
        elif clock < t.m_w4:
            states.append(("W3 cancellers", t.m_w3, 0, ("ec", "next"), True, True))
        elif clock < t.data[MASTER]:
            states.append(("W4", t.m_w4, s.w4_gear, CLASSES, False, False))
        else:
            states.append(("link", 0, 3, CLASSES, False, False))
        # Slave
        if clock < t.s_w1_train:
            states.append(("W1 gain", 0, 0, (), False, False))
        elif clock < t.s_tx2:
            states.append(("W1 equalizers", t.s_w1_train, 0, ("ffe", "dfe"), False, False))
        elif clock < t.s_w2_train:
            states.append(("W2 gain", 0, 0, (), True, True))
        elif clock < t.s_w2_end:
            states.append(("W2 cancellers", t.s_w2_train, 0, ("ec", "next"), True, True))
        elif clock < t.s_w4:
            states.append(("W3 equalizers", t.s_w2_end, s.slave_w3_gear, ("ffe", "dfe"), False, False))
        elif clock < t.data[SLAVE]:
            states.append(("W4", t.s_w4, s.w4_gear, CLASSES, False, False))
        else:
            states.append(("link", 0, 3, CLASSES, False, False))
        return states

    def _boundaries(self):
        t = self.timeline
        edges = {0, t.m_w1[1], t.m_w2_train, t.m_w3, t.m_w4, t.data[MASTER], t.s_w1_train, t.s_tx2, t.s_w2_train,
                 t.s_w2_end, t.s_w4, t.data[SLAVE]}
        for start, first in ((t.m_w2_train, 0), (t.m_w3, 0), (t.m_w4, self.s.w4_gear), (t.s_w1_train, 0),
                             (t.s_w2_train, 0), (t.s_w2_end, self.s.slave_w3_gear), (t.s_w4, self.s.w4_gear)):
            elapsed = start
            for gear in range(first, 3):
                elapsed += self.s.gear_timers[gear]
                edges.add(elapsed)
        return edges

    def _apply(self, clock, ctl):
        s = self.s
        self.state = self._windows(clock)
        for end, (name, start, first, active, far_silent, dc_hold) in enumerate(self.state):
            rows = self._end_rows(end)
            gear = gear_at(s, first, clock - start)
            self.gears[end] = gear
            for cls in CLASSES:
                getattr(ctl, cls + "_mu")[rows] = getattr(s, cls + "_mu")[gear]
            ctl.err_shift[rows] = s.err_shift[gear]
            ctl.canc_adapt[rows] = "ec" in active
            ctl.ffe_adapt[rows] = "ffe" in active
            ctl.dfe_adapt[rows] = "dfe" in active
            ctl.far_silent[rows] = far_silent
            ctl.dc_hold[rows] = dc_hold

            # Run the baseline loop where the equalizers adapt, and not in their clear
            ctl.blw_run[rows] = "ffe" in active
            ctl.blw_mu[rows] = s.blw_mu[gear]

    def _agc(self, clock, adc):
        """Level measurements and PGA steps of both ends."""
        t = self.timeline
        s = self.s
        jobs = ((MASTER, "echo", t.m_w1[0], t.m_w1[1], 0, False, s.agc_mu_track),
                (MASTER, "far", t.m_meas[0], t.m_meas[1], s.agc_steps, False, s.agc_mu),
                (SLAVE, "far", t.s_meas[0], t.s_meas[1], s.agc_steps, False, s.agc_mu),
                (SLAVE, "echo", t.s_echo[0], t.s_echo[1], 1, True, s.agc_mu))
        if not any(start <= clock < stop for _, _, start, stop, _, _, _ in jobs):
            return
        base = self.slice.afe.dc_reg[:, 0]
        for end, kind, start, stop, steps, compensate, mu in jobs:
            if not start <= clock < stop:
                continue
            rows = self._end_rows(end)
            clipped = np.any((adc[rows] <= -512) | (adc[rows] >= 511), axis=1)
            self.agc.measure(rows, base[rows], mu, clipped, self.pga[rows])

            # Capture the log at the end of each part, and step the PGA after it
            if (clock - start + 1) % ((stop - start) // max(steps, 1)):
                continue
            self.agc.capture(rows, kind, self.pga[rows])
            if steps:
                self._set_pga(rows, compensate)

    def _set_pga(self, rows, compensate):
        code = self.pga[rows]
        new = self.agc.code(rows, self.s.agc_target)
        if compensate:
            fine = self.ctl.fine_gain[rows]
            exact = self.slice.exact_afe
            self.ctl.fine_gain[rows] = scale_fine(fine, new - code, True) if exact else step_fine(fine, new - code)
        self.pga[rows] = new
        self.events.append((self.clock_now, np.flatnonzero(rows).tolist(), "pga", new.tolist(),
                            self.ctl.fine_gain[rows].tolist()))

    def _load_preset(self, end):
        """Cursor and post presets of one end's equalizer start, from its far-end logs and the master's ratio."""
        s = self.s
        rows = self._end_rows(end)
        far = self.agc.log["far"][rows]
        base = np.where(far_level(far, s.preset_level), s.ffe_far, s.ffe_init)
        codes = ratio_codes(self.agc.last_sum[rows], far, s.fine_init) if end == MASTER else 0
        limit = 1 << (FFE_C_BITS - 1)
        preset = np.clip(np.rint(scaled_preset(base, codes, self.exact)), -limit, limit - 1)
        ffe = self.slice.ffe
        init = np.array(np.broadcast_to(ffe.init, (self.rows,)), dtype=np.float64)
        post = np.array(np.broadcast_to(ffe.post, (self.rows,)), dtype=np.float64)
        extra = ffe.coef_extra
        init[rows] = preset * 2 ** extra
        if 2 * s.ffe_post == -s.ffe_init:
            post[rows] = (-preset / 2 if self.exact else -(preset.astype(np.int64) >> 1)) * 2 ** extra
        else:
            post[rows] = np.rint(preset * s.ffe_post / s.ffe_init) * 2 ** extra
        ffe.init = init if self.exact else init.astype(np.int64)
        ffe.post = post if self.exact else post.astype(np.int64)

    def _deskew(self, clock):
        """Decision delay per row from the last training symbols, the pair's sign from its last marker, and the
        five-level switch per row."""
        t = self.timeline
        span = 1 << 12
        stop = 2 * clock
        delay = np.zeros(self.rows, dtype=np.int64)
        polarity = np.ones(self.rows, dtype=np.int64)
        for row in range(self.rows):
            end, pair = self.end_of_row[row], self.pair_of_row[row]
            far = self.symbols[1 - end, pair]
            decisions = self.dec_log[row, stop - span:stop].astype(np.float64)
            scores = np.array([np.dot(decisions, far[stop - span - lag:stop - lag]) for lag in range(0, 400)])

            # Find the delay in either sign, then take the sign of the last marker as alp_deskew does
            delay[row] = int(np.argmax(np.abs(scores)))
            first, _ = [burst for burst in t.transmit(1 - end)[1] if 2 * burst[0] <= stop - delay[row]][-1]
            marker = 2 * first + (stop - delay[row] - len(MARKER) - 2 * first) // FRAME_SYMS * FRAME_SYMS
            seen = tuple(self.dec_log[row, marker + delay[row]:marker + delay[row] + len(MARKER)])
            polarity[row] = 1 if seen == MARKER else -1 if seen == tuple(-m for m in MARKER) else 0
        self.delay = delay
        self.polarity = polarity
        self.switch = 2 * np.array([t.data[1 - end] for end in self.end_of_row]) + delay

    def _reset(self):
        s = self.s
        ctl = Controls(self.rows)
        self.ctl = ctl
        ctl.fine_gain[:] = FINE_ONE
        ctl.fine_gain[self._end_rows(SLAVE)] = load_fine(s.fine_init, self.slice.exact_afe)
        self.pga = np.full(self.rows, 16, dtype=np.int64)
        self.agc = AgcLevel(self.rows, self.slice.exact_afe, self.slice.afe.base_frac)
        self.gears = [0, 0]
        self.events = []
        self.switch = np.full(self.rows, 1 << 40)
        self.delay = None
        count = 2 * self.clocks
        self.dec_log = np.zeros((self.rows, count), dtype=np.int8)
        self.err_log = np.zeros((self.rows, count), dtype=np.float32)
        self.y_log = np.zeros((self.rows, count), dtype=np.float32)
        self.res_log = np.zeros((self.rows, count), dtype=np.float32)
        self.x_log = np.zeros((self.rows, count), dtype=np.float32)
        self.clips = np.zeros((self.rows, count // FRAME_SYMS + 1), dtype=np.int64)
        self.coef_marks = {}
        self.peaks = {name: np.zeros(self.rows)
                      for name in ("y", "ec_est", "next_est", "residual", "eq_err", "blw_acc")}
        self.canc_used = {name: np.zeros((self.rows, taps)) for name, taps in (("ec", 96), ("next", 120))}
        self.cerr_count = np.zeros((self.rows, 4, 2))

    def _record_coefficients(self):
        self.canc_used["ec"] = np.maximum(self.canc_used["ec"], np.abs(self.slice.ec.used()[:, 0]))
        used = np.abs(self.slice.next.used()).reshape(self.rows, -1)
        self.canc_used["next"] = np.maximum(self.canc_used["next"], used)

    def run(self, until=None, start=0):
        """Run clocks start to until (the whole link by default); a run from clock 0 resets every record."""
        s = self.s
        t = self.timeline
        if start == 0:
            self._reset()
        ctl = self.ctl
        self._apply(start, ctl)
        boundaries = self._boundaries()
        deskew_clock = min(t.eot.values()) - 4 * FRAME_CLKS
        clear_starts = {MASTER: (0, t.m_w2_train), SLAVE: (0, t.s_w1_train)}
        clears = {end: set().union(*(range(first, first + 8) for first in clear_starts[end])) for end in clear_starts}
        clear_edges = set().union(*clears.values())
        marks = {t.m_w3 - 1: "master W2 end", t.m_w4 - 1: "master W3 end", t.s_w2_end - 1: "slave W2 end",
                 t.s_w4 - 1: "slave W3 end"}
        gains = pga_gain(np.arange(32))
        started = time.time()
        window_err = np.zeros(self.rows)
        for clock in range(start, until or self.clocks):
            self.clock_now = clock
            if clock in boundaries:
                self._apply(clock, ctl)
            if clock == deskew_clock:
                self._deskew(clock)
            if clock in (t.m_w2_train, t.s_w1_train):
                self._load_preset(MASTER if clock == t.m_w2_train else SLAVE)
            if clock in clear_edges or clock - 1 in clear_edges:
                self._apply(clock, ctl)
                for end in (MASTER, SLAVE):
                    rows = self._end_rows(end)
                    ctl.eq_clear[rows] = clock in clears[end]
                    if clock in clears[end]:
                        ctl.ffe_adapt[rows] = ctl.dfe_adapt[rows] = ctl.blw_run[rows] = False
            ctl.canc_clear[:] = clock < 8
            ctl.five_level = (2 * clock + np.arange(2))[None, :] >= self.switch[:, None]

            # Sample the ADC
            index = 2 * clock
            analog = self.analog[:, index:index + 2] * gains[self.pga][:, None]
            adc = np.clip(np.rint(analog), -512, 511).astype(np.int64)
            self.clips[:, index // FRAME_SYMS] += np.sum((adc <= -512) | (adc >= 511), axis=1)

            # Step the pair slices
            own, others = self.lines(clock)
            ports = self.slice.clock(adc, own, others, ctl)
            self._agc(clock, adc)
            dec, _, err = self.slice.dfe.out
            residual, _ = self.slice.dfe.last
            if clock >= 2:
                self.dec_log[:, index - 4:index - 2] = dec
                self.err_log[:, index - 4:index - 2] = err
            self.y_log[:, index:index + 2] = ports["y"]
            self.res_log[:, index:index + 2] = residual
            self.x_log[:, index:index + 2] = ports["ffe_x"]
            window_err += np.sum(np.asarray(err, dtype=np.float64) ** 2, axis=1)
            for name, value in (("y", ports["y"]), ("ec_est", ports["ec_est"]), ("next_est", ports["next_est"]),
                                ("residual", residual), ("eq_err", err), ("blw_acc", self.slice.afe.blw_acc[:, None])):
                self.peaks[name] = np.maximum(self.peaks[name], np.abs(value).max(axis=1))
            adapting = ctl.canc_adapt
            if adapting.any():
                cerr = ports["canc_err"]
                saturated = np.sum((cerr >= 31) | (cerr <= -32), axis=1) if not self.exact else np.zeros(self.rows)
                gear = np.where(self.end_of_row == MASTER, self.gears[MASTER], self.gears[SLAVE])
                self.cerr_count[adapting, gear[adapting], 0] += saturated[adapting]
                self.cerr_count[adapting, gear[adapting], 1] += 2
            if clock in marks or (clock % 4096 == 4095 and clock > min(t.data.values())):
                self._record_coefficients()
            if clock in marks:
                self.coef_marks[marks[clock]] = (clock, self.slice.ffe.coef.copy(), ctl.fine_gain.copy(),
                                                 self.pga.copy())
            if self.progress and (clock + 1) % self.progress == 0:
                snr = 10 * np.log10(2 * 128.0 ** 2 * 2 * self.progress / np.maximum(window_err, 1e-9))
                names = " / ".join(f"{state[0]} g{gear}" for state, gear in zip(self.state, self.gears))
                print(f"  {'twin' if self.exact else 'fixed'} clock {clock + 1} of {self.clocks}, {names}, "
                      f"SNR {np.array2string(snr, precision=1)} dB, {time.time() - started:.0f} s", flush=True)
                window_err[:] = 0
        return None if until else self.results()

    # Figures

    def echo_figure(self, name, clocks=1 << 13):
        """Echo cancellation at the end of a canceller window, noise excluded, for the rows of the training end."""
        clock, coef, fine, pga = self.coef_marks[name]
        end = MASTER if name.startswith("master") else SLAVE
        stop = 2 * (clock + 1)
        samples = np.arange(stop - 2 * clocks, stop)
        figures = np.full(self.rows, np.nan)
        for row in np.flatnonzero(self.end_of_row == end):
            ffe = coef[row] / float(self.slice.ffe.one)
            x = self.near[row].astype(np.float64) * pga_gain(pga[row]) * fine[row] / FINE_ONE
            y_clean = sum(ffe[k] * x[samples - DFE_INPUT_LAG - k] for k in range(ffe.size))
            noise = self.y_log[row, samples] / 4 - y_clean
            residual = self.res_log[row, samples] / 16 - noise
            figures[row] = 10 * np.log10(np.mean(y_clean ** 2) / np.mean(residual ** 2))
        return figures

    def results(self):
        """Figures per case, with one list entry per end and pair (master pairs A to D, then slave)."""
        t = self.timeline
        per_row = dict(pga=self.pga.astype(float), fine=self.ctl.fine_gain.astype(float))
        for name in ("master W3 end", "slave W2 end"):
            if name in self.coef_marks:
                per_row["echo " + name] = self.echo_figure(name)
        if self.delay is not None:
            snr = np.zeros(self.rows)
            errors = np.zeros(self.rows, dtype=np.int64)
            counted = np.zeros(self.rows, dtype=np.int64)
            stop = 2 * self.clocks - 4
            for row in range(self.rows):
                end, pair = self.end_of_row[row], self.pair_of_row[row]
                first = int(self.switch[row]) + 2 * 1024
                decided, _ = receive_output(self.dec_log[row, first:stop].astype(np.int64), None,
                                            self.polarity[row] < 0)
                decided = decided if self.polarity[row] else np.full(decided.shape, 3)
                sent = self.symbols[1 - end, pair, first - self.delay[row]:stop - self.delay[row]]
                errors[row] = np.sum(decided != sent)
                counted[row] = decided.size
                mse = np.mean(self.err_log[row, first:stop].astype(np.float64) ** 2)
                snr[row] = 10 * np.log10(2 * 128.0 ** 2 / mse)
            per_row.update(snr=snr, errors=errors, counted=counted, delay=self.delay, polarity=self.polarity)
            first_frame = 2 * min(t.data.values()) // FRAME_SYMS + 1
            per_row["clips_in_link"] = self.clips[:, first_frame:].sum(axis=1)
        for name, value in self.peaks.items():
            per_row["peak " + name] = value
        with np.errstate(invalid="ignore"):
            per_row["canc_err saturated per gear"] = self.cerr_count[:, :, 0] / self.cerr_count[:, :, 1]
        out = []
        for index, case in enumerate(self.cases):
            rows = slice(ROWS * index, ROWS * index + ROWS)
            entry = dict(case=case.name, exact=self.exact, clocks=self.clocks,
                         link_symbols=[int(2 * t.data[end]) for end in (MASTER, SLAVE)],
                         switch_symbols=None if self.delay is None else self.switch[rows].tolist())
            for key, value in per_row.items():
                entry[key] = np.asarray(value[rows]).tolist()
            entry["ec used max"] = self.canc_used["ec"][rows].max(axis=0).tolist()
            entry["next used max"] = self.canc_used["next"][rows].max(axis=0).tolist()
            entry["linked"] = bool(self.delay is not None and sum(entry["errors"]) == 0 and
                                   min(entry["counted"]) >= 1 << 16)
            out.append(entry)
        return out
