"""Pair slice model: alp_afe_ctl, alp_ffe, alp_ec, alp_next and alp_dfe of every row."""
import numpy as np

from .afe import BLW_GAIN, DC_FRAC, FINE_ONE, X_FRAC, AfeRx
from .canceller import CancellerUnit
from .equalizer import Dfe, Ffe
from .fixed import lfsr17_step

EC_TAPS = 96
NEXT_TAPS = 40
NEXT_PER_PAIR = 3


class Controls:
    """Control inputs of the pair slices, one value per row; five_level has one bit per slot."""

    def __init__(self, rows):
        self.dc_hold = np.zeros(rows, dtype=bool)
        self.fine_gain = np.full(rows, FINE_ONE, dtype=np.float64)
        self.far_silent = np.ones(rows, dtype=bool)
        self.five_level = np.zeros((rows, 2), dtype=bool)
        self.err_shift = np.zeros(rows, dtype=np.int64)
        self.blw_run = np.zeros(rows, dtype=bool)
        self.blw_mu = np.zeros(rows, dtype=np.int64)
        self.blw_gain = np.full(rows, BLW_GAIN, dtype=np.int64)
        for name in ("ec_mu", "next_mu", "ffe_mu", "dfe_mu"):
            setattr(self, name, np.zeros(rows, dtype=np.int64))
        for name in ("canc_adapt", "canc_clear", "ffe_adapt", "dfe_adapt", "eq_clear"):
            setattr(self, name, np.zeros(rows, dtype=bool))


class PairSlice:
    """The receive units of every row, stepped one clock per call."""

    def __init__(self, rows, exact=False, ec_widths=None, next_widths=None,
                 ffe_cursor=2, ffe_init=2048, dc_frac=DC_FRAC, ffe_post=0, dfe_extra=0, x_frac=X_FRAC):
        self.rows = rows
        self.exact = exact
        self.afe = AfeRx(rows, exact, dc_frac, x_frac)
        self.ffe = Ffe(rows, ffe_cursor, ffe_init, exact, ffe_post)
        self.dfe = Dfe(rows, exact, dfe_extra)
        self.ec = CancellerUnit(rows, 1, EC_TAPS, exact, ec_widths)
        self.next = CancellerUnit(rows, NEXT_PER_PAIR, NEXT_TAPS, exact, next_widths)
        self.dither = 1
        self.group = 0

    def clock(self, adc, own_line, other_lines, ctl):
        """adc: (rows, 2); own_line: (rows, 1, 112); other_lines: (rows, 3, 112) in ascending pair order.

        Returns the port values of this clock by name.
        """
        dec, soft, err, cerr = self.dfe.outputs()
        ec_est = self.ec.clock(own_line, cerr, ctl.ec_mu, self.group, self.dither, ctl.canc_adapt, ctl.canc_clear)
        next_est = self.next.clock(other_lines, cerr, ctl.next_mu, self.group, self.dither, ctl.canc_adapt,
                                   ctl.canc_clear)
        fine = ctl.fine_gain if self.exact else ctl.fine_gain.astype(np.int64)
        ffe_x, rx_dc = self.afe.clock(adc, ctl.dc_hold, fine, ctl.blw_run, ctl.blw_mu, dec, err, ctl.blw_gain,
                                      self.ffe.cursor_sign())
        y = self.ffe.clock(ffe_x, err, ctl.ffe_mu, self.group, ctl.ffe_adapt, ctl.eq_clear)
        self.dfe.clock(y, ec_est, next_est, ctl.far_silent, ctl.five_level, ctl.err_shift, ctl.dfe_mu, self.group,
                       ctl.dfe_adapt, ctl.eq_clear)
        self.dither = lfsr17_step(self.dither, 4)
        self.group = (self.group + 1) % 4
        return dict(rx_dc=rx_dc, ffe_x=ffe_x, y=y, ec_est=ec_est, next_est=next_est, dec_sym=dec, dec_soft=soft,
                    eq_err=err, canc_err=cerr)
