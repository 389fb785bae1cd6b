"""Back-to-back link with a frequency offset, the timing loops and the acquisition steps."""
import dataclasses
import time

import numpy as np

from .afe import FINE_ONE, AgcLevel, load_fine, pga_gain
from .channel import ADC_EDGES, DAC_EDGES, GRID_FS, EndClock, GridChannel
from .equalizer import FFE_C_BITS, FFE_TAPS
from .link import (ENDS, FRAME_CLKS, MASTER, PAD, PAIRS, ROWS, SLAVE, SILENT, Link, far_level, ratio_codes,
                   scaled_preset)
from .pairslice import Controls
from .timing import CODES, TimingLoop
from .tx import shape

# Acquisition stages of a row
IDLE, DECIDED, PASSED, WALKING, FAILED_PAIR = range(5)
# Slave W1 steps of an end
WAIT, PAIR_A, OTHERS, NARROW, FROZEN, FAILED = range(6)
STEP_NAMES = ("wait", "pair A", "pairs B-D", "narrow", "frozen", "failed")
# Testbench start of each end's clock, in femtoseconds
MASTER_START_FS = 1000000
SLAVE_START_FS = 6300000
CLEAR_CLOCKS = 8
# Ring of the datapath logs kept for the echo figure, in clocks
ECHO_RING = 1 << 13


@dataclasses.dataclass
class Acquisition:
    """Acquisition steps, thresholds and loop gears; times in clocks, powers in slicer units squared."""

    step: int = 6144
    window: int = 1024
    narrow: int = 8192
    margin: int = 2048
    check_mse: float = 0.1
    zero_low: float = 0.375
    zero_high: float = 0.625
    retries_a: int = 2
    retries_other: int = 3
    # Timing gears (indices into the gear words) of the steps: pair A, offset loops, narrow first half, narrow
    loop_gears: tuple = (0, 1, 2, 3)
    # Gear words' kp, ki and ko, gears 0 to 3 (GEARn reset values)
    kp: tuple = (5, 6, 7, 8)
    ki: tuple = (6, 4, 5, 7)
    ko: tuple = (6, 6, 8, 10)
    # Anchor gain shift (a register field)
    ka: int = 8
    passed_gear: int = 2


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
        self.timeline.s_freeze = self.s.t_w1 - self.acq.margin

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
        if not hasattr(self, "_row_table"):
            self._row_table = [np.arange(self.n)[:, None] * ROWS + side * PAIRS + np.arange(PAIRS)[None, :]
                               for side in (MASTER, SLAVE)]
        return self._row_table[end]

    def _start_pairs(self, clock, rows, retry=False):
        """Clear the equalizers of the chosen rows to the preset; the pair starts when the clear ends.

        A retry takes the other base preset from the one of the row's last start, and any other start takes the
        far preset when the row's far-end log is below the level.
        """
        if retry:
            self.far_base[rows] = ~self.far_base[rows]
        else:
            self.far_base[rows] = far_level(self.agc.log["far"][rows], self.s.preset_level)
        base = np.where(self.far_base[rows], self.s.ffe_far, self.s.ffe_init)
        self.cursor_preset[rows] = self._preset(scaled_preset(base, self.ratio_codes[rows], self.exact))
        self.preset_log.append((clock, rows.tolist(), self.far_base[rows].tolist(),
                                self.cursor_preset[rows].tolist()))
        self.stage[rows] = DECIDED
        self.stage_start[rows] = clock
        self.clear_until[rows] = clock + CLEAR_CLOCKS
        self.last_mse[rows] = np.inf
        self.last_zero[rows] = 0
        self.win_err[rows] = 0
        self.win_zero[rows] = 0
        self.win_count[rows] = 0
        self.starts[rows] += 1

    def _retry(self, clock, rows):
        """Walk the codes of the chosen rows a quarter symbol on; the pairs start again when the walk ends."""
        self.stage[rows] = WALKING
        self.stage_start[rows] = clock
        self.retry_pulse[rows] = True

    def _account(self, clock, dec, err):
        """Error power and zero decisions of the running window."""
        active = (self.stage == DECIDED) | (self.stage == PASSED)
        active &= clock >= self.clear_until + 16
        if not active.any():
            return
        e = np.asarray(err, dtype=np.float64) / 128
        self.win_err += np.where(active, np.sum(e * e, axis=1), 0)
        self.win_zero += np.where(active, np.sum(np.asarray(dec) == 0, axis=1), 0)
        self.win_count += np.where(active, 2, 0)
        full = self.win_count >= 2 * self.acq.window
        if full.any():
            mse = self.win_err / np.maximum(self.win_count, 1)
            self.last_mse = np.where(full, mse, self.last_mse)
            self.last_zero = np.where(full, self.win_zero / np.maximum(self.win_count, 1), self.last_zero)
            self.win_err[full] = 0
            self.win_zero[full] = 0
            self.win_count[full] = 0

    def _check(self, rows):
        """Acquisition check of the chosen rows over the last full window."""
        mse = self.last_mse[rows]
        zeros = self.last_zero[rows]
        passed = (mse < self.acq.check_mse) & (zeros >= self.acq.zero_low) & (zeros <= self.acq.zero_high)
        self.check_log.append((self.clock_now, rows.tolist(), mse.tolist(), zeros.tolist(), passed.tolist()))
        return passed

    def _walked(self, clock, rows):
        """Rows whose retry walk has ended."""
        loop = self.master_loop if self.end_of_row[rows[0]] == MASTER else self.loop
        walking = loop.walking.ravel()[(rows // ROWS) * PAIRS + rows % PAIRS]
        return rows[(self.stage[rows] == WALKING) & ~walking & (clock > self.stage_start[rows] + 1)]

    def _slave_steps(self, clock):
        """Advance the slave W1 steps of every instance."""
        t = self.timeline
        a = self.acq
        rows = self._rows(SLAVE)
        if clock == t.s_w1_train:
            for i in np.flatnonzero(self.step == WAIT):
                self._enter(i, PAIR_A, clock)
                self._start_pairs(clock, rows[i, :1])
            return
        if clock >= t.s_freeze:
            for i in np.flatnonzero(np.isin(self.step, (PAIR_A, OTHERS, NARROW))):
                self._enter(i, FROZEN if self.step[i] == NARROW else FAILED, clock)
            return
        busy = np.isin(self.step, (PAIR_A, OTHERS))
        due = (self.stage[rows] == DECIDED) & (clock - self.stage_start[rows] == a.step)
        walked = (self.stage[rows] == WALKING) & (clock > self.stage_start[rows] + 1) & ~self.loop.walking
        for i in np.flatnonzero(busy & (due.any(axis=1) | walked.any(axis=1))):
            r = rows[i]
            for k in np.flatnonzero(walked[i]):
                self._start_pairs(clock, r[k:k + 1], retry=True)
            if self.step[i] == PAIR_A and due[i, 0]:
                if self._check(r[:1])[0]:
                    self.stage[r[0]] = PASSED
                    self._enter(i, OTHERS, clock)
                    self._start_pairs(clock, r[1:])
                else:
                    self._retry_a(i, clock)
            elif self.step[i] == OTHERS:
                chosen = np.flatnonzero(due[i, 1:]) + 1
                if chosen.size:
                    passed = self._check(r[chosen])
                    self.stage[r[chosen[passed]]] = PASSED
                    failed = r[chosen[~passed]]
                    if (self.starts[failed] > a.retries_other).any():
                        self.stage[failed] = FAILED_PAIR
                        self._enter(i, FAILED, clock)
                    elif failed.size:
                        self._retry(clock, failed)
                if self.step[i] == OTHERS and (self.stage[r] == PASSED).all():
                    # Check pair A again before the loop narrows, a failure restarts every pair
                    if self._check(r[:1])[0]:
                        self._enter(i, NARROW, clock)
                    else:
                        self._retry_a(i, clock)

    def _retry_a(self, i, clock):
        """Clear every slave pair of an instance and walk code A a quarter symbol on, or fail the instance."""
        rows = self._rows(SLAVE)[i]
        if self.starts[rows[0]] > self.acq.retries_a:
            self.stage[rows[0]] = FAILED_PAIR
            self._enter(i, FAILED, clock)
            return
        self.stage[rows[1:]] = IDLE
        self._retry(clock, rows[:1])
        self._enter(i, PAIR_A, clock)

    def _enter(self, i, step, clock):
        self.step[i] = step
        self.step_start[i] = clock
        self.step_log.append((clock, i, STEP_NAMES[step]))

    def _master_steps(self, clock):
        """Master W2: start of all four pairs with their offset loops, check and retry of each pair."""
        t = self.timeline
        a = self.acq
        rows = self._rows(MASTER).ravel()
        if clock == t.m_w2_train:
            self.ratio_codes[rows] = ratio_codes(self.agc.last_sum[rows], self.agc.log["far"][rows],
                                                 self.s.fine_init)
            self._start_pairs(clock, rows)
        elif t.m_w2_train < clock < t.m_w3:
            walked = self._walked(clock, rows)
            if walked.size:
                self._start_pairs(clock, walked, retry=True)
            due = rows[(self.stage[rows] == DECIDED) & (clock - self.stage_start[rows] == a.step)]
            if due.size:
                passed = self._check(due)
                self.stage[due[passed]] = PASSED
                failed = due[~passed]
                out = failed[self.starts[failed] > a.retries_other]
                self.stage[out] = FAILED_PAIR
                failed = failed[self.starts[failed] <= a.retries_other]
                if failed.size:
                    self._retry(clock, failed)

    def _preset(self, value):
        """Cursor preset register value, saturated to the coefficient range."""
        limit = (1 << (FFE_C_BITS - 1)) - 1
        return np.clip(np.rint(value), -limit - 1, limit)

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
        ctl.ffe_hold[:] = False
        if not acquiring.any():
            return
        clearing = acquiring & (clock < self.clear_until)
        frozen_slave = slave & (clock >= t.s_freeze) & (clock < t.s_tx2)
        running = acquiring & ~clearing & np.isin(self.stage, (DECIDED, PASSED)) & ~frozen_slave
        gear = np.searchsorted(self.gear_edges, np.maximum(clock - self.stage_start, 0), side="right")
        # A pair that has passed its check adapts in gear 2 or later, so it cannot outrun the loop
        gear = np.where(self.stage == PASSED, np.maximum(gear, self.acq.passed_gear), gear)
        ctl.ffe_mu[acquiring] = np.asarray(s.ffe_mu)[gear[acquiring]]
        ctl.dfe_mu[acquiring] = np.asarray(s.dfe_mu)[gear[acquiring]]
        ctl.blw_mu[acquiring] = np.asarray(s.blw_mu)[gear[acquiring]]
        ctl.eq_clear[acquiring] = clearing[acquiring]
        ctl.ffe_adapt[acquiring] = running[acquiring]
        ctl.dfe_adapt[acquiring] = running[acquiring]
        ctl.blw_run[acquiring] = running[acquiring]
        # Hold the cursor tap at its preset until the pair passes its check
        ctl.ffe_hold[:] = acquiring & (self.stage == DECIDED)
        if ctl.eq_clear.any():
            # Load minus half the cursor preset into the tap after it, or scale another post preset with it
            if 2 * self.s.ffe_post == -self.s.ffe_init:
                post = -self.cursor_preset / 2 if self.exact else -(self.cursor_preset.astype(np.int64) >> 1)
            else:
                post = np.rint(self.cursor_preset * self.s.ffe_post / self.s.ffe_init)
            extra = 2 ** self.slice.ffe.coef_extra
            self.slice.ffe.init = self.cursor_preset if self.exact else self.cursor_preset.astype(np.int64) * extra
            self.slice.ffe.post = post if self.exact else post.astype(np.int64) * extra

    def _adc(self, clock):
        """ADC samples of every row in this clock: instants of edge clock - 2 at the codes read there."""
        edge = clock - ADC_EDGES
        adc = np.zeros((self.rows, 2), dtype=np.int64)
        near = np.zeros((self.rows, 2))
        if edge < 0:
            return adc, near
        for end in (MASTER, SLAVE):
            if end == MASTER and self.w1_only and clock < self.timeline.s_tx2:
                # The master's samples in the slave's W1 serve only its own echo measurement
                continue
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
        n = self.rows
        ctl = Controls(n)
        self.ctl = ctl
        ctl.fine_gain[:] = FINE_ONE
        ctl.fine_gain[self._end_rows(SLAVE)] = load_fine(s.fine_init, self.slice.exact_afe)
        self.pga = np.full(n, 16, dtype=np.int64)
        self.agc = AgcLevel(n, self.slice.exact_afe, self.slice.afe.base_frac)
        self.gears = [0, 0]
        self.events = []
        self.switch = np.full(n, 1 << 40)
        self.delay = None
        count = 2 * self.clocks
        self.dec_log = np.zeros((n, count), dtype=np.int8)
        self.err_log = np.zeros((n, count), dtype=np.float32)
        self.clips = np.zeros((n, count // 256 + 1), dtype=np.int64)
        self.coef_marks = {}
        self.peaks = {name: np.zeros(n) for name in ("y", "ec_est", "next_est", "residual", "eq_err", "blw_acc")}
        self.canc_used = {name: np.zeros((n, taps)) for name, taps in (("ec", 96), ("next", 120))}
        self.cerr_count = np.zeros((n, 4, 2))
        self.last_mse = np.full(n, np.inf)
        self.last_zero = np.zeros(n)
        self.stage = np.zeros(n, dtype=np.int64)
        self.stage_start = np.zeros(n, dtype=np.int64)
        self.clear_until = np.full(n, -(1 << 40), dtype=np.int64)
        self.retry_pulse = np.zeros(n, dtype=bool)
        self.starts = np.zeros(n, dtype=np.int64)
        self.win_err = np.zeros(n)
        self.win_zero = np.zeros(n)
        self.win_count = np.zeros(n)
        self.cursor_preset = np.full(n, float(s.ffe_init))
        self.far_base = np.zeros(n, dtype=bool)
        self.ratio_codes = np.zeros(n, dtype=np.int64)
        self.preset_log = []
        self.step = np.full(self.n, WAIT, dtype=np.int64)
        self.step_start = np.zeros(self.n, dtype=np.int64)
        self.gear_edges = np.cumsum(s.gear_timers)
        self.best_a = np.array([self.case_list[index].best_phase("through_0") for index, _, _ in self.instances])
        self.step_log = []
        self.check_log = []
        self.loop = TimingLoop(self.n, self.exact)
        self.master_loop = TimingLoop(self.n, self.exact)
        self.ka = np.full(self.n, self.acq.ka)
        self.tilt_port = np.zeros((self.rows, ), dtype=np.float64 if self.exact else np.int64)
        self.code_history = [[np.zeros((self.n, PAIRS), dtype=np.int64) for _ in range(4)] for _ in range(ENDS)]
        self.loop_trace = []
        self.ring = {name: np.zeros((self.rows, 2 * ECHO_RING), dtype=np.float32) for name in ("y", "res", "near")}

    def _tilt(self, rows):
        """ffe_tilt of the chosen rows: FFE tap (cursor - 1) minus tap (cursor + 1) in coefficient LSBs, negated
        where the cursor tap is negative."""
        cursor = self.s.ffe_cursor
        coef = self.slice.ffe.coef[rows]
        tilt = coef[..., cursor - 1] - coef[..., cursor + 1]
        return np.where(coef[..., cursor] < 0, -tilt, tilt)

    def _loop_controls(self, clock):
        """Slave common loop run, hold, gear, common mask and offset loops per instance."""
        t = self.timeline
        a = self.acq
        rows = self._rows(SLAVE)
        stage = self.stage[rows]
        started = clock >= self.clear_until[rows]
        mask = stage == PASSED
        offset_run = np.zeros((self.n, PAIRS), dtype=bool)
        run = np.zeros(self.n, dtype=bool)
        hold = np.zeros(self.n, dtype=bool)
        gear = np.full(self.n, a.loop_gears[3])
        if clock < t.s_tx2:
            acquiring = np.isin(self.step, (PAIR_A, OTHERS, NARROW))
            # The loop takes pair A from the clock after its start, and stops while pair A is cleared or walks
            lead_started = (stage[:, 0] == DECIDED) & (clock > self.clear_until[rows[:, 0]])
            lead_live = (stage[:, 0] == PASSED) | lead_started
            run = (acquiring & lead_live) | (self.step == FROZEN)
            hold = self.step == FROZEN
            mask[:, 0] |= acquiring & lead_started
            offset_run[:, 1:] = (acquiring & (clock < t.s_freeze))[:, None] & (stage[:, 1:] == DECIDED) & \
                started[:, 1:]
            narrow = np.where(clock - self.step_start < a.narrow // 2, a.loop_gears[2], a.loop_gears[3])
            gear = np.select([self.step == PAIR_A, self.step == OTHERS, self.step == NARROW],
                             [a.loop_gears[0], a.loop_gears[1], narrow], a.loop_gears[3])
        elif clock < t.s_w2_end:
            run = self.step == FROZEN
            hold[:] = True
        else:
            run = self.step == FROZEN
            gear[:] = self.gears[SLAVE]
        return mask, offset_run, run, hold, gear

    def _master_offsets(self, clock):
        """Master offset loops run while a pair acquires in W2."""
        t = self.timeline
        rows = self._rows(MASTER)
        if not t.m_w2_train <= clock < t.m_w3:
            return np.zeros((self.n, PAIRS), dtype=bool)
        return (self.stage[rows] == DECIDED) & (clock >= self.clear_until[rows])

    def _w1_settled(self, clock):
        """Every instance has failed or has run its narrow gear, so the W1 outcome is known."""
        settled = (self.step == FAILED) | (self.step == FROZEN)
        settled |= (self.step == NARROW) & (clock - self.step_start >= self.acq.narrow)
        return bool(settled.all())

    # Run

    def run(self, until=None, start=0, w1_only=False):
        t = self.timeline
        a = self.acq
        self._reset()
        ctl = self.ctl
        self._apply(0, ctl)
        boundaries = self._boundaries() | {t.m_w2_train, t.s_freeze}
        deskew_clock = min(t.eot.values()) - 4 * FRAME_CLKS
        clears = set(range(CLEAR_CLOCKS))
        marks = {t.m_w3 - 1: "master W3 start", t.m_w4 - 1: "master W3 end", t.s_w2_end - 1: "slave W2 end",
                 t.s_w4 - 1: "slave W3 end"}
        slave_rows = self._rows(SLAVE)
        master_rows = self._rows(MASTER)
        started = time.time()
        window_err = np.zeros(self.rows)
        stop = until or self.clocks
        self.phase_at = {}
        self.w1_only = w1_only
        ko_offset = a.ko[a.loop_gears[1]]
        for clock in range(start, stop):
            self.clock_now = clock
            if clock in boundaries or clock < CLEAR_CLOCKS + 1:
                self._apply(clock, ctl)
                ctl.eq_clear[:] = clock in clears
            self.retry_pulse[:] = False
            self._master_steps(clock)
            if clock < t.s_tx2:
                self._slave_steps(clock)
            self._equalizer_controls(clock, ctl)
            if clock == deskew_clock:
                self._deskew(clock)
            ctl.canc_clear[:] = clock < 8
            ctl.five_level = (2 * clock + np.arange(2))[None, :] >= self.switch[:, None]
            # ffe_tilt is registered in alp_ffe, so it gives the taps of the clock before
            tilt = self.tilt_port.copy()
            self.tilt_port = self._tilt(np.arange(self.rows))
            pair_start = (clock == self.clear_until) & (self.stage == DECIDED)

            # Sample the ADC on the grid
            index = 2 * clock
            adc, near = self._adc(clock)
            self.clips[:, index // 256] += np.sum((adc <= -512) | (adc >= 511), axis=1)

            # Step the pair slices
            own, others = self.lines(clock)
            ports = self.slice.clock(adc, own, others, ctl)
            self._agc(clock, adc)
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

            # Close the timing loops of both ends and place the next slave edge
            mask, offset_run, run, hold, gear = self._loop_controls(clock)
            kp, ki, ko = (np.asarray(words)[gear] for words in (a.kp, a.ki, a.ko))
            ko = np.where(offset_run.any(axis=1), ko_offset, ko)
            slave_codes = self.loop.clock(ports["dec_sym"][slave_rows], ports["eq_err"][slave_rows],
                                          tilt[slave_rows], mask, offset_run, pair_start[slave_rows],
                                          self.retry_pulse[slave_rows], run, hold, True, kp, ki, ko, self.ka,
                                          cursor_hold=ctl.ffe_hold[slave_rows])
            if clock >= t.m_w2_train:
                master_codes = self.master_loop.clock(ports["dec_sym"][master_rows], ports["eq_err"][master_rows],
                                                      tilt[master_rows], False, self._master_offsets(clock),
                                                      pair_start[master_rows], self.retry_pulse[master_rows],
                                                      False, False, False, kp, ki, ko_offset, self.ka)
            else:
                master_codes = self.master_loop.code.copy()
            code_a = slave_codes[:, 0].copy()
            slave_codes[:, 0] = 0
            for end, codes in ((MASTER, master_codes), (SLAVE, slave_codes)):
                self.code_history[end][(clock + 1) % 4] = codes
            self.clock_of[SLAVE].steer(code_a)
            edge = self.clock_of[SLAVE].known
            if 2 * (edge - DAC_EDGES) < 2 * self.clocks and edge >= DAC_EDGES:
                self.channel.place(SLAVE, edge, self.clock_of[SLAVE].dac_instants(edge))
            if clock % 256 == 0:
                self.loop_trace.append((clock, self.loop.steps.copy(), self.loop.loop_freq().copy(),
                                        self._phase_error(), self.loop.code.copy(), self.master_loop.code.copy()))
            for name, when in (("W1 end", t.s_tx2 - 1), ("W2 start", t.s_w2_train), ("W2 end", t.s_w2_end - 1)):
                if clock == when:
                    self.phase_at[name] = (self._phase_error(), self.loop.loop_freq().copy(),
                                           self.slice.ffe.coef[slave_rows].copy())
            if w1_only and clock < t.s_tx2 - 1 and clock % 256 == 255 and self._w1_settled(clock):
                # Stop once every W1 outcome is known, and give the loop's state of this clock as W1's end
                self.phase_at["W1 end"] = (self._phase_error(), self.loop.loop_freq().copy(),
                                           self.slice.ffe.coef[slave_rows].copy())
                self.w1_stop = clock
                break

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
        return None if until or w1_only else self.results()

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
        slave, master = self._rows(SLAVE)[i], self._rows(MASTER)[i]
        entry["starts"] = self.starts[slave].tolist()
        entry["slave_codes"] = self.loop.code[i].tolist()
        entry["slave_log_far"] = self.agc.log["far"][slave].tolist()
        entry["slave_presets"] = self._preset_names(slave)
        entry["master_starts"] = self.starts[master].tolist()
        entry["master_codes"] = self.master_loop.code[i].tolist()
        if self.agc.log["far"][master].any():
            entry["master_log_far"] = self.agc.log["far"][master].tolist()
            entry["master_ratio_codes"] = self.ratio_codes[master].tolist()
            entry["master_presets"] = self._preset_names(master)
        w1 = self.phase_at.get("W1 end")
        if w1 is not None:
            entry["freq_error_ppm"] = round(float(w1[1][i] * 1e6 / (1 << 24) - ppb / 1000), 3)
        if "W2 start" in self.phase_at and "W2 end" in self.phase_at:
            drift = (self.phase_at["W2 end"][0][i] - self.phase_at["W2 start"][0][i] + 64) % CODES - 64
            entry["w2_drift_symbols"] = round(float(drift) / CODES, 4)
        entry["late"] = bool(self.channel.late[i])
        return entry

    def _preset_names(self, rows):
        """Base preset of every start of the chosen rows, N for near and F for far, per row."""
        names = {int(row): "" for row in rows}
        for _, started, far, _ in self.preset_log:
            for row, is_far in zip(started, far):
                if row in names:
                    names[row] += "F" if is_far else "N"
        return [names[int(row)] for row in rows]

    def w1_results(self):
        """Slave W1 outcome per instance: passed when every pair passed and the loop ran its narrow gear."""
        out = []
        for i in range(self.n):
            entry = self._instance_timing(i)
            entry["passed"] = entry["w1_step"] in ("frozen", "narrow") and not entry["late"]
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
