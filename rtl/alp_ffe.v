// Feed-forward equalizer

`include "alp_defines.vh"

module alp_ffe (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [2*`ALP_FFE_X_W-1:0] x,
    input  wire [2*`ALP_EQERR_W-1:0] eq_err,
    input  wire [     `ALP_MU_W-1:0] mu,
    input  wire                      adapt,
    input  wire                      clear,
    input  wire                      hold_cursor,
    input  wire [               3:0] cfg_cursor,
    input  wire [  `ALP_FFE_C_W-1:0] cfg_init,
    input  wire [  `ALP_GROUP_W-1:0] grp_phase,
    input  wire                      op_sel,
    input  wire                      op_snapshot,
    input  wire                      op_preload,
    input  wire [   `ALP_XFER_W-1:0] pre_data,
    output wire                      cap_valid,
    output wire [  `ALP_GROUP_W-1:0] cap_group,
    output wire [   `ALP_XFER_W-1:0] cap_data,
    output wire [2*`ALP_FFE_Y_W-1:0] y,
    output wire                      cursor_sign,
    output wire [    `ALP_TILT_W-1:0] ffe_tilt,
    output wire                      sat_event
);

    localparam integer X_W = `ALP_FFE_X_W;
    localparam integer C_W = `ALP_FFE_C_W;
    localparam integer TAPS = `ALP_FFE_TAPS;
    localparam integer SUB_TAPS = TAPS / 2;
    localparam integer LANES = `ALP_FFE_LANES;
    localparam integer Y_W = `ALP_FFE_Y_W;
    localparam integer ERR_W = `ALP_EQERR_W;
    localparam integer WORD_W = `ALP_COEF_W;
    localparam integer COEF_FRAC = 11;
    localparam integer OUT_SHIFT = COEF_FRAC - `ALP_FFE_Y_FRAC;
    localparam integer SUB_W = X_W + C_W + 2;
    localparam integer SUM_W = X_W + C_W + 3;
    localparam integer SHIFTED_W = SUM_W - OUT_SHIFT;
    localparam integer ERR_LAT = `ALP_FFE_LAT + `ALP_DFE_LAT;
    localparam integer SIGN_BASE = ERR_LAT - 1;
    localparam integer SIGN_HIST = SIGN_BASE + SUB_TAPS;
    localparam integer LFSR_W = 16;
    localparam [LFSR_W-1:0] LFSR_SEED = 16'hACE1;
    localparam integer DITHER_W = LFSR_W + 1;
    localparam integer STEP_W = ERR_W + 1;
    localparam integer INPUT_LAT = 3;
    localparam integer FILL_W = 4;
    localparam integer FILL_CLOCKS = INPUT_LAT + SUB_TAPS + 2;
    localparam [FILL_W-1:0] FILL_LAST = FILL_CLOCKS[FILL_W-1:0];
    localparam integer CURSOR_SPAN = 16;

    // Sample lines, position 0 newest
    reg  [      SUB_TAPS*X_W-1:0] even_line_reg;
    reg  [      SUB_TAPS*X_W-1:0] odd_line_reg;
    reg  [SIGN_HIST-SUB_TAPS-1:0] even_sign_reg;

    // Subfilter operands and sums
    wire [  SUB_TAPS*(X_W+1)-1:0] summed_line;
    wire [      SUB_TAPS*C_W-1:0] even_coef;
    wire [      SUB_TAPS*C_W-1:0] odd_coef;
    wire [  SUB_TAPS*(C_W+1)-1:0] summed_coef;
    wire [             SUB_W-1:0] a_sum;
    wire [             SUB_W-1:0] b_sum;
    wire [             SUM_W-1:0] c_sum;
    wire [             SUM_W-1:0] even_sum;
    wire [         OUT_SHIFT-1:0] unused_even_fraction;
    reg  [         SHIFTED_W-1:0] even_shifted_reg;
    wire [             SUM_W-1:0] odd_part;
    wire                          odd_borrow;
    reg  [         SHIFTED_W-1:0] odd_high_reg;
    reg                           odd_borrow_reg;
    reg  [             SUB_W-1:0] b_sum_reg;

    // Output stage
    wire [         SHIFTED_W-1:0] odd_shifted;
    wire [               Y_W-1:0] even_clamped;
    wire [               Y_W-1:0] odd_clamped;
    wire                          even_over;
    wire                          odd_over;
    reg  [             2*Y_W-1:0] y_reg;

    // Coefficients and lanes
    wire [          TAPS*C_W-1:0] coef;
    wire [         LANES*C_W-1:0] read_data;
    wire [         LANES*C_W-1:0] write_next;
    wire [             LANES-1:0] lane_saturated;
    reg  [         LANES*C_W-1:0] write_data_reg;
    wire [       `ALP_GROUPS-1:0] group_write;
    wire                          preload;
    wire                          capture;
    wire                          write_any;
    wire                          adapt_only;
    wire [               C_W-1:0] post_value;
    wire [                   4:0] post_index;

    // Step scaling
    reg  [            LFSR_W-1:0] lfsr_reg;
    wire [             ERR_W-1:0] error_slot;
    wire [          DITHER_W-1:0] dither;
    wire [          DITHER_W-1:0] dithered;
    wire [          DITHER_W-1:0] scaled;
    wire [   DITHER_W-STEP_W-1:0] unused_scaled_high;
    wire [            STEP_W-1:0] step_pos;
    wire [         SIGN_HIST-1:0] even_sign;

    // Status and capture
    reg  [            FILL_W-1:0] fill_reg;
    reg  [       `ALP_GROUPS-1:0] group_loaded_reg;
    reg                           loaded_reg;
    wire                          filled;
    wire                          loaded;
    reg                           sat_reg;
    reg                           cap_valid_reg;
    reg  [      `ALP_GROUP_W-1:0] cap_group_reg;
    reg  [         LANES*C_W-1:0] cap_data_reg;

    genvar k;
    genvar l;

    wire unused_pre_data;

    assign unused_pre_data = ^pre_data[`ALP_XFER_W-1:LANES*WORD_W];

    // Shift the sample lines
    always @(posedge clk) begin
        even_line_reg <= {even_line_reg[(SUB_TAPS-1)*X_W-1:0], x[X_W-1:0]};
        odd_line_reg  <= {odd_line_reg[(SUB_TAPS-1)*X_W-1:0], x[2*X_W-1:X_W]};
        even_sign_reg <= {even_sign_reg[SIGN_HIST-SUB_TAPS-2:0], even_line_reg[SUB_TAPS*X_W-1]};
    end

    // Form the operands of the summed subfilter
    generate
        for (k = 0; k < SUB_TAPS; k = k + 1) begin : g_tap
            wire [X_W-1:0] even_x;
            wire [X_W-1:0] odd_x;
            wire [C_W-1:0] even_c;
            wire [C_W-1:0] odd_c;

            assign even_x = even_line_reg[k*X_W+:X_W];
            assign odd_x = odd_line_reg[k*X_W+:X_W];
            assign even_c = coef[(2*k)*C_W+:C_W];
            assign odd_c = coef[(2*k+1)*C_W+:C_W];

            assign even_coef[k*C_W+:C_W] = even_c;
            assign odd_coef[k*C_W+:C_W] = odd_c;
            assign summed_line[k*(X_W+1)+:X_W+1] = {even_x[X_W-1], even_x} + {odd_x[X_W-1], odd_x};
            assign summed_coef[k*(C_W+1)+:C_W+1] = {even_c[C_W-1], even_c} + {odd_c[C_W-1], odd_c};
        end
    endgenerate

    // Sum each subfilter in one tree
    alp_ffe_tree #(
        .TAPS (SUB_TAPS),
        .X_W  (X_W),
        .C_W  (C_W),
        .SUM_W(SUB_W)
    ) u_even_tree (
        .samples(even_line_reg),
        .coefs  (even_coef),
        .sum    (a_sum)
    );

    alp_ffe_tree #(
        .TAPS (SUB_TAPS),
        .X_W  (X_W),
        .C_W  (C_W),
        .SUM_W(SUB_W)
    ) u_odd_tree (
        .samples(odd_line_reg),
        .coefs  (odd_coef),
        .sum    (b_sum)
    );

    // Keep the summed subfilter modulo 2^SUM_W. The odd output always fits SUM_W bits, so the
    // dropped high bits cancel exactly.
    alp_ffe_tree #(
        .TAPS (SUB_TAPS),
        .X_W  (X_W + 1),
        .C_W  (C_W + 1),
        .SUM_W(SUM_W)
    ) u_summed_tree (
        .samples(summed_line),
        .coefs  (summed_coef),
        .sum    (c_sum)
    );

    // Combine into even output and odd partial sum
    assign even_sum = {a_sum[SUB_W-1], a_sum} + {b_sum_reg[SUB_W-1], b_sum_reg};
    assign unused_even_fraction = even_sum[OUT_SHIFT-1:0];
    assign odd_part = c_sum - {a_sum[SUB_W-1], a_sum};

    // Keep only the borrow of the odd fraction bits. The high part of C - A and all of B go on,
    // because B is also the delayed term of the next even output.
    assign odd_borrow = odd_part[OUT_SHIFT-1:0] < b_sum[OUT_SHIFT-1:0];

    always @(posedge clk) begin
        even_shifted_reg <= even_sum[SUM_W-1:OUT_SHIFT];
        odd_high_reg     <= odd_part[SUM_W-1:OUT_SHIFT];
        odd_borrow_reg   <= odd_borrow;
        b_sum_reg        <= b_sum;
    end

    assign odd_shifted = odd_high_reg - {b_sum_reg[SUB_W-1], b_sum_reg[SUB_W-1:OUT_SHIFT]} -
        {{(SHIFTED_W - 1) {1'b0}}, odd_borrow_reg};

    // Saturate once at the output
    alp_ffe_clamp #(
        .IN_W (SHIFTED_W),
        .OUT_W(Y_W)
    ) u_even_clamp (
        .value    (even_shifted_reg),
        .clamped  (even_clamped),
        .saturated(even_over)
    );

    alp_ffe_clamp #(
        .IN_W (SHIFTED_W),
        .OUT_W(Y_W)
    ) u_odd_clamp (
        .value    (odd_shifted),
        .clamped  (odd_clamped),
        .saturated(odd_over)
    );

    always @(posedge clk) begin
        y_reg <= {odd_clamped, even_clamped};
    end

    assign y = y_reg;

    // Coefficient bank
    alp_coef_bank #(
        .TAPS (TAPS),
        .WIDTH(C_W)
    ) u_bank (
        .clk        (clk),
        .test_enable(1'b0),
        .group_write(group_write),
        .write_data (write_data_reg),
        .coef       (coef)
    );

    // Read the sign of the cursor tap. A cursor past the last tap reads as positive.
    wire [CURSOR_SPAN-1:0] tap_negative;

    generate
        for (k = 0; k < CURSOR_SPAN; k = k + 1) begin : g_tap_sign
            if (k < TAPS) begin : g_in_bank
                assign tap_negative[k] = coef[k*C_W+C_W-1];
            end else begin : g_past
                assign tap_negative[k] = 1'b0;
            end
        end
    endgenerate

    assign cursor_sign = tap_negative[cfg_cursor];

    // Export the tilt around the cursor for the timing anchor. Entry k + 1 holds tap k, and taps
    // outside the bank read as zero.
    wire [C_W-1:0] tilt_tap      [0:CURSOR_SPAN+1];
    wire [    4:0] tilt_pre_index;
    wire [    4:0] tilt_post_index;

    generate
        for (k = 0; k < CURSOR_SPAN + 2; k = k + 1) begin : g_tilt_tap
            if (k >= 1 && k <= TAPS) begin : g_in_bank
                assign tilt_tap[k] = coef[(k-1)*C_W+:C_W];
            end else begin : g_outside
                assign tilt_tap[k] = {C_W{1'b0}};
            end
        end
    endgenerate

    assign tilt_pre_index = {1'b0, cfg_cursor};
    assign tilt_post_index = {1'b0, cfg_cursor} + 5'd2;

    // Negate the difference on a negative cursor, so the tilt keeps the sign it has on an upright
    // FFE. The sign selects after the tap select, because the cursor sign also feeds the baseline
    // loop and cannot take the load of the tap indices.
    wire [`ALP_TILT_W-1:0] tilt_difference;

    assign tilt_difference = {tilt_tap[tilt_pre_index][C_W-1], tilt_tap[tilt_pre_index]} -
                             {tilt_tap[tilt_post_index][C_W-1], tilt_tap[tilt_post_index]};

    // Register the tilt, because the tap select and the anchor arithmetic behind it do not fit
    // one clock. The taps move slowly, so the extra clock does not matter to the anchor.
    reg [`ALP_TILT_W-1:0] tilt_reg;

    always @(posedge clk) begin
        tilt_reg <= cursor_sign ? {`ALP_TILT_W{1'b0}} - tilt_difference : tilt_difference;
    end

    assign ffe_tilt = tilt_reg;

    // Decode the slot. Writes are held off in reset, so the bank keeps its values.
    assign preload    = op_sel & op_preload;
    assign capture    = op_sel & op_snapshot;
    assign write_any  = rst_n & (preload | clear | adapt);
    assign adapt_only = adapt & ~preload & ~clear;

    generate
        for (k = 0; k < `ALP_GROUPS; k = k + 1) begin : g_group_write
            assign group_write[k] = write_any & (grp_phase == k);
        end
    endgenerate

    // Form the clear value of the tap after the cursor, -(cfg_init >>> 1). A cursor on the last tap
    // puts post_index past the bank, so no tap takes it.
    assign post_value = {C_W{1'b0}} - {cfg_init[C_W-1], cfg_init[C_W-1:1]};
    assign post_index = {1'b0, cfg_cursor} + 5'd1;

    // Scale the error of this slot with dither
    assign error_slot = grp_phase[0] ? eq_err[2*ERR_W-1:ERR_W] : eq_err[ERR_W-1:0];
    assign dither = {2'b00, lfsr_reg[LFSR_W-2:0] & ~({(LFSR_W - 1) {1'b1}} << mu)};
    assign dithered = {{(DITHER_W - ERR_W) {error_slot[ERR_W-1]}}, error_slot} + dither;
    assign scaled = $unsigned($signed(dithered) >>> mu);
    assign unused_scaled_high = scaled[DITHER_W-1:STEP_W];
    assign step_pos = scaled[STEP_W-1:0];

    // Advance the dither register
    always @(posedge clk) begin
        if (!rst_n) begin
            lfsr_reg <= LFSR_SEED;
        end else begin
            lfsr_reg <= {lfsr_reg[LFSR_W-2:0], lfsr_reg[15] ^ lfsr_reg[13] ^ lfsr_reg[12] ^ lfsr_reg[10]};
        end
    end

    // Collect sample signs, position p holds the even sample of p + 1 clocks ago
    generate
        for (k = 0; k < SIGN_HIST; k = k + 1) begin : g_sign
            if (k < SUB_TAPS) begin : g_line
                assign even_sign[k] = even_line_reg[k*X_W+X_W-1];
            end else begin : g_extra
                assign even_sign[k] = even_sign_reg[k-SUB_TAPS];
            end
        end
    endgenerate

    // Update lanes
    generate
        for (l = 0; l < LANES; l = l + 1) begin : g_lane
            wire [   C_W-1:0] read_value;
            wire [   C_W-1:0] adapted;
            wire [   C_W-1:0] preload_value;
            wire              preload_saturated;
            wire [   C_W-1:0] clear_value;
            wire              negative;
            wire              subtract;
            wire [STEP_W-1:0] step_term;
            wire [     C_W:0] adapt_sum;
            wire              adapt_saturated;
            wire [       3:0] tap_index;
            wire [       1:0] lane_index;
            reg  [   C_W-1:0] group_value;

            assign lane_index = l;
            assign tap_index  = {lane_index, grp_phase};

            // Read tap 4l + g
            always @(*) begin
                case (grp_phase)
                    2'd0: group_value = coef[(4*l)*C_W+:C_W];
                    2'd1: group_value = coef[(4*l+1)*C_W+:C_W];
                    2'd2: group_value = coef[(4*l+2)*C_W+:C_W];
                    default: group_value = coef[(4*l+3)*C_W+:C_W];
                endcase
            end

            assign read_value = group_value;

            // Step against the sign of the sample that met tap 4l + g. A subtraction inverts the
            // step and adds the one as a carry, so no lane needs its own negation.
            assign negative = grp_phase[1] ? even_sign[SIGN_BASE+2*l+1] : even_sign[SIGN_BASE+2*l];
            assign subtract = ~negative;
            assign step_term = step_pos ^ {STEP_W{subtract}};
            assign adapt_sum = {read_value[C_W-1], read_value} +
                {{(C_W + 1 - STEP_W) {step_term[STEP_W-1]}}, step_term} + {{C_W{1'b0}}, subtract};

            // Saturate the adapted value
            assign adapt_saturated = adapt_sum[C_W] ^ adapt_sum[C_W-1];
            assign adapted = adapt_saturated ? {adapt_sum[C_W], {(C_W - 1) {~adapt_sum[C_W]}}} : adapt_sum[C_W-1:0];

            alp_ffe_clamp #(
                .IN_W (WORD_W),
                .OUT_W(C_W)
            ) u_preload_clamp (
                .value    (pre_data[l*WORD_W+:WORD_W]),
                .clamped  (preload_value),
                .saturated(preload_saturated)
            );

            wire unused_preload_saturated;

            assign unused_preload_saturated = preload_saturated;

            // Load the cursor and the tap after it
            assign clear_value = (tap_index == cfg_cursor) ? cfg_init :
                ({1'b0, tap_index} == post_index) ? post_value : {C_W{1'b0}};

            // Keep the cursor tap while it is held
            wire held;

            assign held = hold_cursor & (tap_index == cfg_cursor);

            // Pick by slot priority
            assign write_next[l*C_W+:C_W] = preload ? preload_value : clear ? clear_value :
                held ? read_value : adapted;
            assign lane_saturated[l] = adapt_saturated & ~held;
            assign read_data[l*C_W+:C_W] = read_value;
        end
    endgenerate

    // Load the write registers every clock. The bank takes them only in a gated group.
    always @(posedge clk) begin
        write_data_reg <= write_next;
        cap_data_reg   <= read_data;
        cap_group_reg  <= grp_phase;
    end

    // Count the clocks after reset that refill the converter control pipeline, the sample lines and the
    // output register, and mark each group once a clear or preload has written it
    always @(posedge clk) begin
        if (!rst_n) begin
            fill_reg         <= {FILL_W{1'b0}};
            group_loaded_reg <= {`ALP_GROUPS{1'b0}};
            loaded_reg       <= 1'b0;
        end else begin
            if (!filled) begin
                fill_reg <= fill_reg + 1'b1;
            end
            group_loaded_reg <= group_loaded_reg | (group_write & {`ALP_GROUPS{preload | clear}});
            loaded_reg       <= loaded;
        end
    end

    assign filled = fill_reg == FILL_LAST;
    assign loaded = &group_loaded_reg;

    // Report saturation only of values formed from loaded coefficients and post-reset samples, because
    // the lines, the output stage and the bank hold no defined value after power-up
    always @(posedge clk) begin
        if (!rst_n) begin
            sat_reg       <= 1'b0;
            cap_valid_reg <= 1'b0;
        end else begin
            sat_reg       <= ((even_over | odd_over) & loaded_reg & filled) |
                             (adapt_only & loaded & (|lane_saturated));
            cap_valid_reg <= capture;
        end
    end

    assign sat_event = sat_reg;

    // Drive the capture bus only when selected
    assign cap_valid = cap_valid_reg;
    assign cap_group = cap_valid_reg ? cap_group_reg : {`ALP_GROUP_W{1'b0}};

    generate
        for (l = 0; l < `ALP_XFER_LANES; l = l + 1) begin : g_capture
            if (l < LANES) begin : g_used
                assign cap_data[l*WORD_W+:WORD_W] = cap_valid_reg ?
                    {{(WORD_W - C_W) {cap_data_reg[l*C_W+C_W-1]}}, cap_data_reg[l*C_W+:C_W]} :
                    {WORD_W{1'b0}};
            end else begin : g_unused
                assign cap_data[l*WORD_W+:WORD_W] = {WORD_W{1'b0}};
            end
        end
    endgenerate

endmodule
