// Serial DFE checker

`include "alp_defines.vh"
`include "alp_dfe_taper.vh"

module alp_dfe_serial_check (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire                                  build_t,
    input wire [            2*`ALP_FFE_Y_W-1:0] y,
    input wire [             2*`ALP_CANC_W-1:0] ec_est,
    input wire [             2*`ALP_CANC_W-1:0] next_est,
    input wire                                  far_silent,
    input wire [                           1:0] five_level,
    input wire                                  cfg_mode_100tx,
    input wire [                           3:0] err_shift,
    input wire [`ALP_DFE_TAPS*`ALP_DFE_C_W-1:0] coef,
    input wire [  `ALP_DFE_TAPS*`ALP_SYM_W-1:0] history,
    input wire [              2*`ALP_SYM_W-1:0] dec_sym,
    input wire [             2*`ALP_SOFT_W-1:0] dec_soft,
    input wire [            2*`ALP_EQERR_W-1:0] eq_err,
    input wire [             2*`ALP_CERR_W-1:0] canc_err,
    input wire                                  cap_valid,
    input wire [              `ALP_GROUP_W-1:0] cap_group,
    input wire [               `ALP_XFER_W-1:0] cap_data,
    input wire [                          15:0] lfsr
);

    localparam int TAPS = `ALP_DFE_TAPS;
    localparam int C_W = `ALP_DFE_C_W;
    localparam int Y_W = `ALP_FFE_Y_W;
    localparam int E_W = `ALP_CANC_W;
    localparam int Z_W = `ALP_EQ_W;
    localparam int SYM_W = `ALP_SYM_W;
    localparam int CERR_W = `ALP_CERR_W;
    localparam int LEVEL = 1 << `ALP_LEVEL_SHIFT;
    localparam int C_FRAC = `ALP_DFE_C_FRAC;

    // Taps whose decision is older than the previous clock are summed a clock early
    localparam int EVEN_NEAR = 2;
    localparam int ODD_NEAR = 3;

    typedef struct {
        longint u;
        bit     silent;
        bit     three;
    } symbol_in_t;

    symbol_in_t stage_a_reg[2];
    symbol_in_t stage_b_reg[2];
    logic signed [C_W-1:0] coef_prev_reg[TAPS];
    logic signed [SYM_W-1:0] serial_history_reg[TAPS];
    logic signed [SYM_W-1:0] start_history[TAPS];
    logic signed [SYM_W-1:0] next_history[TAPS];
    logic signed [SYM_W-1:0] serial_dec[2];
    longint serial_zq[2];
    logic [2*SYM_W-1:0] expected_sym_reg;
    logic [2*`ALP_SOFT_W-1:0] expected_soft_reg;
    logic [2*`ALP_EQERR_W-1:0] expected_err_reg;
    longint expected_residual_reg[2];
    logic [2*CERR_W-1:0] expected_canc_reg;
    logic armed_reg;
    logic check_reg;
    logic check_canc_reg;
    logic start_legal;
    logic dut_legal;

    function automatic logic legal(input logic signed [SYM_W-1:0] d);
        return (d >= -2) && (d <= 2);
    endfunction

    function automatic longint clamp(input longint value, input int width);
        longint top;
        top = (longint'(1) << (width - 1)) - 1;
        if (value > top) return top;
        if (value < -top - 1) return -top - 1;
        return value;
    endfunction

    // Slice the saturated slicer input at the level midpoints, ties upward
    function automatic logic signed [SYM_W-1:0] slice(input longint z, input bit three);
        if (three) begin
            if (z >= LEVEL) return 2;
            if (z >= -LEVEL) return 0;
            return -2;
        end
        if (z >= 3 * LEVEL / 2) return 2;
        if (z >= LEVEL / 2) return 1;
        if (z >= -LEVEL / 2) return 0;
        if (z >= -3 * LEVEL / 2) return -1;
        return -2;
    endfunction

    // Check that the DUT history holds legal symbols only
    always_comb begin
        dut_legal = 1'b1;
        for (int k = 0; k < TAPS; k++) begin
            dut_legal &= legal($signed(history[k*SYM_W+:SYM_W]));
        end
    end

    // Delay the subtraction point inputs to the clock of the feedback loop
    always_ff @(posedge clk) begin
        for (int s = 0; s < 2; s++) begin
            longint residual;
            residual = 4 * longint'($signed(y[s*Y_W+:Y_W])) - longint'($signed(ec_est[s*E_W+:E_W])) -
                longint'($signed(next_est[s*E_W+:E_W]));
            stage_a_reg[s].u <= residual >>> 2;
            stage_a_reg[s].silent <= far_silent;
            stage_a_reg[s].three <= !five_level[s] || (build_t && cfg_mode_100tx);
        end
        stage_b_reg <= stage_a_reg;
        for (int k = 0; k < TAPS; k++) coef_prev_reg[k] <= $signed(coef[k*C_W+:C_W]);
    end

    // Run two symbols of the serial recursion from our own history once armed
    always_comb begin
        longint acc;
        longint coef_value;
        for (int k = 0; k < TAPS; k++) begin
            start_history[k] = armed_reg ? serial_history_reg[k] : $signed(history[k*SYM_W+:SYM_W]);
        end
        start_legal = 1'b1;
        for (int k = 0; k < TAPS; k++) start_legal &= legal(start_history[k]);
        for (int k = 0; k < TAPS; k++) next_history[k] = start_history[k];
        for (int s = 0; s < 2; s++) begin
            acc = stage_b_reg[s].u <<< C_FRAC;
            if (!stage_b_reg[s].silent) begin
                for (int k = 0; k < TAPS; k++) begin
                    coef_value = (k < ((s == 0) ? EVEN_NEAR : ODD_NEAR)) ? longint'($signed(coef[k*C_W+:C_W])) :
                        longint'(coef_prev_reg[k]);
                    acc -= coef_value * longint'(next_history[k]);
                end
            end
            serial_zq[s]  = acc >>> C_FRAC;
            serial_dec[s] = stage_b_reg[s].silent ? 0 : slice(clamp(serial_zq[s] >>> 2, Z_W), stage_b_reg[s].three);
            for (int k = TAPS - 1; k > 0; k--) next_history[k] = next_history[k-1];
            next_history[0] = serial_dec[s];
        end
    end

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            armed_reg <= 1'b0;
            check_reg <= 1'b0;
            check_canc_reg <= 1'b0;
        end else begin
            armed_reg <= armed_reg | dut_legal;
            check_reg <= start_legal;
            check_canc_reg <= check_reg;
        end
        for (int k = 0; k < TAPS; k++) serial_history_reg[k] <= next_history[k];
        expected_sym_reg <= {serial_dec[1], serial_dec[0]};
        for (int s = 0; s < 2; s++) begin
            longint z;
            z = clamp(serial_zq[s] >>> 2, Z_W);
            expected_soft_reg[s*`ALP_SOFT_W+:`ALP_SOFT_W] <= `ALP_SOFT_W'(clamp(z >>> 2, `ALP_SOFT_W));
            expected_err_reg[s*`ALP_EQERR_W+:`ALP_EQERR_W] <= `ALP_EQERR_W'(z - longint'(serial_dec[s]) * LEVEL);
            expected_residual_reg[s] <= serial_zq[s] - 4 * longint'(serial_dec[s]) * LEVEL;
            expected_canc_reg[s*CERR_W+:CERR_W] <= CERR_W'(clamp(expected_residual_reg[s] >>> err_shift, CERR_W));
        end
    end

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

    canceller_error_equal :
    assert property (@(posedge clk) disable iff (!rst_n) check_canc_reg |-> (canc_err == expected_canc_reg))
    else $error("alp_dfe_serial_check: canceller errors %h, serial %h", canc_err, expected_canc_reg);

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
    .clk           (clk),
    .rst_n         (rst_n),
    .build_t       (BUILD_T != 0),
    .y             (y),
    .ec_est        (ec_est),
    .next_est      (next_est),
    .far_silent    (far_silent),
    .five_level    (five_level),
    .cfg_mode_100tx(cfg_mode_100tx),
    .err_shift     (err_shift),
    .coef          (coef),
    .history       (history[`ALP_DFE_TAPS*`ALP_SYM_W-1:0]),
    .dec_sym       (dec_sym),
    .dec_soft      (dec_soft),
    .eq_err        (eq_err),
    .canc_err      (canc_err),
    .cap_valid     (cap_valid),
    .cap_group     (cap_group),
    .cap_data      (cap_data),
    .lfsr          (lfsr_reg)
);
