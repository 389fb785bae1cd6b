"""Converter control receive path model."""
import numpy as np

from .fixed import sat

ADC_BITS = 10
CERR_BITS = 6
DC_BITS = 23
DC_FRAC = 13
BLW_BITS = 24
BLW_FRAC = 12
FINE_ONE = 1024
CANC_FRAC = 3


class AfeRx:
    """Receive path of alp_afe_ctl: DC removal, subtraction, canceller error, baseline wander, fine gain."""

    def __init__(self, batch, exact=False, mode_100tx=False, canc_frac=CANC_FRAC):
        dtype = np.float64 if exact else np.int64
        self.canc_frac = np.broadcast_to(np.asarray(canc_frac, dtype=np.int64), (batch,))[:, None]
        self.exact = exact
        self.blw_gain_log2 = 10 if mode_100tx else 8
        self.in_reg = np.zeros((batch, 2), dtype=dtype)
        self.r_reg = np.zeros((batch, 2), dtype=dtype)
        self.cerr_reg = np.zeros((batch, 2), dtype=dtype)
        self.b_reg = np.zeros((batch, 2), dtype=dtype)
        self.ffe_x_reg = np.zeros((batch, 2), dtype=dtype)
        self.dc_acc = np.zeros(batch, dtype=dtype)
        self.blw_acc = np.zeros(batch, dtype=dtype)

    def clock(self, adc, ec_est, next_est, eq_err, err_shift, blw_run=False, blw_mu=8, fine_gain=FINE_ONE):
        """Return (canc_err, ffe_x) on the ports in this clock."""
        canc_err, ffe_x = self.cerr_reg, self.ffe_x_reg
        err_shift = np.broadcast_to(np.asarray(err_shift), (self.in_reg.shape[0],))[:, None]
        if self.exact:
            x_dc = self.in_reg - self.dc_acc[:, None] / (1 << DC_FRAC)
            residual = x_dc * np.exp2(self.canc_frac.astype(np.float64)) - ec_est - next_est
            cerr = self.r_reg * np.exp2(-err_shift.astype(np.float64))
            b_new = (self.r_reg * np.exp2(CANC_FRAC - self.canc_frac.astype(np.float64))
                     - self.blw_acc[:, None] / (1 << BLW_FRAC)) / 4
            x_new = self.b_reg * fine_gain / 2048
            self.dc_acc = self.dc_acc + x_dc.sum(axis=1)
            if blw_run:
                self.blw_acc = self.blw_acc + eq_err.sum(axis=1) * 2.0 ** (self.blw_gain_log2 - blw_mu)
        else:
            x_dc = self.in_reg - (self.dc_acc >> DC_FRAC)[:, None]
            residual = (x_dc << self.canc_frac) - ec_est - next_est
            cerr = sat(self.r_reg >> err_shift, CERR_BITS)
            # Return to the 1/8 LSB of the baseline path when the study widens the canceller fraction
            aligned = self.r_reg >> (self.canc_frac - CANC_FRAC)
            b_new = sat((aligned - (self.blw_acc >> BLW_FRAC)[:, None]) >> 2, 12)
            x_new = sat((self.b_reg * fine_gain + 1024) >> 11, ADC_BITS)
            self.dc_acc = sat(self.dc_acc + x_dc.sum(axis=1), DC_BITS)
            if blw_run:
                self.blw_acc = sat(self.blw_acc + ((eq_err.sum(axis=1) << self.blw_gain_log2) >> blw_mu), BLW_BITS)

        # Load the pipeline registers
        self.in_reg = np.asarray(adc, dtype=self.in_reg.dtype)
        self.r_reg = residual
        self.cerr_reg = cerr
        self.b_reg = b_new
        self.ffe_x_reg = x_new
        return canc_err, ffe_x
