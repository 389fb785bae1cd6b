// Unrolled DFE step

module alp_dfe_core #(
    parameter integer TAPS        = 16,
    parameter integer C_W         = 12,
    parameter integer Y_W         = 12,
    parameter integer FRAC        = 2,
    parameter integer LEVEL_SHIFT = 7
) (
    input  wire [     Y_W-1:0] y_even,
    input  wire [     Y_W-1:0] y_odd,
    input  wire [  TAPS*3-1:0] history,
    input  wire [TAPS*C_W-1:0] coef,
    input  wire                three_level,
    output reg  [         2:0] even_dec,
    output reg  [         2:0] odd_dec,
    output reg  [     Y_W-1:0] even_z,
    output reg  [     Y_W-1:0] odd_z,
    output reg                 even_sat,
    output reg                 odd_sat
);

    localparam integer SYM_W = 3;
    localparam integer COUNT_W = $clog2(TAPS) + 1;
    localparam integer TERM_W = C_W + 1;
    localparam integer ACC_W = ((C_W + $clog2(TAPS) > Y_W + FRAC - 1) ? (C_W + $clog2(TAPS)) : (Y_W + FRAC - 1)) + 2;
    localparam integer CANDIDATES = 5;
    localparam integer SHIFTED_W = ACC_W - FRAC;
    localparam [SYM_W-1:0] SYM_PLUS2 = 3'd2;
    localparam [SYM_W-1:0] SYM_PLUS1 = 3'd1;
    localparam [SYM_W-1:0] SYM_ZERO = 3'd0;
    localparam [SYM_W-1:0] SYM_MINUS1 = 3'b111;
    localparam [SYM_W-1:0] SYM_MINUS2 = 3'b110;
    localparam signed [Y_W-1:0] UPPER_OUTER = 3 << (LEVEL_SHIFT - 1);
    localparam signed [Y_W-1:0] UPPER_INNER = 1 << (LEVEL_SHIFT - 1);
    localparam signed [Y_W-1:0] LOWER_INNER = -(1 << (LEVEL_SHIFT - 1));
    localparam signed [Y_W-1:0] LOWER_OUTER = -(3 << (LEVEL_SHIFT - 1));

    reg     [           ACC_W-1:0] even_base;
    reg     [           ACC_W-1:0] odd_base;
    reg     [         COUNT_W-1:0] even_count;
    reg     [         COUNT_W-1:0] odd_count;
    reg     [           ACC_W-1:0] first_single;
    reg     [           ACC_W-1:0] first_double;
    reg     [CANDIDATES*ACC_W-1:0] even_cand;
    reg     [CANDIDATES*ACC_W-1:0] odd_cand;
    reg     [  CANDIDATES*Y_W-1:0] even_cand_z;
    reg     [  CANDIDATES*Y_W-1:0] odd_cand_z;
    reg     [CANDIDATES*SYM_W-1:0] even_cand_dec;
    reg     [CANDIDATES*SYM_W-1:0] odd_cand_dec;
    reg     [      CANDIDATES-1:0] even_cand_sat;
    reg     [      CANDIDATES-1:0] odd_cand_sat;

    integer                        k;
    integer                        v;

    // Select 0, b or 2b. A positive decision inverts the row, and the count of inverted rows adds the missing ones.
    function automatic [ACC_W-1:0] feedback_row;
        input [C_W-1:0] coef_value;
        input [SYM_W-1:0] decision;
        reg [TERM_W-1:0] magnitude;
        begin
            case (decision[1:0])
                2'b01, 2'b11: magnitude = {coef_value[C_W-1], coef_value};
                2'b10: magnitude = {coef_value, 1'b0};
                default: magnitude = {TERM_W{1'b0}};
            endcase
            feedback_row = {{(ACC_W - TERM_W) {magnitude[TERM_W-1]}}, magnitude};
            if (row_negated(decision)) begin
                feedback_row = ~feedback_row;
            end
        end
    endfunction

    function automatic row_negated;
        input [SYM_W-1:0] decision;
        begin
            row_negated = ~decision[2] & (decision[1] | decision[0]);
        end
    endfunction

    // Clamp a candidate after the fraction shift, saturation flag on top
    function automatic [Y_W:0] clamp_candidate;
        input [SHIFTED_W-1:0] shifted;
        begin
            if (shifted[SHIFTED_W-1:Y_W-1] == {(SHIFTED_W - Y_W + 1) {shifted[SHIFTED_W-1]}}) begin
                clamp_candidate = {1'b0, shifted[Y_W-1:0]};
            end else begin
                clamp_candidate = {1'b1, shifted[SHIFTED_W-1], {(Y_W - 1) {~shifted[SHIFTED_W-1]}}};
            end
        end
    endfunction

    // Slice at the thresholds halfway between levels, ties upward
    function automatic [SYM_W-1:0] slice;
        input [Y_W-1:0] z;
        input limit_one;
        begin
            if ($signed(z) >= UPPER_OUTER) begin
                slice = limit_one ? SYM_PLUS1 : SYM_PLUS2;
            end else if ($signed(z) >= UPPER_INNER) begin
                slice = SYM_PLUS1;
            end else if ($signed(z) >= LOWER_INNER) begin
                slice = SYM_ZERO;
            end else if ($signed(z) >= LOWER_OUTER) begin
                slice = SYM_MINUS1;
            end else begin
                slice = limit_one ? SYM_MINUS1 : SYM_MINUS2;
            end
        end
    endfunction

    // Sum taps 1 to TAPS-1 from earlier clocks
    always @(*) begin
        even_base  = {{(ACC_W - Y_W - FRAC) {y_even[Y_W-1]}}, y_even, {FRAC{1'b0}}};
        odd_base   = {{(ACC_W - Y_W - FRAC) {y_odd[Y_W-1]}}, y_odd, {FRAC{1'b0}}};
        even_count = {COUNT_W{1'b0}};
        odd_count  = {COUNT_W{1'b0}};
        for (k = 1; k < TAPS; k = k + 1) begin
            even_base  = even_base + feedback_row(coef[k*C_W+:C_W], history[k*SYM_W+:SYM_W]);
            even_count = even_count + {{(COUNT_W - 1) {1'b0}}, row_negated(history[k*SYM_W+:SYM_W])};
            odd_base   = odd_base + feedback_row(coef[k*C_W+:C_W], history[(k-1)*SYM_W+:SYM_W]);
            odd_count  = odd_count + {{(COUNT_W - 1) {1'b0}}, row_negated(history[(k-1)*SYM_W+:SYM_W])};
        end
        even_base = even_base + {{(ACC_W - COUNT_W) {1'b0}}, even_count};
        odd_base  = odd_base + {{(ACC_W - COUNT_W) {1'b0}}, odd_count};
    end

    // Form five candidates per symbol, one per value of the previous decision
    always @(*) begin
        first_single = {{(ACC_W - C_W) {coef[C_W-1]}}, coef[C_W-1:0]};
        first_double = {first_single[ACC_W-2:0], 1'b0};
        even_cand = {
            even_base + first_double,
            even_base + first_single,
            even_base,
            even_base - first_single,
            even_base - first_double
        };
        odd_cand = {
            odd_base + first_double, odd_base + first_single, odd_base, odd_base - first_single, odd_base - first_double
        };
        for (v = 0; v < CANDIDATES; v = v + 1) begin
            {even_cand_sat[v], even_cand_z[v*Y_W+:Y_W]} = clamp_candidate(even_cand[v*ACC_W+FRAC+:SHIFTED_W]);
            {odd_cand_sat[v], odd_cand_z[v*Y_W+:Y_W]} = clamp_candidate(odd_cand[v*ACC_W+FRAC+:SHIFTED_W]);
            even_cand_dec[v*SYM_W+:SYM_W] = slice(even_cand_z[v*Y_W+:Y_W], three_level);
            odd_cand_dec[v*SYM_W+:SYM_W] = slice(odd_cand_z[v*Y_W+:Y_W], three_level);
        end
    end

    // Select the even candidate by the last decision of the previous clock
    always @(*) begin
        case (history[SYM_W-1:0])
            SYM_PLUS2: begin
                even_dec = even_cand_dec[0*SYM_W+:SYM_W];
                even_z   = even_cand_z[0*Y_W+:Y_W];
                even_sat = even_cand_sat[0];
            end
            SYM_PLUS1: begin
                even_dec = even_cand_dec[1*SYM_W+:SYM_W];
                even_z   = even_cand_z[1*Y_W+:Y_W];
                even_sat = even_cand_sat[1];
            end
            SYM_MINUS1: begin
                even_dec = even_cand_dec[3*SYM_W+:SYM_W];
                even_z   = even_cand_z[3*Y_W+:Y_W];
                even_sat = even_cand_sat[3];
            end
            SYM_MINUS2: begin
                even_dec = even_cand_dec[4*SYM_W+:SYM_W];
                even_z   = even_cand_z[4*Y_W+:Y_W];
                even_sat = even_cand_sat[4];
            end
            default: begin
                even_dec = even_cand_dec[2*SYM_W+:SYM_W];
                even_z   = even_cand_z[2*Y_W+:Y_W];
                even_sat = even_cand_sat[2];
            end
        endcase
    end

    // Select the odd candidate by the even decision just made
    always @(*) begin
        case (even_dec)
            SYM_PLUS2: begin
                odd_dec = odd_cand_dec[0*SYM_W+:SYM_W];
                odd_z   = odd_cand_z[0*Y_W+:Y_W];
                odd_sat = odd_cand_sat[0];
            end
            SYM_PLUS1: begin
                odd_dec = odd_cand_dec[1*SYM_W+:SYM_W];
                odd_z   = odd_cand_z[1*Y_W+:Y_W];
                odd_sat = odd_cand_sat[1];
            end
            SYM_MINUS1: begin
                odd_dec = odd_cand_dec[3*SYM_W+:SYM_W];
                odd_z   = odd_cand_z[3*Y_W+:Y_W];
                odd_sat = odd_cand_sat[3];
            end
            SYM_MINUS2: begin
                odd_dec = odd_cand_dec[4*SYM_W+:SYM_W];
                odd_z   = odd_cand_z[4*Y_W+:Y_W];
                odd_sat = odd_cand_sat[4];
            end
            default: begin
                odd_dec = odd_cand_dec[2*SYM_W+:SYM_W];
                odd_z   = odd_cand_z[2*Y_W+:Y_W];
                odd_sat = odd_cand_sat[2];
            end
        endcase
    end

endmodule
