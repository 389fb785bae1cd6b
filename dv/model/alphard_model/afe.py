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

    def __init__(self, batch, exact=False, dc_frac=DC_FRAC, x_frac=X_FRAC, base_frac=None):
        dtype = np.float64 if exact else np.int64
        self.exact = exact
        self.dc_frac = dc_frac
        # Fraction bits of the DC-removed sample, so the DC estimate can move the samples by less than one LSB
        self.x_frac = x_frac
        self.base_frac = x_frac if base_frac is None else base_frac
        self.dc_bits = ADC_BITS + x_frac + dc_frac
        self.base_bits = ADC_BITS + self.base_frac + 1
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
            shift = FINE_FRAC + self.base_frac
            x_new = sat((self.dc_reg * fine + (1 << (shift - 1))) >> shift, ADC_BITS)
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
