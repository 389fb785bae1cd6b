// FFE tilt export test

`timescale 1ns / 1ps
`include "alp_defines.vh"

module tb_ffe_tilt;

    localparam int TAPS = `ALP_FFE_TAPS;
    localparam int C_W = `ALP_FFE_C_W;
    localparam int TILT_W = `ALP_TILT_W;
    localparam int INIT = 3000;

    int init = INIT;

    logic                         clk = 1'b0;
    logic                         rst_n = 1'b0;
    logic [     2*`ALP_FFE_X_W-1:0] x = '0;
    logic [    2*`ALP_EQERR_W-1:0] eq_err = '0;
    logic                         clear = 1'b0;
    logic [                   3:0] cfg_cursor = '0;
    logic [               C_W-1:0] cfg_init = C_W'(INIT);
    logic [      `ALP_GROUP_W-1:0] grp_phase = '0;
    wire                          cap_valid;
    wire  [      `ALP_GROUP_W-1:0] cap_group;
    wire  [       `ALP_XFER_W-1:0] cap_data;
    wire  [     2*`ALP_FFE_Y_W-1:0] y;
    wire                          cursor_sign;
    wire  [            TILT_W-1:0] ffe_tilt;
    wire                          sat_event;

    int taps[TAPS];
    int errors = 0;

    alp_ffe dut (
        .clk        (clk),
        .rst_n      (rst_n),
        .x          (x),
        .eq_err     (eq_err),
        .mu         (4'd0),
        .adapt      (1'b0),
        .clear      (clear),
        .hold_cursor(1'b0),
        .cfg_cursor (cfg_cursor),
        .cfg_init   (cfg_init),
        .grp_phase  (grp_phase),
        .op_sel     (1'b0),
        .op_snapshot(1'b0),
        .op_preload (1'b0),
        .pre_data   ('0),
        .cap_valid  (cap_valid),
        .cap_group  (cap_group),
        .cap_data   (cap_data),
        .y          (y),
        .cursor_sign(cursor_sign),
        .ffe_tilt   (ffe_tilt),
        .sat_event  (sat_event)
    );

    always #8 clk = ~clk;

    always @(posedge clk) begin
        grp_phase <= rst_n ? grp_phase + 1'b1 : '0;
    end

    function automatic int tap_at(int index);
        return (index >= 0 && index < TAPS) ? taps[index] : 0;
    endfunction

    // Clear the bank at a cursor, which presets the cursor and the tap after it
    task automatic clear_at(int cursor);
        cfg_cursor <= 4'(cursor);
        @(posedge clk);
        while (grp_phase != 2'd3) @(posedge clk);
        clear <= 1'b1;
        repeat (4) @(posedge clk);
        clear <= 1'b0;
        repeat (4) @(posedge clk);
        for (int k = 0; k < TAPS; k++) taps[k] = 0;
        taps[cursor] = init;
        if (cursor + 1 < TAPS) taps[cursor+1] = -(init >>> 1);
    endtask

    // Compare the export with the taps around a cursor, negated where the cursor tap is negative
    task automatic check_at(int cursor, int cleared);
        int expected;
        cfg_cursor = 4'(cursor);

        // Wait for the registered export
        @(posedge clk);
        #1;
        expected = tap_at(cursor - 1) - tap_at(cursor + 1);
        if (tap_at(cursor) < 0) expected = -expected;
        $display("tilt: bank cleared at cursor %0d with %0d, read at cursor %0d: %0d, expected %0d", cleared, init,
                 cursor, $signed(ffe_tilt), expected);
        if (int'($signed(ffe_tilt)) != expected) errors++;
        if (cursor_sign !== (tap_at(cursor) < 0)) begin
            $display("tilt: cursor_sign %0b at cursor %0d, expected %0b", cursor_sign, cursor, tap_at(cursor) < 0);
            errors++;
        end
    endtask

    initial begin
        $display("tb_ffe_tilt: checking the signed tilt around every cursor, with a positive and a negative preset");
        repeat (4) @(posedge clk);
        rst_n = 1'b1;
        foreach (taps[k]) taps[k] = 0;

        // Clear at a middle cursor and at both ends, then read every cursor of the field, for both signs
        for (int sign = 1; sign >= -1; sign -= 2) begin
            init = sign * INIT;
            cfg_init = C_W'(init);
            for (int cleared = 0; cleared < TAPS; cleared += 5) begin
                clear_at(cleared);
                for (int cursor = 0; cursor < 16; cursor++) check_at(cursor, cleared);
            end
            clear_at(TAPS - 1);
            for (int cursor = 0; cursor < 16; cursor++) check_at(cursor, TAPS - 1);
        end

        if (errors == 0) begin
            $display("PASS: tb_ffe_tilt");
            $finish;
        end else begin
            $fatal(1, "FAIL: tb_ffe_tilt with %0d errors", errors);
        end
    end

endmodule
