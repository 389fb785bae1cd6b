// Subtraction point and unrolled DFE

module alp_dfe_core #(
    parameter integer TAPS        = 16,
    parameter integer HISTORY     = 17,
    parameter integer C_W         = 16,
    parameter         TAP_WIDTHS  = {16{8'd16}},
    parameter integer C_FRAC      = 4,
    parameter integer Y_W         = 14,
    parameter integer E_W         = 16,
    parameter integer LEVEL_SHIFT = 7,
    parameter integer ZQ_W        = 22
) (
    input  wire                   clk,
    input  wire [        Y_W-1:0] y_even,
    input  wire [        Y_W-1:0] y_odd,
    input  wire [        E_W-1:0] ec_even,
    input  wire [        E_W-1:0] ec_odd,
    input  wire [        E_W-1:0] next_even,
    input  wire [        E_W-1:0] next_odd,
    input  wire                   silent,
    input  wire [            1:0] three_level,
    input  wire [   TAPS*C_W-1:0] coef,
    output wire [  HISTORY*3-1:0] history,
    output wire [ZQ_W-C_FRAC-1:0] zq_even,
    output wire [ZQ_W-C_FRAC-1:0] zq_odd
);

    localparam integer SYM_W = 3;
    localparam integer ROW_W = C_W + 1;
    localparam integer R_W = ((Y_W + 2 > E_W) ? (Y_W + 2) : E_W) + 2;
    localparam integer U_W = R_W - 2;
    localparam integer Q_SHIFT = LEVEL_SHIFT + 1 + C_FRAC;
    localparam integer Q_W = ZQ_W - Q_SHIFT;
    localparam integer CANDIDATES = 5;
    localparam [SYM_W-1:0] SYM_PLUS2 = 3'd2;
    localparam [SYM_W-1:0] SYM_PLUS1 = 3'd1;
    localparam [SYM_W-1:0] SYM_ZERO = 3'd0;
    localparam [SYM_W-1:0] SYM_MINUS1 = 3'b111;
    localparam [SYM_W-1:0] SYM_MINUS2 = 3'b110;

    // Used width of tap k, 8 bits per tap with tap 0 lowest
    function automatic integer tap_width;
        input integer tap;
        begin
            tap_width = $signed({24'd0, TAP_WIDTHS[8*tap+:8]});
        end
    endfunction

    // Sum of the sign offsets 2^W of taps first to TAPS - 1
    function automatic integer row_offsets;
        input integer first;
        integer j;
        begin
            row_offsets = 0;
            for (j = first; j < TAPS; j = j + 1) begin
                row_offsets = row_offsets + (1 << tap_width(j));
            end
        end
    endfunction

    // Sign-extension constants of the rows with their top bit inverted
    localparam integer EVEN_BIAS_VALUE = -((1 << (U_W + C_FRAC - 1)) + row_offsets(2));
    localparam integer ODD_BIAS_VALUE = -((1 << (U_W + C_FRAC - 1)) + row_offsets(3));
    localparam integer ONE_ROW_VALUE = -(1 << tap_width(1));
    localparam integer TWO_ROW_VALUE = -((1 << tap_width(1)) + (1 << tap_width(2)));
    localparam [ZQ_W-1:0] EVEN_BIAS = EVEN_BIAS_VALUE[ZQ_W-1:0];
    localparam [ZQ_W-1:0] ODD_BIAS = ODD_BIAS_VALUE[ZQ_W-1:0];
    localparam [ZQ_W-1:0] ONE_ROW_BIAS = ONE_ROW_VALUE[ZQ_W-1:0];
    localparam [ZQ_W-1:0] TWO_ROW_BIAS = TWO_ROW_VALUE[ZQ_W-1:0];
    localparam integer FIRST_ROW_VALUE = -(1 << tap_width(0));
    localparam [ZQ_W-1:0] FIRST_ROW_BIAS = FIRST_ROW_VALUE[ZQ_W-1:0];

    reg     [             U_W-1:0] u_even_reg;
    reg     [             U_W-1:0] u_odd_reg;
    reg                            silent_a_reg;
    reg     [                 1:0] three_a_reg;
    reg     [            ZQ_W-1:0] s_even_reg;
    reg     [            ZQ_W-1:0] s_odd_reg;
    reg                            silent_b_reg;
    reg     [                 1:0] three_b_reg;
    reg     [   HISTORY*SYM_W-1:0] history_reg;
    reg     [     ZQ_W-C_FRAC-1:0] zq_even_reg;
    reg     [     ZQ_W-C_FRAC-1:0] zq_odd_reg;

    wire    [             R_W-1:0] r_even;
    wire    [             R_W-1:0] r_odd;
    reg     [            ZQ_W-1:0] s_even;
    reg     [            ZQ_W-1:0] s_odd;
    wire    [             ROW_W:0] even_b1_row;
    wire    [             ROW_W:0] odd_b1_row;
    wire    [             ROW_W:0] odd_b2_row;
    wire    [            ZQ_W-1:0] base_even;
    reg     [            ZQ_W-1:0] base_odd;
    wire    [            ZQ_W-1:0] first_single;
    wire    [            ZQ_W-1:0] first_double;
    wire    [CANDIDATES*SYM_W-1:0] even_cand_dec;
    wire    [CANDIDATES*SYM_W-1:0] odd_cand_dec;
    reg     [           SYM_W-1:0] even_dec;
    reg     [           SYM_W-1:0] odd_dec;
    wire    [             ROW_W:0] even_b0_row;
    wire    [ CANDIDATES*ZQ_W-1:0] odd_cand;
    reg     [            ZQ_W-1:0] odd_zq;
    wire    [            ZQ_W-1:0] even_zq;

    integer                        k;
    genvar v;

    // Select 0, b or 2b and invert it for a positive decision. The top bit flags the missing +1.
    function automatic [ROW_W:0] feedback_row;
        input [C_W-1:0] coef_value;
        input [SYM_W-1:0] decision;
        input off;
        reg [ROW_W-1:0] magnitude;
        reg negate;
        begin
            if (off) begin
                magnitude = {ROW_W{1'b0}};
            end else if (decision[0]) begin
                magnitude = {coef_value[C_W-1], coef_value};
            end else if (decision[1]) begin
                magnitude = {coef_value, 1'b0};
            end else begin
                magnitude = {ROW_W{1'b0}};
            end
            negate = ~off & ~decision[2] & (decision[1] | decision[0]);
            feedback_row = {negate, magnitude ^ {ROW_W{negate}}};
        end
    endfunction

    // Row of a tap of used width w as an unsigned term, its sign bit w inverted. The coefficient
    // is sign-extended from w bits, so the bits above w are copies and drop out.
    function automatic [ZQ_W-1:0] row_term;
        input [ROW_W:0] row;
        input integer w;
        reg [ZQ_W-1:0] extended;
        begin
            extended = {{(ZQ_W - ROW_W) {row[ROW_W-1]}}, row[ROW_W-1:0]};
            row_term = (extended & ~({ZQ_W{1'b1}} << (w + 1))) ^ ({{(ZQ_W - 1) {1'b0}}, 1'b1} << w);
        end
    endfunction

    function automatic [ZQ_W-1:0] row_carry;
        input [ROW_W:0] row;
        begin
            row_carry = {{(ZQ_W - 1) {1'b0}}, row[ROW_W]};
        end
    endfunction

    // Slice on the bits above the half level step, ties upward
    function automatic [SYM_W-1:0] slice;
        input signed [Q_W-1:0] q;
        input three;
        begin
            if (three) begin
                if (q >= 2) begin
                    slice = SYM_PLUS2;
                end else if (q >= -2) begin
                    slice = SYM_ZERO;
                end else begin
                    slice = SYM_MINUS2;
                end
            end else if (q >= 3) begin
                slice = SYM_PLUS2;
            end else if (q >= 1) begin
                slice = SYM_PLUS1;
            end else if (q >= -1) begin
                slice = SYM_ZERO;
            end else if (q >= -3) begin
                slice = SYM_MINUS1;
            end else begin
                slice = SYM_MINUS2;
            end
        end
    endfunction

    // Subtract the estimates in sixteenth units and drop two bits
    assign r_even = {{(R_W - Y_W - 2) {y_even[Y_W-1]}}, y_even, 2'b00} - {{(R_W - E_W) {ec_even[E_W-1]}}, ec_even} -
        {{(R_W - E_W) {next_even[E_W-1]}}, next_even};
    assign r_odd = {{(R_W - Y_W - 2) {y_odd[Y_W-1]}}, y_odd, 2'b00} - {{(R_W - E_W) {ec_odd[E_W-1]}}, ec_odd} -
        {{(R_W - E_W) {next_odd[E_W-1]}}, next_odd};

    wire unused_fraction;

    assign unused_fraction = ^{r_even[1:0], r_odd[1:0], even_zq[C_FRAC-1:0], odd_zq[C_FRAC-1:0]};

    always @(posedge clk) begin
        u_even_reg   <= r_even[R_W-1:2];
        u_odd_reg    <= r_odd[R_W-1:2];
        silent_a_reg <= silent;
        three_a_reg  <= three_level;
    end

    // Sum u and the taps whose decisions are two clocks old as one tree
    always @(*) begin : sum_even
        reg [ROW_W:0] row;
        s_even = EVEN_BIAS + {{(ZQ_W - U_W - C_FRAC) {1'b0}}, ~u_even_reg[U_W-1], u_even_reg[U_W-2:0], {C_FRAC{1'b0}}};
        for (k = 2; k < TAPS; k = k + 1) begin
            row    = feedback_row(coef[k*C_W+:C_W], history_reg[(k-2)*SYM_W+:SYM_W], silent_a_reg);
            s_even = s_even + row_term(row, tap_width(k)) + row_carry(row);
        end
    end

    always @(*) begin : sum_odd
        reg [ROW_W:0] row;
        s_odd = ODD_BIAS + {{(ZQ_W - U_W - C_FRAC) {1'b0}}, ~u_odd_reg[U_W-1], u_odd_reg[U_W-2:0], {C_FRAC{1'b0}}};
        for (k = 3; k < TAPS; k = k + 1) begin
            row   = feedback_row(coef[k*C_W+:C_W], history_reg[(k-3)*SYM_W+:SYM_W], silent_a_reg);
            s_odd = s_odd + row_term(row, tap_width(k)) + row_carry(row);
        end
    end

    always @(posedge clk) begin
        s_even_reg   <= s_even;
        s_odd_reg    <= s_odd;
        silent_b_reg <= silent_a_reg;
        three_b_reg  <= three_a_reg;
    end

    // Add the taps whose decisions came out in the previous clock
    assign even_b1_row = feedback_row(coef[C_W+:C_W], history_reg[SYM_W+:SYM_W], silent_b_reg);
    assign odd_b1_row  = feedback_row(coef[C_W+:C_W], history_reg[0+:SYM_W], silent_b_reg);
    assign odd_b2_row  = feedback_row(coef[2*C_W+:C_W], history_reg[SYM_W+:SYM_W], silent_b_reg);
    assign base_even   = s_even_reg + ONE_ROW_BIAS + row_term(even_b1_row, tap_width(1)) + row_carry(even_b1_row);

    always @(*) begin
        base_odd = s_odd_reg + TWO_ROW_BIAS + row_term(odd_b1_row, tap_width(1)) + row_carry(odd_b1_row);
        base_odd = base_odd + row_term(odd_b2_row, tap_width(2)) + row_carry(odd_b2_row);
    end

    // Form the five candidates, one per value of the previous decision
    assign first_single = {{(ZQ_W - C_W) {coef[C_W-1]}}, coef[C_W-1:0]};
    assign first_double = {first_single[ZQ_W-2:0], 1'b0};

    generate
        for (v = 0; v < CANDIDATES; v = v + 1) begin : g_candidate
            wire [ZQ_W-1:0] even_sum;
            wire [ZQ_W-1:0] odd_sum;
            wire            unused_low;

            // Candidate v stands for the previous decision 2 - v
            if (v == 0) begin : g_plus2
                assign even_sum = base_even - first_double;
                assign odd_sum  = base_odd - first_double;
            end else if (v == 1) begin : g_plus1
                assign even_sum = base_even - first_single;
                assign odd_sum  = base_odd - first_single;
            end else if (v == 2) begin : g_zero
                assign even_sum = base_even;
                assign odd_sum  = base_odd;
            end else if (v == 3) begin : g_minus1
                assign even_sum = base_even + first_single;
                assign odd_sum  = base_odd + first_single;
            end else begin : g_minus2
                assign even_sum = base_even + first_double;
                assign odd_sum  = base_odd + first_double;
            end

            // Slice on the bits above the half level step only
            assign even_cand_dec[v*SYM_W+:SYM_W] = slice($signed(even_sum[ZQ_W-1:Q_SHIFT]), three_b_reg[0]);
            assign odd_cand_dec[v*SYM_W+:SYM_W]  = slice($signed(odd_sum[ZQ_W-1:Q_SHIFT]), three_b_reg[1]);
            assign odd_cand[v*ZQ_W+:ZQ_W]        = odd_sum;
            assign unused_low                    = ^even_sum[Q_SHIFT-1:0];
        end
    endgenerate

    // Select the even candidate by the last decision of the previous clock
    always @(*) begin
        case (silent_b_reg ? SYM_ZERO : history_reg[SYM_W-1:0])
            SYM_PLUS2: even_dec = even_cand_dec[0*SYM_W+:SYM_W];
            SYM_PLUS1: even_dec = even_cand_dec[1*SYM_W+:SYM_W];
            SYM_MINUS1: even_dec = even_cand_dec[3*SYM_W+:SYM_W];
            SYM_MINUS2: even_dec = even_cand_dec[4*SYM_W+:SYM_W];
            default: even_dec = silent_b_reg ? SYM_ZERO : even_cand_dec[2*SYM_W+:SYM_W];
        endcase
    end

    // Select the odd candidate by the even decision just made
    always @(*) begin
        case (even_dec)
            SYM_PLUS2: begin
                odd_dec = odd_cand_dec[0*SYM_W+:SYM_W];
                odd_zq  = odd_cand[0*ZQ_W+:ZQ_W];
            end
            SYM_PLUS1: begin
                odd_dec = odd_cand_dec[1*SYM_W+:SYM_W];
                odd_zq  = odd_cand[1*ZQ_W+:ZQ_W];
            end
            SYM_MINUS1: begin
                odd_dec = odd_cand_dec[3*SYM_W+:SYM_W];
                odd_zq  = odd_cand[3*ZQ_W+:ZQ_W];
            end
            SYM_MINUS2: begin
                odd_dec = odd_cand_dec[4*SYM_W+:SYM_W];
                odd_zq  = odd_cand[4*ZQ_W+:ZQ_W];
            end
            default: begin
                odd_dec = silent_b_reg ? SYM_ZERO : odd_cand_dec[2*SYM_W+:SYM_W];
                odd_zq  = odd_cand[2*ZQ_W+:ZQ_W];
            end
        endcase
    end

    // Add the selected first tap to the even base again, which keeps the wide candidates out of the
    // selection. The odd selection comes late, so its slicer input is the selected candidate itself.
    assign even_b0_row = feedback_row(coef[0+:C_W], history_reg[0+:SYM_W], silent_b_reg);
    assign even_zq = base_even + FIRST_ROW_BIAS + row_term(even_b0_row, tap_width(0)) + row_carry(even_b0_row);

    // Shift both decisions in, the odd one newest
    always @(posedge clk) begin
        history_reg <= {history_reg[(HISTORY-2)*SYM_W-1:0], even_dec, odd_dec};
        zq_even_reg <= even_zq[ZQ_W-1:C_FRAC];
        zq_odd_reg  <= odd_zq[ZQ_W-1:C_FRAC];
    end

    assign history = history_reg;
    assign zq_even = zq_even_reg;
    assign zq_odd  = zq_odd_reg;

endmodule
