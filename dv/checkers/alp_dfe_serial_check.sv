// Serial DFE checker

`include "alp_defines.vh"

module alp_dfe_serial_check (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire [               2*`ALP_EQ_W-1:0] y,
    input wire [`ALP_DFE_TAPS*`ALP_DFE_C_W-1:0] coef,
    input wire [  `ALP_DFE_TAPS*`ALP_SYM_W-1:0] history,
    input wire                                  three_level,
    input wire [              2*`ALP_SYM_W-1:0] dec_sym,
    input wire [             2*`ALP_SOFT_W-1:0] dec_soft,
    input wire [            2*`ALP_EQERR_W-1:0] eq_err,
    input wire                                  cap_valid,
    input wire [              `ALP_GROUP_W-1:0] cap_group,
    input wire [               `ALP_XFER_W-1:0] cap_data,
    input wire [                          15:0] lfsr
);

    localparam integer TAPS = `ALP_DFE_TAPS;
    localparam integer C_W = `ALP_DFE_C_W;
    localparam integer Y_W = `ALP_EQ_W;
    localparam integer SYM_W = `ALP_SYM_W;
    localparam integer LEVEL = 1 << `ALP_LEVEL_SHIFT;

    logic signed [SYM_W-1:0] serial_history_reg[TAPS];
    logic signed [SYM_W-1:0] start_history[TAPS];
    logic signed [SYM_W-1:0] next_history[TAPS];
    logic signed [SYM_W-1:0] serial_dec[2];
    logic signed [Y_W-1:0] serial_z[2];
    logic [2*SYM_W-1:0] expected_sym_reg;
    logic [2*`ALP_SOFT_W-1:0] expected_soft_reg;
    logic [2*`ALP_EQERR_W-1:0] expected_err_reg;
    logic armed_reg;
    logic check_reg;
    logic start_legal;
    logic dut_legal;

    function automatic logic legal(input logic signed [SYM_W-1:0] d);
        return (d >= -2) && (d <= 2);
    endfunction

    // Slice one symbol at the level midpoints
    function automatic logic signed [SYM_W-1:0] slice(input logic signed [Y_W-1:0] z, input logic three);
        logic signed [SYM_W-1:0] d;
        int value;
        value = int'(z);
        if (value >= 3 * LEVEL / 2) d = 2;
        else if (value >= LEVEL / 2) d = 1;
        else if (value >= -LEVEL / 2) d = 0;
        else if (value >= -3 * LEVEL / 2) d = -1;
        else d = -2;
        if (three && (d > 1)) d = 1;
        if (three && (d < -1)) d = -1;
        return d;
    endfunction

    function automatic logic signed [Y_W-1:0] saturate(input longint value, input int width);
        longint top;
        top = (longint'(1) << (width - 1)) - 1;
        if (value > top) return top[Y_W-1:0];
        if (value < -top - 1) return Y_W'(-top - 1);
        return value[Y_W-1:0];
    endfunction

    // Check that the DUT history holds legal symbols only
    always_comb begin
        dut_legal = 1'b1;
        for (int k = 0; k < TAPS; k++) begin
            dut_legal &= legal($signed(history[k*SYM_W+:SYM_W]));
        end
    end

    // Run two symbols of the serial recursion from our own history once armed
    always_comb begin
        longint acc;
        for (int k = 0; k < TAPS; k++) begin
            start_history[k] = armed_reg ? serial_history_reg[k] : $signed(history[k*SYM_W+:SYM_W]);
        end
        start_legal = 1'b1;
        for (int k = 0; k < TAPS; k++) start_legal &= legal(start_history[k]);
        for (int k = 0; k < TAPS; k++) next_history[k] = start_history[k];
        for (int s = 0; s < 2; s++) begin
            acc = longint'($signed(y[s*Y_W+:Y_W])) * 4;
            for (int k = 0; k < TAPS; k++) begin
                acc -= longint'($signed(coef[k*C_W+:C_W])) * longint'(next_history[k]);
            end
            serial_z[s]   = saturate(acc >>> 2, Y_W);
            serial_dec[s] = slice(serial_z[s], three_level);
            for (int k = TAPS - 1; k > 0; k--) next_history[k] = next_history[k-1];
            next_history[0] = serial_dec[s];
        end
    end

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            armed_reg <= 1'b0;
            check_reg <= 1'b0;
        end else begin
            armed_reg <= armed_reg | dut_legal;
            check_reg <= start_legal;
        end
        for (int k = 0; k < TAPS; k++) serial_history_reg[k] <= next_history[k];
        expected_sym_reg <= {serial_dec[1], serial_dec[0]};
        for (int s = 0; s < 2; s++) begin
            expected_soft_reg[s*`ALP_SOFT_W+:`ALP_SOFT_W] <= saturate_soft(serial_z[s]);
            expected_err_reg[s*`ALP_EQERR_W+:`ALP_EQERR_W] <=
                `ALP_EQERR_W'(longint'(serial_z[s]) - longint'(serial_dec[s]) * LEVEL);
        end
    end

    function automatic logic [`ALP_SOFT_W-1:0] saturate_soft(input logic signed [Y_W-1:0] z);
        int value;
        value = int'(z) >>> 2;
        if (value > 127) value = 127;
        if (value < -128) value = -128;
        return value[`ALP_SOFT_W-1:0];
    endfunction

    // Compare with the unrolled DFE
    decisions_equal :
    assert property (@(posedge clk) disable iff (!rst_n) check_reg |-> (dec_sym == expected_sym_reg))
    else $error("alp_dfe_serial_check: decisions %h, serial %h", dec_sym, expected_sym_reg);

    soft_equal :
    assert property (@(posedge clk) disable iff (!rst_n) check_reg |-> (dec_soft == expected_soft_reg))
    else $error("alp_dfe_serial_check: soft values %h, serial %h", dec_soft, expected_soft_reg);

    error_equal :
    assert property (@(posedge clk) disable iff (!rst_n) check_reg |-> (eq_err == expected_err_reg))
    else $error("alp_dfe_serial_check: errors %h, serial %h", eq_err, expected_err_reg);

    capture_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !cap_valid |-> ((cap_group == 0) && (cap_data == 0)))
    else $error("alp_dfe_serial_check: capture bus driven while idle");

    dither_alive :
    assert property (@(posedge clk) disable iff (!rst_n) lfsr != 0)
    else $error("alp_dfe_serial_check: dither register stuck at zero");

    history_legal :
    assert property (@(posedge clk) disable iff (!rst_n) check_reg |-> dut_legal)
    else $error("alp_dfe_serial_check: illegal decision in the history");

endmodule

bind alp_dfe alp_dfe_serial_check u_serial_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .y          (y),
    .coef       (coef),
    .history    (history_reg[`ALP_DFE_TAPS*`ALP_SYM_W-1:0]),
    .three_level(three_level),
    .dec_sym    (dec_sym),
    .dec_soft   (dec_soft),
    .eq_err     (eq_err),
    .cap_valid  (cap_valid),
    .cap_group  (cap_group),
    .cap_data   (cap_data),
    .lfsr       (lfsr_reg)
);
