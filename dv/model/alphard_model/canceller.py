"""Echo and NEXT canceller model."""
import numpy as np

from .fixed import per_row, sat

GROUPS = 4
STATE_BITS = 16
EST_BITS = 16
SEGMENT_TAPS = 8
# One unit of error times symbol moves a used value by 2^(mu - STEP_SHIFT)
STEP_SHIFT = 14
# Used widths per segment of 8 taps, taps 0 to 7 first
EC_WIDTHS = (13, 10, 10, 7, 6, 6, 6, 5, 5, 5, 5, 5)
NEXT_WIDTHS = (7, 6, 6, 5, 5)
# State bits below the used LSB that the filter also reads; the estimate sum drops them with rounding
EC_FINE = 1
NEXT_FINE = 0
# Line positions between the estimate's line and the line of the lane that uses its error
ALIGN_EVEN = 15
ALIGN_ODD = 14


def tap_widths(segment_widths, taps):
    return np.repeat(np.asarray(segment_widths, dtype=np.int64), SEGMENT_TAPS)[:taps]


class CancellerUnit:
    """One alp_ec (one canceller of 96 taps) or alp_next (three of 40) per batch row.

    Tap k keeps a 16-bit state whose top widths[k] bits are the used value, in 1/16 slicer unit. The filter
    reads fine more bits of the state and rounds its sums back to 1/16 slicer unit. With exact
    set, the unit is the double-precision twin: the same schedule and partial update, without rounding or
    saturation, and its coefficients are kept as used values.
    """

    def __init__(self, batch, cancellers, taps, exact=False, widths=None, fine=None):
        self.batch = batch
        self.cancellers = cancellers
        self.taps = taps
        self.lanes = taps // GROUPS
        self.exact = exact
        if widths is None:
            widths = tap_widths(EC_WIDTHS if taps > 40 else NEXT_WIDTHS, taps)
        self.widths = np.asarray(widths, dtype=np.int64)
        if fine is None:
            fine = EC_FINE if taps > 40 else NEXT_FINE
        self.fine = fine
        self.below = STATE_BITS - self.widths
        self.fraction = self.widths - 2
        dtype = np.float64 if exact else np.int64
        self.coef = np.zeros((batch, cancellers, taps), dtype=dtype)
        self.sums = [np.zeros((batch, 2), dtype=dtype) for _ in range(2)]
        self.err_reg = np.zeros((batch, 2), dtype=dtype)
        self.taps_of_group = [GROUPS * np.arange(self.lanes) + group for group in range(GROUPS)]
        self.aligned_of_group = [taps + (ALIGN_EVEN if group % 2 == 0 else ALIGN_ODD)
                                 for group, taps in enumerate(self.taps_of_group)]
        self.total = np.zeros((batch, 2), dtype=dtype)

    def used(self):
        if self.exact:
            return self.coef
        return self.coef >> self.below

    def read(self):
        if self.exact:
            return self.coef
        return self.coef >> (self.below - self.fine)

    def output(self):
        return self.sums[0] if self.exact else sat(self.sums[0], EST_BITS)

    def clock(self, lines, canc_err, mu, group, dither, adapt=True, clear=False):
        """Advance one clock and return the estimate on est in this clock.

        lines: (batch, cancellers, 112) line symbols of this clock, position 0 newest.
        canc_err: (batch, 2) value on the canc_err port in this clock.
        mu: step exponent per row; dither: 17-bit dither register of this clock.
        """
        estimate = self.output()
        read = self.read()

        # Form both sums from this clock's line and bank, rounding off the fine bits
        total = np.empty_like(self.total)
        total[:, 0] = np.einsum("bct,bct->b", read, lines[:, :, 1:self.taps + 1])
        total[:, 1] = np.einsum("bct,bct->b", read, lines[:, :, 0:self.taps])
        if self.fine and not self.exact:
            total = (total + (1 << (self.fine - 1))) >> self.fine
        self.sums = [self.sums[1], total]

        # Read the group of this slot with its error and aligned symbol
        taps = self.taps_of_group[group]
        state = self.coef[:, :, taps]
        error = self.err_reg[:, group & 1]
        self.err_reg = np.asarray(canc_err, dtype=self.coef.dtype)
        aligned = lines[:, :, self.aligned_of_group[group]]
        mu = per_row(mu, self.batch, np.int64)
        if self.exact:
            adapted = state + (error * np.exp2(mu - STEP_SHIFT))[:, None, None] * aligned
        else:
            # Round the magnitude against the shared dither, then apply the symbol's sign
            fraction = self.fraction[taps]
            magnitude = (error << mu)[:, None, None] * np.abs(aligned)
            whole = magnitude >> fraction
            carry = (magnitude & ((1 << fraction) - 1)) > (dither & ((1 << fraction) - 1))
            adapted = sat(state + np.sign(aligned) * (whole + carry), STATE_BITS)

        # Apply the slot priority per row
        adapt = per_row(adapt, self.batch, bool)
        clear = per_row(clear, self.batch, bool)
        if clear.any():
            adapted = np.where(clear[:, None, None], 0, np.where(adapt[:, None, None], adapted, state))
        elif not adapt.all():
            adapted = np.where(adapt[:, None, None], adapted, state)
        self.coef[:, :, taps] = adapted
        return estimate
