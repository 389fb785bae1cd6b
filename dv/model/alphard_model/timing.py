"""Timing recovery model: slave Mueller-Muller loop and phase search of alp_timing."""
import numpy as np

from .fixed import sat

PAIRS = 4
CODES = 128
ONE_CODE = 1 << 16
F_BITS = 24
P_BITS = 17
SEARCH_SETTLE = 32
ENERGY_BITS = 20


def floor_shift(value, shift):
    """value * 2^shift, floored, for integer arrays and shifts of either sign."""
    shift = np.asarray(shift, dtype=np.int64)
    return np.where(shift >= 0, value << np.maximum(shift, 0), value >> np.maximum(-shift, 0))


class TimingLoop:
    """Slave loop of alp_timing for a batch of ends; exact selects the double-precision twin.

    dec and err are (batch, 4, 2) port values of every pair. The twin keeps the structure, the register
    delays and the saturation points, and drops the floors of the shifts.
    """

    def __init__(self, batch, exact=False):
        self.batch = batch
        self.exact = exact
        dtype = np.float64 if exact else np.int64
        self.freq = np.zeros(batch, dtype=dtype)
        self.phase = np.zeros(batch, dtype=dtype)
        self.code = np.zeros(batch, dtype=np.int64)
        self.detector = np.zeros(batch, dtype=dtype)
        self.last_dec = np.zeros((batch, PAIRS), dtype=np.int64)
        self.last_err = np.zeros((batch, PAIRS), dtype=dtype)
        self.kp = np.full(batch, 15, dtype=np.int64)
        self.ki = np.full(batch, 15, dtype=np.int64)
        self.steps = np.zeros(batch, dtype=np.int64)

    def loop_freq(self):
        return self.freq / 256 if self.exact else self.freq >> 8

    def reset(self, rows):
        """Core reset of the chosen rows: codes, F, P and the detector to zero."""
        for name in ("freq", "phase", "code", "detector", "last_dec", "last_err"):
            getattr(self, name)[rows] = 0

    def form_detector(self, dec, err, include):
        """Detector sum of the included pairs from this clock's decisions and errors."""
        dec = np.asarray(dec, dtype=np.int64)
        reduced = np.asarray(err, dtype=np.float64) / 16 if self.exact else np.asarray(err, dtype=np.int64) >> 4
        even = reduced[:, :, 0] * self.last_dec - self.last_err * dec[:, :, 0]
        odd = reduced[:, :, 1] * dec[:, :, 0] - reduced[:, :, 0] * dec[:, :, 1]
        self.last_dec = dec[:, :, 1].copy()
        self.last_err = reduced[:, :, 1].copy()
        return np.sum(np.where(include, even + odd, 0), axis=1)

    def clock(self, dec, err, include, kp, ki, run, hold):
        """Return phase code A on the port in this clock, then take this clock's inputs."""
        code = self.code.copy()
        run = np.asarray(run, dtype=bool)
        hold = np.asarray(hold, dtype=bool)
        detector = self.detector
        if self.exact:
            prop = np.clip(detector * np.exp2(16 - self.kp), -32768, 32767)
            integral = detector * np.exp2(12 - self.ki)
            new_freq = np.clip(self.freq + integral, -(1 << 23), (1 << 23) - 1)
            loop_freq = self.freq / 256
        else:
            prop = sat(floor_shift(detector, 16 - self.kp), 16)
            new_freq = sat(self.freq + floor_shift(detector, 12 - self.ki), F_BITS)
            loop_freq = self.freq >> 8
        moved = self.phase + np.where(hold, 0, prop) + loop_freq
        up = moved >= ONE_CODE
        down = moved <= -ONE_CODE
        moved = moved - up * ONE_CODE + down * ONE_CODE
        self.phase = np.where(run, moved, self.phase)
        self.freq = np.where(run & ~hold, new_freq, self.freq)
        step = np.where(run, up.astype(np.int64) - down.astype(np.int64), 0)
        self.code = (self.code + step) % CODES
        self.steps += step

        # Register the detector and the gains
        self.detector = self.form_detector(dec, err, include)
        self.kp = np.broadcast_to(np.asarray(kp, dtype=np.int64), (self.batch,)).copy()
        self.ki = np.broadcast_to(np.asarray(ki, dtype=np.int64), (self.batch,)).copy()
        return code


class PhaseSearch:
    """One-time energy search over the 128 codes for the chosen pairs of a batch of ends."""

    def __init__(self, batch, exact=False):
        self.batch = batch
        self.exact = exact
        self.active = np.zeros(batch, dtype=bool)
        self.done = np.zeros(batch, dtype=bool)
        self.pairs = np.zeros((batch, PAIRS), dtype=bool)
        self.count = np.zeros(batch, dtype=np.int64)
        self.codes = np.zeros((batch, PAIRS), dtype=np.int64)
        dtype = np.float64 if exact else np.int64
        self.energy = np.zeros((batch, PAIRS), dtype=dtype)
        self.best = np.zeros((batch, PAIRS), dtype=dtype)
        self.best_code = np.zeros((batch, PAIRS), dtype=np.int64)
        self.dwell = 256

    def start(self, rows, pairs, dwell):
        self.active[rows] = True
        self.done[rows] = False
        self.pairs[rows] = pairs
        self.count[rows] = 0
        self.energy[rows] = 0
        self.best[rows] = 0
        self.best_code[rows] = 0
        self.dwell = max(int(dwell), 1)

    def clock(self, ffe_x):
        """Return the codes on the port in this clock for the searched pairs, then take ffe_x (batch, 4, 2)."""
        codes = self.codes.copy()
        if not self.active.any():
            return codes
        per_code = SEARCH_SETTLE + self.dwell + 1
        active = self.active
        code = self.count // per_code
        within = self.count % per_code
        codes = np.where(active[:, None] & self.pairs, code[:, None], codes)
        accumulate = active & (within >= SEARCH_SETTLE) & (within < SEARCH_SETTLE + self.dwell)
        if self.exact:
            magnitude = np.sum(np.abs(ffe_x), axis=2) / 4
            self.energy = np.where(accumulate[:, None], self.energy + magnitude, self.energy)
        else:
            x = np.asarray(ffe_x, dtype=np.int64)
            magnitude = np.sum(np.where(x < 0, -x - 1, x), axis=2) >> 2
            total = np.minimum(self.energy + magnitude, (1 << (ENERGY_BITS - 1)) - 1)
            self.energy = np.where(accumulate[:, None], total, self.energy)
        compare = active & (within == per_code - 1)
        better = compare[:, None] & self.pairs & (self.energy > self.best)
        self.best = np.where(better, self.energy, self.best)
        self.best_code = np.where(better, code[:, None], self.best_code)
        self.energy = np.where(compare[:, None], 0, self.energy)
        finished = compare & (code == CODES - 1)
        self.codes = np.where(finished[:, None] & self.pairs, self.best_code, np.where(active[:, None] & self.pairs,
                                                                                      code[:, None], self.codes))
        self.active &= ~finished
        self.done |= finished
        self.count = np.where(self.active, self.count + 1, self.count)
        return codes
