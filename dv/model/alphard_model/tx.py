"""Transmit shaping and symbol line model."""
import numpy as np

LINE_SYMS = 112
HISTORY = LINE_SYMS + 16
DAC_BITS = 8


def shape(symbols, taps):
    """DAC codes of a symbol sequence through the 4-tap shaping FIR."""
    total = np.zeros(symbols.shape, dtype=np.int64)
    for i, tap in enumerate(taps):
        total[..., i:] += tap * symbols[..., :symbols.shape[-1] - i]
    return np.clip(total >> 1, -(1 << (DAC_BITS - 1)), (1 << (DAC_BITS - 1)) - 1)


class SymbolLines:
    """The four lines of one end: position i holds s[n - b - i], n the odd symbol on dac_code."""

    def __init__(self, pairs, bulk_delay=0):
        self.bulk_delay = bulk_delay
        self.history = np.zeros((pairs, HISTORY), dtype=np.int64)
        self.pending = [np.zeros((pairs, 2), dtype=np.int64) for _ in range(2)]

    def clock(self, chosen):
        """chosen: (pairs, 2) symbols registered at the end of this clock. Returns this clock's lines."""
        on_dac = self.pending[0]
        self.history = np.concatenate([on_dac[:, ::-1], self.history[:, :-2]], axis=1)
        self.pending = [self.pending[1], np.asarray(chosen, dtype=np.int64)]
        return self.history[:, self.bulk_delay:self.bulk_delay + LINE_SYMS]
