// Converter control and subtraction point

`include "alp_defines.vh"

module alp_afe_ctl #(
    parameter integer BUILD_T = 0
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [  2*`ALP_ADC_W-1:0] adc_sample,
    input  wire [  2*`ALP_DAC_W-1:0] dac_code,
    input  wire [ 2*`ALP_CANC_W-1:0] ec_est,
    input  wire [ 2*`ALP_CANC_W-1:0] next_est,
    input  wire [  2*`ALP_SYM_W-1:0] dec_sym,
    input  wire [2*`ALP_EQERR_W-1:0] eq_err,
    input  wire [     `ALP_MU_W-1:0] agc_mu,
    input  wire [     `ALP_MU_W-1:0] blw_mu,
    input  wire                      agc_clear,
    input  wire                      agc_meas_echo,
    input  wire                      agc_meas_far,
    input  wire                      agc_set,
    input  wire                      fine_run,
    input  wire                      blw_run,
    input  wire                      held_load,
    input  wire [    `ALP_PGA_W-1:0] held_pga,
    input  wire [   `ALP_FINE_W-1:0] held_fine,
    input  wire                      cfg_loopback,
    input  wire                      cfg_mode_100tx,
    input  wire [               3:0] cfg_err_shift,
    input  wire [              15:0] cfg_agc_target,
    input  wire                      cfg_pga_manual_en,
    input  wire [    `ALP_PGA_W-1:0] cfg_pga_manual,
    output wire [ 2*`ALP_CERR_W-1:0] canc_err,
    output wire [  2*`ALP_ADC_W-1:0] rx_dc,
    output wire [2*`ALP_FFE_X_W-1:0] ffe_x,
    output wire [    `ALP_PGA_W-1:0] pga_code,
    output wire [   `ALP_FINE_W-1:0] fine_gain,
    output wire [               1:0] clip_inc,
    output wire                      agc_settled,
    output wire                      sat_event
);

    localparam integer ADC_W = `ALP_ADC_W;
    localparam integer DAC_W = `ALP_DAC_W;
    localparam integer CANC_W = `ALP_CANC_W;
    localparam integer CERR_W = `ALP_CERR_W;
    localparam integer X_W = `ALP_FFE_X_W;
    localparam integer EQERR_W = `ALP_EQERR_W;
    localparam integer FINE_W = `ALP_FINE_W;
    localparam integer LOOPBACK_SHIFT = 1;
    localparam integer XDC_W = ADC_W + 1;
    localparam integer DC_FRAC = 13;
    localparam integer DC_W = ADC_W + DC_FRAC;
    localparam integer CANC_FRAC = `ALP_CANC_FRAC;
    localparam integer RES_W = 19;
    localparam integer BLW_FRAC_DROP = CANC_FRAC - 3;
    localparam integer COARSE_W = RES_W - BLW_FRAC_DROP;
    localparam integer BLW_EST_W = 12;
    localparam integer BLW_FRAC = 12;
    localparam integer BLW_W = BLW_EST_W + BLW_FRAC;
    localparam integer BLW_GAIN_1000T = 8;
    localparam integer BLW_GAIN_MLT3 = 10;
    localparam integer BLW_STEP_W = EQERR_W + 1 + BLW_GAIN_MLT3;
    localparam integer BASE_W = 12;
    localparam integer BASE_DROP = 2;
    localparam integer GAIN_SHIFT = 11;
    localparam integer PROD_W = BASE_W + FINE_W + 1;
    localparam integer SCALED_W = PROD_W - GAIN_SHIFT;
    localparam integer SYM_W = `ALP_SYM_W;
    localparam [PROD_W-1:0] GAIN_HALF = 25'd1 << (GAIN_SHIFT - 1);

    // Input register with loopback select
    reg  [   2*ADC_W-1:0] adc_reg;
    wire [   2*ADC_W-1:0] loop_sample;

    // DC offset and residual
    reg  [      DC_W-1:0] dc_acc_reg;
    wire [      DC_W-1:0] dc_acc_next;
    wire                  dc_sat;
    wire [     ADC_W-1:0] dc_est;
    wire [   2*XDC_W-1:0] x_dc;
    wire [       XDC_W:0] dc_sum;
    wire [        DC_W:0] dc_wide;
    wire [           1:0] unused_rx_dc_sat;
    wire [           1:0] unused_err_sat;
    reg  [   2*RES_W-1:0] res_reg;

    // Baseline estimate
    wire [       BLW_W:0] blw_wide;
    wire [   EQERR_W-1:0] err_even;
    wire [   EQERR_W-1:0] err_odd;
    reg  [     BLW_W-1:0] blw_acc_reg;
    wire [     BLW_W-1:0] blw_acc_next;
    wire                  blw_sat;
    wire [BLW_STEP_W-1:0] blw_step;
    wire [     EQERR_W:0] err_sum;
    wire [BLW_STEP_W-1:0] err_gigabit;
    wire [BLW_STEP_W-1:0] err_scaled;
    wire [ BLW_EST_W-1:0] blw_est;

    // Canceller error, base and output registers
    reg  [  2*CERR_W-1:0] canc_err_reg;
    reg  [  2*BASE_W-1:0] base_reg;
    reg  [     2*X_W-1:0] ffe_x_reg;
    wire [           1:0] base_sat;
    wire [           1:0] out_sat;
    wire [  2*CERR_W-1:0] canc_err_next;
    wire [  2*BASE_W-1:0] base_next;
    wire [     2*X_W-1:0] ffe_x_next;
    wire [   2*ADC_W-1:0] rx_dc_value;

    // Sample valid for the input, residual and base stages
    reg  [           2:0] stage_valid_reg;

    // Gain control
    wire [    FINE_W-1:0] gain;
    wire                  agc_sat;
    reg                   sat_reg;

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

    // Mark the stages that hold samples taken after reset
    always @(posedge clk) begin
        if (!rst_n) begin
            stage_valid_reg <= 3'b000;
        end else begin
            stage_valid_reg <= {stage_valid_reg[1:0], 1'b1};
        end
    end

    // Count samples at full scale
    assign clip_inc = {1'b0, (adc_reg[ADC_W-1:0] == 10'h200) | (adc_reg[ADC_W-1:0] == 10'h1ff)} +
                      {1'b0, (adc_reg[2*ADC_W-1:ADC_W] == 10'h200) | (adc_reg[2*ADC_W-1:ADC_W] == 10'h1ff)};

    assign dc_est = dc_acc_reg[DC_W-1:DC_FRAC];
    assign blw_est = blw_acc_reg[BLW_W-1:BLW_FRAC];

    // Per-sample datapath
    generate
        for (i = 0; i < 2; i = i + 1) begin : g_sample
            wire [     ADC_W-1:0] adc_value;
            wire [    CANC_W-1:0] ec_value;
            wire [    CANC_W-1:0] next_value;
            wire [     XDC_W-1:0] dc_value;
            wire [     RES_W-1:0] residual;
            wire [     RES_W-1:0] res_value;
            wire [     RES_W-1:0] err_shifted;
            wire [  COARSE_W-1:0] res_coarse;
            wire [    COARSE_W:0] res_corrected;
            wire [    COARSE_W:0] base_wide;
            wire [    BASE_W-1:0] base_value;
            wire [    PROD_W-1:0] product;
            wire [    PROD_W-1:0] product_rounded;
            wire [  SCALED_W-1:0] scaled;
            wire [GAIN_SHIFT-1:0] unused_product_bits;

            assign adc_value = adc_reg[i*ADC_W+:ADC_W];
            assign ec_value = ec_est[i*CANC_W+:CANC_W];
            assign next_value = next_est[i*CANC_W+:CANC_W];

            // Remove the DC estimate
            assign dc_value = {adc_value[ADC_W-1], adc_value} - {dc_est[ADC_W-1], dc_est};
            assign x_dc[i*XDC_W+:XDC_W] = dc_value;

            alp_afe_clamp #(
                .IN_W (XDC_W),
                .OUT_W(ADC_W)
            ) u_rx_dc_clamp (
                .value    (dc_value),
                .clamped  (rx_dc_value[i*ADC_W+:ADC_W]),
                .saturated(unused_rx_dc_sat[i])
            );

            // Subtract the canceller estimates
            assign residual = {{(RES_W - XDC_W - CANC_FRAC) {dc_value[XDC_W-1]}}, dc_value, {CANC_FRAC{1'b0}}} -
                              {{(RES_W - CANC_W) {ec_value[CANC_W-1]}}, ec_value} -
                              {{(RES_W - CANC_W) {next_value[CANC_W-1]}}, next_value};

            always @(posedge clk) begin
                res_reg[i*RES_W+:RES_W] <= residual;
            end

            assign res_value   = res_reg[i*RES_W+:RES_W];

            // Quantize the canceller error
            assign err_shifted = $unsigned($signed(res_value) >>> cfg_err_shift);

            alp_afe_clamp #(
                .IN_W (RES_W),
                .OUT_W(CERR_W)
            ) u_err_clamp (
                .value    (err_shifted),
                .clamped  (canc_err_next[i*CERR_W+:CERR_W]),
                .saturated(unused_err_sat[i])
            );

            // Drop the residual to the baseline estimate's 1/8 LSB, subtract it and drop to half an LSB
            assign res_coarse = res_value[RES_W-1:BLW_FRAC_DROP];
            assign res_corrected = {res_coarse[COARSE_W-1], res_coarse} -
                                   {{(COARSE_W + 1 - BLW_EST_W) {blw_est[BLW_EST_W-1]}}, blw_est};
            assign base_wide = {{BASE_DROP{res_corrected[COARSE_W]}}, res_corrected[COARSE_W:BASE_DROP]};

            alp_afe_clamp #(
                .IN_W (COARSE_W + 1),
                .OUT_W(BASE_W)
            ) u_base_clamp (
                .value    (base_wide),
                .clamped  (base_next[i*BASE_W+:BASE_W]),
                .saturated(base_sat[i])
            );

            // Apply the fine gain with rounding
            assign base_value = base_reg[i*BASE_W+:BASE_W];
            assign product = $unsigned(
                $signed(
                    {{(PROD_W - BASE_W) {base_value[BASE_W-1]}}, base_value}
                ) * $signed(
                    {{(PROD_W - FINE_W) {1'b0}}, gain}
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
        canc_err_reg <= canc_err_next;
        base_reg     <= base_next;
        ffe_x_reg    <= ffe_x_next;
    end

    // Track the DC offset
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
        end else if (stage_valid_reg[0]) begin
            dc_acc_reg <= dc_acc_next;
        end
    end

    // Take the error of symbols decided as zero
    assign err_even    = (dec_sym[SYM_W-1:0] == {SYM_W{1'b0}}) ? eq_err[EQERR_W-1:0] : {EQERR_W{1'b0}};
    assign err_odd     = (dec_sym[2*SYM_W-1:SYM_W] == {SYM_W{1'b0}}) ? eq_err[2*EQERR_W-1:EQERR_W] : {EQERR_W{1'b0}};
    assign err_sum     = {err_even[EQERR_W-1], err_even} + {err_odd[EQERR_W-1], err_odd};
    assign err_gigabit = {{(BLW_GAIN_MLT3 - BLW_GAIN_1000T) {err_sum[EQERR_W]}}, err_sum, {BLW_GAIN_1000T{1'b0}}};

    generate
        if (BUILD_T != 0) begin : g_blw_mlt3
            assign err_scaled = cfg_mode_100tx ? {err_sum, {BLW_GAIN_MLT3{1'b0}}} : err_gigabit;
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

    // Power measurement, PGA steps and fine gain
    alp_afe_agc u_agc (
        .clk              (clk),
        .rst_n            (rst_n),
        .rx_dc_even       (rx_dc_value[ADC_W-1:0]),
        .ffe_x_even       (ffe_x_reg[X_W-1:0]),
        .clip_any         (clip_inc != 2'd0),
        .agc_mu           (agc_mu),
        .agc_clear        (agc_clear),
        .agc_meas_echo    (agc_meas_echo),
        .agc_meas_far     (agc_meas_far),
        .agc_set          (agc_set),
        .fine_run         (fine_run),
        .held_load        (held_load),
        .held_pga         (held_pga),
        .held_fine        (held_fine),
        .cfg_agc_target   (cfg_agc_target),
        .cfg_pga_manual_en(cfg_pga_manual_en),
        .cfg_pga_manual   (cfg_pga_manual),
        .pga_code         (pga_code),
        .fine_gain        (gain),
        .agc_settled      (agc_settled),
        .sat_event        (agc_sat)
    );

    // Collect saturation events
    always @(posedge clk) begin
        if (!rst_n) begin
            sat_reg <= 1'b0;
        end else begin
            sat_reg <= (dc_sat & stage_valid_reg[0]) | (blw_sat & blw_run) | ((|base_sat) & stage_valid_reg[1]) |
                       ((|out_sat) & stage_valid_reg[2]) | agc_sat;
        end
    end

    assign canc_err  = canc_err_reg;
    assign rx_dc     = rx_dc_value;
    assign ffe_x     = ffe_x_reg;
    assign fine_gain = gain;
    assign sat_event = sat_reg;

endmodule
