// Subtraction point, DFE and slicer

`include "alp_defines.vh"
`include "alp_dfe_taper.vh"

module alp_dfe #(
    parameter integer BUILD_T = 0
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [2*`ALP_FFE_Y_W-1:0] y,
    input  wire [ 2*`ALP_CANC_W-1:0] ec_est,
    input  wire [ 2*`ALP_CANC_W-1:0] next_est,
    input  wire [     `ALP_MU_W-1:0] mu,
    input  wire                      adapt,
    input  wire                      clear,
    input  wire                      far_silent,
    input  wire [               1:0] five_level,
    input  wire [               3:0] err_shift,
    input  wire                      cfg_mode_100tx,
    input  wire [  `ALP_GROUP_W-1:0] grp_phase,
    input  wire                      op_sel,
    input  wire                      op_snapshot,
    input  wire                      op_preload,
    input  wire [   `ALP_XFER_W-1:0] pre_data,
    output wire                      cap_valid,
    output wire [  `ALP_GROUP_W-1:0] cap_group,
    output wire [   `ALP_XFER_W-1:0] cap_data,
    output wire [  2*`ALP_SYM_W-1:0] dec_sym,
    output wire [ 2*`ALP_SOFT_W-1:0] dec_soft,
    output wire [2*`ALP_EQERR_W-1:0] eq_err,
    output wire [ 2*`ALP_CERR_W-1:0] canc_err,
    output wire                      sat_event
);

    localparam integer TAPS = `ALP_DFE_TAPS;
    localparam integer C_W = `ALP_DFE_C_W;
    localparam integer LANES = `ALP_DFE_LANES;
    localparam integer Y_W = `ALP_FFE_Y_W;
    localparam integer E_W = `ALP_CANC_W;
    localparam integer Z_W = `ALP_EQ_W;
    localparam integer ERR_W = `ALP_EQERR_W;
    localparam integer CERR_W = `ALP_CERR_W;
    localparam integer SYM_W = `ALP_SYM_W;
    localparam integer SOFT_W = `ALP_SOFT_W;
    localparam integer WORD_W = `ALP_COEF_W;
    localparam integer LEVEL_SHIFT = `ALP_LEVEL_SHIFT;
    localparam integer C_FRAC = `ALP_DFE_C_FRAC;
    localparam [8*LANES-1:0] LANE_WIDTHS = `ALP_DFE_SEG_WIDTHS;

    // Used width of the taps of lane l, which are taps 4l to 4l + 3
    function automatic integer lane_width;
        input integer lane;
        begin
            lane_width = $signed({24'd0, LANE_WIDTHS[8*lane+:8]});
        end
    endfunction

    // Offset of lane l in the packed write and capture registers
    function automatic integer lane_offset;
        input integer lane;
        integer j;
        begin
            lane_offset = 0;
            for (j = 0; j < lane; j = j + 1) begin
                lane_offset = lane_offset + lane_width(j);
            end
        end
    endfunction

    // Widths per tap for the feedback trees
    function automatic [8*TAPS-1:0] tap_widths;
        input integer taps;
        integer j;
        begin
            tap_widths = {(8 * TAPS) {1'b0}};
            for (j = 0; j < taps; j = j + 1) begin
                tap_widths[8*j+:8] = LANE_WIDTHS[8*(j/`ALP_GROUPS)+:8];
            end
        end
    endfunction

    localparam integer U_W = ((Y_W + 2 > E_W) ? (Y_W + 2) : E_W);

    // Largest magnitude of 16 u minus the tap sum, with every tap at the end of its own range
    function automatic integer sum_bound;
        input integer taps;
        integer j;
        begin
            sum_bound = 1 << (U_W + C_FRAC - 1);
            for (j = 0; j < taps; j = j + 1) begin
                sum_bound = sum_bound + (2 << (lane_width(j / `ALP_GROUPS) - 1));
            end
        end
    endfunction

    localparam integer BANK_W = lane_offset(LANES);
    localparam [8*TAPS-1:0] TAP_WIDTHS = tap_widths(TAPS);
    localparam integer ZQ_W = $clog2(sum_bound(TAPS) + 1) + 1;
    localparam integer ZQ_Q_W = ZQ_W - C_FRAC;
    localparam integer FRAC = 2;
    localparam integer SOFT_SHIFT = FRAC + 2;
    localparam integer HISTORY = TAPS + 1;
    localparam integer LFSR_W = 16;
    localparam [LFSR_W-1:0] LFSR_SEED = 16'h1D0F;
    localparam integer Q_W = ERR_W + C_FRAC;

    // Feedback and slicer
    wire [     HISTORY*SYM_W-1:0] history;
    wire [            ZQ_Q_W-1:0] zq_even;
    wire [            ZQ_Q_W-1:0] zq_odd;
    wire [                   1:0] three_level;
    wire [                   1:0] z_saturated;
    wire [          2*CERR_W-1:0] canc_err_next;
    reg  [          2*CERR_W-1:0] canc_err_reg;

    // Coefficients and lanes
    wire [          TAPS*C_W-1:0] coef;
    wire [`ALP_GROUPS*BANK_W-1:0] bank_coef;
    wire [            BANK_W-1:0] read_data;
    wire [            BANK_W-1:0] write_next;
    wire [             LANES-1:0] lane_saturated;
    reg  [            BANK_W-1:0] write_data_reg;
    wire [       `ALP_GROUPS-1:0] group_write;
    wire                          preload;
    wire                          capture;
    wire                          write_any;
    wire                          adapt_only;

    // Step scaling
    reg  [            LFSR_W-1:0] lfsr_reg;
    wire [             ERR_W-1:0] error_slot;
    wire [               Q_W-1:0] error_wide;
    wire [               Q_W-1:0] dither_sum;
    wire [               Q_W-1:0] dither_carries;
    wire                          dither_carry;
    wire [               Q_W-1:0] shifted_error;

    // Status and capture
    reg  [       `ALP_GROUPS-1:0] group_loaded_reg;
    reg  [                   1:0] loaded_reg;
    wire                          loaded;
    reg                           sat_reg;
    reg                           cap_valid_reg;
    reg  [      `ALP_GROUP_W-1:0] cap_group_reg;
    reg  [            BANK_W-1:0] cap_data_reg;

    genvar k;
    genvar l;

    wire unused_pre_data;
    wire unused_history;

    // Odd history positions above the first feed the core alone
    assign unused_pre_data = ^pre_data[`ALP_XFER_W-1:LANES*WORD_W];
    assign unused_history  = ^history;

    // Select the slicer levels per symbol
    generate
        if (BUILD_T != 0) begin : g_mode_100tx
            assign three_level = ~five_level | {2{cfg_mode_100tx}};
        end else begin : g_gigabit
            wire unused_mode_100tx;

            assign unused_mode_100tx = cfg_mode_100tx;
            assign three_level       = ~five_level;
        end
    endgenerate

    // Subtraction point, unrolled feedback and slicer
    alp_dfe_core #(
        .TAPS       (TAPS),
        .HISTORY    (HISTORY),
        .C_W        (C_W),
        .TAP_WIDTHS (TAP_WIDTHS),
        .C_FRAC     (C_FRAC),
        .Y_W        (Y_W),
        .E_W        (E_W),
        .LEVEL_SHIFT(LEVEL_SHIFT),
        .ZQ_W       (ZQ_W)
    ) u_core (
        .clk        (clk),
        .y_even     (y[Y_W-1:0]),
        .y_odd      (y[2*Y_W-1:Y_W]),
        .ec_even    (ec_est[E_W-1:0]),
        .ec_odd     (ec_est[2*E_W-1:E_W]),
        .next_even  (next_est[E_W-1:0]),
        .next_odd   (next_est[2*E_W-1:E_W]),
        .silent     (far_silent),
        .three_level(three_level),
        .coef       (coef),
        .history    (history),
        .zq_even    (zq_even),
        .zq_odd     (zq_odd)
    );

    assign dec_sym = {history[0+:SYM_W], history[SYM_W+:SYM_W]};

    // Form soft values, slicer errors and canceller errors
    generate
        for (k = 0; k < 2; k = k + 1) begin : g_output
            wire        [ZQ_Q_W-1:0] zq;
            wire        [ SYM_W-1:0] decision;
            wire        [   Z_W-1:0] z;
            wire        [SOFT_W-1:0] soft_value;
            wire                     soft_saturated;
            wire signed [ZQ_Q_W-1:0] residual;
            wire signed [ZQ_Q_W-1:0] shifted;
            wire        [CERR_W-1:0] canc_value;
            wire                     canc_saturated;

            assign zq       = k ? zq_odd : zq_even;
            assign decision = history[(1-k)*SYM_W+:SYM_W];

            alp_ffe_clamp #(
                .IN_W (ZQ_Q_W - FRAC),
                .OUT_W(Z_W)
            ) u_z_clamp (
                .value    (zq[ZQ_Q_W-1:FRAC]),
                .clamped  (z),
                .saturated(z_saturated[k])
            );

            alp_ffe_clamp #(
                .IN_W (ZQ_Q_W - SOFT_SHIFT),
                .OUT_W(SOFT_W)
            ) u_soft_clamp (
                .value    (zq[ZQ_Q_W-1:SOFT_SHIFT]),
                .clamped  (soft_value),
                .saturated(soft_saturated)
            );

            assign dec_soft[k*SOFT_W+:SOFT_W] = soft_value;

            // Subtract the level, which changes only the bits above the level step
            assign eq_err[k*ERR_W+LEVEL_SHIFT+:ERR_W-LEVEL_SHIFT] =
                z[Z_W-1:LEVEL_SHIFT] - {{(ERR_W - LEVEL_SHIFT - SYM_W) {decision[SYM_W-1]}}, decision};
            assign eq_err[k*ERR_W+:LEVEL_SHIFT] = z[LEVEL_SHIFT-1:0];

            // Take the level off the exact slicer input, then shift and saturate
            assign residual[ZQ_Q_W-1:LEVEL_SHIFT+FRAC] =
                zq[ZQ_Q_W-1:LEVEL_SHIFT+FRAC] - {{(ZQ_Q_W - LEVEL_SHIFT - FRAC - SYM_W) {decision[SYM_W-1]}}, decision};
            assign residual[LEVEL_SHIFT+FRAC-1:0] = zq[LEVEL_SHIFT+FRAC-1:0];
            assign shifted = residual >>> err_shift;

            alp_ffe_clamp #(
                .IN_W (ZQ_Q_W),
                .OUT_W(CERR_W)
            ) u_canc_clamp (
                .value    ($unsigned(shifted)),
                .clamped  (canc_value),
                .saturated(canc_saturated)
            );

            assign canc_err_next[k*CERR_W+:CERR_W] = canc_value;

            wire unused_saturated;

            assign unused_saturated = soft_saturated | canc_saturated;
        end
    endgenerate

    always @(posedge clk) begin
        canc_err_reg <= canc_err_next;
    end

    assign canc_err = canc_err_reg;

    // Coefficient banks, one per lane at the lane's used width
    generate
        for (l = 0; l < LANES; l = l + 1) begin : g_bank
            localparam integer W = lane_width(l);
            localparam integer OFFSET = lane_offset(l);

            wire [`ALP_GROUPS*W-1:0] lane_coef;

            assign bank_coef[`ALP_GROUPS*OFFSET+:`ALP_GROUPS*W] = lane_coef;

            alp_coef_bank #(
                .TAPS (`ALP_GROUPS),
                .WIDTH(W)
            ) u_bank (
                .clk        (clk),
                .test_enable(1'b0),
                .group_write(group_write),
                .write_data (write_data_reg[OFFSET+:W]),
                .coef       (lane_coef)
            );

            // Sign-extend taps 4l to 4l + 3 to the full width
            for (k = 0; k < `ALP_GROUPS; k = k + 1) begin : g_tap
                if (W < C_W) begin : g_narrow
                    assign coef[(l*`ALP_GROUPS+k)*C_W+:C_W] = {{(C_W - W) {lane_coef[k*W+W-1]}}, lane_coef[k*W+:W]};
                end else begin : g_full
                    assign coef[(l*`ALP_GROUPS+k)*C_W+:C_W] = lane_coef[k*W+:W];
                end
            end
        end
    endgenerate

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

    // Scale the error of this slot in coefficient LSBs. The dithered step (e + r) >>> mu equals
    // (e >>> mu) plus the carry into bit mu of e + lfsr, so the carries are formed before the step
    // exponent arrives and the lanes add the selected one as their carry-in.
    assign error_slot = grp_phase[0] ? eq_err[2*ERR_W-1:ERR_W] : eq_err[ERR_W-1:0];
    assign error_wide = {error_slot, {C_FRAC{1'b0}}};
    assign dither_sum = error_wide + {{(Q_W - LFSR_W + 1) {1'b0}}, lfsr_reg[LFSR_W-2:0]};
    assign dither_carries = dither_sum ^ error_wide ^ {{(Q_W - LFSR_W + 1) {1'b0}}, lfsr_reg[LFSR_W-2:0]};
    assign dither_carry = dither_carries[mu];
    assign shifted_error = $unsigned($signed(error_wide) >>> mu);

    // Advance the dither register
    always @(posedge clk) begin
        if (!rst_n) begin
            lfsr_reg <= LFSR_SEED;
        end else begin
            lfsr_reg <= {lfsr_reg[LFSR_W-2:0], lfsr_reg[15] ^ lfsr_reg[13] ^ lfsr_reg[12] ^ lfsr_reg[10]};
        end
    end

    // Update lanes
    generate
        for (l = 0; l < LANES; l = l + 1) begin : g_lane
            localparam integer W = lane_width(l);
            localparam integer OFFSET = lane_offset(l);

            wire [    W-1:0] read_value;
            wire [    W-1:0] adapted;
            wire [    W-1:0] preload_value;
            wire             preload_saturated;
            wire [SYM_W-1:0] decision;
            wire             adapt_saturated;
            reg  [    W-1:0] group_value;

            localparam integer SUM_W = ((W > Q_W) ? W : Q_W) + 1;
            localparam integer RESULT_W = SUM_W + 1;

            reg  [   SUM_W-1:0] operand_read;
            reg  [   SUM_W-1:0] operand_step;
            reg                 carry_in;
            reg                 doubled;
            wire [   SUM_W-1:0] partial_sum;
            wire [RESULT_W-1:0] full_sum;
            wire                fits;

            // Read tap 4l + g
            always @(*) begin
                case (grp_phase)
                    2'd0: group_value = bank_coef[`ALP_GROUPS*OFFSET+:W];
                    2'd1: group_value = bank_coef[`ALP_GROUPS*OFFSET+W+:W];
                    2'd2: group_value = bank_coef[`ALP_GROUPS*OFFSET+2*W+:W];
                    default: group_value = bank_coef[`ALP_GROUPS*OFFSET+3*W+:W];
                endcase
            end

            assign read_value = group_value;

            // Take the decision that met tap 4l + g in the error of this slot
            assign decision   = grp_phase[1] ? history[(4*l+4)*SYM_W+:SYM_W] : history[(4*l+2)*SYM_W+:SYM_W];

            // Add the step times the decision. A doubled step adds to the read value halved, which
            // keeps its lowest bit, and a negative one adds the inverted step with the inverted carry.
            always @(*) begin
                operand_read = {{(SUM_W - W) {read_value[W-1]}}, read_value};
                operand_step = {{(SUM_W - Q_W) {shifted_error[Q_W-1]}}, shifted_error};
                carry_in     = dither_carry;
                doubled      = 1'b0;
                case (decision)
                    3'd1: begin
                    end
                    3'd2: begin
                        operand_read = {{(SUM_W - W + 1) {read_value[W-1]}}, read_value[W-1:1]};
                        doubled      = 1'b1;
                    end
                    3'b111: begin
                        operand_step = ~operand_step;
                        carry_in     = ~dither_carry;
                    end
                    3'b110: begin
                        operand_read = {{(SUM_W - W + 1) {read_value[W-1]}}, read_value[W-1:1]};
                        operand_step = ~operand_step;
                        carry_in     = ~dither_carry;
                        doubled      = 1'b1;
                    end
                    default: begin
                        operand_step = {SUM_W{1'b0}};
                        carry_in     = 1'b0;
                    end
                endcase
            end

            assign partial_sum = operand_read + operand_step + {{(SUM_W - 1) {1'b0}}, carry_in};
            assign full_sum = doubled ? {partial_sum, read_value[0]} : {partial_sum[SUM_W-1], partial_sum};

            // Saturate to the used width of the lane
            assign fits = full_sum[RESULT_W-1:W-1] == {(RESULT_W - W + 1) {full_sum[RESULT_W-1]}};
            assign adapted = fits ? full_sum[W-1:0] : {full_sum[RESULT_W-1], {(W - 1) {~full_sum[RESULT_W-1]}}};
            assign adapt_saturated = ~fits;

            alp_ffe_clamp #(
                .IN_W (WORD_W),
                .OUT_W(W)
            ) u_preload_clamp (
                .value    (pre_data[l*WORD_W+:WORD_W]),
                .clamped  (preload_value),
                .saturated(preload_saturated)
            );

            wire unused_preload_saturated;

            assign unused_preload_saturated = preload_saturated;

            // Pick by slot priority
            assign write_next[OFFSET+:W] = preload ? preload_value : clear ? {W{1'b0}} : adapted;
            assign lane_saturated[l] = adapt_saturated;
            assign read_data[OFFSET+:W] = read_value;
        end
    endgenerate

    // Load the write registers every clock. The bank takes them only in a gated group.
    always @(posedge clk) begin
        write_data_reg <= write_next;
        cap_data_reg   <= read_data;
        cap_group_reg  <= grp_phase;
    end

    // Mark each group once a clear or preload has written it after reset
    always @(posedge clk) begin
        if (!rst_n) begin
            group_loaded_reg <= {`ALP_GROUPS{1'b0}};
            loaded_reg       <= 2'b00;
        end else begin
            group_loaded_reg <= group_loaded_reg | (group_write & {`ALP_GROUPS{preload | clear}});
            loaded_reg       <= {loaded_reg[0], loaded};
        end
    end

    assign loaded = &group_loaded_reg;

    // Count saturation only on values formed from loaded coefficients, because the
    // datapath registers and the bank hold no defined value after power-up.
    always @(posedge clk) begin
        if (!rst_n) begin
            sat_reg       <= 1'b0;
            cap_valid_reg <= 1'b0;
        end else begin
            sat_reg       <= ((|z_saturated) & loaded_reg[1]) | (adapt_only & loaded & (|lane_saturated));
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
                localparam integer W = lane_width(l);
                localparam integer OFFSET = lane_offset(l);

                wire [WORD_W-1:0] word;

                if (W < WORD_W) begin : g_narrow
                    assign word = {{(WORD_W - W) {cap_data_reg[OFFSET+W-1]}}, cap_data_reg[OFFSET+:W]};
                end else begin : g_full
                    assign word = cap_data_reg[OFFSET+:W];
                end

                assign cap_data[l*WORD_W+:WORD_W] = cap_valid_reg ? word : {WORD_W{1'b0}};
            end else begin : g_unused
                assign cap_data[l*WORD_W+:WORD_W] = {WORD_W{1'b0}};
            end
        end
    endgenerate

endmodule
