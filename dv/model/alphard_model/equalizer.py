"""FFE, DFE, subtraction point and slicer model."""
import numpy as np

from .fixed import lfsr16_step, per_row, sat

GROUPS = 4
FFE_TAPS = 12
FFE_C_BITS = 14
FFE_SHIFT = 9
Y_BITS = 14
FFE_LAT = 3
EQ_BITS = 12
DFE_TAPS = 16
DFE_C_BITS = 16
# DFE coefficient bits below the quarter slicer unit, and the used bits of taps 0-3, 4-7, 8-11 and 12-15
DFE_C_FRAC = 4
DFE_LANE_BITS = (16, 12, 12, 12)
DFE_LAT = 3
CANC_ERR_LAT = 4
LEVEL_SHIFT = 7
SOFT_BITS = 8
U_BITS = 16
CERR_BITS = 6
FAST_WRAP_BITS = 27
FFE_SEED = 0xACE1
DFE_SEED = 0x1D0F
# Decision history kept by the DFE: 16 taps plus the three clocks from the slice to the error
HISTORY = DFE_TAPS + 8


# Reference forms used by the self-checks

def ffe_direct(x, coef):
    """Direct-form 12-tap FIR of a symbol sequence, before the shift."""
    total = np.zeros(x.shape, dtype=np.int64)
    for k in range(coef.size):
        total[k:] += coef[k] * x[:x.size - k]
    return total


def wrap(value, bits):
    half = 1 << (bits - 1)
    return ((value + half) & ((1 << bits) - 1)) - half


def ffe_fast(x, coef):
    """2-parallel fast FIR: subfilters A, B and C over even, odd and summed inputs."""
    even, odd = x[0::2], x[1::2]
    h0, h1 = coef[0::2], coef[1::2]
    summed_coef = h0 + h1
    sub_a = ffe_direct(even, h0)
    sub_b = ffe_direct(odd, h1)
    sub_c = wrap(ffe_direct(even + odd, summed_coef), FAST_WRAP_BITS)
    delayed_b = np.concatenate([[0], sub_b[:-1]])
    out = np.zeros(x.shape, dtype=np.int64)
    out[0::2] = sub_a + delayed_b
    out[1::2] = wrap(wrap(sub_c - sub_a, FAST_WRAP_BITS) - sub_b, FAST_WRAP_BITS)
    return out


def slice_symbol(z, five):
    """Five-level decision, or the training decision -2, 0, +2 with thresholds at +-128."""
    if not np.any(five):
        return 2 * np.minimum(np.maximum((z + 128) >> 8, -1), 1)
    if np.all(five):
        return np.minimum(np.maximum((z + 64) >> LEVEL_SHIFT, -2), 2)
    five_level = np.minimum(np.maximum((z + 64) >> LEVEL_SHIFT, -2), 2)
    three_level = 2 * np.minimum(np.maximum((z + 128) >> 8, -1), 1)
    return np.where(five, five_level, three_level)


def dfe_tap_bits(extra=0):
    """Used bits of every DFE tap, with extra bits below the specified LSB for the format study."""
    return np.repeat(np.asarray(DFE_LANE_BITS, dtype=np.int64), DFE_TAPS // GROUPS) + extra


def dfe_preload(words, taps):
    """Preload words of the given DFE taps, saturated to the used bits of each tap."""
    return sat(np.asarray(words, dtype=np.int64), dfe_tap_bits()[taps])


def dfe_serial(u, coef, history, five=True):
    """Serial DFE over DFE inputs u (quarter slicer units) with fixed taps in coefficient LSBs; history holds d[n-1],
    d[n-2], ..."""
    decisions = list(history)
    slicer = np.zeros(u.size, dtype=np.int64)
    out = np.zeros(u.size, dtype=np.int64)
    for n in range(u.size):
        feedback = int(np.dot(coef, decisions[:DFE_TAPS]))
        slicer[n] = sat(((int(u[n]) << DFE_C_FRAC) - feedback) >> (DFE_C_FRAC + 2), EQ_BITS)
        out[n] = slice_symbol(slicer[n], five)
        decisions.insert(0, int(out[n]))
    return out, slicer


def dfe_unrolled(u, coef, history, five=True):
    """Unrolled DFE: five candidates per symbol, two symbols per clock."""
    decisions = list(history)
    candidates_d = np.arange(-2, 3)
    slicer = np.zeros(u.size, dtype=np.int64)
    out = np.zeros(u.size, dtype=np.int64)
    for n in range(0, u.size, 2):
        # Sum the taps that only see earlier clocks
        past_even = np.dot(coef[1:], decisions[1:DFE_TAPS])
        past_odd = np.dot(coef[1:], decisions[0:DFE_TAPS - 1])

        # Slice five candidates per symbol
        shift = DFE_C_FRAC + 2
        cand_even = sat(((int(u[n]) << DFE_C_FRAC) - past_even - coef[0] * candidates_d) >> shift, EQ_BITS)
        dec_even = slice_symbol(cand_even, five)
        z_even, d_even = cand_even[int(decisions[0]) + 2], dec_even[int(decisions[0]) + 2]
        cand_odd = sat(((int(u[n + 1]) << DFE_C_FRAC) - past_odd - coef[0] * candidates_d) >> shift, EQ_BITS)
        dec_odd = slice_symbol(cand_odd, five)
        z_odd, d_odd = cand_odd[d_even + 2], dec_odd[d_even + 2]
        slicer[n], out[n], slicer[n + 1], out[n + 1] = z_even, d_even, z_odd, d_odd
        decisions = [int(d_odd), int(d_even)] + decisions
    return out, slicer


class Lfsr16:
    def __init__(self, seed):
        self.seed = seed
        self.value = seed

    def advance(self):
        self.value = lfsr16_step(self.value)


def dithered_step(error, mu, lfsr, exact):
    mu = np.asarray(mu, dtype=np.int64)
    if exact:
        return error * np.exp2(-mu.astype(np.float64))
    return (error + (lfsr & ((1 << mu) - 1))) >> mu


class Ffe:
    """alp_ffe per batch row; exact selects the double-precision twin."""

    def __init__(self, batch, cursor=2, init=2048, exact=False, post=0, x_frac=0, coef_extra=0):
        self.batch = batch
        self.exact = exact
        dtype = np.float64 if exact else np.int64

        # Input fraction bits and coefficient bits below 2^-11, both 0 in the specified format
        self.x_frac = x_frac
        self.coef_extra = coef_extra
        self.one = 2048 << coef_extra
        self.shift = FFE_SHIFT + x_frac + coef_extra
        self.coef = np.zeros((batch, FFE_TAPS), dtype=dtype)
        self.cursor = cursor
        self.init = init << coef_extra
        self.post = post << coef_extra
        self.x_hist = np.zeros((batch, FFE_TAPS + 16), dtype=dtype)
        self.odd_sub = np.zeros(batch, dtype=dtype)
        self.pipe = [np.zeros((batch, 2), dtype=dtype) for _ in range(2)]
        self.lfsr = Lfsr16(FFE_SEED)
        self.lanes_of_group = [GROUPS * np.arange(FFE_TAPS // GROUPS) + group for group in range(GROUPS)]
        self.sign_of_group = [2 * (5 + lanes // 2) + 1 for lanes in self.lanes_of_group]

    def output(self):
        return self.pipe[0]

    def cursor_sign(self, cursor=None):
        """Port cursor_sign in this clock, before the clock's update. A cursor past the last tap reads positive."""
        cursor = self.cursor if cursor is None else cursor
        if cursor >= FFE_TAPS:
            return np.zeros(self.batch, dtype=bool)
        return self.coef[:, cursor] < 0

    def clock(self, x, eq_err, mu, group, adapt=True, clear=False, hold=False):
        """x, eq_err: (batch, 2) port values of this clock; hold keeps the cursor tap. Returns y on the port."""
        out = self.pipe[0]

        # Form the outputs from the samples of the previous clock (x_hist[:, 0] is the newest odd sample)
        hist = self.x_hist
        coef = self.coef
        sum_a = np.einsum("bi,bi->b", coef[:, 0::2], hist[:, 1:13:2])
        even_total = sum_a + self.odd_sub
        odd_total = np.einsum("bk,bk->b", coef, hist[:, 0:12])
        self.odd_sub = np.einsum("bi,bi->b", coef[:, 1::2], hist[:, 0:12:2])
        total = np.empty((self.batch, 2), dtype=coef.dtype)
        total[:, 0] = even_total
        total[:, 1] = odd_total
        if self.exact:
            y = total / (1 << FFE_SHIFT)
        else:
            y = sat(total >> self.shift, Y_BITS)
        self.pipe = [self.pipe[1], y]

        # Update one group from the error of this clock and the sign of the even sample of clock T - 6 - k // 2
        lanes = self.lanes_of_group[group]
        error = eq_err[:, group & 1]
        q = dithered_step(error if self.exact else error << self.coef_extra, mu, self.lfsr.value, self.exact)
        sign = np.where(hist[:, self.sign_of_group[group]] < 0, -1, 1)
        state = coef[:, lanes]
        adapted = state - sign * q[:, None]
        if not self.exact:
            adapted = sat(adapted, FFE_C_BITS + self.coef_extra)
        hold = per_row(hold, self.batch, bool)
        if hold.any():
            adapted = np.where(hold[:, None] & (lanes[None, :] == self.cursor), state, adapted)
        adapt = per_row(adapt, self.batch, bool)
        clear = per_row(clear, self.batch, bool)
        if clear.any():
            init = per_row(self.init, self.batch, coef.dtype)[:, None]
            post = per_row(self.post, self.batch, coef.dtype)[:, None]
            cleared = np.where(lanes[None, :] == self.cursor, init, np.where(lanes[None, :] == self.cursor + 1, post, 0))
            adapted = np.where(clear[:, None], cleared, np.where(adapt[:, None], adapted, state))
        elif not adapt.all():
            adapted = np.where(adapt[:, None], adapted, state)
        self.coef[:, lanes] = adapted

        # Shift in this clock's samples and advance the dither
        self.x_hist = np.concatenate([x[:, ::-1].astype(hist.dtype), hist[:, :-2]], axis=1)
        self.lfsr.advance()
        return out


class Dfe:
    """alp_dfe per batch row: subtraction point, DFE and slicer in the serial form; exact selects the twin.

    y and the canceller estimates on the inputs in clock t give dec_sym, dec_soft and eq_err in clock t + 3
    and canc_err in clock t + 4. The symbols of clock t are sliced in clock t + 2 with b_0 and b_1 (and b_2 for
    the odd symbol) of that clock and the other taps of clock t + 1.
    """

    def __init__(self, batch, exact=False, extra=0, cerr_extra=0):
        self.batch = batch
        self.exact = exact
        # Coefficient bits below the quarter slicer unit: the format's, and extra ones for the format study
        self.extra = extra
        self.frac = DFE_C_FRAC + extra

        # Canceller error bits below its LSB, unsaturated unless 0 as specified
        self.cerr_extra = cerr_extra
        self.cerr_bits = CERR_BITS if cerr_extra == 0 else 48
        self.coef_bits = dfe_tap_bits(extra)
        dtype = np.float64 if exact else np.int64
        self.coef = np.zeros((batch, DFE_TAPS), dtype=dtype)
        self.coef_before = self.coef.copy()
        self.decisions = np.zeros((batch, HISTORY), dtype=np.int64)
        self.lfsr = Lfsr16(DFE_SEED)
        zero = np.zeros((batch, 2), dtype=dtype)
        idle = (zero, np.zeros(batch, dtype=bool), np.zeros((batch, 2), dtype=bool))
        self.inputs = [idle, idle]
        self.out = (np.zeros((batch, 2), dtype=np.int64), zero, zero)
        self.sliced = (zero, np.zeros((batch, 2), dtype=np.int64))
        self.cerr_reg = zero
        self.last = None
        self.late_even = np.arange(DFE_TAPS) < 2
        self.late_odd = np.arange(DFE_TAPS) < 3
        self.lanes_of_group = [GROUPS * np.arange(DFE_TAPS // GROUPS) + group for group in range(GROUPS)]
        self.back_of_group = [lanes + (2 if group % 2 == 0 else 1) for group, lanes in enumerate(self.lanes_of_group)]

    def outputs(self):
        """(dec_sym, dec_soft, eq_err, canc_err) on the ports in this clock."""
        dec, soft, err = self.out
        return dec, soft, err, self.cerr_reg

    def _slice(self, u, history, coef, far_silent, five):
        feedback = np.einsum("bk,bk->b", coef, history[:, :DFE_TAPS])
        silent = far_silent.any()
        if silent:
            feedback = np.where(far_silent, 0, feedback)
        if self.exact:
            z_q = u - feedback
        else:
            z_q = ((u << self.frac) - feedback) >> self.frac
        if self.exact:
            z = z_q / 4
            d = slice_symbol(np.floor(z).astype(np.int64), five)
        else:
            z = sat(z_q >> 2, EQ_BITS)
            d = slice_symbol(z, five)
        if silent:
            d = np.where(far_silent, 0, d)
        return z_q, z, d

    def clock(self, y, ec_est, next_est, far_silent, five_level, err_shift, mu, group, adapt=True, clear=False):
        """y, ec_est, next_est: (batch, 2) inputs of this clock; far_silent per row; five_level (batch, 2).

        Returns (dec_sym, dec_soft, eq_err, canc_err) on the ports in this clock.
        """
        ports = self.outputs()
        eq_err = ports[2]
        history = self.decisions
        far_silent = per_row(far_silent, self.batch, bool)
        five = np.asarray(five_level, dtype=bool)
        if five.shape != (self.batch, 2):
            five = np.broadcast_to(five, (self.batch, 2))
        shift = per_row(err_shift, self.batch, np.int64)

        # Quantize the canceller error of the symbols sliced in the previous clock
        z_q, dec = self.sliced
        if self.exact:
            self.cerr_reg = (z_q - 512 * dec) * np.exp2(-shift.astype(np.float64))[:, None]
        else:
            self.cerr_reg = sat(((z_q - 512 * dec) << self.cerr_extra) >> shift[:, None], self.cerr_bits)

        # Subtract the estimates at 1/16 slicer unit and return to quarter units
        residual = y * 4 - ec_est - next_est
        u = residual / 4 if self.exact else sat(residual >> 2, U_BITS)
        self.last = (residual, u)

        # Slice the symbols of two clocks ago, the nearest taps with this clock's coefficients
        u_old, silent_old, five_old = self.inputs[0]
        self.inputs = [self.inputs[1], (u, far_silent, five)]
        coef_even = np.where(self.late_even, self.coef, self.coef_before)
        coef_odd = np.where(self.late_odd, self.coef, self.coef_before)
        zq_even, z_even, d_even = self._slice(u_old[:, 0], history, coef_even, silent_old, five_old[:, 0])
        shifted = np.concatenate([d_even[:, None], history[:, :-1]], axis=1)
        zq_odd, z_odd, d_odd = self._slice(u_old[:, 1], shifted, coef_odd, silent_old, five_old[:, 1])
        self.decisions = np.concatenate([d_odd[:, None], shifted[:, :-1]], axis=1)
        z_q = np.empty((self.batch, 2), dtype=self.coef.dtype)
        z = np.empty_like(z_q)
        dec = np.empty((self.batch, 2), dtype=np.int64)
        z_q[:, 0], z_q[:, 1] = zq_even, zq_odd
        z[:, 0], z[:, 1] = z_even, z_odd
        dec[:, 0], dec[:, 1] = d_even, d_odd
        soft = z / 4 if self.exact else sat(z >> 2, SOFT_BITS)
        self.sliced = (z_q, dec)
        self.out = (dec, soft, z - 128 * dec)

        # Update one group with the error on the port, from the decisions before this clock's slice
        self.coef_before = self.coef.copy()
        lanes = self.lanes_of_group[group]
        error = eq_err[:, group & 1]
        q = dithered_step(error if self.exact else error << self.frac, mu, self.lfsr.value, self.exact)
        state = self.coef[:, lanes]
        adapted = state + history[:, self.back_of_group[group]] * q[:, None]
        if not self.exact:
            adapted = sat(adapted, self.coef_bits[lanes][None, :])
        adapt = per_row(adapt, self.batch, bool)
        clear = per_row(clear, self.batch, bool)
        if clear.any():
            adapted = np.where(clear[:, None], 0, np.where(adapt[:, None], adapted, state))
        elif not adapt.all():
            adapted = np.where(adapt[:, None], adapted, state)
        self.coef[:, lanes] = adapted
        self.lfsr.advance()
        return ports
