// Sequencer states and steps

`ifndef ALP_SEQ_STATES_VH
`define ALP_SEQ_STATES_VH

// States as the status register shows them
`define ALP_SEQ_IDLE         5'd0
`define ALP_SEQ_QUIET        5'd1
`define ALP_SEQ_LISTEN       5'd2
`define ALP_SEQ_W1           5'd3
`define ALP_SEQ_W2           5'd4
`define ALP_SEQ_W3           5'd5
`define ALP_SEQ_W4           5'd6
`define ALP_SEQ_READY        5'd7
`define ALP_SEQ_LINK         5'd8
`define ALP_SEQ_DIAG         5'd9

// Steps inside a window
`define ALP_SEQ_STEP_WAIT    3'd0
`define ALP_SEQ_STEP_GAP     3'd1
`define ALP_SEQ_STEP_MEAS    3'd2
`define ALP_SEQ_STEP_SETTLE  3'd3
`define ALP_SEQ_STEP_RUN     3'd5
`define ALP_SEQ_STEP_SNAP    3'd6

// Guard of two energy windows plus margin, and the least settle wait, in timer units
`define ALP_SEQ_GUARD        16'd64
`define ALP_SEQ_SETTLE_MIN   16'd2

// First gear of W4 for every class and of the slave's W3 for the receiver, as the
// double-precision twin runs them
`define ALP_SEQ_W4_GEAR      2'd2
`define ALP_SEQ_W3_GEAR      2'd2

// Far-end power is measured in 2^2 steps of W2SUB / 4, each followed by a PGA step
`define ALP_SEQ_FAR_STEPS_LOG2 2

// Least wait before each diagnostic pass trains, in timer units: the 24-clock extension and the
// 56-clock line must hold the history of the pass
`define ALP_SEQ_DIAG_FILL    16'd7

// Clock in which the bank clear of 8 clocks is reported
`define ALP_SEQ_CLEAR_DONE   4'd8

`endif
