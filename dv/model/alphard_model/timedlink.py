"""Back-to-back link with a frequency offset, the slave's timing loop and the acquisition steps."""
import dataclasses
import time

import numpy as np

from .afe import FINE_ONE, pga_gain
from .channel import ADC_EDGES, DAC_EDGES, GRID_FS, EndClock, GridChannel
from .equalizer import FFE_TAPS
from .fixed import lfsr17_step
from .link import ENDS, FRAME_CLKS, MASTER, PAD, PAIRS, ROWS, SLAVE, SILENT, Link
from .pairslice import Controls, PairSlice
from .timing import CODES, SEARCH_SETTLE, PhaseSearch, TimingLoop
from .tx import shape

# Acquisition stages of a row
IDLE, BLIND, DECIDED, PASSED = 0, 1, 2, 3
# Slave W1 steps of an end
WAIT, LOCK, SEARCH_A, PAIR_A, SEARCH, OTHERS, NARROW, FROZEN, FAILED = range(9)
STEP_NAMES = ("wait", "lock", "search A", "pair A", "search B-D", "pairs B-D", "narrow", "frozen", "failed")
# Testbench start of each end's clock, in femtoseconds
MASTER_START_FS = 1000000
SLAVE_START_FS = 6300000
CLEAR_CLOCKS = 8
# Ring of the datapath logs kept for the echo figure, in clocks
ECHO_RING = 1 << 13


@dataclasses.dataclass
class Acquisition:
    """Acquisition steps, thresholds and loop gears; times in clocks, powers in slicer units squared."""

    dwell: int = 32
    step: int = 6144
    check: int = 2048
    window: int = 1024
    narrow: int = 8192
    margin: int = 2048
    switch_mse: float = 0.9
    check_mse: float = 0.1
    zero_low: float = 0.375
    zero_high: float = 0.625
    retries_a: int = 2
    retries_other: int = 3
    # Timing gears (indices into the gear words) of the steps: pair A alone, search and pairs B-D, all pairs, narrow
    loop_gears: tuple = (0, 3, 2, 3)
    # Gear words' kp and ki, gears 0 to 3 (GEARn reset values)
    kp: tuple = (5, 6, 7, 8)
    ki: tuple = (3, 4, 5, 7)
    blind_dfe: bool = False
    anchor: str = "imbalance"
    anchor_gain: float = 64.0
    lock_first: int = 4096
    blind_mu: int = 6
    post: bool = True
    passed_gear: int = 2
    hold_until_all: bool = True
    preset_gain: float = 1.0
    code_offset: int = 0
    retry_offsets: tuple = ()
    track_a: bool = False
    blind: bool = True


class TimedLink(Link):
    """Link instances of (case, slave offset in ppb, slave start in fs), eight rows each, on the channel grid."""

    def __init__(self, cases, instances, schedule=None, exact=False, acquisition=None, data_clocks=1 << 15, seed=1,
                 progress=1 << 15, master_ppb=0):
        self.instances = list(instances)
        self.n = len(self.instances)
        self.case_list = list(cases)
        self.acq = acquisition or Acquisition()
        self.master_ppb = master_ppb
        instance_cases = [self.case_list[index] for index, _, _ in self.instances]
        super().__init__(instance_cases, schedule, exact, data_clocks, seed, progress=progress)
        self.slice = PairSlice(self.rows, exact, None, None, self.s.ffe_cursor, self.s.ffe_init, self.s.dc_frac,
                               self.s.ffe_post, self.s.dfe_extra, self.s.x_frac)

        # Master W2: AGC, phase search of all pairs, then the equalizer start
        t = self.timeline
        self.search_clocks = CODES * (SEARCH_SETTLE + self.acq.dwell + 1) + 1
        t.m_search = t.m_meas[1] + self.s.settle
        t.m_w2_train = t.m_search + self.search_clocks + self.s.settle
        t.s_freeze = self.s.t_w1 - self.acq.margin

    # Stimulus

    def _receive(self, noise):
        """DAC codes of both ends; the samples are summed clock by clock on the grid."""
        count = 2 * self.clocks
        dac = np.zeros((ENDS, PAIRS, count))
        for end in range(ENDS):
            silent = np.repeat(self.modes[end] == SILENT, 2)
            codes = shape(self.symbols[end])
            codes[:, silent] = 0
            dac[end] = codes
        self.noise = noise
        self.channel = GridChannel(self.case_list, [index for index, _, _ in self.instances], dac, self.clocks)
        self.clock_of = [EndClock(self.n, self.clocks + 8, MASTER_START_FS, self.master_ppb, True),
                         EndClock(self.n, self.clocks + 8, [start for _, _, start in self.instances],
                                  [ppb for _, ppb, _ in self.instances], False)]
        master = self.clock_of[MASTER]
        edges = np.arange(DAC_EDGES, DAC_EDGES + self.clocks)
        for slot in range(2):
            times = master.edge[:, edges] + slot * (master.period[:, edges] // 2)
            self.channel.instants[MASTER, :, self.channel.pad + slot:self.channel.pad + 2 * self.clocks:2] = \
                (times + GRID_FS // 2) // GRID_FS
        for edge in range(2):
            self.channel.place(SLAVE, edge, self.clock_of[SLAVE].dac_instants(edge))
        self.others = np.array([[PAIRS * (row // PAIRS) + q for q in range(PAIRS) if q != row % PAIRS]
                                for row in range(self.rows)])
        flat = np.tile(self.symbols.reshape(ROWS, count), (self.n, 1))
        self.padded = np.concatenate([np.zeros((self.rows, PAD), dtype=np.int64), flat], axis=1)

    # Acquisition

    def _rows(self, end):
        return np.arange(self.n)[:, None] * ROWS + end * PAIRS + np.arange(PAIRS)[None, :]

    def _start_pairs(self, clock, rows):
        """Clear the equalizers of the chosen rows and start them blind."""
        self.stage[rows] = BLIND if self.acq.blind else DECIDED
        self.stage_start[rows] = clock
        self.clear_until[rows] = clock + CLEAR_CLOCKS
        self._restart_window(rows)
        self.starts[rows] += 1

    def _restart_window(self, rows):
        self.last_mse[rows] = np.inf
        self.last_zero[rows] = 0
        self.win_err[rows] = 0
        self.win_zero[rows] = 0
        self.win_count[rows] = 0

    def _account(self, clock, dec, err):
        """Error power and zero decisions of the running window, and the blind-to-decided switch."""
        active = (self.stage == BLIND) | (self.stage == DECIDED) | (self.stage == PASSED)
        active &= clock >= self.clear_until + 16

        e = np.asarray(err, dtype=np.float64) / 128
        self.win_err += np.where(active, np.sum(e * e, axis=1), 0)
        self.win_zero += np.where(active, np.sum(np.asarray(dec) == 0, axis=1), 0)
        self.win_count += np.where(active, 2, 0)
        full = self.win_count >= 2 * self.acq.window
        if full.any():
            mse = self.win_err / np.maximum(self.win_count, 1)
            switch = full & (self.stage == BLIND) & (mse < self.acq.switch_mse)
            self.last_mse = np.where(full, mse, self.last_mse)
            self.last_zero = np.where(full, self.win_zero / np.maximum(self.win_count, 1), self.last_zero)
            self.stage[switch] = DECIDED
            self.switch_clock[switch] = clock
            self.win_err[full] = 0
            self.win_zero[full] = 0
            self.win_count[full] = 0

    def _check(self, rows):
        """Acquisition check of the chosen rows over the running window."""
        mse = self.last_mse[rows]
        zeros = self.last_zero[rows]
        passed = (self.stage[rows] != BLIND) & (mse < self.acq.check_mse)
        passed &= (zeros >= self.acq.zero_low) & (zeros <= self.acq.zero_high)
        self.check_log.append((self.clock_now, rows.tolist(), mse.tolist(), zeros.tolist(), passed.tolist()))
        return passed

    def _slave_steps(self, clock):
        """Advance the slave W1 steps of every instance."""
        t = self.timeline
        a = self.acq
        rows = self._rows(SLAVE)
        for i in range(self.n):
            step = self.step[i]
            elapsed = clock - self.step_start[i]
            r = rows[i]
            if step == WAIT and clock == t.s_w1_train:
                self._lock(i, clock)
            elif step in (LOCK, SEARCH_A, PAIR_A, SEARCH, OTHERS, NARROW) and clock >= t.s_freeze:
                self._enter(i, FROZEN if step == NARROW else FAILED, clock)
            elif step == LOCK and elapsed == a.lock_first:
                self.search.start(np.array([i]), np.array([True, False, False, False]), a.dwell)
                self._enter(i, SEARCH_A, clock)
            elif step == SEARCH_A and self.search.done[i] and elapsed > 2:
                # Move the loop's code to the best pair A code, then train pair A at it
                self.loop.code[i] = (self.loop.code[i] + self.search.codes[i, 0] + a.code_offset) % CODES
                self.search.codes[i, 0] = 0
                self._enter(i, PAIR_A, clock)
                self._start_pairs(clock, r[:1])
            elif step == PAIR_A and elapsed == a.step:
                if self._check(r[:1])[0]:
                    self.stage[r[0]] = PASSED
                    self.search.start(np.array([i]), np.array([False, True, True, True]), a.dwell)
                    self._enter(i, SEARCH, clock)
                else:
                    self._retry_a(i, clock)
            elif step == SEARCH and self.search.done[i] and elapsed > 2:
                self.search.codes[i, 1:] = (self.search.codes[i, 1:] + a.code_offset) % CODES
                self._enter(i, OTHERS, clock)
                self._start_pairs(clock, r[1:])
            elif step == OTHERS:
                due = [k for k in range(1, PAIRS) if self.stage[r[k]] != PASSED and
                       clock - self.stage_start[r[k]] == a.step]
                if due:
                    passed = self._check(r[due])
                    for k, ok in zip(due, passed):
                        if ok:
                            self.stage[r[k]] = PASSED
                        elif self.starts[r[k]] > a.retries_other:
                            self._enter(i, FAILED, clock)
                        else:
                            if a.retry_offsets:
                                step_code = self._offset_step(self.starts[r[k]])
                                self.search.codes[i, k] = (self.search.codes[i, k] + step_code) % CODES
                            self._start_pairs(clock, r[k:k + 1])
                if self.step[i] == OTHERS and all(self.stage[r[k]] == PASSED for k in range(PAIRS)):
                    # Check pair A again before the loop narrows, a failure restarts every pair
                    if self._check(r[:1])[0]:
                        self._enter(i, NARROW, clock)
                    else:
                        self._retry_a(i, clock)

    def _lock(self, i, clock):
        """Clear every slave pair, preset pair A and let the loop lock on it."""
        rows = self._rows(SLAVE)[i]
        self.stage[rows] = IDLE
        self.loop.reset(np.array([i]))
        self.search.active[i] = False
        self.search.done[i] = False
        self.search.codes[i] = 0
        self._enter(i, LOCK, clock)
        self.clear_until[rows] = clock + CLEAR_CLOCKS

    def _retry_a(self, i, clock):
        rows = self._rows(SLAVE)[i]
        if self.starts[rows[0]] > self.acq.retries_a:
            self._enter(i, FAILED, clock)
            return
        if self.acq.retry_offsets and self.step[i] == PAIR_A:
            # Try pair A again at the next code offset from its searched code, without a new lock and search
            self.loop.code[i] = (self.loop.code[i] + self._offset_step(self.starts[rows[0]])) % CODES
            self._enter(i, PAIR_A, clock)
            self._start_pairs(clock, rows[:1])
            return
        self._lock(i, clock)

    def _offset_step(self, starts):
        """Code step from the offset of the previous start to the next one."""
        offsets = (0,) + tuple(self.acq.retry_offsets)
        last = offsets[min(starts - 1, len(offsets) - 1)]
        return offsets[min(starts, len(offsets) - 1)] - last

    def _enter(self, i, step, clock):
        self.step[i] = step
        self.step_start[i] = clock
        self.step_log.append((clock, i, STEP_NAMES[step]))

    def _master_steps(self, clock):
        """Master W2: phase search of all pairs, then the blind start, check and retry of each pair."""
        t = self.timeline
        a = self.acq
        rows = self._rows(MASTER)
        if clock == t.m_search:
            self.master_search.start(np.arange(self.n), np.ones(PAIRS, dtype=bool), a.dwell)
        if clock == t.m_w2_train:
            # Scale the cursor preset by the far-end share of the summed power
            far = self.measured["far"][rows] * 2.0 ** ((self.pga[rows] - self.measured_code["far"][rows]) / 4)
            echo = self.measured["echo"][rows] * 2.0 ** ((self.pga[rows] - self.measured_code["echo"][rows]) / 4)
            scale = np.sqrt((far + echo) / np.maximum(far, 1e-9)) * self.s.fine_init / FINE_ONE
            self.cursor_preset[rows] = np.rint(self.s.ffe_init * scale)
            self._start_pairs(clock, rows.ravel())
        if t.m_w2_train < clock < t.m_w3:
            due = (self.stage[rows] != PASSED) & (clock - self.stage_start[rows] == a.step)
            if due.any():
                chosen = rows[due]
                passed = self._check(chosen)
                self.stage[chosen[passed]] = PASSED
                retry = chosen[~passed]
                retry = retry[self.starts[retry] <= a.retries_other]
                if retry.size:
                    self._start_pairs(clock, retry)

    def _equalizer_controls(self, clock, ctl):
        """Per-row equalizer controls of the acquisition stages, over the window settings."""
        t = self.timeline
        s = self.s
        acquiring = np.zeros(self.rows, dtype=bool)
        slave = self.end_of_row == SLAVE
        master = ~slave
        if clock < t.s_tx2:
            acquiring |= slave
        if t.m_w2_train <= clock < t.m_w3:
            acquiring |= master
        if not acquiring.any():
            return
        clearing = acquiring & (clock < self.clear_until)
        frozen_slave = slave & (clock >= t.s_freeze) & (clock < t.s_tx2)
        running = acquiring & ~clearing & (self.stage != IDLE) & ~frozen_slave
        gear = np.searchsorted(self.gear_edges, np.maximum(clock - self.stage_start, 0), side="right")
        # A pair that has passed its check adapts in gear 2 or later, so it cannot outrun the loop
        gear = np.where(self.stage == PASSED, np.maximum(gear, self.acq.passed_gear), gear)
        ctl.ffe_mu[acquiring] = np.asarray(s.ffe_mu)[gear[acquiring]]
        blind = acquiring & (self.stage == BLIND)
        ctl.ffe_mu[blind] = np.maximum(ctl.ffe_mu[blind], self.acq.blind_mu)
        ctl.dfe_mu[acquiring] = np.asarray(s.dfe_mu)[gear[acquiring]]
        ctl.blw_mu[acquiring] = np.asarray(s.blw_mu)[gear[acquiring]]
        ctl.eq_clear[acquiring] = clearing[acquiring]
        ctl.ffe_adapt[acquiring] = running[acquiring]
        decided = running & (self.stage != BLIND)
        ctl.dfe_adapt[acquiring] = (decided | (running & self.acq.blind_dfe))[acquiring]
        ctl.blw_run[acquiring] = decided[acquiring]

    def _adc(self, clock):
        """ADC samples of every row in this clock: instants of edge clock - 2 at the codes read there."""
        edge = clock - ADC_EDGES
        adc = np.zeros((self.rows, 2), dtype=np.int64)
        near = np.zeros((self.rows, 2))
        if edge < 0:
            return adc, near
        for end in (MASTER, SLAVE):
            codes = self.code_history[end][edge % 4]
            instants = self.clock_of[end].adc_instants(edge, codes)
            total, own = self.channel.sample(end, edge, instants, self.rng if self.noise else None)
            rows = self._rows(end).ravel()
            gain = pga_gain(self.pga[rows])[:, None]
            adc[rows] = np.clip(np.rint(total.reshape(-1, 2) * gain), -512, 511).astype(np.int64)
            near[rows] = own.reshape(-1, 2)
        return adc, near

    def _reset(self):
        s = self.s
        ctl = Controls(self.rows)
        self.ctl = ctl
        ctl.fine_gain[:] = FINE_ONE
        ctl.fine_gain[self._end_rows(SLAVE)] = s.fine_init
        self.pga = np.full(self.rows, 16, dtype=np.int64)
        self.power = {kind: np.zeros((self.rows, 2)) for kind in ("echo", "far")}
        self.measured = {kind: np.zeros(self.rows) for kind in ("echo", "far")}
        self.measured_code = {kind: np.full(self.rows, 16) for kind in ("echo", "far")}
        self.clip_flag = np.zeros(self.rows, dtype=bool)
        self.gears = [0, 0]
        self.events = []
        self.switch = np.full(self.rows, 1 << 40)
        self.delay = None
        count = 2 * self.clocks
        self.dec_log = np.zeros((self.rows, count), dtype=np.int8)
        self.err_log = np.zeros((self.rows, count), dtype=np.float32)
        self.clips = np.zeros((self.rows, count // 256 + 1), dtype=np.int64)
        self.coef_marks = {}
        self.peaks = {name: np.zeros(self.rows) for name in ("y", "ec_est", "next_est", "residual", "eq_err")}
        self.canc_used = {name: np.zeros((self.rows, taps)) for name, taps in (("ec", 96), ("next", 120))}
        self.cerr_count = np.zeros((self.rows, 4, 2))
        n = self.rows
        self.last_mse = np.full(n, np.inf)
        self.last_zero = np.zeros(n)
        self.stage = np.zeros(n, dtype=np.int64)
        self.stage_start = np.zeros(n, dtype=np.int64)
        self.clear_until = np.zeros(n, dtype=np.int64)
        self.switch_clock = np.full(n, -1, dtype=np.int64)
        self.starts = np.zeros(n, dtype=np.int64)
        self.win_err = np.zeros(n)
        self.win_zero = np.zeros(n)
        self.win_count = np.zeros(n)
        self.cursor_preset = np.full(n, float(self.s.ffe_init))
        self.cursor_preset[self.end_of_row == SLAVE] = np.rint(self.s.ffe_init * self.acq.preset_gain)
        self.cursor_held = np.zeros(n, dtype=bool)
        self.tilt_ref = np.zeros((self.n, PAIRS))
        self.tilt_set = np.zeros((self.n, PAIRS), dtype=bool)
        self.cursor_value = np.zeros(n, dtype=np.float64 if self.exact else np.int64)
        self.step = np.full(self.n, WAIT, dtype=np.int64)
        self.step_start = np.zeros(self.n, dtype=np.int64)
        self.gear_edges = np.cumsum(self.s.gear_timers)
        self.best_a = np.array([self.case_list[index].best_phase("through_0") for index, _, _ in self.instances])
        self.step_log = []
        self.check_log = []
        self.loop = TimingLoop(self.n, self.exact)
        self.search = PhaseSearch(self.n, self.exact)
        self.master_search = PhaseSearch(self.n, self.exact)
        self.code_history = [[np.zeros((self.n, PAIRS), dtype=np.int64) for _ in range(4)] for _ in range(ENDS)]
        self.loop_trace = []
        self.ring = {name: np.zeros((self.rows, 2 * ECHO_RING), dtype=np.float32) for name in ("y", "res", "near")}

    def _loop_controls(self, clock):
        """Loop run, hold, included pairs and gains per instance."""
        t = self.timeline
        a = self.acq
        slave_rows = self._rows(SLAVE)
        include = self.stage[slave_rows] == PASSED
        run = np.zeros(self.n, dtype=bool)
        hold = np.zeros(self.n, dtype=bool)
        gear = np.zeros(self.n, dtype=np.int64)
        if clock < t.s_tx2:
            run = np.isin(self.step, (LOCK, SEARCH_A, PAIR_A, SEARCH, OTHERS, NARROW, FROZEN))
            # Hold the frequency during the pair A search, its training and after W1
            hold = np.isin(self.step, (SEARCH_A, PAIR_A, FROZEN) + ((SEARCH, OTHERS) if a.hold_until_all else ()))
            include[self.step == LOCK, 0] = True
            if a.track_a:
                # Keep the loop on pair A while it trains, so a lock step's frequency error cannot slide its phase
                hold &= self.step != PAIR_A
                include[self.step == PAIR_A, 0] = True
            narrow = np.where(clock - self.step_start < a.narrow // 2, a.loop_gears[2], a.loop_gears[3])
            gear = np.select([np.isin(self.step, (LOCK, PAIR_A)), np.isin(self.step, (SEARCH, OTHERS)),
                              self.step == NARROW],
                             [a.loop_gears[0], a.loop_gears[1], narrow], a.loop_gears[3])
        elif clock < t.s_w2_end:
            run[:] = True
            hold[:] = True
            gear[:] = a.loop_gears[3]
        else:
            ok = self.step == FROZEN
            run = ok
            gear[:] = self.gears[SLAVE]
        return include, run & (self.step != FAILED), hold, np.asarray(a.kp)[gear], np.asarray(a.ki)[gear]

    # Run

    def run(self, until=None, start=0):
        s = self.s
        t = self.timeline
        a = self.acq
        self._reset()
        ctl = self.ctl
        self._apply(0, ctl)
        boundaries = self._boundaries() | {t.m_search, t.m_w2_train, t.s_freeze}
        deskew_clock = min(t.eot.values()) - 4 * FRAME_CLKS
        clear_starts = {MASTER: (0,), SLAVE: (0,)}
        clears = {end: set().union(*(range(first, first + 8) for first in clear_starts[end])) for end in clear_starts}
        marks = {t.m_w3 - 1: "master W3 start", t.m_w4 - 1: "master W3 end", t.s_w2_end - 1: "slave W2 end",
                 t.s_w4 - 1: "slave W3 end"}
        slave_rows = self._rows(SLAVE)
        started = time.time()
        window_err = np.zeros(self.rows)
        stop = until or self.clocks
        self.phase_at = {}
        for clock in range(start, stop):
            self.clock_now = clock
            if clock in boundaries or clock < 9:
                self._apply(clock, ctl)
                for end in (MASTER, SLAVE):
                    rows = self._end_rows(end)
                    ctl.eq_clear[rows] = clock in clears[end]
            self._master_steps(clock)
            if clock < t.s_tx2:
                self._slave_steps(clock)
            self._equalizer_controls(clock, ctl)
            if clock == deskew_clock:
                self._deskew(clock)
            ctl.canc_clear[:] = clock < 8
            ctl.five_level = (2 * clock + np.arange(2))[None, :] >= self.switch[:, None]

            # Sample the ADC on the grid
            index = 2 * clock
            adc, near = self._adc(clock)
            self.clips[:, index // 256] += np.sum((adc <= -512) | (adc >= 511), axis=1)

            # Step the pair slices with the blind error into the FFE of blind rows
            own, others = self.lines(clock)
            dec, soft, err, cerr = self.slice.dfe.outputs()
            blind = self.stage == BLIND
            ffe_err = err
            if blind.any():
                z = err + 128 * dec
                reduced = z - 256 * np.where(z >= 0, 1, -1)
                ffe_err = np.where(blind[:, None], reduced, err)
            ports = self._slice_clock(adc, own, others, ctl, ffe_err)
            self._hold_cursor(ctl)
            self._agc(clock, ports["rx_dc"], adc)
            dec, _, err = self.slice.dfe.out
            residual, _ = self.slice.dfe.last
            if clock >= 2:
                self.dec_log[:, index - 4:index - 2] = dec
                self.err_log[:, index - 4:index - 2] = err
            slot = index % (2 * ECHO_RING)
            self.ring["y"][:, slot:slot + 2] = ports["y"]
            self.ring["res"][:, slot:slot + 2] = residual
            self.ring["near"][:, slot:slot + 2] = near
            self._account(clock, ports["dec_sym"], ports["eq_err"])
            window_err += np.sum(np.asarray(err, dtype=np.float64) ** 2, axis=1)

            # Close the slave loop and place the next slave edge
            include, run, hold, kp, ki = self._loop_controls(clock)
            dec_s = ports["dec_sym"][slave_rows]
            err_s = ports["eq_err"][slave_rows]
            code_a = self.loop.clock(dec_s, err_s, include, kp, ki, run, hold)
            if a.anchor == "imbalance" and a.anchor_gain:
                self.loop.detector = self.loop.detector + self._imbalance(run)
            slave_codes = self.search.clock(ports["ffe_x"][slave_rows])
            # The pair A search steps the steered clock itself
            code_a = (code_a + slave_codes[:, 0]) % CODES
            slave_codes[:, 0] = 0
            master_codes = self.master_search.clock(ports["ffe_x"][self._rows(MASTER)])
            for end, codes in ((MASTER, master_codes), (SLAVE, slave_codes)):
                self.code_history[end][(clock + 1) % 4] = codes
            self.clock_of[SLAVE].steer(code_a)
            edge = self.clock_of[SLAVE].known
            if 2 * (edge - DAC_EDGES) < 2 * self.clocks and edge >= DAC_EDGES:
                self.channel.place(SLAVE, edge, self.clock_of[SLAVE].dac_instants(edge))
            if clock % 256 == 0:
                self.loop_trace.append((clock, self.loop.steps.copy(), self.loop.loop_freq().copy(),
                                        self._phase_error()))
            for name, when in (("W1 end", t.s_tx2 - 1), ("W2 start", t.s_w2_train), ("W2 end", t.s_w2_end - 1)):
                if clock == when:
                    self.phase_at[name] = (self._phase_error(), self.loop.loop_freq().copy(),
                                           self.slice.ffe.coef[self._rows(SLAVE)].copy())

            if clock in marks or (clock % 4096 == 4095 and clock > min(t.data.values())):
                self._record_coefficients()
            if clock in marks:
                self.coef_marks[marks[clock]] = (clock, self.slice.ffe.coef.copy(), ctl.fine_gain.copy(),
                                                 self.pga.copy(), {k: v.copy() for k, v in self.ring.items()})
            if self.progress and (clock + 1) % self.progress == 0:
                snr = 10 * np.log10(2 * 128.0 ** 2 * 2 * self.progress / np.maximum(window_err, 1e-9))
                names = " / ".join(f"{state[0]} g{gear}" for state, gear in zip(self.state, self.gears))
                steps = ",".join(STEP_NAMES[step] for step in self.step[:8])
                print(f"  {'twin' if self.exact else 'fixed'} clock {clock + 1} of {self.clocks}, {names}, "
                      f"slave {steps}, SNR min {snr.min():.1f} median {np.median(snr):.1f} dB, "
                      f"{time.time() - started:.0f} s", flush=True)
                window_err[:] = 0
        return None if until else self.results()

    def _slice_clock(self, adc, own, others, ctl, ffe_err):
        """One clock of the pair slices, with the FFE adapting on ffe_err instead of the port error."""
        piece = self.slice
        dec, soft, err, cerr = piece.dfe.outputs()
        ec_est = piece.ec.clock(own, cerr, ctl.ec_mu, piece.group, piece.dither, ctl.canc_adapt, ctl.canc_clear)
        next_est = piece.next.clock(others, cerr, ctl.next_mu, piece.group, piece.dither, ctl.canc_adapt,
                                    ctl.canc_clear)
        fine = ctl.fine_gain if self.exact else ctl.fine_gain.astype(np.int64)
        ffe_x, rx_dc = piece.afe.clock(adc, ctl.dc_hold, fine, ctl.blw_run, ctl.blw_mu, dec, err, ctl.blw_gain)
        if ctl.eq_clear.any():
            preset = self.cursor_preset if self.exact else self.cursor_preset.astype(np.int64)
            piece.ffe.init = preset
            piece.ffe.post = (-preset / 2 if self.exact else -(preset >> 1)) if self.acq.post else 0
        y = piece.ffe.clock(ffe_x, ffe_err, ctl.ffe_mu, piece.group, ctl.ffe_adapt, ctl.eq_clear)
        piece.dfe.clock(y, ec_est, next_est, ctl.far_silent, ctl.five_level, ctl.err_shift, ctl.dfe_mu, piece.group,
                        ctl.dfe_adapt, ctl.eq_clear)
        piece.dither = lfsr17_step(piece.dither, 4)
        piece.group = (piece.group + 1) % 4
        return dict(rx_dc=rx_dc, ffe_x=ffe_x, y=y, ec_est=ec_est, next_est=next_est, dec_sym=dec, dec_soft=soft,
                    eq_err=err, canc_err=cerr)

    def _hold_cursor(self, ctl):
        """Hold the cursor tap of every pair that has passed its check at its value from that clock."""
        if self.acq.anchor != "hold":
            return
        cursor = self.s.ffe_cursor
        coef = self.slice.ffe.coef
        held = self.stage == PASSED
        newly = held & ~self.cursor_held
        self.cursor_value[newly] = coef[newly, cursor]
        self.cursor_held = held.copy()
        coef[held, cursor] = self.cursor_value[held]

    def _imbalance(self, run):
        """Detector term from the FFE taps either side of the cursor of the included slave pairs.

        A late sampling phase makes the FFE shift weight to the tap after the cursor, so the change of the
        difference since the pair passed its check falls, and a positive gain then steps the code back.
        """
        cursor = self.s.ffe_cursor
        coef = self.slice.ffe.coef[self._rows(SLAVE)].astype(np.float64)
        tilt = (coef[:, :, cursor - 1] - coef[:, :, cursor + 1]) / np.maximum(np.abs(coef[:, :, cursor]), 1)
        include = self.stage[self._rows(SLAVE)] == PASSED
        newly = include & ~self.tilt_set
        self.tilt_ref[newly] = tilt[newly]
        self.tilt_set = include.copy()
        value = self.acq.anchor_gain * np.sum(np.where(include & run[:, None], tilt - self.tilt_ref, 0), axis=1)
        return value if self.exact else np.rint(value).astype(np.int64)

    def _phase_error(self):
        """Slave pair A sampling instant minus the best instant for the master's signal, in grid steps, mod 128."""
        slave = self.clock_of[SLAVE]
        edge = slave.known - 3
        best = self.best_a
        master = self.clock_of[MASTER]
        # Grid of the slave's sample relative to the master's DAC grid
        offset = (slave.edge[:, edge] - master.edge[:, 0]) // GRID_FS
        return ((offset - best + 64) % 128) - 64

    # Figures

    def echo_figure(self, name, clocks=1 << 12):
        clock, coef, fine, pga, ring = self.coef_marks[name]
        end = MASTER if name.startswith("master") else SLAVE
        stop = 2 * (clock + 1)
        samples = np.arange(stop - 2 * clocks, stop)
        slots = samples % (2 * ECHO_RING)
        figures = np.full(self.rows, np.nan)
        for row in np.flatnonzero(self.end_of_row == end):
            ffe = coef[row] / 2048.0
            x = ring["near"][row].astype(np.float64) * pga_gain(pga[row]) * fine[row] / FINE_ONE
            lag = 12
            y_clean = sum(ffe[k] * x[(samples - lag - k) % (2 * ECHO_RING)] for k in range(FFE_TAPS))
            noise = ring["y"][row, slots] / 4 - y_clean
            residual = ring["res"][row, slots] / 16 - noise
            figures[row] = 10 * np.log10(np.mean(y_clean ** 2) / np.mean(residual ** 2))
        return figures

    def timing_results(self):
        """Per instance: W1 steps, frequency error at the end of W1, phase drift over the slave's W2."""
        out = []
        ppm_unit = 1e6 / (1 << 24)
        for i, (index, ppb, start) in enumerate(self.instances):
            entry = dict(ppb=ppb, start_fs=start)
            w1 = self.phase_at.get("W1 end")
            if w1:
                entry["freq_error_ppm_w1"] = float(w1[1][i] * ppm_unit - ppb / 1000.0)
            if "W2 start" in self.phase_at and "W2 end" in self.phase_at:
                entry["w2_drift_grid"] = int(self.phase_at["W2 end"][0][i] - self.phase_at["W2 start"][0][i])
            entry["steps"] = [(c, name) for c, j, name in self.step_log if j == i]
            entry["starts"] = self.starts[self._rows(SLAVE)[i]].tolist() + self.starts[self._rows(MASTER)[i]].tolist()
            entry["final_step"] = STEP_NAMES[self.step[i]]
            entry["slave_codes"] = self.search.codes[i].tolist()
            entry["master_codes"] = self.master_search.codes[i].tolist()
            out.append(entry)
        return out

    def _initial_phase(self, i):
        """Initial sampling phase of slave pair A after the best phase of its through path, in grid steps."""
        index, _, start = self.instances[i]
        best = self.case_list[index].best_phase("through_0")
        offset = (start + GRID_FS // 2) // GRID_FS - (MASTER_START_FS + GRID_FS // 2) // GRID_FS
        return int((offset - best) % CODES)

    def _instance_timing(self, i):
        index, ppb, start = self.instances[i]
        entry = dict(case=self.case_list[index].name, ppm=ppb / 1000, phase=self._initial_phase(i))
        entry["w1_step"] = STEP_NAMES[self.step[i]]
        entry["starts"] = self.starts[self._rows(SLAVE)[i]].tolist()
        w1 = self.phase_at.get("W1 end")
        if w1 is not None:
            entry["freq_error_ppm"] = round(float(w1[1][i] * 1e6 / (1 << 24) - ppb / 1000), 3)
        if "W2 start" in self.phase_at and "W2 end" in self.phase_at:
            drift = (self.phase_at["W2 end"][0][i] - self.phase_at["W2 start"][0][i] + 64) % CODES - 64
            entry["w2_drift_symbols"] = round(float(drift) / CODES, 4)
        entry["late"] = bool(self.channel.late[i])
        return entry

    def w1_results(self):
        """Slave W1 outcome per instance: passed when every pair passed and the loop froze in time."""
        out = []
        for i in range(self.n):
            entry = self._instance_timing(i)
            entry["passed"] = entry["w1_step"] == "frozen" and not entry["late"]
            out.append(entry)
        return out

    def timed_results(self, results):
        """Per instance: link, link-up time, W1 frequency error, W2 drift and slicer SNR per pair and end."""
        t = self.timeline
        out = []
        for i, result in enumerate(results):
            entry = self._instance_timing(i)
            entry["linked"] = bool(result["linked"] and entry["w1_step"] == "frozen" and not entry["late"])
            entry["link_up_symbols"] = int(2 * max(t.data.values()))
            entry["snr_master"] = [round(value, 1) for value in result.get("snr", [np.nan] * 8)[:4]]
            entry["snr_slave"] = [round(value, 1) for value in result.get("snr", [np.nan] * 8)[4:]]
            entry["errors"] = result.get("errors")
            drift = entry.get("w2_drift_symbols", 1.0)
            entry["passed"] = bool(entry["linked"] and entry["link_up_symbols"] <= 1 << 20 and abs(drift) <= 1 / 16)
            out.append(entry)
        return out
