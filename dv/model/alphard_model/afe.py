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

# Fine-gain scale of a PGA move of j codes below a multiple of eight, 2^(11 - j/8) rounded
STEP_RATIO = (2048, 1878, 1722, 1579, 1448, 1328, 1218, 1117)


class AfeRx:
    """Receive path of alp_afe_ctl: input register, DC removal and fine gain, three clocks to ffe_x.

    With exact set, the DC estimate and the fine-gain product are not rounded or saturated.
    """

    def __init__(self, batch, exact=False, dc_frac=DC_FRAC, x_frac=X_FRAC):
        dtype = np.float64 if exact else np.int64
        self.exact = exact
        self.dc_frac = dc_frac
        # Fraction bits of the DC-removed sample, so the DC estimate can move the samples by less than one LSB
        self.x_frac = x_frac
        self.dc_bits = ADC_BITS + x_frac + dc_frac
        self.in_reg = np.zeros((batch, 2), dtype=np.int64)
        self.dc_reg = np.zeros((batch, 2), dtype=dtype)
        self.ffe_x_reg = np.zeros((batch, 2), dtype=dtype)
        self.dc_acc = np.zeros(batch, dtype=dtype)

    def clock(self, adc, dc_hold=False, fine_gain=FINE_ONE):
        """Return (ffe_x, rx_dc) on the ports in this clock; rx_dc is the DC-removed sample of this clock in ADC LSB."""
        ffe_x = self.ffe_x_reg
        batch = self.dc_acc.shape[0]
        fine = per_row(fine_gain, batch, np.float64 if self.exact else np.int64)[:, None]
        hold = per_row(dc_hold, batch, bool)
        if self.exact:
            x_dc = self.in_reg - self.dc_acc[:, None] / (1 << self.dc_frac)
            x_new = self.dc_reg * fine / FINE_ONE
            self.dc_acc = np.where(hold, self.dc_acc, self.dc_acc + x_dc[:, 0] + x_dc[:, 1])
            rx_dc = x_dc
        else:
            x_dc = (self.in_reg << self.x_frac) - (self.dc_acc >> self.dc_frac)[:, None]
            shift = FINE_FRAC + self.x_frac
            x_new = sat((self.dc_reg * fine + (1 << (shift - 1))) >> shift, ADC_BITS)
            self.dc_acc = np.where(hold, self.dc_acc, sat(self.dc_acc + x_dc[:, 0] + x_dc[:, 1], self.dc_bits))
            rx_dc = x_dc / (1 << self.x_frac)

        # Load the pipeline registers
        self.in_reg = np.asarray(adc, dtype=np.int64)
        self.dc_reg = x_dc
        self.ffe_x_reg = x_new
        return ffe_x, rx_dc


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
