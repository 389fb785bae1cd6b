"""Transmit shaping, training frame and symbol line model."""
import numpy as np

LINE_SYMS = 112
HISTORY = LINE_SYMS + 16
DAC_BITS = 8
SHAPE_TAPS = (72, 24, 0, 0)

FRAME_SYMS = 256
MARKER = (2, -2, 2, -2, -2, 2)
FLAG_READY = 6
FLAG_SHORT = 8
FLAG_EOT = 10
PRBS_START = 12
PRBS_BITS = 20
PRBS_PERIOD = (1 << PRBS_BITS) - 1
PAIR_PHASE_BITS = 1 << 18
# Taps of a[k] = xor of a[k - lag] per role
PRBS_LAGS = {"master": (20, 17), "slave": (20, 19, 16, 14)}


def shape(symbols, taps=SHAPE_TAPS):
    """DAC codes of a symbol sequence through the 4-tap shaping FIR."""
    total = np.zeros(symbols.shape, dtype=np.int64)
    for i, tap in enumerate(taps):
        total[..., i:] += tap * symbols[..., :symbols.shape[-1] - i]
    return np.clip(total >> 1, -(1 << (DAC_BITS - 1)), (1 << (DAC_BITS - 1)) - 1)


PERIODS = {}


def prbs_sequence(role):
    """One period of the binary sequence of a role, seeded with twenty ones."""
    if role in PERIODS:
        return PERIODS[role]
    lags = PRBS_LAGS[role]
    block = min(lags)
    bits = np.ones(PRBS_PERIOD + block, dtype=np.uint8)
    for start in range(PRBS_BITS, PRBS_PERIOD, block):
        value = np.zeros(block, dtype=np.uint8)
        for lag in lags:
            value ^= bits[start - lag:start - lag + block]
        bits[start:start + block] = value
    PERIODS[role] = bits[:PRBS_PERIOD]
    return PERIODS[role]


def training_symbols(role, pairs, clocks, flags=None):
    """Training symbols of a burst of clocks from frame symbol 0: (pairs, 2 * clocks).

    flags: dict of per-frame boolean arrays named ready, short and eot, clear when missing.
    """
    bits = prbs_sequence(role)
    count = 2 * clocks
    index = np.arange(count)
    symbols = np.zeros((pairs, count), dtype=np.int64)
    for pair in range(pairs):
        first = (2 * index + pair * PAIR_PHASE_BITS) % PRBS_PERIOD
        second = (first + 1) % PRBS_PERIOD
        symbols[pair] = 2 * (bits[first].astype(np.int64) - bits[second])

    # Overwrite the marker and the flags of every frame
    position = index % FRAME_SYMS
    frame = index // FRAME_SYMS
    for offset, value in enumerate(MARKER):
        symbols[:, position == offset] = value
    flags = flags or {}
    for name, start in (("ready", FLAG_READY), ("short", FLAG_SHORT), ("eot", FLAG_EOT)):
        setting = np.zeros(frame[-1] + 1 if count else 0, dtype=bool)
        if name in flags:
            given = np.asarray(flags[name], dtype=bool)
            setting[:given.size] = given[:setting.size]
        for offset, sign in ((0, 1), (1, -1)):
            chosen = position == start + offset
            symbols[:, chosen] = np.where(setting[frame[chosen]], 2 * sign, -2 * sign)
    return symbols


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
