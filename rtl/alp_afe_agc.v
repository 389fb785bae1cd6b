// Gain control of one pair

`include "alp_defines.vh"

module alp_afe_agc #(
    parameter integer BASE_W  = 12,
    parameter integer MULT_W  = 9,
    parameter integer BUILD_T = 0
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [   2*BASE_W-1:0] base,
    input  wire                   base_valid,
    input  wire                   clip_any,
    input  wire [  `ALP_MU_W-1:0] agc_mu,
    input  wire                   agc_clear,
    input  wire                   agc_meas_echo,
    input  wire                   agc_meas_far,
    input  wire                   agc_set,
    input  wire                   peak_mode,
    input  wire                   gain_hold,
    input  wire                   held_load,
    input  wire [ `ALP_PGA_W-1:0] held_pga,
    input  wire [`ALP_FINE_W-1:0] held_fine,
    input  wire [           15:0] cfg_agc_target,
    input  wire [`ALP_FINE_W-1:0] cfg_fine_init,
    input  wire                   cfg_pga_manual_en,
    input  wire [ `ALP_PGA_W-1:0] cfg_pga_manual,
    input  wire [`ALP_FFE_C_W-1:0] cfg_preset_near,
    input  wire [`ALP_FFE_C_W-1:0] cfg_preset_far,
    input  wire [            9:0] cfg_preset_level,
    input  wire [`ALP_FINE_W-1:0] cfg_preset_fine,
    input  wire                   cfg_preset_scale,
    input  wire                   preset_write,
    output wire [ `ALP_PGA_W-1:0] pga_code,
    output wire [     MULT_W-1:0] fine_mult,
    output wire [`ALP_FINE_W-1:0] fine_gain,
    output wire                   agc_settled,
    output wire                   sat_event,
    output wire [           9:0] log_far,
    output wire                   level_far,
    output wire [`ALP_FFE_C_W-1:0] preset_near,
    output wire [`ALP_FFE_C_W-1:0] preset_far
);

    localparam integer PGA_W = `ALP_PGA_W;
    localparam integer FINE_W = `ALP_FINE_W;
    localparam integer FINE_DROP = `ALP_FINE_FRAC - (MULT_W - 1);
    localparam integer LEVEL_W = BASE_W;
    localparam integer MEAN_FRAC = 5;
    localparam integer MEAN_W = LEVEL_W + MEAN_FRAC;
    localparam integer PEAK_SHIFT = 3;
    localparam integer TARGET_W = 16;
    localparam integer LOG_IN_W = MEAN_W;
    localparam [4:0] LOG_TOP = 5'd16;
    localparam integer LOG_W = 9;
    localparam integer LINE_W = 10;
    localparam integer SUM_W = LINE_W + 1;
    localparam integer DIFF_W = SUM_W + 1;
    localparam integer MOVE_W = 6;
    localparam integer ACC_W = MULT_W + 2;
    localparam integer COUNT_W = 5;
    localparam [COUNT_W-1:0] SCALE_LAST = 5'd11;
    localparam [COUNT_W-1:0] OCTAVE_LAST = 5'd3;
    localparam [COUNT_W-1:0] SETTLE_LAST = 5'd31;
    localparam [PGA_W-1:0] PGA_MAX = 5'd31;
    localparam [MULT_W-1:0] MULT_ONE = {1'b1, {(MULT_W - 1) {1'b0}}};
    localparam integer C_W = `ALP_FFE_C_W;
    localparam integer SPAN_W = 9;
    localparam integer SHIFT_W = 7;
    localparam [SPAN_W-1:0] LOG_UNITY = 9'd161;
    localparam [COUNT_W-1:0] PRESET_LAST = 5'd11;

    // Mean level M is 64 times the mean magnitude, so M squared is 4096 times the target; the
    // offset also carries half a code for rounding and the 31 codes of the line reference
    localparam [DIFF_W-1:0] TARGET_OFFSET = 12'd318;

    // Step states
    localparam [2:0] ST_IDLE = 3'd0;
    localparam [2:0] ST_WAIT = 3'd1;
    localparam [2:0] ST_SUM = 3'd2;
    localparam [2:0] ST_CODE = 3'd3;
    localparam [2:0] ST_SCALE = 3'd4;
    localparam [2:0] ST_OCTAVE = 3'd5;
    localparam [2:0] ST_SETTLE = 3'd6;
    localparam [2:0] ST_APPLY = 3'd7;

    reg  [   MEAN_W-1:0] mean_reg;
    reg                  update_reg;
    reg                  update_echo_reg;
    reg                  fresh_reg;
    reg                  capture_reg;
    reg                  capture_echo_reg;
    reg  [   LINE_W-1:0] log_echo_reg;
    reg  [   LINE_W-1:0] log_far_reg;
    reg  [    PGA_W-1:0] limit_reg;
    reg  [          2:0] state_reg;
    reg  [  COUNT_W-1:0] count_reg;
    reg  [   MOVE_W-1:0] move_reg;
    reg  [    PGA_W-1:0] pga_reg;
    reg  [   MULT_W-1:0] mult_reg;
    reg                  scale_en_reg;
    reg                  echo_last_reg;

    // Measurement
    wire [   BASE_W-1:0] base_even;
    wire [   BASE_W-1:0] unused_base_odd;
    wire [  LEVEL_W-1:0] level;
    wire                 measuring;
    wire                 stepping;
    wire                 update;
    wire                 switching;
    wire [   MEAN_W-1:0] mean_start;
    wire [   MEAN_W-1:0] mean_next;
    wire [   MEAN_W-1:0] peak_level;
    wire [   MEAN_W-1:0] peak_next;
    wire [   MEAN_W-1:0] level_next;

    // Logs and code choice
    wire [ LOG_IN_W-1:0] log_in;
    wire [    LOG_W-1:0] log_out;
    wire [   LINE_W-1:0] log_line;
    wire [    PGA_W+1:0] code_headroom;
    wire [    SUM_W-1:0] log_gap;
    wire [   LINE_W-1:0] log_gap_size;
    wire [   LINE_W-1:0] log_larger;
    wire [          4:0] log_add;
    wire [          1:0] unused_gap_bits;
    wire [    SUM_W-1:0] log_sum;
    wire [   DIFF_W-1:0] log_diff;
    wire [   DIFF_W-3:0] move_raw;
    wire [          1:0] unused_diff_bits;
    wire [    PGA_W-1:0] code_clamped;
    wire [    PGA_W-1:0] code_below;
    wire [    PGA_W-1:0] code_new;

    // Fine-gain scaling
    wire [         11:0] ratio;
    wire                 ratio_bit;
    wire [          2:0] octave;
    wire [          2:0] octave_size;
    wire                 octave_active;
    wire [    ACC_W-1:0] acc_next;
    wire [   MULT_W-1:0] mult_scaled;
    wire                 scale_sat;
    wire [   MULT_W-1:0] mult_load;
    wire [   FINE_W-1:0] load_gain;
    wire                 load_over;
    wire [FINE_DROP-1:0] unused_load_bits;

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
    function [11:0] step_ratio;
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

    // Take the even sample's magnitude; the ones' complement of a negative sample is half an LSB short
    assign base_even = base[BASE_W-1:0];
    assign level = base_even ^ {BASE_W{base_even[BASE_W-1]}};
    assign unused_base_odd = base[2*BASE_W-1:BASE_W];

    // Update the shared running mean; a step borrows the register, so no update lands during one
    assign measuring = agc_meas_echo | agc_meas_far;
    assign stepping = (state_reg != ST_IDLE) && (state_reg != ST_SETTLE);
    assign update = update_reg & base_valid & ~stepping;
    assign mean_start = fresh_reg ? {MEAN_W{1'b0}} : mean_reg;

    // End one measurement and start the other when the source changes without a gap
    assign switching = update_reg & measuring & (agc_meas_echo ^ update_echo_reg);

    alp_afe_mean #(
        .LEVEL_W(LEVEL_W),
        .FRAC_W (MEAN_FRAC)
    ) u_mean (
        .mean   (mean_start),
        .level  (level),
        .shift  (agc_mu),
        .updated(mean_next)
    );

    // Keep the largest magnitude in peak mode, scaled to a quarter of it in the mean's units
    assign peak_level = {{(MEAN_W - LEVEL_W - PEAK_SHIFT) {1'b0}}, level, {PEAK_SHIFT{1'b0}}};
    assign peak_next  = (peak_level > mean_start) ? peak_level : mean_start;

    generate
        if (BUILD_T != 0) begin : g_peak
            assign level_next = peak_mode ? peak_next : mean_next;
        end else begin : g_mean
            assign level_next = mean_next;
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            update_reg       <= 1'b0;
            update_echo_reg  <= 1'b0;
            fresh_reg        <= 1'b0;
            capture_reg      <= 1'b0;
            capture_echo_reg <= 1'b0;
        end else begin
            update_reg       <= measuring;
            update_echo_reg  <= agc_meas_echo;
            fresh_reg        <= measuring & (~update_reg | switching);
            capture_reg      <= update & (~measuring | switching);
            capture_echo_reg <= update_echo_reg;
        end
    end

    // Share one log unit between the captures and the target
    // The log unit is free in ST_SUM, since no capture falls in a step, so it takes FINE_INIT there
    assign log_in = (state_reg == ST_CODE) ? {{(LOG_IN_W - TARGET_W) {1'b0}}, cfg_agc_target} :
                    (state_reg == ST_SUM) ? {{(LOG_IN_W - FINE_W) {1'b0}}, cfg_preset_fine} : mean_reg;
    assign log_out = log_sixteenths(log_in);

    // Refer a captured level to the line: one code is four sixteenths of an octave of power
    assign code_headroom = {2'b00, PGA_MAX - pga_reg} << 2;
    assign log_line = {log_out, 1'b0} + {{(LINE_W - PGA_W - 2) {1'b0}}, code_headroom};

    // Add the two powers in the log domain: the larger log plus a table term
    assign log_gap = {1'b0, log_echo_reg} - {1'b0, log_far_reg};
    assign log_larger = log_gap[SUM_W-1] ? log_far_reg : log_echo_reg;
    assign log_gap_size = log_gap[SUM_W-1] ? {LINE_W{1'b0}} - log_gap[LINE_W-1:0] : log_gap[LINE_W-1:0];
    assign log_add = log_add_table((|log_gap_size[LINE_W-1:7]) ? 5'd31 : log_gap_size[6:2]);
    assign unused_gap_bits = log_gap_size[1:0];
    assign log_sum = {1'b0, log_larger} + {{(SUM_W - 5) {1'b0}}, log_add};

    // Choose the new code in quarter octaves of power, below any code that clipped
    assign log_diff = {3'b000, log_out} + TARGET_OFFSET - {1'b0, mean_reg[SUM_W-1:0]};
    assign {move_raw, unused_diff_bits} = log_diff;
    assign code_clamped = move_raw[DIFF_W-3] ? {PGA_W{1'b0}} : (|move_raw[DIFF_W-4:PGA_W]) ? PGA_MAX : move_raw[PGA_W-1:0];
    assign code_new = (code_clamped > limit_reg) ? limit_reg : code_clamped;
    assign code_below = (pga_reg == {PGA_W{1'b0}}) ? {PGA_W{1'b0}} : pga_reg - 1'b1;

    // Scale the fine gain by 2^(-move/8): ratio bits first, then whole octaves
    assign ratio = step_ratio(move_reg[2:0]);
    assign ratio_bit = ratio[count_reg[3:0]];
    assign octave = move_reg[MOVE_W-1:3];
    assign octave_size = octave[2] ? 3'd0 - octave : octave;
    assign octave_active = (count_reg[2:0] < octave_size);

    alp_afe_fine #(
        .MULT_W(MULT_W)
    ) u_fine (
        .acc      (mean_reg[ACC_W-1:0]),
        .mult     (mult_reg),
        .ratio_bit(ratio_bit),
        .last_bit (count_reg == SCALE_LAST),
        .octave   (state_reg == ST_OCTAVE),
        .shift    (octave_active),
        .raise    (octave[2]),
        .acc_next (acc_next),
        .rounded  (mult_scaled),
        .saturated(scale_sat)
    );

    // Compensate a step that follows an own-echo measurement, or any step after a held-state load.
    // Steps on the far end alone come before any filter is trained, so they keep the start gain.
    wire compensate;

    assign compensate = scale_en_reg | echo_last_reg;

    // Truncate a 12-bit gain to the short multiplier and limit it to 1.0
    assign load_gain = held_load ? held_fine : cfg_fine_init;
    assign load_over = |load_gain[FINE_W-1:FINE_DROP+MULT_W-1] & (|load_gain[FINE_W-1:FINE_DROP+MULT_W] | (|load_gain[FINE_DROP+MULT_W-2:0]));
    assign mult_load = load_over ? MULT_ONE : load_gain[FINE_DROP+MULT_W-1:FINE_DROP];
    assign unused_load_bits = load_gain[FINE_DROP-1:0];

    // Measurement logs and the clip limit
    always @(posedge clk) begin
        if (!rst_n) begin
            log_echo_reg <= {LINE_W{1'b0}};
            log_far_reg  <= {LINE_W{1'b0}};
            limit_reg    <= PGA_MAX;
            echo_last_reg <= 1'b0;
        end else if (agc_clear) begin
            log_echo_reg <= {LINE_W{1'b0}};
            log_far_reg  <= {LINE_W{1'b0}};
            limit_reg    <= PGA_MAX;
            echo_last_reg <= 1'b0;
        end else begin
            if (capture_reg && capture_echo_reg) begin
                log_echo_reg <= log_line;
            end
            if (capture_reg && !capture_echo_reg) begin
                log_far_reg <= log_line;
            end
            if (capture_reg) begin
                echo_last_reg <= capture_echo_reg;
            end
            if (clip_any && measuring && code_below < limit_reg) begin
                limit_reg <= code_below;
            end
        end
    end

    // Step sequencer, fine gain and PGA code
    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg    <= ST_SETTLE;
            count_reg    <= {COUNT_W{1'b0}};
            move_reg     <= {MOVE_W{1'b0}};
            mean_reg     <= {MEAN_W{1'b0}};
            pga_reg      <= `ALP_PGA_RESET;
            mult_reg     <= MULT_ONE;
            scale_en_reg <= 1'b0;
        end else begin
            if (update) begin
                mean_reg <= level_next;
            end

            if (held_load) begin
                state_reg    <= ST_SETTLE;
                count_reg    <= {COUNT_W{1'b0}};
                pga_reg      <= held_pga;
                mult_reg     <= mult_load;
                scale_en_reg <= 1'b1;
            end else if (agc_set && !gain_hold) begin
                state_reg <= cfg_pga_manual_en ? ST_SETTLE : ST_WAIT;
                count_reg <= {COUNT_W{1'b0}};
            end else if (gain_hold && stepping) begin
                state_reg <= ST_SETTLE;
                count_reg <= {COUNT_W{1'b0}};
            end else begin
                case (state_reg)
                    ST_WAIT: begin
                        state_reg <= ST_SUM;
                    end
                    ST_SUM: begin
                        mean_reg  <= {{(MEAN_W - SUM_W) {1'b0}}, log_sum};
                        state_reg <= ST_CODE;
                    end
                    ST_CODE: begin
                        move_reg  <= {1'b0, code_new} - {1'b0, pga_reg};
                        mean_reg  <= {MEAN_W{1'b0}};
                        state_reg <= ST_SCALE;
                    end
                    ST_SCALE: begin
                        mean_reg <= {{(MEAN_W - ACC_W) {1'b0}}, acc_next};
                        if (count_reg == SCALE_LAST) begin
                            count_reg <= {COUNT_W{1'b0}};
                            state_reg <= ST_OCTAVE;
                        end else begin
                            count_reg <= count_reg + 1'b1;
                        end
                    end
                    ST_OCTAVE: begin
                        mean_reg <= {{(MEAN_W - ACC_W) {1'b0}}, acc_next};
                        if (count_reg == OCTAVE_LAST) begin
                            state_reg <= ST_APPLY;
                        end else begin
                            count_reg <= count_reg + 1'b1;
                        end
                    end
                    ST_APPLY: begin
                        pga_reg      <= pga_reg + move_reg[PGA_W-1:0];
                        mult_reg     <= compensate ? mult_scaled : mult_reg;
                        count_reg    <= {COUNT_W{1'b0}};
                        state_reg    <= ST_SETTLE;
                    end
                    ST_SETTLE: begin
                        if (count_reg == SETTLE_LAST) begin
                            state_reg <= ST_IDLE;
                        end else begin
                            count_reg <= count_reg + 1'b1;
                        end
                    end
                    default: begin
                        state_reg <= ST_IDLE;
                    end
                endcase
            end

            // A clear restarts the fine gain unless the gain is held
            if (agc_clear && !gain_hold && !held_load) begin
                mult_reg     <= mult_load;
                scale_en_reg <= 1'b0;
            end
        end
    end

    assign pga_code    = cfg_pga_manual_en ? cfg_pga_manual : pga_reg;
    assign fine_mult   = mult_reg;
    assign fine_gain   = {{(FINE_W - MULT_W - FINE_DROP) {1'b0}}, mult_reg, {FINE_DROP{1'b0}}};
    assign agc_settled = (state_reg == ST_IDLE);
    assign sat_event   = scale_sat & compensate;

    // Master preset: the shortfall of the far end below the r_max limit, in whole PGA codes
    reg  [SHIFT_W-1:0] shift_reg;
    reg  [COUNT_W-1:0] preset_count_reg;
    reg                preset_busy_reg;
    reg  [    C_W-1:0] near_reg;
    reg  [    C_W-1:0] far_reg;

    wire [  SUM_W-1:0] log_span;
    wire [ SPAN_W-1:0] span;
    wire [ SPAN_W-1:0] rmax_log;
    wire [ SPAN_W-1:0] shortfall;
    wire [   SPAN_W:0] shortfall_round;
    wire [SHIFT_W-1:0] shift_new;
    wire [        1:0] unused_round_bits;
    wire               unused_round_top;
    wire               sum_taken;
    wire               preset_start;
    wire [       11:0] preset_ratio;
    wire               preset_bit;
    wire [        3:0] preset_octaves;
    wire               preset_product;
    wire               preset_halve;
    wire               preset_end;

    // Add the base once per ratio bit and halve, then halve once per octave; the result is the floor
    function [C_W-1:0] preset_step;
        input [C_W-1:0] acc;
        input [C_W-1:0] preset;
        input           add;
        input           halve;
        reg   [    C_W:0] sum;
        begin
            sum         = {acc[C_W-1], acc} + (add ? {preset[C_W-1], preset} : {(C_W + 1) {1'b0}});
            preset_step = halve ? sum[C_W:1] : sum[C_W-1:0];
        end
    endfunction

    // Take r_max from FINE_INIT through the shared log unit, twice because the logs are of power
    assign rmax_log = (log_out >= LOG_UNITY) ? {SPAN_W{1'b0}} : {LOG_UNITY[SPAN_W-2:0] - log_out[SPAN_W-2:0], 1'b0};
    assign log_span = log_sum - {1'b0, log_far_reg};
    assign span = (|log_span[SUM_W-1:SPAN_W]) ? {SPAN_W{1'b1}} : log_span[SPAN_W-1:0];
    assign shortfall = (span >= rmax_log) ? {SPAN_W{1'b0}} : rmax_log - span;
    assign shortfall_round = {1'b0, shortfall} + 10'd2;
    assign {unused_round_top, shift_new, unused_round_bits} = shortfall_round;

    // Fix the shift at each PGA step that goes on past its sum, for the master only
    assign sum_taken = (state_reg == ST_SUM) && !held_load && !gain_hold && !agc_set;

    // Scale both presets again after each such step and after each preset write
    assign preset_start   = sum_taken | preset_write;
    assign preset_ratio   = step_ratio(shift_reg[2:0]);
    assign preset_octaves = shift_reg[SHIFT_W-1:3];
    assign preset_product = (preset_count_reg <= PRESET_LAST);
    assign preset_bit     = preset_product & preset_ratio[preset_count_reg[3:0]];
    assign preset_halve   = (preset_count_reg != PRESET_LAST);
    assign preset_end     = (preset_count_reg == PRESET_LAST + {1'b0, preset_octaves});

    always @(posedge clk) begin
        if (!rst_n) begin
            shift_reg        <= {SHIFT_W{1'b0}};
            preset_count_reg <= {COUNT_W{1'b0}};
            preset_busy_reg  <= 1'b1;
            near_reg         <= {C_W{1'b0}};
            far_reg          <= {C_W{1'b0}};
        end else begin
            if (sum_taken) begin
                shift_reg <= cfg_preset_scale ? shift_new : {SHIFT_W{1'b0}};
            end

            if (preset_start) begin
                preset_count_reg <= {COUNT_W{1'b0}};
                preset_busy_reg  <= 1'b1;
                near_reg         <= {C_W{1'b0}};
                far_reg          <= {C_W{1'b0}};
            end else if (preset_busy_reg) begin
                near_reg         <= preset_step(near_reg, cfg_preset_near, preset_bit, preset_halve);
                far_reg          <= preset_step(far_reg, cfg_preset_far, preset_bit, preset_halve);
                preset_count_reg <= preset_count_reg + 1'b1;
                preset_busy_reg  <= !preset_end;
            end
        end
    end

    // Weak far end, or none measured
    assign level_far = (log_far_reg == {LINE_W{1'b0}}) || (log_far_reg < cfg_preset_level);

    assign log_far      = log_far_reg;
    assign preset_near  = near_reg;
    assign preset_far   = far_reg;

endmodule
