// Canceller core checker

module alp_canc_core_check #(
    parameter int LANES   = 24,
    parameter int STATE_W = 16,
    parameter int FRAC_W  = 10,
    parameter int STEP_W  = 21
) (
    input logic                     clk,
    input logic                     bank_hold,
    input logic                     adapt,
    input logic                     clear,
    input logic                     preload,
    input logic                     bank_write,
    input logic [LANES*STATE_W-1:0] read_data,
    input logic [LANES*STATE_W-1:0] write_data
);

    // Largest adapted move: twice the largest step, in whole state LSBs
    localparam int MAX_MOVE = 1 << (STEP_W - FRAC_W);

    logic adapt_slot;
    logic adapt_slot_q;
    logic primed = 1'b0;

    assign adapt_slot = adapt && !clear && !preload && !bank_hold;

    // Keep the bank closed in 100BASE-TX mode and in reset
    assert property (@(posedge clk) bank_hold |-> !bank_write)
    else $error("canc check: bank written while held");

    // Hold the slot flag and the read values beside the write registers they produce; the
    // checker starts from random state, so nothing is checked before its first edge
    always @(posedge clk) begin
        primed <= 1'b1;
        adapt_slot_q <= adapt_slot;
    end

    // Never let an adapted state jump across its range
    for (genvar l = 0; l < LANES; l++) begin : g_lane
        logic signed [STATE_W-1:0] read_value;
        logic signed [STATE_W-1:0] read_q;
        logic signed [STATE_W-1:0] write_value;
        int                        move;

        assign read_value  = read_data[l*STATE_W+:STATE_W];
        assign write_value = write_data[l*STATE_W+:STATE_W];
        assign move        = int'(write_value) - int'(read_q);

        always @(posedge clk) begin
            read_q <= read_value;
        end

        assert property (@(posedge clk) primed && adapt_slot_q |-> (move <= MAX_MOVE) && (move >= -MAX_MOVE))
        else $error("canc check: lane %0d state moved from %0d to %0d", l, read_q, write_value);
    end

endmodule

bind alp_canc_core alp_canc_core_check #(
    .LANES  (TAPS / 4),
    .STATE_W(STATE_W),
    .FRAC_W (FRAC_W),
    .STEP_W (STEP_W)
) u_canc_core_check (
    .clk       (clk),
    .bank_hold (bank_hold),
    .adapt     (adapt),
    .clear     (clear),
    .preload   (preload),
    .bank_write(bank_write),
    .read_data (read_data),
    .write_data(write_data)
);
