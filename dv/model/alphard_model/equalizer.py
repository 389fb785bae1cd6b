"""FFE, DFE and slicer model."""
import numpy as np

from .fixed import lfsr16_step, sat

GROUPS = 4
FFE_TAPS = 12
FFE_C_BITS = 14
FFE_SHIFT = 11
EQ_BITS = 12
DFE_TAPS = 16
DFE_C_BITS = 12
LEVEL_SHIFT = 7
SOFT_BITS = 8
FAST_WRAP_BITS = 27
FFE_SEED = 0xACE1
DFE_SEED = 0x1D0F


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


def slice_symbol(z, levels=2):
    return np.clip((z + 64) >> LEVEL_SHIFT, -levels, levels)


def dfe_serial(y, coef, history, levels=2):
    """Serial DFE over a sequence y with fixed taps; history holds d[n-1], d[n-2], ... on entry."""
    decisions = list(history)
    slicer = np.zeros(y.size, dtype=np.int64)
    out = np.zeros(y.size, dtype=np.int64)
    for n in range(y.size):
        feedback = int(np.dot(coef, decisions[:DFE_TAPS]))
        slicer[n] = sat((4 * int(y[n]) - feedback) >> 2, EQ_BITS)
        out[n] = slice_symbol(slicer[n], levels)
        decisions.insert(0, int(out[n]))
    return out, slicer


def dfe_unrolled(y, coef, history, levels=2):
    """Unrolled DFE: five candidates per symbol, two symbols per clock."""
    decisions = list(history)
    candidates_d = np.arange(-2, 3)
    slicer = np.zeros(y.size, dtype=np.int64)
    out = np.zeros(y.size, dtype=np.int64)
    for n in range(0, y.size, 2):
        # Sum the taps that only see earlier clocks
        past_even = np.dot(coef[1:], decisions[1:DFE_TAPS])
        past_odd = np.dot(coef[1:], decisions[0:DFE_TAPS - 1])

        # Slice five candidates per symbol
        cand_even = sat((4 * int(y[n]) - past_even - coef[0] * candidates_d) >> 2, EQ_BITS)
        dec_even = slice_symbol(cand_even, levels)
        choose_even = int(decisions[0]) + 2
        z_even, d_even = cand_even[choose_even], dec_even[choose_even]
        cand_odd = sat((4 * int(y[n + 1]) - past_odd - coef[0] * candidates_d) >> 2, EQ_BITS)
        dec_odd = slice_symbol(cand_odd, levels)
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


class Ffe:
    """alp_ffe per batch row; exact selects the double-precision twin."""

    def __init__(self, batch, cursor=2, init=2048, exact=False):
        self.batch = batch
        self.exact = exact
        dtype = np.float64 if exact else np.int64
        self.coef = np.zeros((batch, FFE_TAPS), dtype=dtype)
        self.cursor = cursor
        self.init = init
        self.x_hist = np.zeros((batch, FFE_TAPS + 16), dtype=dtype)
        self.odd_sub = np.zeros(batch, dtype=dtype)
        self.pipe = [np.zeros((batch, 2), dtype=dtype) for _ in range(2)]
        self.lfsr = Lfsr16(FFE_SEED)

    def clock(self, x, eq_err, mu, group, adapt=True, clear=False):
        """x, eq_err: (batch, 2) port values of this clock. Returns y on the port in this clock."""
        # Form the outputs from the samples of the previous clock (x_hist[:, 0] is the newest odd sample)
        hist = self.x_hist
        coef = self.coef
        even_taps = coef[:, 0::2]
        odd_taps = coef[:, 1::2]
        sum_a = np.einsum("bi,bi->b", even_taps, hist[:, 1:13:2])
        even_total = sum_a + self.odd_sub
        odd_total = np.einsum("bk,bk->b", coef, hist[:, 0:12])
        self.odd_sub = np.einsum("bi,bi->b", odd_taps, hist[:, 0:12:2])
        if self.exact:
            y = np.stack([even_total, odd_total], axis=1) / (1 << FFE_SHIFT)
        else:
            y = sat(np.stack([even_total, odd_total], axis=1) >> FFE_SHIFT, EQ_BITS)
        out = self.pipe[0]
        self.pipe = [self.pipe[1], y]

        # Update one group from the error of this clock
        lanes = GROUPS * np.arange(FFE_TAPS // GROUPS) + group
        error = eq_err[:, group & 1]
        mu = np.broadcast_to(np.asarray(mu), (self.batch,))
        if self.exact:
            q = error * np.exp2(-mu.astype(np.float64))
        else:
            q = (error + (self.lfsr.value & ((1 << mu) - 1))) >> mu

        # Take the sign of the even sample of clock T - 4 - floor(k / 2)
        samples = hist[:, 2 * (3 + lanes // 2) + 1]
        sign = np.where(samples < 0, -1, 1)
        state = coef[:, lanes]
        adapted = state - sign * q[:, None]
        if not self.exact:
            adapted = sat(adapted, FFE_C_BITS)
        adapt = np.broadcast_to(np.asarray(adapt, dtype=bool), (self.batch,))[:, None]
        clear = np.broadcast_to(np.asarray(clear, dtype=bool), (self.batch,))[:, None]
        cleared = np.where(lanes == self.cursor, self.init, 0)[None, :]
        written = np.where(clear, cleared, np.where(adapt, adapted, coef[:, lanes]))
        self.coef[:, lanes] = written

        # Shift in this clock's samples and advance the dither
        self.x_hist = np.concatenate([x[:, ::-1].astype(hist.dtype), hist[:, :-2]], axis=1)
        self.lfsr.advance()
        return out


class Dfe:
    """alp_dfe per batch row, computed in the serial form; exact selects the twin."""

    def __init__(self, batch, levels=2, exact=False):
        self.batch = batch
        self.levels = levels
        self.exact = exact
        dtype = np.float64 if exact else np.int64
        self.coef = np.zeros((batch, DFE_TAPS), dtype=dtype)
        self.decisions = np.zeros((batch, DFE_TAPS + 2), dtype=np.int64)
        self.lfsr = Lfsr16(DFE_SEED)
        self.out = (np.zeros((batch, 2), dtype=np.int64), np.zeros((batch, 2), dtype=dtype),
                    np.zeros((batch, 2), dtype=dtype))

    def _slice(self, y, history):
        feedback = np.einsum("bk,bk->b", self.coef, history[:, :DFE_TAPS])
        if self.exact:
            z = y - feedback / 4
            d = np.clip(np.floor((z + 64) / 128), -self.levels, self.levels).astype(np.int64)
        else:
            z = sat((4 * y - feedback) >> 2, EQ_BITS)
            d = np.clip((z + 64) >> LEVEL_SHIFT, -self.levels, self.levels)
        return z, d

    def clock(self, y, mu, group, adapt=True, clear=False):
        """y: (batch, 2) on the port in this clock. Returns (dec_sym, dec_soft, eq_err) on the ports."""
        dec_port, soft_port, err_port = self.out
        history = self.decisions

        # Slice both symbols with this clock's coefficients
        z_even, d_even = self._slice(y[:, 0], history)
        shifted = np.concatenate([d_even[:, None], history[:, :-1]], axis=1)
        z_odd, d_odd = self._slice(y[:, 1], shifted)
        self.decisions = np.concatenate([d_odd[:, None], shifted[:, :-1]], axis=1)
        z = np.stack([z_even, z_odd], axis=1)
        dec = np.stack([d_even, d_odd], axis=1)
        soft = z if self.exact else sat(z >> 2, SOFT_BITS)

        # Update one group with the error on the port, from the decisions before this slice
        lanes = GROUPS * np.arange(DFE_TAPS // GROUPS) + group
        error = err_port[:, group & 1]
        mu = np.broadcast_to(np.asarray(mu), (self.batch,))
        if self.exact:
            q = error * np.exp2(-mu.astype(np.float64))
        else:
            q = (error + (self.lfsr.value & ((1 << mu) - 1))) >> mu
        back = lanes + (2 if group % 2 == 0 else 1)
        adapted = self.coef[:, lanes] + history[:, back] * q[:, None]
        if not self.exact:
            adapted = sat(adapted, DFE_C_BITS)
        adapt = np.broadcast_to(np.asarray(adapt, dtype=bool), (self.batch,))[:, None]
        clear = np.broadcast_to(np.asarray(clear, dtype=bool), (self.batch,))[:, None]
        written = np.where(clear, 0, np.where(adapt, adapted, self.coef[:, lanes]))
        self.coef[:, lanes] = written

        self.out = (dec, soft, z - 128 * dec)
        self.lfsr.advance()
        return dec_port, soft_port, err_port
