// Transmitter checker

`include "alp_defines.vh"

module alp_tx_check (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire                                 s_pcs_tx_valid,
    input wire                                 s_pcs_tx_ready,
    input wire [1:0]                           tx_mode,
    input wire [`ALP_PAIRS*2*`ALP_DAC_W-1:0]   dac_code,
    input wire [3:0]                           illegal_inc,
    input wire [`ALP_PAIRS-1:0]                silent_reg,
    input wire [`ALP_PAIRS*2*`ALP_SYM_W-1:0]   sym_reg,
    input wire                                 train_on,
    input wire [6:0]                           frame_clk_reg
);

    localparam integer NP = `ALP_PAIRS;
    localparam integer SW = `ALP_SYM_W;
    localparam integer DW = `ALP_DAC_W;

    localparam integer HEADER_CLKS = `ALP_FRAME_HDR_SYMS / 2;

    reg reset_seen_reg = 1'b0;
    reg header_sent_reg = 1'b0;

    // Note the first reset, since the symbol register holds no value before it
    always @(posedge clk) begin
        if (!rst_n) begin
            reset_seen_reg <= 1'b1;
        end
    end

    // Note the clocks whose symbols are the marker or a flag
    always @(posedge clk) begin
        header_sent_reg <= rst_n && train_on && (frame_clk_reg < HEADER_CLKS);
    end

    // Ready follows the mode and the reset
    assert property (@(posedge clk) s_pcs_tx_ready == (rst_n && (tx_mode == `ALP_TXM_DATA)))
    else $error("alp_tx_check: s_pcs_tx_ready does not follow rst_n and tx_mode");

    // Count illegal codes only in a transfer
    assert property (@(posedge clk) !(s_pcs_tx_valid && s_pcs_tx_ready) |-> (illegal_inc == 4'd0))
    else $error("alp_tx_check: illegal_inc without a transfer");

    assert property (@(posedge clk) illegal_inc <= 4'd8)
    else $error("alp_tx_check: illegal_inc above 8");

    // Hold the DAC at zero in reset and for silent pairs
    assert property (@(posedge clk) !rst_n |=> (dac_code == {(NP * 2 * DW) {1'b0}}))
    else $error("alp_tx_check: DAC code not zero after a reset edge");

    genvar p;
    generate
        for (p = 0; p < NP; p = p + 1) begin : g_pair
            assert property (@(posedge clk) disable iff (!reset_seen_reg)
                             silent_reg[p] |=> (dac_code[p*2*DW+:2*DW] == {(2*DW){1'b0}}))
            else $error("alp_tx_check: silent pair %0d drives a DAC code", p);

            // Keep every sent symbol in the PAM-5 range
            assert property (@(posedge clk) disable iff (!reset_seen_reg)
                             (sym_reg[p*2*SW+:SW] != 3'b011) && (sym_reg[p*2*SW+:SW] != 3'b100) &&
                             (sym_reg[p*2*SW+:SW] != 3'b101) && (sym_reg[p*2*SW+SW+:SW] != 3'b011) &&
                             (sym_reg[p*2*SW+SW+:SW] != 3'b100) && (sym_reg[p*2*SW+SW+:SW] != 3'b101))
            else $error("alp_tx_check: pair %0d sends an illegal code", p);

            // Send every header clock as a balanced pair of outer levels
            assert property (@(posedge clk) disable iff (!reset_seen_reg)
                             header_sent_reg && !silent_reg[p] |->
                             ((sym_reg[p*2*SW+:2*SW] == 6'b110_010) || (sym_reg[p*2*SW+:2*SW] == 6'b010_110)))
            else $error("alp_tx_check: pair %0d sends an unbalanced header clock", p);
        end
    endgenerate

endmodule

bind alp_tx alp_tx_check u_tx_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_pcs_tx_valid(s_pcs_tx_valid),
    .s_pcs_tx_ready(s_pcs_tx_ready),
    .tx_mode       (tx_mode),
    .dac_code      (dac_code),
    .illegal_inc   (illegal_inc),
    .silent_reg    (silent_reg),
    .sym_reg       (sym_reg),
    .train_on      (train_on),
    .frame_clk_reg (frame_clk_reg)
);
