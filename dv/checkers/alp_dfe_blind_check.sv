// Blind error checker

`include "alp_defines.vh"

module alp_dfe_blind_check #(
    parameter integer ERR_W = `ALP_EQERR_W,
    parameter integer SYM_W = `ALP_SYM_W
) (
    input wire               clk,
    input wire               rst_n,
    input wire               blind,
    input wire [2*SYM_W-1:0] dec_sym,
    input wire [2*ERR_W-1:0] eq_err,
    input wire [2*ERR_W-1:0] adapt_err
);

    // Rebuild the slicer input from the error and the decision of each symbol
    function automatic logic [ERR_W-1:0] expected(input logic [ERR_W-1:0] err, input logic [SYM_W-1:0] dec,
                                                  input logic use_blind);
        int z;
        z = int'($signed(err)) + 128 * int'($signed(dec));
        return use_blind ? ERR_W'(z - (z >= 0 ? 256 : -256)) : err;
    endfunction

    assert property (@(posedge clk) disable iff (!rst_n)
        adapt_err == {expected(eq_err[ERR_W+:ERR_W], dec_sym[SYM_W+:SYM_W], blind),
                      expected(eq_err[0+:ERR_W], dec_sym[0+:SYM_W], blind)})
    else $error("dfe blind check: adapt_err 0x%0h, eq_err 0x%0h, blind %0b", adapt_err, eq_err, blind);

endmodule

bind alp_dfe alp_dfe_blind_check u_dfe_blind_check (
    .clk      (clk),
    .rst_n    (rst_n),
    .blind    (blind),
    .dec_sym  (dec_sym),
    .eq_err   (eq_err),
    .adapt_err(adapt_err)
);
