// Alphard-PHY shared definitions

`ifndef ALP_DEFINES_VH
`define ALP_DEFINES_VH

// Build selection: 0 is build G, 1 is build T (set by the build T file list)
`ifndef ALP_BUILD_T_DEFAULT
`define ALP_BUILD_T_DEFAULT 0
`endif

// Structure
`define ALP_PAIRS            4
`define ALP_LANES_PER_CLK    2
`define ALP_GROUPS           4
`define ALP_GROUP_W          2

// Converter interface
`define ALP_ADC_W            10
`define ALP_DAC_W            8
`define ALP_PGA_W            5
`define ALP_PHASE_W          7
`define ALP_PHASE_CODES      128

// PCS interface
`define ALP_SYM_W            3
`define ALP_SOFT_W           8

// Transmit symbol delay lines: position 0 is the newest symbol (the odd symbol of the newest clock),
// position i is i symbols older, so the even symbol of the newest clock is at position 1
`define ALP_LINE_SYMS        112
`define ALP_LINE_W           (`ALP_LINE_SYMS * `ALP_SYM_W)
`define ALP_BULK_W           4
`define ALP_DIAG_EXT_SYMS    48

// Cancellers
`define ALP_EC_TAPS          96
`define ALP_NEXT_TAPS        40
`define ALP_NEXT_PER_PAIR    3
`define ALP_COEF_W           16
`define ALP_EC_USE_W         10
`define ALP_NEXT_USE_W       8
// Echo taps 0 to 7 keep a state LSB 16 times coarser so that the hybrid echo fits
`define ALP_EC_HEAD_TAPS     8
`define ALP_EC_HEAD_USE_W    14
`define ALP_EC_LANES         (`ALP_EC_TAPS / `ALP_GROUPS)
`define ALP_NEXT_LANES       (`ALP_NEXT_TAPS / `ALP_GROUPS)
// Canceller estimate and coefficients in FFE output units, 1/16 slicer unit
`define ALP_CANC_W           16
`define ALP_CANC_FRAC        4
`define ALP_CERR_W           6
// Clocks from the line contents to the canceller estimate output
`define ALP_CANC_LAT         2
// Clocks from a canceller estimate on the DFE input to its error at the canceller input
`define ALP_CANC_ERR_LAT     4

// Equalizers
`define ALP_FFE_TAPS         12
`define ALP_FFE_X_W          10
`define ALP_FFE_C_W          14
// FFE tilt: tap (cursor - 1) minus tap (cursor + 1)
`define ALP_TILT_W           (`ALP_FFE_C_W + 1)
`define ALP_FFE_LANES        (`ALP_FFE_TAPS / `ALP_GROUPS)
`define ALP_DFE_TAPS         16
`define ALP_DFE_C_W          16
`define ALP_DFE_LANES        (`ALP_DFE_TAPS / `ALP_GROUPS)
// Slicer domain: one PAM-5 level step is 2^ALP_LEVEL_SHIFT units
`define ALP_EQ_W             12
`define ALP_LEVEL_SHIFT      7
`define ALP_EQERR_W          12
// FFE output: echo, NEXT and far end together, in quarter slicer units
`define ALP_FFE_Y_W          14
`define ALP_FFE_Y_FRAC       2
// Pipeline depths of the FFE and of the subtraction, DFE and slicer
`define ALP_FFE_LAT          3
`define ALP_DFE_LAT          3

// Step exponents and gears
`define ALP_MU_W             4
`define ALP_GEARS            4
`define ALP_GEAR_W           2

// PGA: gain of code c is 2^((c - 16) / 8), reset code 16
`define ALP_PGA_RESET        5'd16
`define ALP_PGA_STEPS_PER_OCTAVE 8

// Fine gain: unsigned, 1.0 is 2^ALP_FINE_FRAC
`define ALP_FINE_W           12
`define ALP_FINE_FRAC        10
`define ALP_FREQ_W           16

// Acquisition check thresholds, in (1/16 slicer unit)^2
`define ALP_ACQ_THRESH_W     10

// Diagnostics
`define ALP_MSE_W            16
`define ALP_SNR_W            8

// Coefficient banks and the shadow buffer
// Filter index: 0-3 EC of pair p, 4-15 NEXT (4 + 3*p + k), 16-19 FFE, 20-23 DFE
`define ALP_FILTERS          24
`define ALP_FILT_W           5
`define ALP_FILT_EC          0
`define ALP_FILT_NEXT        4
`define ALP_FILT_FFE         16
`define ALP_FILT_DFE         20
`define ALP_SHADOW_WORDS     96
`define ALP_SHADOW_ADDR_W    7
`define ALP_XFER_LANES       24
`define ALP_XFER_W           (`ALP_XFER_LANES * `ALP_COEF_W)

// Transmit modes from the sequencer
`define ALP_TXM_SILENT       2'd0
`define ALP_TXM_TRAIN        2'd1
`define ALP_TXM_DATA         2'd2

// Training frame on every pair: symbols 0-5 are the marker +2 -2 +2 -2 -2 +2, then the
// ready, short-retrain and end-of-training flags as balanced pairs (+2 -2 set, -2 +2 clear),
// and symbols 12-255 the three-level PRBS pattern
`define ALP_FRAME_SYMS       256
`define ALP_FRAME_CLKS       128
`define ALP_MARKER_SYMS      6
`define ALP_FLAG_READY_POS   6
`define ALP_FLAG_SHORT_POS   8
`define ALP_FLAG_EOT_POS     10
`define ALP_FRAME_HDR_SYMS   12

// Timer unit: sequencer timers count in units of 16 clocks
`define ALP_TIMER_W          16
`define ALP_TIMER_UNIT_LOG2  4

// Restart reasons
`define ALP_RSN_W            4
`define ALP_RSN_NONE         4'd0
`define ALP_RSN_ENERGY       4'd1
`define ALP_RSN_W1_TIMEOUT   4'd2
`define ALP_RSN_W2_TIMEOUT   4'd3
`define ALP_RSN_W3_TIMEOUT   4'd4
`define ALP_RSN_W4_TIMEOUT   4'd5
`define ALP_RSN_READY_TIMEOUT 4'd6
`define ALP_RSN_SKEW         4'd7
`define ALP_RSN_MARKER       4'd8
`define ALP_RSN_MSE          4'd9
`define ALP_RSN_LINK_MARKER  4'd10
`define ALP_RSN_SOFTWARE     4'd11
`define ALP_RSN_MARKER_STUCK 4'd12
`define ALP_RSN_CLIP         4'd13
`define ALP_RSN_ACQ          4'd14

// Interrupt sources
`define ALP_IRQ_W            8
`define ALP_IRQ_LINK_UP      0
`define ALP_IRQ_LINK_DOWN    1
`define ALP_IRQ_RESTART      2
`define ALP_IRQ_COEF_DONE    3
`define ALP_IRQ_COEF_ERROR   4
`define ALP_IRQ_DIAG_DONE    5
`define ALP_IRQ_SATURATION   6
`define ALP_IRQ_CLIP         7

// Saturation classes
`define ALP_SAT_W            6
`define ALP_SAT_EC           0
`define ALP_SAT_NEXT         1
`define ALP_SAT_FFE          2
`define ALP_SAT_DFE          3
`define ALP_SAT_AFE          4
`define ALP_SAT_TIMING       5

`endif
