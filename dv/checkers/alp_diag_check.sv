// Diagnostics checker

`include "alp_defines.vh"

module alp_diag_check (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            mse_valid,
    input wire                            clip_over,
    input wire                            scan_start,
    input wire [`ALP_SHADOW_ADDR_W-1:0]   scan_addr,
    input wire                            scan_busy,
    input wire                            scan_done,
    input wire [`ALP_PAIRS-1:0]           energy_det
);

    localparam integer LAST_TAP = `ALP_SHADOW_WORDS - 1;
    localparam integer ED_WINDOW = 256;

    // Count the clocks since energy detect last changed
    integer energy_age = 0;

    always @(posedge clk) begin
        if (!rst_n || energy_det != $past(energy_det)) begin
            energy_age <= 0;
        end else if (energy_age < ED_WINDOW) begin
            energy_age <= energy_age + 1;
        end
    end

    // Window and scan pulses last one clock
    assert property (@(posedge clk) disable iff (!rst_n) mse_valid |=> !mse_valid)
        else $error("alp_diag_check: mse_valid longer than one clock");
    assert property (@(posedge clk) disable iff (!rst_n) scan_done |=> !scan_done)
        else $error("alp_diag_check: scan_done longer than one clock");

    // Clip overflow only at a window end
    assert property (@(posedge clk) disable iff (!rst_n) clip_over |-> mse_valid)
        else $error("alp_diag_check: clip_over outside a window end");

    // Energy detect changes only at window ends, so at most once per window
    assert property (@(posedge clk) disable iff (!rst_n)
                     energy_det != $past(energy_det) && $past(rst_n) |-> energy_age >= ED_WINDOW - 1)
        else $error("alp_diag_check: energy_det changed twice within one window");

    // A scan reads each entry once, in order, and ends with done
    assert property (@(posedge clk) disable iff (!rst_n) scan_done |-> !scan_busy)
        else $error("alp_diag_check: scan_done while busy");
    assert property (@(posedge clk) disable iff (!rst_n) $fell(scan_busy) && $past(rst_n) |-> scan_done)
        else $error("alp_diag_check: scan ended without done");
    assert property (@(posedge clk) disable iff (!rst_n)
                     scan_busy && $past(scan_busy) && scan_addr != $past(scan_addr) |->
                     scan_addr == $past(scan_addr) + 1'b1 && scan_addr <= LAST_TAP)
        else $error("alp_diag_check: scan address out of order");

endmodule

bind alp_diag alp_diag_check u_alp_diag_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .mse_valid (mse_valid),
    .clip_over (clip_over),
    .scan_start(scan_start),
    .scan_addr (scan_addr),
    .scan_busy (scan_busy),
    .scan_done (scan_done),
    .energy_det(energy_det)
);
