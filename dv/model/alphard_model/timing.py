"""Timing recovery model of alp_timing."""
import numpy as np

from .fixed import sat

PAIRS = 4
CODES = 128
ONE_CODE = 1 << 16
F_BITS = 24
STEP_BITS = 16
OFFSET_BITS = 13
DETECTOR_BITS = 12
RETRY_CODES = 32
# Clocks from a pair's start in which the anchor reference of an offset loop follows the tilt
ANCHOR_DELAY = 1024
# The reference of the steered pair leaks by 2^-(ka + LEAK_EXTRA) of its difference from the tilt per clock of a held
# cursor
LEAK_EXTRA = 2
# Shift of the running average of loop_freq that a hold starts from
AVERAGE_SHIFT = 12
# Steps that an offset loop may take either way from its pair's start
WALK_LIMIT = 112


def floor_shift(value, shift):
    """value * 2^shift, floored, for integer arrays and shifts of either sign."""
    shift = np.asarray(shift, dtype=np.int64)
    return np.where(shift >= 0, value << np.maximum(shift, 0), value >> np.maximum(-shift, 0))


class TimingLoop:
    """alp_timing of a batch of ends: detectors, common loop, offset loops and retry walks.

    exact selects the double-precision twin, which keeps the structure, the register delays and the saturation
    points and drops the floors of the shifts. Arrays with a pair axis are (batch, 4).
    """

    def __init__(self, batch, exact=False):
        self.batch = batch
        self.exact = exact
        dtype = np.float64 if exact else np.int64
        self.freq = np.zeros(batch, dtype=dtype)
        self.average = np.zeros(batch, dtype=dtype)
        self.held = np.zeros(batch, dtype=bool)
        self.phase = np.zeros(batch, dtype=dtype)
        self.offset = np.zeros((batch, PAIRS), dtype=dtype)
        self.code = np.zeros((batch, PAIRS), dtype=np.int64)
        self.start_code = np.zeros((batch, PAIRS), dtype=np.int64)
        self.walk_to = np.zeros((batch, PAIRS), dtype=np.int64)
        self.walking = np.zeros((batch, PAIRS), dtype=bool)
        self.tilt_ref = np.zeros((batch, PAIRS), dtype=dtype)
        self.anchor_on = np.zeros((batch, PAIRS), dtype=bool)
        self.following = np.zeros((batch, PAIRS), dtype=bool)
        self.age = np.zeros((batch, PAIRS), dtype=np.int64)
        self.detector = np.zeros((batch, PAIRS), dtype=dtype)
        self.last_dec = np.zeros((batch, PAIRS), dtype=np.int64)
        self.last_err = np.zeros((batch, PAIRS), dtype=dtype)
        self.kp = np.full(batch, 15, dtype=np.int64)
        self.ki = np.full(batch, 15, dtype=np.int64)
        self.ko = np.full(batch, 15, dtype=np.int64)
        self.ka = np.full(batch, 15, dtype=np.int64)
        self.steps = np.zeros(batch, dtype=np.int64)
        self.bound = np.zeros((batch, PAIRS), dtype=bool)
        self.walk = np.zeros((batch, PAIRS), dtype=np.int64)
        self.leak_count = np.zeros(batch, dtype=np.int64)

    def loop_freq(self):
        return self.freq / 256 if self.exact else self.freq >> 8

    def reset(self, rows, codes=None):
        """Core reset of the chosen ends. With codes, the codes of the clock of the reset, each code takes one step
        on toward 0 and walks there, as a core reset alone does. Without, every code is 0, as a reset of both
        domains leaves it."""
        for name in ("freq", "average", "held", "phase", "offset", "start_code", "walk_to", "walking", "tilt_ref",
                     "anchor_on", "following", "age", "bound", "walk", "leak_count", "detector", "last_dec",
                     "last_err"):
            getattr(self, name)[rows] = 0
        if codes is None:
            self.code[rows] = 0
        else:
            codes = np.asarray(codes, dtype=np.int64)
            self.code[rows] = np.where(codes != 0, (codes + 1) % CODES, 0)[rows]
            self.walking[rows] = self.code[rows] != 0

    def _detectors(self, dec, err, tilt):
        """Mueller-Muller term plus the tilt anchor of every pair, from this clock's ports."""
        dec = np.asarray(dec, dtype=np.int64)
        dec = np.where(np.abs(dec) > 2, 0, dec)
        limit = 1 << (DETECTOR_BITS - 1)
        ka = self.ka[:, None]
        if self.exact:
            reduced = np.asarray(err, dtype=np.float64) / 16
            anchor = (np.asarray(tilt, dtype=np.float64) - self.tilt_ref) * np.exp2(-ka)
        else:
            reduced = np.asarray(err, dtype=np.int64) >> 4
            difference = np.asarray(tilt, dtype=np.int64) - self.tilt_ref
            anchor = np.where(ka > 0, (difference + (1 << np.maximum(ka - 1, 0))) >> ka, difference)
        anchor = np.where(self.anchor_on & ~self.following, anchor, 0)
        # Drop the anchor in a clock whose decisions are both zero
        anchor = np.where((dec[:, :, 0] != 0) | (dec[:, :, 1] != 0), anchor, 0)
        even = reduced[:, :, 0] * self.last_dec - self.last_err * dec[:, :, 0]
        odd = reduced[:, :, 1] * dec[:, :, 0] - reduced[:, :, 0] * dec[:, :, 1]
        self.last_dec = dec[:, :, 1].copy()
        self.last_err = reduced[:, :, 1].copy()
        return np.clip(even + odd + anchor, -limit, limit - 1)

    def _step(self, register, increment):
        """Add to a fractional register, step by one code past plus or minus one code, take the step off."""
        moved = register + increment
        up = moved >= ONE_CODE
        down = moved <= -ONE_CODE
        return moved - up * ONE_CODE + down * ONE_CODE, up.astype(np.int64) - down.astype(np.int64)

    def _scaled(self, detector, shift):
        """sat16(D * 2^(16 - shift)), the increment of a fractional register in 2^-16 code."""
        if self.exact:
            return np.clip(detector * np.exp2(16 - shift), -32768, 32767)
        return sat(floor_shift(detector, 16 - shift), STEP_BITS)

    def _offset_step(self, detector, slave):
        """Offset increment in 2^-16 code: sat13(D * 2^(12 - ko)) for codes B to D, sat16(D * 2^(16 - ko)) for
        code A in master role, which runs in the common loop's register."""
        ko = self.ko[:, None]
        if self.exact:
            wide = np.clip(detector * np.exp2(16 - ko), -65536, 65520)
        else:
            wide = sat(floor_shift(detector, 12 - ko), OFFSET_BITS) << 4
        narrow = self._scaled(detector, ko)
        master_a = np.zeros_like(wide, dtype=bool)
        master_a[:, 0] = ~slave
        return np.where(master_a, narrow, wide)

    def clock(self, dec, err, tilt, common_mask, offset_run, pair_start, pair_retry, run, hold, slave,
              kp, ki, ko, ka, energy_hold=False, loop_clear=False, cursor_hold=False):
        """Return the four codes on the port in this clock, then take this clock's inputs.

        run, hold, slave and loop_clear are per end; common_mask, offset_run, pair_start, pair_retry and
        cursor_hold per pair. In slave role the common loop steers code A, and the other codes are offsets. tilt
        is the registered ffe_tilt port, the taps of the clock before, with the sign of the cursor taken out.
        """
        codes = self.code.copy()
        run = np.asarray(run, dtype=bool)
        # Only loop_hold starts a hold at the average, and energy detect holds the loop as it is
        loop_hold = np.broadcast_to(np.asarray(hold, dtype=bool), (self.batch,))
        hold = loop_hold | np.asarray(energy_hold, dtype=bool)
        slave = np.broadcast_to(np.asarray(slave, dtype=bool), (self.batch,))
        offset_run = np.asarray(offset_run, dtype=bool) & ~self.walking
        detector = self.detector
        steered = np.zeros((self.batch, PAIRS), dtype=bool)
        steered[:, 0] = slave

        # Common loop of code A in slave role, held while code A walks
        included = np.asarray(common_mask, dtype=bool) & ~offset_run
        total = np.sum(np.where(included, detector, 0), axis=1)
        prop = self._scaled(total, self.kp)
        if self.exact:
            new_freq = np.clip(self.freq + total * np.exp2(12 - self.ki), -(1 << 23), (1 << 23) - 1)
        else:
            new_freq = sat(self.freq + floor_shift(total, 12 - self.ki), F_BITS)
        # A held loop turns the phase at its frequency even when it does not run
        common = (run | hold) & slave & ~self.walking[:, 0]
        moved, step_a = self._step(self.phase, np.where(hold, 0, prop) + self.loop_freq())
        self.phase = np.where(common, moved, self.phase)
        adapt = common & run & ~hold
        if self.exact:
            average = self.average + (self.loop_freq() - self.average) / (1 << AVERAGE_SHIFT)
        else:
            average = self.average + (((self.loop_freq() << AVERAGE_SHIFT) - self.average) >> AVERAGE_SHIFT)
        self.average = np.where(adapt, average, self.average)
        self.freq = np.where(adapt, new_freq, self.freq)

        # Start a hold from the running average of loop_freq rather than from its last value
        hold_start = loop_hold & ~self.held & slave
        self.held = loop_hold.copy()
        if self.exact:
            self.freq = np.where(hold_start, self.average * 256, self.freq)
        else:
            self.freq = np.where(hold_start, self.average >> (AVERAGE_SHIFT - 8), self.freq)
        step = np.zeros((self.batch, PAIRS), dtype=np.int64)
        step[:, 0] = np.where(common, step_a, 0)

        # Offset loops of the other codes, each dropping a step past WALK_LIMIT steps from its pair's start
        offset_run &= ~steered
        moved, step_o = self._step(self.offset, self._offset_step(detector, slave))
        self.offset = np.where(offset_run, moved, self.offset)
        dropped = ((step_o > 0) & (self.walk == WALK_LIMIT)) | ((step_o < 0) & (self.walk == -WALK_LIMIT))
        step_o = np.where(dropped, 0, step_o)
        bound = offset_run & dropped
        step = np.where(offset_run, step_o, step)
        self.walk = np.where(offset_run, self.walk + step_o, self.walk)

        # Retry walks, one step per clock to the start code plus a quarter symbol
        walk = self.walking
        step = np.where(walk, 1, step)
        self.code = (self.code + step) % CODES
        self.steps += step[:, 0]
        arrived = walk & (self.code == self.walk_to)
        self.start_code = np.where(arrived, self.walk_to, self.start_code)
        self.walking = walk & ~arrived
        retry = np.asarray(pair_retry, dtype=bool)
        # Clear the common loop in a cleared attempt's quiet and on a retry of pair A in slave role, so a failed
        # start leaves no run-off frequency
        clear = slave & np.broadcast_to(retry, (self.batch, PAIRS))[:, 0]
        clear = clear | np.broadcast_to(np.asarray(loop_clear, dtype=bool), (self.batch,))
        self.freq = np.where(clear, 0, self.freq)
        self.average = np.where(clear, 0, self.average)
        self.phase = np.where(clear, 0, self.phase)
        self.walk_to = np.where(retry, (self.start_code + RETRY_CODES) % CODES, self.walk_to)
        self.walking |= retry

        # Pair starts and the registered detectors and gains
        start = np.asarray(pair_start, dtype=bool)
        self.start_code = np.where(start, self.code, self.start_code)
        self.offset = np.where(start, 0, self.offset)
        self.walk = np.where(start, 0, self.walk)
        tilt = np.asarray(tilt, dtype=self.tilt_ref.dtype)

        # Take the anchor reference at the start, and let an offset loop's reference follow the tilt for
        # ANCHOR_DELAY clocks from the start and in the clock after a step dropped at the bound, with the anchor off
        self.age = np.where(start, 0, np.minimum(self.age + 1, ANCHOR_DELAY))
        self.anchor_on |= start
        self.following = (self.anchor_on & offset_run & (self.age < ANCHOR_DELAY)) | self.bound
        self.bound = bound
        self.tilt_ref = np.where(start | self.following, tilt, self.tilt_ref)
        for name, value in (("kp", kp), ("ki", ki), ("ko", ko), ("ka", ka)):
            setattr(self, name, np.broadcast_to(np.asarray(value, dtype=np.int64), (self.batch,)).copy())
        self.detector = self._detectors(dec, err, tilt)

        # Leak the reference of the steered pair while its cursor is held, after the detectors have used it
        held = np.broadcast_to(np.asarray(cursor_hold, dtype=bool), (self.batch, PAIRS))
        leaking = steered & held & ~start & ~self.following
        ka = self.ka[:, None]
        if self.exact:
            leaked = self.tilt_ref + (tilt - self.tilt_ref) * np.exp2(-(ka + LEAK_EXTRA))
        else:
            # Move by the anchor term before its rounding, floor(2 T / 2^ka), over 2^(LEAK_EXTRA + 1), dithered by a
            # clock count, so the leak is unbiased and ends only where the anchor term is zero
            half = ((tilt - self.tilt_ref) << 1) >> ka
            leaked = self.tilt_ref + ((half + self.leak_count[:, None]) >> (LEAK_EXTRA + 1))
        self.tilt_ref = np.where(leaking, leaked, self.tilt_ref)
        self.leak_count = (self.leak_count + 1) % (1 << (LEAK_EXTRA + 1))
        return codes
