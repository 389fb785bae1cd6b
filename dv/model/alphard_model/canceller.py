"""Echo and NEXT canceller model."""
import numpy as np

from .fixed import dither_masks, dither_values, sat, sat_range

GROUPS = 4
EST_BITS = 16
USE_SHIFT = 3
ROUND_BITS = 10


class CancellerUnit:
    """One alp_ec (one canceller of 96 taps) or alp_next (three of 40) per batch row.

    With exact set, the unit is the double-precision twin: the same schedule and
    partial update, without truncation, dither, rounding or saturation.
    """

    def __init__(self, batch, cancellers, taps, state_bits, exact=False, use_shift=USE_SHIFT, head_taps=0,
                 head_shift=0):
        self.batch = batch
        self.cancellers = cancellers
        self.taps = taps
        self.lanes = taps // GROUPS
        bits = np.broadcast_to(np.asarray(state_bits, dtype=np.int64), (batch,))[:, None, None]

        # Head taps hold a coarser state, 2^head_shift base LSBs, so that the main echo fits the same width
        head = np.broadcast_to(np.asarray(head_shift, dtype=np.int64), (batch,))[:, None, None]
        tap_shift = np.where(np.arange(taps)[None, None, :] < head_taps, head, 0)
        self.tap_shift = np.broadcast_to(tap_shift, (batch, 1, taps))
        self.state_low = np.broadcast_to(-(1 << (bits - 1)), (batch, 1, taps))
        self.state_high = np.broadcast_to((1 << (bits - 1)) - 1, (batch, 1, taps))
        self.exact = exact
        self.use_shift = np.broadcast_to(np.asarray(use_shift, dtype=np.int64), (batch,))[:, None, None]
        dtype = np.float64 if exact else np.int64
        self.coef = np.zeros((batch, cancellers, taps), dtype=dtype)
        self.sums = [np.zeros((batch, 2), dtype=dtype) for _ in range(2)]
        self.err_reg = np.zeros((batch, 2), dtype=dtype)
        self.positions = dither_masks(cancellers * self.lanes).reshape(cancellers, self.lanes, 10)

    def used(self):
        if self.exact:
            return self.coef * np.exp2((self.tap_shift - self.use_shift).astype(np.float64))
        return (self.coef << self.tap_shift) >> self.use_shift

    def clock(self, lines, canc_err, mu, group, dither, adapt=True, clear=False):
        """Advance one clock and return the estimate on est in this clock.

        lines: (cancellers, line length) symbols of this clock shared by the batch, or
        (batch, cancellers, line length), position 0 newest.
        canc_err: (batch, 2) value on the canc_err port in this clock.
        mu: step exponent, scalar or (batch,).
        dither: 17-bit dither register of this clock.
        adapt, clear: scalar or per row.
        """
        used = self.used()

        # Form both sums from this clock's line and bank
        if lines.ndim == 2:
            window = np.stack([lines[:, 1:self.taps + 1], lines[:, 0:self.taps]], axis=-1)
            total = used.reshape(self.batch, -1) @ window.reshape(-1, 2).astype(used.dtype)
            lines = lines[None]
        else:
            even = np.einsum("bct,bct->b", used, lines[:, :, 1:self.taps + 1])
            odd = np.einsum("bct,bct->b", used, lines[:, :, 0:self.taps])
            total = np.stack([even, odd], axis=1)
        estimate = self.sums[0]
        self.sums = [self.sums[1], total]
        if not self.exact:
            estimate = sat(estimate, EST_BITS)

        # Read the group of this slot
        taps = GROUPS * np.arange(self.lanes) + group
        state = self.coef[:, :, taps]

        # Scale the registered error and pick the aligned symbol
        error = self.err_reg[:, group & 1]
        self.err_reg = canc_err.astype(self.coef.dtype)
        aligned = lines[:, :, taps + (11 if group % 2 == 0 else 10)]
        shift = self.tap_shift[:, :, taps]
        low = self.state_low[:, :, taps]
        high = self.state_high[:, :, taps]
        if self.exact:
            step = error * np.exp2(np.asarray(mu, dtype=np.float64) - ROUND_BITS)
            adapted = state + step[:, None, None] * aligned * np.exp2(-shift.astype(np.float64))
        else:
            scaled = error << np.asarray(mu, dtype=np.int64)
            offset = dither_values(dither, self.positions)
            rounding = ROUND_BITS + shift
            raw = ((state << rounding) + scaled[:, None, None] * aligned + (offset[None] << shift)) >> rounding
            adapted = sat_range(raw, low, high)

        # Apply the slot priority per row
        adapt = np.broadcast_to(np.asarray(adapt, dtype=bool), (self.batch,))[:, None, None]
        clear = np.broadcast_to(np.asarray(clear, dtype=bool), (self.batch,))[:, None, None]
        written = np.where(clear, 0, np.where(adapt, adapted, state))
        self.coef[:, :, taps] = written
        return estimate
