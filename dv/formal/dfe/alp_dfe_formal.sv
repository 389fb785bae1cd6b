// DFE equivalence harness

module alp_dfe_formal #(
    parameter integer TAPS        = 4,
    parameter integer C_W         = 4,
    parameter integer Y_W         = 6,
    parameter integer LEVEL_SHIFT = 3
) (
    input wire                clk,
    input wire [     Y_W-1:0] y_even,
    input wire [     Y_W-1:0] y_odd,
    input wire [TAPS*C_W-1:0] coef,
    input wire                three_level
);

    localparam integer FRAC = 2;
    localparam integer SYM_W = 3;
    localparam integer ACC_W = 16;
    localparam integer HALF = 1 << (LEVEL_SHIFT - 1);

    reg     [TAPS*SYM_W-1:0] unrolled_history_reg;
    reg     [TAPS*SYM_W-1:0] serial_history_reg;

    wire    [     SYM_W-1:0] even_dec;
    wire    [     SYM_W-1:0] odd_dec;
    wire    [       Y_W-1:0] even_z;
    wire    [       Y_W-1:0] odd_z;
    wire                     even_sat;
    wire                     odd_sat;

    reg     [TAPS*SYM_W-1:0] serial_history;
    reg     [     SYM_W-1:0] serial_even_dec;
    reg     [     SYM_W-1:0] serial_odd_dec;
    reg     [       Y_W-1:0] serial_even_z;
    reg     [       Y_W-1:0] serial_odd_z;
    reg                      unrolled_legal;

    integer                  k;

    alp_dfe_core #(
        .TAPS       (TAPS),
        .C_W        (C_W),
        .Y_W        (Y_W),
        .FRAC       (FRAC),
        .LEVEL_SHIFT(LEVEL_SHIFT)
    ) u_core (
        .y_even     (y_even),
        .y_odd      (y_odd),
        .history    (unrolled_history_reg),
        .coef       (coef),
        .three_level(three_level),
        .even_dec   (even_dec),
        .odd_dec    (odd_dec),
        .even_z     (even_z),
        .odd_z      (odd_z),
        .even_sat   (even_sat),
        .odd_sat    (odd_sat)
    );

    function automatic [Y_W-1:0] saturate;
        input signed [ACC_W-1:0] value;
        begin
            if (value > $signed((1 << (Y_W - 1)) - 1)) begin
                saturate = (1 << (Y_W - 1)) - 1;
            end else if (value < -$signed(1 << (Y_W - 1))) begin
                saturate = 1 << (Y_W - 1);
            end else begin
                saturate = value[Y_W-1:0];
            end
        end
    endfunction

    function automatic [SYM_W-1:0] slice;
        input signed [Y_W-1:0] z;
        input limit_one;
        begin
            if (z >= 3 * HALF) begin
                slice = limit_one ? 3'd1 : 3'd2;
            end else if (z >= HALF) begin
                slice = 3'd1;
            end else if (z >= -HALF) begin
                slice = 3'd0;
            end else if (z >= -3 * HALF) begin
                slice = 3'b111;
            end else begin
                slice = limit_one ? 3'b111 : 3'b110;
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

    function automatic serial_symbol_legal;
        input [SYM_W-1:0] d;
        begin
            serial_symbol_legal = (d == 3'd0) || (d == 3'd1) || (d == 3'd2) || (d == 3'b111) || (d == 3'b110);
        end
    endfunction

    // Run the serial recursion one symbol at a time
    // Sum the older taps first and the first tap last. The order changes nothing in the result, but it
    // lets the solver finish in about a minute instead of timing out.
    always @(*) begin : serial
        reg signed [ACC_W-1:0] acc;

        serial_history = serial_history_reg;
        acc = $signed(y_even) * 4;
        for (k = 1; k < TAPS; k = k + 1) begin
            acc = acc - symbol_product(coef[k*C_W+:C_W], serial_history[k*SYM_W+:SYM_W]);
        end
        acc = acc - symbol_product(coef[0+:C_W], serial_history[0+:SYM_W]);
        serial_even_z = saturate(acc >>> FRAC);
        serial_even_dec = slice(serial_even_z, three_level);
        serial_history = {serial_history[(TAPS-1)*SYM_W-1:0], serial_even_dec};

        acc = $signed(y_odd) * 4;
        for (k = 1; k < TAPS; k = k + 1) begin
            acc = acc - symbol_product(coef[k*C_W+:C_W], serial_history[k*SYM_W+:SYM_W]);
        end
        acc = acc - symbol_product(coef[0+:C_W], serial_history[0+:SYM_W]);
        serial_odd_z = saturate(acc >>> FRAC);
        serial_odd_dec = slice(serial_odd_z, three_level);
    end

    always @(posedge clk) begin
        unrolled_history_reg <= {unrolled_history_reg[(TAPS-2)*SYM_W-1:0], even_dec, odd_dec};
        serial_history_reg   <= {serial_history_reg[(TAPS-2)*SYM_W-1:0], serial_even_dec, serial_odd_dec};
    end

    always @(*) begin
        unrolled_legal = 1'b1;
        for (k = 0; k < TAPS; k = k + 1) begin
            unrolled_legal = unrolled_legal & serial_symbol_legal(unrolled_history_reg[k*SYM_W+:SYM_W]);
        end
    end

    // Start from equal legal histories, then hold both equal forever
    always @(*) begin
        if ($initstate) begin
            assume (unrolled_history_reg == serial_history_reg);
            assume (unrolled_legal);
        end
        assert (unrolled_history_reg == serial_history_reg);
        assert (unrolled_legal);
        assert (even_dec == serial_even_dec);
        assert (odd_dec == serial_odd_dec);
        assert (even_z == serial_even_z);
        assert (odd_z == serial_odd_z);
    end

endmodule
