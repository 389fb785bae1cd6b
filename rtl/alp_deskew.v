// Pair deskew

`include "alp_defines.vh"

module alp_deskew (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire [`ALP_PAIRS*2*`ALP_SYM_W-1:0]            dec_sym,
    input  wire [`ALP_PAIRS*2*`ALP_SOFT_W-1:0]           dec_soft,
    input  wire                                          start,
    input  wire                                          rx_enable,
    input  wire                                          cfg_mode_100tx,
    input  wire [1:0]                                    cfg_rx_pair,
    output wire [`ALP_PAIRS*2*`ALP_SYM_W-1:0]            m_pcs_rx_symbol,
    output wire [`ALP_PAIRS*2*`ALP_SOFT_W-1:0]           m_pcs_rx_soft,
    output wire                                          m_pcs_rx_valid,
    output wire                                          done,
    output wire                                          fail_skew,
    output wire                                          fail_timeout,
    output wire [`ALP_PAIRS*4-1:0]                       offset,
    output wire [`ALP_PAIRS-1:0]                         pattern_ok,
    output wire                                          marker_seen,
    output wire                                          far_flags_valid,
    output wire                                          far_ready,
    output wire                                          far_short
);

    // Interface stub: outputs held at zero until the unit body lands
    assign m_pcs_rx_symbol = {($bits(m_pcs_rx_symbol)){1'b0}};
    assign m_pcs_rx_soft = {($bits(m_pcs_rx_soft)){1'b0}};
    assign m_pcs_rx_valid = {($bits(m_pcs_rx_valid)){1'b0}};
    assign done = {($bits(done)){1'b0}};
    assign fail_skew = {($bits(fail_skew)){1'b0}};
    assign fail_timeout = {($bits(fail_timeout)){1'b0}};
    assign offset = {($bits(offset)){1'b0}};
    assign pattern_ok = {($bits(pattern_ok)){1'b0}};
    assign marker_seen = {($bits(marker_seen)){1'b0}};
    assign far_flags_valid = {($bits(far_flags_valid)){1'b0}};
    assign far_ready = {($bits(far_ready)){1'b0}};
    assign far_short = {($bits(far_short)){1'b0}};

endmodule
