// Held cursor checker

`include "alp_defines.vh"

module alp_ffe_hold_check #(
    parameter integer TAPS = `ALP_FFE_TAPS,
    parameter integer C_W  = `ALP_FFE_C_W
) (
    input wire                clk,
    input wire                rst_n,
    input wire                hold_cursor,
    input wire                clear,
    input wire                op_sel,
    input wire                op_preload,
    input wire [         3:0] cfg_cursor,
    input wire [TAPS*C_W-1:0] coef
);

    logic [2:0] held_history;
    logic [3:0] cursor_before;
    logic [C_W-1:0] cursor_value;

    assign cursor_value = (cfg_cursor < TAPS) ? coef[cfg_cursor*C_W+:C_W] : '0;

    // Track three clocks of a held cursor with no clear or preload, which covers the write register
    always @(posedge clk) begin
        held_history  <= {held_history[1:0], rst_n && hold_cursor && !clear && !(op_sel && op_preload)};
        cursor_before <= cfg_cursor;
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        (held_history == 3'b111 && hold_cursor && !clear && cfg_cursor == cursor_before) |->
            cursor_value == $past(cursor_value))
    else $error("ffe hold check: cursor tap %0d moved while held", cfg_cursor);

endmodule

bind alp_ffe alp_ffe_hold_check u_ffe_hold_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .hold_cursor(hold_cursor),
    .clear      (clear),
    .op_sel     (op_sel),
    .op_preload (op_preload),
    .cfg_cursor (cfg_cursor),
    .coef       (coef)
);
