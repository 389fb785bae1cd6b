"""Converter control receive path model."""
import numpy as np

from .fixed import per_row, sat

ADC_BITS = 10
# DC estimate fraction bits, and fraction bits of the DC-removed sample into the fine gain
DC_FRAC = 17
X_FRAC = 2
FINE_ONE = 1024
FINE_BITS = 12
FINE_FRAC = 10

# Baseline integrator: width, fraction bits below its 1/8 ADC LSB, and the error shift G
BLW_BITS = 24
BLW_FRAC = 12
BLW_UNIT_FRAC = 3
BLW_GAIN = 8
BLW_GAIN_100TX = 10

# Fine-gain scale of a PGA move of j codes below a multiple of eight, 2^(11 - j/8) rounded
STEP_RATIO = (2048, 1878, 1722, 1579, 1448, 1328, 1218, 1117)


class AfeRx:
    """Receive path of alp_afe_ctl: input register, DC removal and baseline wander, fine gain, three clocks to ffe_x.

    The base sample b keeps base_frac fraction bits (x_frac unless given). With exact set, the DC and baseline
    estimates and the fine-gain product are not rounded or saturated.
    """

    def __init__(self, batch, exact=False, dc_frac=DC_FRAC, x_frac=X_FRAC, base_frac=None, out_frac=0):
        dtype = np.float64 if exact else np.int64
        self.exact = exact
        self.dc_frac = dc_frac
        # Fraction bits of the DC-removed sample, so the DC estimate can move the samples by less than one LSB
        self.x_frac = x_frac
        self.base_frac = x_frac if base_frac is None else base_frac
        self.dc_bits = ADC_BITS + x_frac + dc_frac
        self.base_bits = ADC_BITS + self.base_frac + 1
        # Fraction bits of ffe_x below the ADC LSB, 0 in the specified format
        self.out_frac = out_frac
        self.in_reg = np.zeros((batch, 2), dtype=np.int64)
        self.dc_reg = np.zeros((batch, 2), dtype=dtype)
        self.ffe_x_reg = np.zeros((batch, 2), dtype=dtype)
        self.dc_acc = np.zeros(batch, dtype=dtype)
        self.blw_acc = np.zeros(batch, dtype=dtype)

    def clock(self, adc, dc_hold=False, fine_gain=FINE_ONE, blw_run=False, blw_mu=0, dec_sym=None, eq_err=None,
              blw_gain=BLW_GAIN, ffe_negative=False):
        """Return (ffe_x, rx_dc) on the ports in this clock; rx_dc is the DC-removed sample of this clock in ADC LSB.

        dec_sym and eq_err are the DFE's port values in this clock, which the baseline integrator takes while
        blw_run is high. ffe_negative is high in a row whose FFE cursor tap is negative in this clock.
        """
        ffe_x = self.ffe_x_reg
        batch = self.dc_acc.shape[0]
        fine = per_row(fine_gain, batch, np.float64 if self.exact else np.int64)[:, None]
        hold = per_row(dc_hold, batch, bool)
        run = per_row(blw_run, batch, bool)
        if self.exact:
            x_dc = self.in_reg - self.dc_acc[:, None] / (1 << self.dc_frac)
            base = x_dc - self.blw_acc[:, None] / (1 << (BLW_FRAC + BLW_UNIT_FRAC))
            x_new = self.dc_reg * fine / FINE_ONE
            self.dc_acc = np.where(hold, self.dc_acc, self.dc_acc + x_dc[:, 0] + x_dc[:, 1])
            rx_dc = x_dc
        else:
            x_dc = (self.in_reg << self.x_frac) - (self.dc_acc >> self.dc_frac)[:, None]

            # Subtract the baseline in 1/8 LSB, then floor to the base sample's LSB
            eighths = x_dc << (BLW_UNIT_FRAC - self.x_frac)
            base = sat((eighths - (self.blw_acc >> BLW_FRAC)[:, None]) >> (BLW_UNIT_FRAC - self.base_frac),
                       self.base_bits)
            shift = FINE_FRAC + self.base_frac - self.out_frac
            x_new = sat((self.dc_reg * fine + (1 << (shift - 1))) >> shift, ADC_BITS + self.out_frac)
            self.dc_acc = np.where(hold, self.dc_acc, sat(self.dc_acc + x_dc[:, 0] + x_dc[:, 1], self.dc_bits))
            rx_dc = x_dc / (1 << self.x_frac)
        if run.any():
            self.blw_acc = np.where(run, self.blw_update(dec_sym, eq_err, blw_mu, blw_gain, ffe_negative),
                                    self.blw_acc)

        # Load the pipeline registers
        self.in_reg = np.asarray(adc, dtype=np.int64)
        self.dc_reg = base
        self.ffe_x_reg = x_new
        return ffe_x, rx_dc

    def blw_update(self, dec_sym, eq_err, mu, gain, negative=False):
        """Integrator after this clock, from the slicer errors of zero decisions only.

        The error sum is negated in the rows with a negative FFE cursor, so the loop is negative feedback in both
        polarities.
        """
        batch = self.blw_acc.shape[0]
        error = np.where(np.asarray(dec_sym) == 0, np.asarray(eq_err, dtype=np.int64), 0)
        total = error[:, 0] + error[:, 1]
        total = np.where(per_row(negative, batch, bool), -total, total)
        mu = per_row(mu, batch, np.int64)
        gain = per_row(gain, batch, np.int64)
        if self.exact:
            return self.blw_acc + total * 2.0 ** (gain - mu)
        return sat(self.blw_acc + ((total << gain) >> mu), BLW_BITS)


def pga_gain(code):
    return 2.0 ** ((np.asarray(code) - 16) / 8)


def scale_fine(fine, move, exact=False):
    """Fine gain after a PGA move of the given codes, so the FFE input keeps its scale; never above 1.0."""
    if exact:
        return np.minimum(fine * 2.0 ** (-np.asarray(move) / 8), FINE_ONE)
    move = np.asarray(move, dtype=np.int64)
    whole = move >> 3
    part = move - 8 * whole
    scaled = (fine * np.asarray(STEP_RATIO)[part]) >> 11
    raised = np.minimum(scaled << np.maximum(-whole, 0), (1 << FINE_BITS) - 1)
    return np.minimum(np.where(whole < 0, raised, scaled >> np.maximum(whole, 0)), FINE_ONE)


# Level measurement and PGA step of Converter control: log table, summed log table, target offset
LOG_TABLE = (1, 2, 3, 5, 6, 7, 8, 9, 10, 11, 12, 13, 13, 14, 15, 16)
SUM_TABLE = (15, 13, 12, 10, 9, 8, 6, 6, 5, 4, 3, 3, 3, 2, 2, 2, 1, 1, 1, 1, 1, 1, 0)
MEAN_BITS = 17
LOG_BITS = 10
CODE_TOP = 31
TARGET_OFFSET = 194


def level_log(value):
    """L(x) of the AGC in 1/16 octave, for positive integers (0 is taken as 1)."""
    x = np.maximum(np.asarray(value, dtype=np.int64), 1)
    lead = np.zeros(x.shape, dtype=np.int64)
    for bit in range(1, 63):
        lead = np.where(x >> bit != 0, bit, lead)
    mantissa = np.where(lead >= 4, x >> np.maximum(lead - 4, 0), x << np.maximum(4 - lead, 0)) - 16
    return 16 * lead + np.asarray(LOG_TABLE)[mantissa]


def summed_log(first, second):
    """Log of the sum of two powers, each in 1/16 octave; a cleared log (0) leaves the other."""
    first = np.asarray(first, dtype=np.int64)
    second = np.asarray(second, dtype=np.int64)
    index = np.minimum(np.abs(first - second) >> 2, len(SUM_TABLE) - 1)
    total = np.maximum(first, second) + np.asarray(SUM_TABLE)[index]
    return np.where(first == 0, second, np.where(second == 0, first, total))


def load_fine(value, exact=False):
    """Fine gain loaded from a 12-bit register value: 8 bits with 1.0 at 128, shown in the 1024 format."""
    if exact:
        return np.minimum(np.asarray(value, dtype=np.float64), FINE_ONE)
    return np.minimum(np.asarray(value, dtype=np.int64) >> 3, 128) << 3


def step_fine(fine, move):
    """Fine gain after a compensated PGA move, as the scale and octave clocks form it, in the 1024 format."""
    gain = np.asarray(fine, dtype=np.int64) >> 3
    move = np.asarray(move, dtype=np.int64)
    whole = move >> 3
    scaled = (gain * np.asarray(STEP_RATIO)[move - 8 * whole]) >> 10
    for octave in range(1, 32):
        scaled = np.where(whole <= -octave, np.minimum(scaled << 1, 256), scaled)
        scaled = np.where(whole >= octave, scaled >> 1, scaled)
    return ((scaled + 1) >> 1) << 3


class AgcLevel:
    """Mean-magnitude register, level logs and clip limit of every row, and the PGA code rule of a step.

    The twin keeps the mean in double precision and takes the specified log of its integer part.
    """

    def __init__(self, rows, exact=False, base_frac=X_FRAC):
        self.exact = exact
        self.base_frac = base_frac
        self.mean = np.zeros(rows, dtype=np.float64 if exact else np.int64)
        self.first = np.ones(rows, dtype=bool)
        self.log = {kind: np.zeros(rows, dtype=np.int64) for kind in ("echo", "far")}
        self.limit = np.full(rows, CODE_TOP, dtype=np.int64)
        self.last_sum = np.zeros(rows, dtype=np.int64)

    def clear(self, rows):
        for log in self.log.values():
            log[rows] = 0
        self.limit[rows] = CODE_TOP
        self.last_sum[rows] = 0
        self.first[rows] = True

    def measure(self, rows, base_even, mu, clipped, code):
        """One measurement clock of the chosen rows on the even base sample of that clock."""
        m0 = np.where(self.first[rows], 0, self.mean[rows])
        if self.exact:
            magnitude = 32 * np.abs(2 * np.asarray(base_even, dtype=np.float64))
            self.mean[rows] = m0 + (magnitude - m0) / 2.0 ** mu
        else:
            half = np.asarray(base_even, dtype=np.int64) >> (self.base_frac - 1)
            magnitude = 32 * np.where(half < 0, ~half, half)
            self.mean[rows] = m0 + ((magnitude - m0 + (1 << (mu - 1))) >> mu)
        self.first[rows] = False
        self.limit[rows] = np.where(clipped, np.minimum(self.limit[rows], np.maximum(code - 1, 0)), self.limit[rows])

    def capture(self, rows, kind, code):
        """Keep the log of the mean, referred to the line by the PGA code, and start the next measurement."""
        mean = np.floor(self.mean[rows]).astype(np.int64) if self.exact else self.mean[rows]
        self.log[kind][rows] = np.minimum(2 * level_log(mean) + 4 * (CODE_TOP - code), (1 << LOG_BITS) - 1)
        self.first[rows] = True

    def code(self, rows, target):
        """PGA code of a step from both logs, within the clip limit."""
        total = summed_log(self.log["echo"][rows], self.log["far"][rows])
        self.last_sum[rows] = total
        chosen = CODE_TOP + ((level_log(target) + TARGET_OFFSET - total) >> 2)
        return np.clip(chosen, 0, self.limit[rows])
