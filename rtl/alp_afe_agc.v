// Gain control of one pair

`include "alp_defines.vh"

module alp_afe_agc (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [  `ALP_ADC_W-1:0] rx_dc_even,
    input  wire [`ALP_FFE_X_W-1:0] ffe_x_even,
    input  wire                    clip_any,
    input  wire [   `ALP_MU_W-1:0] agc_mu,
    input  wire                    agc_clear,
    input  wire                    agc_meas_echo,
    input  wire                    agc_meas_far,
    input  wire                    agc_set,
    input  wire                    fine_run,
    input  wire                    held_load,
    input  wire [  `ALP_PGA_W-1:0] held_pga,
    input  wire [ `ALP_FINE_W-1:0] held_fine,
    input  wire [            15:0] cfg_agc_target,
    input  wire                    cfg_pga_manual_en,
    input  wire [  `ALP_PGA_W-1:0] cfg_pga_manual,
    output wire [  `ALP_PGA_W-1:0] pga_code,
    output wire [ `ALP_FINE_W-1:0] fine_gain,
    output wire                    agc_settled,
    output wire                    sat_event
);

    localparam integer SAMPLE_W = `ALP_ADC_W;
    localparam integer PGA_W = `ALP_PGA_W;
    localparam integer FINE_W = `ALP_FINE_W;
    localparam integer FINE_FRAC = 8;
    localparam integer FINE_ACC_W = FINE_W + FINE_FRAC;
    localparam integer SQUARE_W = 2 * SAMPLE_W - 1;
    localparam integer POWER_FRAC = 6;
    localparam integer POWER_W = SQUARE_W + POWER_FRAC;
    localparam integer LOG_IN_W = POWER_W + 1;
    localparam [4:0] LOG_TOP = 5'd25;
    localparam integer LOG_W = 9;
    localparam integer LOG_SUM_W = LOG_W + 2;
    localparam integer MOVE_W = 6;
    localparam integer SCALE_W = FINE_W + 1;
    localparam integer RATIO_W = 12;
    localparam integer COUNT_W = 6;
    localparam [COUNT_W-1:0] SCALE_LAST = 6'd11;
    localparam [COUNT_W-1:0] SETTLE_LAST = 6'd31;
    localparam integer TARGET_W = 16;
    localparam [PGA_W-1:0] PGA_MAX = 5'd31;
    localparam [FINE_ACC_W-1:0] FINE_ONE = 20'd1 << (`ALP_FINE_FRAC + FINE_FRAC);

    // Step states
    localparam [2:0] ST_IDLE = 3'd0;
    localparam [2:0] ST_LOG_ECHO = 3'd1;
    localparam [2:0] ST_CODE = 3'd2;
    localparam [2:0] ST_SCALE = 3'd3;
    localparam [2:0] ST_SETTLE = 3'd4;
    localparam [2:0] ST_TARGET = 3'd5;
    localparam [2:0] ST_LOG_FAR = 3'd6;
    localparam [2:0] ST_COMBINE = 3'd7;

    reg  [  SAMPLE_W-1:0] square_in_reg;
    reg                   src_echo_reg;
    reg                   src_far_reg;
    reg                   src_fine_reg;
    reg  [   POWER_W-1:0] power_echo_reg;
    reg  [   POWER_W-1:0] power_far_reg;
    reg                   clip_seen_reg;
    reg  [           2:0] state_reg;
    reg  [   COUNT_W-1:0] count_reg;
    reg  [ LOG_SUM_W-1:0] log_echo_reg;
    reg  [ LOG_SUM_W-1:0] log_far_reg;
    reg  [     LOG_W-1:0] log_target_reg;
    reg  [     PGA_W-1:0] code_echo_reg;
    reg  [     PGA_W-1:0] code_far_reg;
    reg  [    MOVE_W-1:0] move_reg;
    reg  [   SCALE_W-1:0] scale_reg;
    reg  [     PGA_W-1:0] pga_reg;
    reg  [FINE_ACC_W-1:0] fine_acc_reg;

    wire [  SQUARE_W-1:0] square;
    wire                  unused_square_sign;
    wire [  SAMPLE_W-1:0] square_magnitude;
    wire [   POWER_W-1:0] power_selected;
    wire [   POWER_W-1:0] power_next;
    wire [  LOG_IN_W-1:0] log_in;
    wire [     PGA_W-1:0] code_measured;
    wire [     PGA_W+2:0] code_offset;
    wire [ LOG_SUM_W-1:0] log_adjusted;
    wire [   LOG_SUM_W:0] log_gap;
    wire [ LOG_SUM_W-1:0] log_gap_size;
    wire [           1:0] unused_gap_bits;
    wire [ LOG_SUM_W-1:0] log_larger;
    wire [           4:0] log_add;
    wire [ LOG_SUM_W-1:0] log_sum;
    wire [     LOG_W-1:0] log_out;
    wire [    FINE_W-1:0] gain;
    wire                  fine_adapt;
    wire [FINE_ACC_W-1:0] fine_adapt_value;
    wire                  fine_adapt_sat;

    // Code choice
    wire [   LOG_SUM_W:0] log_diff;
    wire [ LOG_SUM_W-2:0] move_raw;
    wire [           1:0] unused_log_bits;
    wire [   LOG_SUM_W:0] code_sum;
    wire [     PGA_W-1:0] code_clamped;
    wire [     PGA_W-1:0] code_limit;
    wire [     PGA_W-1:0] code_new;

    // Serial fine-gain scaling
    wire [           2:0] ratio_index;
    wire [           2:0] octave;
    wire [   RATIO_W-1:0] ratio;
    wire                  ratio_bit;
    wire [     SCALE_W:0] scale_sum;
    wire                  scale_last;
    wire [           2:0] shift_amount;
    wire [   SCALE_W+3:0] scale_shifted;
    wire [    FINE_W-1:0] fine_scaled;
    wire                  fine_scaled_sat;

    // Log in sixteenths of an octave: normalize by stages, then look up the mantissa
    function [LOG_W-1:0] log_sixteenths;
        input [LOG_IN_W-1:0] value;
        reg [LOG_IN_W-1:0] normal;
        reg [         4:0] shift;
        reg [         4:0] exponent;
        reg [         4:0] fraction;
        begin
            normal   = {value[LOG_IN_W-1:1], value[0] | ~(|value)};
            shift[4] = ~(|normal[LOG_IN_W-1:LOG_IN_W-16]);
            normal   = shift[4] ? {normal[LOG_IN_W-17:0], 16'd0} : normal;
            shift[3] = ~(|normal[LOG_IN_W-1:LOG_IN_W-8]);
            normal   = shift[3] ? {normal[LOG_IN_W-9:0], 8'd0} : normal;
            shift[2] = ~(|normal[LOG_IN_W-1:LOG_IN_W-4]);
            normal   = shift[2] ? {normal[LOG_IN_W-5:0], 4'd0} : normal;
            shift[1] = ~(|normal[LOG_IN_W-1:LOG_IN_W-2]);
            normal   = shift[1] ? {normal[LOG_IN_W-3:0], 2'd0} : normal;
            shift[0] = ~normal[LOG_IN_W-1];
            normal   = shift[0] ? {normal[LOG_IN_W-2:0], 1'b0} : normal;
            exponent = LOG_TOP - shift;
            case (normal[LOG_IN_W-2:LOG_IN_W-5])
                4'd0:    fraction = 5'd1;
                4'd1:    fraction = 5'd2;
                4'd2:    fraction = 5'd3;
                4'd3:    fraction = 5'd5;
                4'd4:    fraction = 5'd6;
                4'd5:    fraction = 5'd7;
                4'd6:    fraction = 5'd8;
                4'd7:    fraction = 5'd9;
                4'd8:    fraction = 5'd10;
                4'd9:    fraction = 5'd11;
                4'd10:   fraction = 5'd12;
                4'd11:   fraction = 5'd13;
                4'd12:   fraction = 5'd13;
                4'd13:   fraction = 5'd14;
                4'd14:   fraction = 5'd15;
                default: fraction = 5'd16;
            endcase
            log_sixteenths = {exponent, 4'b0000} + {4'b0000, fraction};
        end
    endfunction

    // Step ratio 2^(11 - j/8), rounded
    function [RATIO_W-1:0] step_ratio;
        input [2:0] index;
        begin
            case (index)
                3'd0:    step_ratio = 12'd2048;
                3'd1:    step_ratio = 12'd1878;
                3'd2:    step_ratio = 12'd1722;
                3'd3:    step_ratio = 12'd1579;
                3'd4:    step_ratio = 12'd1448;
                3'd5:    step_ratio = 12'd1328;
                3'd6:    step_ratio = 12'd1218;
                default: step_ratio = 12'd1117;
            endcase
        end
    endfunction

    // Log of one plus 2^(-x/16), in sixteenths, for x in steps of four
    function [4:0] log_add_table;
        input [4:0] index;
        begin
            case (index)
                5'd0:    log_add_table = 5'd15;
                5'd1:    log_add_table = 5'd13;
                5'd2:    log_add_table = 5'd12;
                5'd3:    log_add_table = 5'd10;
                5'd4:    log_add_table = 5'd9;
                5'd5:    log_add_table = 5'd8;
                5'd6:    log_add_table = 5'd6;
                5'd7:    log_add_table = 5'd6;
                5'd8:    log_add_table = 5'd5;
                5'd9:    log_add_table = 5'd4;
                5'd10:   log_add_table = 5'd3;
                5'd11:   log_add_table = 5'd3;
                5'd12:   log_add_table = 5'd3;
                5'd13:   log_add_table = 5'd2;
                5'd14:   log_add_table = 5'd2;
                5'd15:   log_add_table = 5'd2;
                5'd16:   log_add_table = 5'd1;
                5'd17:   log_add_table = 5'd1;
                5'd18:   log_add_table = 5'd1;
                5'd19:   log_add_table = 5'd1;
                5'd20:   log_add_table = 5'd1;
                5'd21:   log_add_table = 5'd1;
                default: log_add_table = 5'd0;
            endcase
        end
    endfunction

    // Select the squarer input
    always @(posedge clk) begin
        square_in_reg <= (agc_meas_echo | agc_meas_far) ? rx_dc_even : ffe_x_even;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            src_echo_reg <= 1'b0;
            src_far_reg  <= 1'b0;
            src_fine_reg <= 1'b0;
        end else begin
            src_echo_reg <= agc_meas_echo;
            src_far_reg  <= agc_meas_far;
            src_fine_reg <= fine_run & ~agc_meas_echo & ~agc_meas_far & (state_reg == ST_IDLE) & ~agc_set & ~held_load;
        end
    end

    // Square the magnitude, which is cheaper than a signed square
    assign square_magnitude = square_in_reg[SAMPLE_W-1] ? {SAMPLE_W{1'b0}} - square_in_reg : square_in_reg;
    assign {unused_square_sign, square} = square_magnitude * square_magnitude;

    // Average the power as a running mean; echo takes the shared unit when both run
    assign power_selected = src_echo_reg ? power_echo_reg : power_far_reg;

    alp_afe_mean #(
        .SQUARE_W(SQUARE_W),
        .FRAC_W  (POWER_FRAC)
    ) u_mean (
        .power  (power_selected),
        .square (square),
        .shift  (agc_mu),
        .updated(power_next)
    );

    // Keep the PGA code of each measurement so that a later step can refer it to the new code
    always @(posedge clk) begin
        if (!rst_n) begin
            power_echo_reg <= {POWER_W{1'b0}};
            power_far_reg  <= {POWER_W{1'b0}};
            code_echo_reg  <= `ALP_PGA_RESET;
            code_far_reg   <= `ALP_PGA_RESET;
            clip_seen_reg  <= 1'b0;
        end else if (agc_clear) begin
            power_echo_reg <= {POWER_W{1'b0}};
            power_far_reg  <= {POWER_W{1'b0}};
            code_echo_reg  <= pga_code;
            code_far_reg   <= pga_code;
            clip_seen_reg  <= 1'b0;
        end else begin
            if (src_echo_reg) begin
                power_echo_reg <= power_next;
                code_echo_reg  <= pga_code;
            end else if (src_far_reg) begin
                power_far_reg <= power_next;
                code_far_reg  <= pga_code;
            end
            if (clip_any & (agc_meas_echo | agc_meas_far)) begin
                clip_seen_reg <= 1'b1;
            end
        end
    end

    // Share one log unit between both measurements and the target
    assign log_in = (state_reg == ST_LOG_ECHO) ? {1'b0, power_echo_reg} :
                    (state_reg == ST_LOG_FAR) ? {1'b0, power_far_reg} :
                    {{(LOG_IN_W - TARGET_W - POWER_FRAC) {1'b0}}, cfg_agc_target, {POWER_FRAC {1'b0}}};
    assign log_out = log_sixteenths(log_in);

    // Refer a measurement to the present code: one code is four sixteenths of an octave of power
    assign code_measured = (state_reg == ST_LOG_ECHO) ? code_echo_reg : code_far_reg;
    assign code_offset = {2'b00, pga_reg, 1'b0} - {2'b00, code_measured, 1'b0};
    assign log_adjusted = {2'b00, log_out} + {{(LOG_SUM_W - PGA_W - 3) {code_offset[PGA_W+2]}}, code_offset[PGA_W+1:0], 1'b0};

    // Add the two powers in the log domain: the larger log plus a table term
    assign log_gap = {log_echo_reg[LOG_SUM_W-1], log_echo_reg} - {log_far_reg[LOG_SUM_W-1], log_far_reg};
    assign log_larger = log_gap[LOG_SUM_W] ? log_far_reg : log_echo_reg;
    assign log_gap_size = log_gap[LOG_SUM_W] ? log_far_reg - log_echo_reg : log_gap[LOG_SUM_W-1:0];
    assign log_add = log_add_table((|log_gap_size[LOG_SUM_W-1:7]) ? 5'd31 : log_gap_size[6:2]);
    assign unused_gap_bits = log_gap_size[1:0];
    assign log_sum = log_larger + {{(LOG_SUM_W - 5) {1'b0}}, log_add};

    // Choose the code move in quarter octaves of power
    assign log_diff = {3'b000, log_target_reg} - {log_echo_reg[LOG_SUM_W-1], log_echo_reg} + 12'd2;
    assign {move_raw, unused_log_bits} = log_diff;
    assign code_sum = {{(LOG_SUM_W + 1 - PGA_W) {1'b0}}, pga_reg} + {{2{move_raw[LOG_SUM_W-2]}}, move_raw};
    assign code_clamped = code_sum[LOG_SUM_W] ? {PGA_W{1'b0}} :
                          (|code_sum[LOG_SUM_W-1:PGA_W]) ? PGA_MAX : code_sum[PGA_W-1:0];
    assign code_limit = (pga_reg == {PGA_W{1'b0}}) ? {PGA_W{1'b0}} : pga_reg - 5'd1;
    assign code_new = (clip_seen_reg && (code_clamped > code_limit)) ? code_limit : code_clamped;

    // Scale the fine gain by 2^(-move/8), one ratio bit per clock
    assign gain = fine_acc_reg[FINE_ACC_W-1:FINE_FRAC];
    assign ratio_index = move_reg[2:0];
    assign octave = move_reg[MOVE_W-1:3];
    assign ratio = step_ratio(ratio_index);
    assign ratio_bit = ratio[count_reg[3:0]];
    assign scale_sum = {1'b0, scale_reg} + {2'b00, ratio_bit ? gain : {FINE_W{1'b0}}};
    assign scale_last = (count_reg == SCALE_LAST);
    assign shift_amount = octave + 3'd4;
    assign scale_shifted = {scale_sum[SCALE_W-1:0], 4'b0000} >> shift_amount;
    assign fine_scaled_sat = |scale_shifted[SCALE_W+3:FINE_W];
    assign fine_scaled = fine_scaled_sat ? {FINE_W{1'b1}} : scale_shifted[FINE_W-1:0];

    // Adapt the fine gain towards the target power
    alp_afe_fine #(
        .ACC_W   (FINE_ACC_W),
        .SQUARE_W(SQUARE_W),
        .TARGET_W(TARGET_W)
    ) u_fine (
        .fine_acc (fine_acc_reg),
        .square   (square),
        .target   (cfg_agc_target),
        .shift    (agc_mu),
        .updated  (fine_adapt_value),
        .saturated(fine_adapt_sat)
    );

    assign fine_adapt = src_fine_reg;

    // Step sequencer
    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg      <= ST_SETTLE;
            count_reg      <= {COUNT_W{1'b0}};
            log_echo_reg   <= {LOG_SUM_W{1'b0}};
            log_far_reg    <= {LOG_SUM_W{1'b0}};
            log_target_reg <= {LOG_W{1'b0}};
            move_reg       <= {MOVE_W{1'b0}};
            scale_reg      <= {SCALE_W{1'b0}};
            pga_reg        <= `ALP_PGA_RESET;
            fine_acc_reg   <= FINE_ONE;
        end else if (held_load) begin
            state_reg    <= ST_SETTLE;
            count_reg    <= {COUNT_W{1'b0}};
            pga_reg      <= held_pga;
            fine_acc_reg <= {held_fine, {FINE_FRAC{1'b0}}};
        end else if (agc_set) begin
            state_reg <= cfg_pga_manual_en ? ST_SETTLE : ST_LOG_ECHO;
            count_reg <= {COUNT_W{1'b0}};
            if (fine_adapt) begin
                fine_acc_reg <= fine_adapt_value;
            end
        end else begin
            case (state_reg)
                ST_LOG_ECHO: begin
                    log_echo_reg <= log_adjusted;
                    state_reg    <= ST_LOG_FAR;
                end
                ST_LOG_FAR: begin
                    log_far_reg <= log_adjusted;
                    state_reg   <= ST_COMBINE;
                end
                ST_COMBINE: begin
                    log_echo_reg <= log_sum;
                    state_reg    <= ST_TARGET;
                end
                ST_TARGET: begin
                    log_target_reg <= log_out;
                    state_reg      <= ST_CODE;
                end
                ST_CODE: begin
                    move_reg  <= {1'b0, code_new} - {1'b0, pga_reg};
                    scale_reg <= {SCALE_W{1'b0}};
                    state_reg <= ST_SCALE;
                end
                ST_SCALE: begin
                    if (scale_last) begin
                        pga_reg      <= pga_reg + move_reg[PGA_W-1:0];
                        fine_acc_reg <= {fine_scaled, {FINE_FRAC{1'b0}}};
                        count_reg    <= {COUNT_W{1'b0}};
                        state_reg    <= ST_SETTLE;
                    end else begin
                        scale_reg <= scale_sum[SCALE_W:1];
                        count_reg <= count_reg + 1'b1;
                    end
                end
                ST_SETTLE: begin
                    if (count_reg == SETTLE_LAST) begin
                        state_reg <= ST_IDLE;
                    end else begin
                        count_reg <= count_reg + 1'b1;
                    end
                end
                default: begin
                    if (fine_adapt) begin
                        fine_acc_reg <= fine_adapt_value;
                    end
                end
            endcase
        end
    end

    assign pga_code    = cfg_pga_manual_en ? cfg_pga_manual : pga_reg;
    assign fine_gain   = gain;
    assign agc_settled = (state_reg == ST_IDLE);
    assign sat_event   = (fine_adapt & fine_adapt_sat) | ((state_reg == ST_SCALE) & scale_last & fine_scaled_sat);

endmodule
