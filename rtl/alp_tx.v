// Transmit path

`include "alp_defines.vh"

module alp_tx (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire [`ALP_PAIRS*2*`ALP_SYM_W-1:0]            s_pcs_tx_symbol,
    input  wire                                          s_pcs_tx_valid,
    output wire                                          s_pcs_tx_ready,
    input  wire [1:0]                                    tx_mode,
    input  wire                                          tx_ready_flag,
    input  wire                                          tx_short_flag,
    input  wire [`ALP_PAIRS-1:0]                         seq_silence,
    input  wire                                          cfg_role_master,
    input  wire [1:0]                                    cfg_pattern_sel,
    input  wire [23:0]                                   cfg_fixed_pattern,
    input  wire [`ALP_PAIRS-1:0]                         cfg_silence,
    input  wire [31:0]                                   cfg_shape_taps,
    input  wire [`ALP_BULK_W-1:0]                        cfg_bulk_delay,
    input  wire                                          cfg_diag_ext_en,
    input  wire [1:0]                                    cfg_diag_ext_pair,
    input  wire                                          cfg_mode_100tx,
    output wire [`ALP_PAIRS*2*`ALP_DAC_W-1:0]            dac_code,
    output wire [`ALP_PAIRS*`ALP_LINE_W-1:0]             tx_lines,
    output wire [3:0]                                    illegal_inc
);

    // Interface stub: outputs held at zero until the unit body lands
    assign s_pcs_tx_ready = {($bits(s_pcs_tx_ready)){1'b0}};
    assign dac_code = {($bits(dac_code)){1'b0}};
    assign tx_lines = {($bits(tx_lines)){1'b0}};
    assign illegal_inc = {($bits(illegal_inc)){1'b0}};

endmodule
