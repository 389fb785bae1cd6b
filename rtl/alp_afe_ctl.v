// Converter control of one pair

`include "alp_defines.vh"

module alp_afe_ctl #(
    parameter integer BUILD_T = 0
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [  2*`ALP_ADC_W-1:0] adc_sample,
    input  wire [  2*`ALP_DAC_W-1:0] dac_code,
    input  wire [  2*`ALP_SYM_W-1:0] dec_sym,
    input  wire [2*`ALP_EQERR_W-1:0] eq_err,
    input  wire [     `ALP_MU_W-1:0] agc_mu,
    input  wire [     `ALP_MU_W-1:0] blw_mu,
    input  wire                      agc_clear,
    input  wire                      agc_meas_echo,
    input  wire                      agc_meas_far,
    input  wire                      agc_set,
    input  wire                      blw_run,
    input  wire                      ffe_negative,
    input  wire                      dc_hold,
    input  wire                      gain_hold,
    input  wire                      held_load,
    input  wire [    `ALP_PGA_W-1:0] held_pga,
    input  wire [   `ALP_FINE_W-1:0] held_fine,
    input  wire                      cfg_loopback,
    input  wire                      cfg_mode_100tx,
    input  wire [              15:0] cfg_agc_target,
    input  wire [   `ALP_FINE_W-1:0] cfg_fine_init,
    input  wire                      cfg_pga_manual_en,
    input  wire [    `ALP_PGA_W-1:0] cfg_pga_manual,
    input  wire [  `ALP_FFE_C_W-1:0] cfg_ffe_init,
    input  wire [  `ALP_FFE_C_W-1:0] cfg_ffe_far,
    input  wire [               9:0] cfg_preset_level,
    input  wire [   `ALP_FINE_W-1:0] cfg_preset_fine,
    input  wire                      cfg_preset_scale,
    input  wire                      preset_write,
    output wire [  2*`ALP_ADC_W-1:0] rx_dc,
    output wire [2*`ALP_FFE_X_W-1:0] ffe_x,
    output wire [    `ALP_PGA_W-1:0] pga_code,
    output wire [   `ALP_FINE_W-1:0] fine_gain,
    output wire [               1:0] clip_inc,
    output wire                      agc_settled,
    output wire                      sat_event,
    output wire [               9:0] log_far,
    output wire                      level_far,
    output wire [  `ALP_FFE_C_W-1:0] preset_near,
    output wire [  `ALP_FFE_C_W-1:0] preset_far
);

    localparam integer ADC_W = `ALP_ADC_W;
    localparam integer DAC_W = `ALP_DAC_W;
    localparam integer X_W = `ALP_FFE_X_W;
    localparam integer EQERR_W = `ALP_EQERR_W;
    localparam integer SYM_W = `ALP_SYM_W;
    localparam integer LOOPBACK_SHIFT = 1;
    localparam integer X_FRAC = 2;
    localparam integer XDC_W = ADC_W + X_FRAC + 1;
    localparam integer DC_FRAC = 17;
    localparam integer DC_EST_W = ADC_W + X_FRAC;
    localparam integer DC_W = DC_EST_W + DC_FRAC;
    localparam integer BLW_EST_W = 12;
    localparam integer BLW_EST_FRAC = 3;
    localparam integer BLW_FRAC = 12;
    localparam integer BLW_W = BLW_EST_W + BLW_FRAC;
    localparam integer BLW_GAIN_1000T = 8;
    localparam integer BLW_GAIN_MLT3 = 10;
    localparam integer BLW_STEP_W = EQERR_W + 2 + BLW_GAIN_MLT3;
    localparam integer FINE_MULT_W = 8;
    localparam integer FINE_MULT_FRAC = 7;
    localparam integer BASE_W = ADC_W + X_FRAC + 1;
    localparam integer BASE_DROP = BLW_EST_FRAC - X_FRAC;
    localparam integer LEVEL_DROP = X_FRAC - 1;
    localparam integer LEVEL_W = BASE_W - LEVEL_DROP;
    localparam integer CORR_W = XDC_W + BASE_DROP + 1;
    localparam integer PROD_W = BASE_W + FINE_MULT_W;
    localparam integer GAIN_SHIFT = FINE_MULT_FRAC + X_FRAC;
    localparam integer SCALED_W = PROD_W - GAIN_SHIFT;
    localparam [PROD_W-1:0] GAIN_HALF = {{(PROD_W - 1) {1'b0}}, 1'b1} << (GAIN_SHIFT - 1);
    localparam [ADC_W-1:0] ADC_LOW = {1'b1, {(ADC_W - 1) {1'b0}}};
    localparam [ADC_W-1:0] ADC_HIGH = {1'b0, {(ADC_W - 1) {1'b1}}};

    // Input register with loopback select
    reg  [    2*ADC_W-1:0] adc_reg;
    wire [    2*ADC_W-1:0] loop_sample;
    wire [            1:0] clipped;

    // Valid flags of the input and base registers
    reg                    in_valid_reg;
    reg                    base_valid_reg;

    // DC offset
    reg  [       DC_W-1:0] dc_acc_reg;
    wire [       DC_W-1:0] dc_acc_next;
    wire                   dc_sat;
    wire [   DC_EST_W-1:0] dc_est;
    wire [    2*XDC_W-1:0] x_dc;
    wire [        XDC_W:0] dc_sum;
    wire [         DC_W:0] dc_wide;
    wire [            1:0] unused_rx_dc_sat;

    // Baseline estimate
    wire [        BLW_W:0] blw_wide;
    wire [    EQERR_W-1:0] err_even;
    wire [    EQERR_W-1:0] err_odd;
    reg  [      BLW_W-1:0] blw_acc_reg;
    wire [      BLW_W-1:0] blw_acc_next;
    wire                   blw_sat;
    wire [ BLW_STEP_W-1:0] blw_step;
    wire [      EQERR_W:0] err_sum;
    wire [    EQERR_W+1:0] err_wide;
    wire [    EQERR_W+1:0] err_signed;
    wire [ BLW_STEP_W-1:0] err_gigabit;
    wire [ BLW_STEP_W-1:0] err_scaled;
    wire [  BLW_EST_W-1:0] blw_est;

    // Base and output registers
    reg  [   2*BASE_W-1:0] base_reg;
    reg  [      2*X_W-1:0] ffe_x_reg;
    wire [            1:0] base_sat;
    wire [            1:0] out_sat;
    wire [   2*BASE_W-1:0] base_next;
    wire [      2*X_W-1:0] ffe_x_next;
    wire [    2*ADC_W-1:0] rx_dc_value;
    wire [  2*LEVEL_W-1:0] level_base;

    // Gain control
    wire [FINE_MULT_W-1:0] fine_mult;
    wire                   agc_sat;
    reg                    sat_reg;

    genvar i;

    // Select the own DAC codes for loopback
    generate
        for (i = 0; i < 2; i = i + 1) begin : g_loop
            assign loop_sample[i*ADC_W+:ADC_W] = {
                {(ADC_W - DAC_W - LOOPBACK_SHIFT) {dac_code[i*DAC_W+DAC_W-1]}},
                dac_code[i*DAC_W+:DAC_W],
                {LOOPBACK_SHIFT{1'b0}}
            };
        end
    endgenerate

    always @(posedge clk) begin
        adc_reg <= cfg_loopback ? loop_sample : adc_sample;
    end

    // Mark the registers that hold samples taken after reset
    always @(posedge clk) begin
        if (!rst_n) begin
            in_valid_reg   <= 1'b0;
            base_valid_reg <= 1'b0;
        end else begin
            in_valid_reg   <= 1'b1;
            base_valid_reg <= in_valid_reg;
        end
    end

    // Count samples at full scale
    assign clipped[0] = (adc_reg[ADC_W-1:0] == ADC_LOW) | (adc_reg[ADC_W-1:0] == ADC_HIGH);
    assign clipped[1] = (adc_reg[2*ADC_W-1:ADC_W] == ADC_LOW) | (adc_reg[2*ADC_W-1:ADC_W] == ADC_HIGH);
    assign clip_inc   = {clipped[0] & clipped[1], clipped[0] ^ clipped[1]};

    assign dc_est     = dc_acc_reg[DC_W-1:DC_FRAC];
    assign blw_est    = blw_acc_reg[BLW_W-1:BLW_FRAC];

    // Per-sample datapath
    generate
        for (i = 0; i < 2; i = i + 1) begin : g_sample
            wire [     ADC_W-1:0] adc_value;
            wire [     XDC_W-1:0] dc_value;
            wire [    X_FRAC-1:0] unused_dc_fraction;
            wire [    CORR_W-1:0] corrected;
            wire [ BASE_DROP-1:0] unused_corrected_bits;
            wire [    BASE_W-1:0] base_value;
            wire [    PROD_W-1:0] product;
            wire [    PROD_W-1:0] product_rounded;
            wire [  SCALED_W-1:0] scaled;
            wire [GAIN_SHIFT-1:0] unused_product_bits;

            assign adc_value = adc_reg[i*ADC_W+:ADC_W];

            // Remove the DC estimate in quarter LSB
            assign dc_value = {adc_value[ADC_W-1], adc_value, {X_FRAC{1'b0}}} - {dc_est[DC_EST_W-1], dc_est};
            assign x_dc[i*XDC_W+:XDC_W] = dc_value;
            assign unused_dc_fraction = dc_value[X_FRAC-1:0];

            alp_afe_clamp #(
                .IN_W (XDC_W - X_FRAC),
                .OUT_W(ADC_W)
            ) u_rx_dc_clamp (
                .value    (dc_value[XDC_W-1:X_FRAC]),
                .clamped  (rx_dc_value[i*ADC_W+:ADC_W]),
                .saturated(unused_rx_dc_sat[i])
            );

            // Subtract the baseline estimate in 1/8 LSB and drop to a quarter LSB
            assign corrected = {dc_value[XDC_W-1], dc_value, {BASE_DROP{1'b0}}} -
                               {{(CORR_W - BLW_EST_W) {blw_est[BLW_EST_W-1]}}, blw_est};

            assign unused_corrected_bits = corrected[BASE_DROP-1:0];

            alp_afe_clamp #(
                .IN_W (CORR_W - BASE_DROP),
                .OUT_W(BASE_W)
            ) u_base_clamp (
                .value    (corrected[CORR_W-1:BASE_DROP]),
                .clamped  (base_next[i*BASE_W+:BASE_W]),
                .saturated(base_sat[i])
            );

            // Level measurement input in half an LSB
            assign base_value = base_reg[i*BASE_W+:BASE_W];
            assign level_base[i*LEVEL_W+:LEVEL_W] = base_value[BASE_W-1:LEVEL_DROP];

            // Apply the short fine gain with rounding
            assign product = $unsigned(
                $signed(
                    {{(PROD_W - BASE_W) {base_value[BASE_W-1]}}, base_value}
                ) * $signed(
                    {{(PROD_W - FINE_MULT_W) {1'b0}}, fine_mult}
                )
            );
            assign product_rounded = product + GAIN_HALF;
            assign {scaled, unused_product_bits} = product_rounded;

            alp_afe_clamp #(
                .IN_W (SCALED_W),
                .OUT_W(X_W)
            ) u_out_clamp (
                .value    (scaled),
                .clamped  (ffe_x_next[i*X_W+:X_W]),
                .saturated(out_sat[i])
            );
        end
    endgenerate

    always @(posedge clk) begin
        base_reg  <= base_next;
        ffe_x_reg <= ffe_x_next;
    end

    // Track the DC offset unless held
    assign dc_sum  = {x_dc[XDC_W-1], x_dc[XDC_W-1:0]} + {x_dc[2*XDC_W-1], x_dc[2*XDC_W-1:XDC_W]};
    assign dc_wide = {dc_acc_reg[DC_W-1], dc_acc_reg} + {{(DC_W - XDC_W) {dc_sum[XDC_W]}}, dc_sum};

    alp_afe_clamp #(
        .IN_W (DC_W + 1),
        .OUT_W(DC_W)
    ) u_dc_clamp (
        .value    (dc_wide),
        .clamped  (dc_acc_next),
        .saturated(dc_sat)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            dc_acc_reg <= {DC_W{1'b0}};
        end else if (in_valid_reg && !dc_hold) begin
            dc_acc_reg <= dc_acc_next;
        end
    end

    // Take the error of symbols decided as zero
    assign err_even    = (dec_sym[SYM_W-1:0] == {SYM_W{1'b0}}) ? eq_err[EQERR_W-1:0] : {EQERR_W{1'b0}};
    assign err_odd     = (dec_sym[2*SYM_W-1:SYM_W] == {SYM_W{1'b0}}) ? eq_err[2*EQERR_W-1:EQERR_W] : {EQERR_W{1'b0}};
    assign err_sum     = {err_even[EQERR_W-1], err_even} + {err_odd[EQERR_W-1], err_odd};

    // Negate the error behind a negative FFE cursor, so the loop stays negative feedback in both polarities
    assign err_wide    = {err_sum[EQERR_W], err_sum};
    assign err_signed  = ffe_negative ? {(EQERR_W + 2) {1'b0}} - err_wide : err_wide;
    assign err_gigabit = {{(BLW_GAIN_MLT3 - BLW_GAIN_1000T) {err_signed[EQERR_W+1]}}, err_signed, {BLW_GAIN_1000T{1'b0}}};

    generate
        if (BUILD_T != 0) begin : g_blw_mlt3
            assign err_scaled = cfg_mode_100tx ? {err_signed, {BLW_GAIN_MLT3{1'b0}}} : err_gigabit;
        end else begin : g_blw_1000t
            assign err_scaled = err_gigabit;
        end
    endgenerate

    // Integrate the scaled error
    assign blw_step = $unsigned($signed(err_scaled) >>> blw_mu);
    assign blw_wide = {blw_acc_reg[BLW_W-1], blw_acc_reg} + {{(BLW_W + 1 - BLW_STEP_W) {blw_step[BLW_STEP_W-1]}}, blw_step};

    alp_afe_clamp #(
        .IN_W (BLW_W + 1),
        .OUT_W(BLW_W)
    ) u_blw_clamp (
        .value    (blw_wide),
        .clamped  (blw_acc_next),
        .saturated(blw_sat)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            blw_acc_reg <= {BLW_W{1'b0}};
        end else if (blw_run) begin
            blw_acc_reg <= blw_acc_next;
        end
    end

    // Level measurement, PGA steps and fine gain, by the peak in 100BASE-TX mode
    alp_afe_agc #(
        .BASE_W (LEVEL_W),
        .MULT_W (FINE_MULT_W),
        .BUILD_T(BUILD_T)
    ) u_agc (
        .clk              (clk),
        .rst_n            (rst_n),
        .base             (level_base),
        .base_valid       (base_valid_reg),
        .clip_any         (|clipped),
        .agc_mu           (agc_mu),
        .agc_clear        (agc_clear),
        .agc_meas_echo    (agc_meas_echo),
        .agc_meas_far     (agc_meas_far),
        .agc_set          (agc_set),
        .peak_mode        (cfg_mode_100tx),
        .gain_hold        (gain_hold),
        .held_load        (held_load),
        .held_pga         (held_pga),
        .held_fine        (held_fine),
        .cfg_agc_target   (cfg_agc_target),
        .cfg_fine_init    (cfg_fine_init),
        .cfg_pga_manual_en(cfg_pga_manual_en),
        .cfg_pga_manual   (cfg_pga_manual),
        .cfg_preset_near  (cfg_ffe_init),
        .cfg_preset_far   (cfg_ffe_far),
        .cfg_preset_level (cfg_preset_level),
        .cfg_preset_fine  (cfg_preset_fine),
        .cfg_preset_scale (cfg_preset_scale),
        .preset_write     (preset_write),
        .pga_code         (pga_code),
        .fine_mult        (fine_mult),
        .fine_gain        (fine_gain),
        .agc_settled      (agc_settled),
        .sat_event        (agc_sat),
        .log_far          (log_far),
        .level_far        (level_far),
        .preset_near      (preset_near),
        .preset_far       (preset_far)
    );

    // Collect saturation events of valid samples and of reset state only
    always @(posedge clk) begin
        if (!rst_n) begin
            sat_reg <= 1'b0;
        end else begin
            sat_reg <= (dc_sat & in_valid_reg & ~dc_hold) | (blw_sat & blw_run) | ((|base_sat) & in_valid_reg) |
                       ((|out_sat) & base_valid_reg) | agc_sat;
        end
    end

    assign rx_dc     = rx_dc_value;
    assign ffe_x     = ffe_x_reg;
    assign sat_event = sat_reg;

endmodule
