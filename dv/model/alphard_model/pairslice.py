"""Pair slice model: alp_afe_ctl, alp_ffe, alp_ec, alp_next and alp_dfe of every row."""
import numpy as np

from .afe import ADC_BITS, BLW_GAIN, DC_FRAC, FINE_ONE, X_FRAC, AfeRx
from .canceller import CancellerUnit
from .equalizer import Dfe, Ffe
from .fixed import lfsr17_step, sat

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
        for name in ("canc_adapt", "canc_clear", "ffe_adapt", "dfe_adapt", "eq_clear", "ffe_hold"):
            setattr(self, name, np.zeros(rows, dtype=bool))


class PairSlice:
    """The receive units of every row, stepped one clock per call."""

    def __init__(self, rows, exact=False, ec_widths=None, next_widths=None,
                 ffe_cursor=2, ffe_init=2048, dc_frac=DC_FRAC, ffe_post=0, dfe_extra=0, x_frac=X_FRAC,
                 exact_units=(), ffe_x_frac=0, ffe_c_extra=0, cerr_extra=0):
        self.rows = rows
        self.exact = exact

        # Take single units to double precision inside the fixed-point slice for the format study
        self.exact_afe = exact or "afe" in exact_units
        self.exact_canc = exact or "canceller" in exact_units
        self.ffe_x_frac = 0 if exact else ffe_x_frac
        ffe_c_extra = 0 if exact else ffe_c_extra
        cerr_extra = 0 if exact else cerr_extra
        self.afe = AfeRx(rows, self.exact_afe, dc_frac, x_frac, out_frac=self.ffe_x_frac)
        self.ffe = Ffe(rows, ffe_cursor, ffe_init, exact, ffe_post, self.ffe_x_frac, ffe_c_extra)
        self.dfe = Dfe(rows, exact, dfe_extra, cerr_extra)
        self.ec = CancellerUnit(rows, 1, EC_TAPS, self.exact_canc, ec_widths, err_extra=cerr_extra)
        self.next = CancellerUnit(rows, NEXT_PER_PAIR, NEXT_TAPS, self.exact_canc, next_widths,
                                  err_extra=cerr_extra)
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
        if self.exact_canc and not self.exact:
            ec_est, next_est = np.floor(ec_est).astype(np.int64), np.floor(next_est).astype(np.int64)
        fine = ctl.fine_gain if self.exact_afe else ctl.fine_gain.astype(np.int64)
        ffe_x, rx_dc = self.afe.clock(adc, ctl.dc_hold, fine, ctl.blw_run, ctl.blw_mu, dec, err, ctl.blw_gain,
                                      self.ffe.cursor_sign())
        if self.exact_afe and not self.exact:
            # Round the double-precision AFE output into the FFE input format
            scale = 1 << self.ffe_x_frac
            ffe_x = sat(np.floor(ffe_x * scale + 0.5).astype(np.int64), ADC_BITS + self.ffe_x_frac)
        y = self.ffe.clock(ffe_x, err, ctl.ffe_mu, self.group, ctl.ffe_adapt, ctl.eq_clear, ctl.ffe_hold)
        self.dfe.clock(y, ec_est, next_est, ctl.far_silent, ctl.five_level, ctl.err_shift, ctl.dfe_mu, self.group,
                       ctl.dfe_adapt, ctl.eq_clear)
        self.dither = lfsr17_step(self.dither, 4)
        self.group = (self.group + 1) % 4
        return dict(rx_dc=rx_dc, ffe_x=ffe_x, y=y, ec_est=ec_est, next_est=next_est, dec_sym=dec, dec_soft=soft,
                    eq_err=err, canc_err=cerr)
