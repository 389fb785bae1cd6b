`verilator_config
// The coefficient banks are latch arrays by design; they are the only intended latches
lint_off -rule LATCH -file "*rtl/alp_coef_bank.v"
// The behavioural clock gate holds its enable in a latch; synthesis uses the library gate cell
lint_off -rule LATCH -file "*rtl/alp_clock_gate.v"
// alp_afe_ctl.v: the 100BASE-TX mode input only selects the MLT-3 baseline-wander gain, which exists in build T alone
lint_off -rule UNUSEDSIGNAL -file "*rtl/alp_afe_ctl.v" -match "*'cfg_mode_100tx'*"
// alp_afe_agc.v: the peak measurement of 100BASE-TX mode exists in build T alone, so its mode input and values are unused in build G
lint_off -rule UNUSEDSIGNAL -file "*rtl/alp_afe_agc.v" -match "*peak*"
// alp_seq_acq.v: the zero band without a lower bound exists in build T alone, so its select is unused in build G
lint_off -rule UNUSEDSIGNAL -file "*rtl/alp_seq_acq.v" -match "*'zero_upper'*"
// A canceller core reads only the line positions that its taps and the update alignment reach
lint_off -rule UNUSEDSIGNAL -file "*rtl/alp_canc_core.v" -match "*'line'*"
// The NEXT cancellers have ten lanes and read only the first ten words of the transfer bus
lint_off -rule UNUSEDSIGNAL -file "*rtl/alp_next.v" -match "*'pre_data'*"
// alp_tx.v: cfg_mode_100tx only drives the 100BASE-TX logic of build T and is unused in build G
lint_off -rule UNUSEDSIGNAL -file "*rtl/alp_tx.v" -match "*cfg_mode_100tx*"
// alp_deskew.v: cfg_mode_100tx only drives the 100BASE-TX pass-through of build T and is unused in build G
lint_off -rule UNUSEDSIGNAL -file "*rtl/alp_deskew.v" -match "*cfg_mode_100tx*"
// alp_top.v: energy detect in alp_diag reads ffe_x, after the echo is cancelled, so rx_dc of the pair slices has no reader
lint_off -rule UNUSEDSIGNAL -file "*rtl/alp_top.v" -match "*'rx_dc'*"
// alp_top.v: the timing loops take their phase from the detectors, so ffe_x of the pair slices has no reader at the top
lint_off -rule UNUSEDSIGNAL -file "*rtl/alp_top.v" -match "*'ffe_x'*"
// alp_diag.v: the SNR sum carries four bits below the quarter dB for the rounding, and only the bits above them are read
lint_off -rule UNUSEDSIGNAL -file "*rtl/alp_diag.v" -match "*'snr_sum'*"
