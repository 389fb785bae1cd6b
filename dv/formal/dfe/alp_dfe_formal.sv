// DFE equivalence harness

module alp_dfe_formal #(
    parameter integer TAPS        = 4,
    parameter integer C_W         = 4,
    parameter         TAP_WIDTHS  = {8'd3, 8'd4, 8'd4, 8'd4},
    parameter integer C_FRAC      = 2,
    parameter integer Y_W         = 5,
    parameter integer E_W         = 6,
    parameter integer LEVEL_SHIFT = 2
) (
    input wire                clk,
    input wire [     Y_W-1:0] y_even,
    input wire [     Y_W-1:0] y_odd,
    input wire [     E_W-1:0] ec_even,
    input wire [     E_W-1:0] ec_odd,
    input wire [     E_W-1:0] next_even,
    input wire [     E_W-1:0] next_odd,
    input wire                silent,
    input wire [         1:0] three_level,
    input wire [TAPS*C_W-1:0] coef
);

    localparam integer SYM_W = 3;
    localparam integer ACC_W = 16;
    localparam integer U_W = ((Y_W + 2 > E_W) ? (Y_W + 2) : E_W);
    localparam integer SUM_W = C_W + $clog2(TAPS) + 1;
    localparam integer ZQ_W = ((U_W + C_FRAC > SUM_W) ? (U_W + C_FRAC) : SUM_W) + 1;
    localparam integer ZQ_Q_W = ZQ_W - C_FRAC;
    localparam integer HALF = 1 << (LEVEL_SHIFT + 1);
    localparam integer EVEN_NEAR = 2;
    localparam integer ODD_NEAR = 3;
    localparam [1:0] ARMED = 2'd3;

    wire       [TAPS*SYM_W-1:0] history;
    wire       [    ZQ_Q_W-1:0] zq_even;
    wire       [    ZQ_Q_W-1:0] zq_odd;

    reg        [           1:0] count_reg;
    reg signed [     ACC_W-1:0] u_a_reg            [0:1];
    reg signed [     ACC_W-1:0] u_b_reg            [0:1];
    reg        [           1:0] silent_reg;
    reg        [           1:0] three_a_reg;
    reg        [           1:0] three_b_reg;
    reg        [  TAPS*C_W-1:0] coef_prev_reg;
    reg        [TAPS*SYM_W-1:0] serial_history_reg;
    reg        [    ZQ_Q_W-1:0] serial_zq_reg      [0:1];

    reg        [TAPS*SYM_W-1:0] serial_history;
    reg signed [     ACC_W-1:0] serial_zq          [0:1];
    reg        [     SYM_W-1:0] serial_dec         [0:1];
    reg                         legal;

    integer                     k;
    integer                     s;

    alp_dfe_core #(
        .TAPS       (TAPS),
        .HISTORY    (TAPS),
        .C_W        (C_W),
        .TAP_WIDTHS (TAP_WIDTHS),
        .C_FRAC     (C_FRAC),
        .Y_W        (Y_W),
        .E_W        (E_W),
        .LEVEL_SHIFT(LEVEL_SHIFT),
        .ZQ_W       (ZQ_W)
    ) u_core (
        .clk        (clk),
        .y_even     (y_even),
        .y_odd      (y_odd),
        .ec_even    (ec_even),
        .ec_odd     (ec_odd),
        .next_even  (next_even),
        .next_odd   (next_odd),
        .silent     (silent),
        .three_level(three_level),
        .coef       (coef),
        .history    (history),
        .zq_even    (zq_even),
        .zq_odd     (zq_odd)
    );

    // Slice the exact slicer input in quarter units, ties upward
    function automatic [SYM_W-1:0] slice;
        input signed [ACC_W-1:0] zq;
        input three;
        begin
            if (three) begin
                if (zq >= 2 * HALF) slice = 3'd2;
                else if (zq >= -2 * HALF) slice = 3'd0;
                else slice = 3'b110;
            end else if (zq >= 3 * HALF) begin
                slice = 3'd2;
            end else if (zq >= HALF) begin
                slice = 3'd1;
            end else if (zq >= -HALF) begin
                slice = 3'd0;
            end else if (zq >= -3 * HALF) begin
                slice = 3'b111;
            end else begin
                slice = 3'b110;
            end
        end
    endfunction

    // Multiply by a symbol with a plain select
    function automatic signed [ACC_W-1:0] symbol_product;
        input signed [C_W-1:0] coef_value;
        input [SYM_W-1:0] d;
        begin
            case (d)
                3'd1: symbol_product = coef_value;
                3'd2: symbol_product = 2 * coef_value;
                3'b111: symbol_product = -coef_value;
                3'b110: symbol_product = -2 * coef_value;
                default: symbol_product = 0;
            endcase
        end
    endfunction

    function automatic symbol_legal;
        input [SYM_W-1:0] d;
        begin
            symbol_legal = (d == 3'd0) || (d == 3'd1) || (d == 3'd2) || (d == 3'b111) || (d == 3'b110);
        end
    endfunction

    // Delay the subtraction point to the feedback clock
    always @(posedge clk) begin
        u_a_reg[0]    <= ($signed(y_even) * 4 - $signed(ec_even) - $signed(next_even)) >>> 2;
        u_a_reg[1]    <= ($signed(y_odd) * 4 - $signed(ec_odd) - $signed(next_odd)) >>> 2;
        u_b_reg[0]    <= u_a_reg[0];
        u_b_reg[1]    <= u_a_reg[1];
        silent_reg    <= {silent_reg[0], silent};
        three_a_reg   <= three_level;
        three_b_reg   <= three_a_reg;
        coef_prev_reg <= coef;
    end

    // Run the serial recursion one symbol at a time, from the unrolled history until armed.
    // Sum the older taps first and the first tap last. The order changes nothing in the result,
    // but it lets the solver finish much sooner.
    always @(*) begin : serial
        reg signed [ACC_W-1:0] acc;
        reg        [  C_W-1:0] coef_value;

        serial_history = (count_reg == ARMED) ? serial_history_reg : history;
        for (s = 0; s < 2; s = s + 1) begin
            acc = u_b_reg[s] <<< C_FRAC;
            for (k = TAPS - 1; k >= 0; k = k - 1) begin
                coef_value = (k < ((s == 0) ? EVEN_NEAR : ODD_NEAR)) ? coef[k*C_W+:C_W] : coef_prev_reg[k*C_W+:C_W];
                if (!silent_reg[1]) begin
                    acc = acc - symbol_product(coef_value, serial_history[k*SYM_W+:SYM_W]);
                end
            end
            serial_zq[s]   = acc >>> C_FRAC;
            serial_dec[s]  = silent_reg[1] ? 3'd0 : slice(serial_zq[s], three_b_reg[s]);
            serial_history = {serial_history[(TAPS-1)*SYM_W-1:0], serial_dec[s]};
        end
    end

    always @(posedge clk) begin
        serial_history_reg <= serial_history;
        serial_zq_reg[0]   <= serial_zq[0][ZQ_Q_W-1:0];
        serial_zq_reg[1]   <= serial_zq[1][ZQ_Q_W-1:0];
        if (count_reg != ARMED) begin
            count_reg <= count_reg + 2'd1;
        end
    end

    always @(*) begin
        legal = 1'b1;
        for (k = 0; k < TAPS; k = k + 1) begin
            legal = legal & symbol_legal(history[k*SYM_W+:SYM_W]);
        end
    end

    // Keep every tap within its used width, as the banks do
    always @(*) begin
        for (k = 0; k < TAPS; k = k + 1) begin
            assume ($signed(coef[k*C_W+:C_W]) == ($signed(coef[k*C_W+:C_W] << (C_W - TAP_WIDTHS[8*k+:8])) >>> (C_W - TAP_WIDTHS[8*k+:8])));
        end
    end

    // Start from legal histories once the pipeline is full, then hold both equal forever
    always @(*) begin
        if ($initstate) begin
            assume (count_reg == 2'd0);
            assume (legal);
        end
        if (count_reg == ARMED) begin
            assert (history == serial_history_reg);
            assert (legal);
            assert (zq_even == serial_zq_reg[0]);
            assert (zq_odd == serial_zq_reg[1]);
        end
    end

endmodule
