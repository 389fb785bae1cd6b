// Canceller core checker

module alp_canc_core_check (
    input logic clk,
    input logic bank_hold,
    input logic bank_write
);

    // Keep the bank closed in 100BASE-TX mode and in reset
    assert property (@(posedge clk) bank_hold |-> !bank_write)
    else $error("canc check: bank written while held");

endmodule

bind alp_canc_core alp_canc_core_check u_canc_core_check (
    .clk       (clk),
    .bank_hold (bank_hold),
    .bank_write(bank_write)
);
