// Alphard-PHY pair slice

`include "alp_defines.vh"

module alp_pair_slice #(
    parameter integer BUILD_T = 0,
    parameter integer PAIR    = 0
) (
    input  wire                                         clk,
    input  wire                                         rst_n,

    // Converter side
    input  wire [2*`ALP_ADC_W-1:0]                      adc_sample,
    input  wire [2*`ALP_DAC_W-1:0]                      dac_code,
    output wire [`ALP_PGA_W-1:0]                        pga_code,

    // Transmit symbol lines of all pairs
    input  wire [`ALP_PAIRS*`ALP_LINE_W-1:0]            tx_lines,
    input  wire [`ALP_GROUP_W-1:0]                      grp_next,

    // Sequencer controls
    input  wire                                         ec_adapt,
    input  wire                                         next_adapt,
    input  wire                                         ffe_adapt,
    input  wire                                         dfe_adapt,
    input  wire                                         canc_off,
    input  wire [5:0]                                   coef_clear,
    input  wire [`ALP_MU_W-1:0]                         ec_mu,
    input  wire [`ALP_MU_W-1:0]                         next_mu,
    input  wire [`ALP_MU_W-1:0]                         ffe_mu,
    input  wire [`ALP_MU_W-1:0]                         dfe_mu,
    input  wire [`ALP_MU_W-1:0]                         agc_mu,
    input  wire [`ALP_MU_W-1:0]                         blw_mu,
    input  wire                                         agc_clear,
    input  wire                                         agc_meas_echo,
    input  wire                                         agc_meas_far,
    input  wire                                         agc_set,
    input  wire                                         blw_run,
    input  wire                                         dc_hold,
    input  wire                                         gain_hold,
    input  wire                                         far_silent,
    input  wire                                         ffe_hold,
    input  wire [1:0]                                   five_level,
    input  wire [3:0]                                   err_shift,
    input  wire                                         held_load,
    input  wire [`ALP_PGA_W-1:0]                        held_pga,
    input  wire [`ALP_FINE_W-1:0]                       held_fine,

    // Configuration
    input  wire                                         cfg_loopback,
    input  wire                                         cfg_mode_100tx,
    input  wire [15:0]                                  cfg_agc_target,
    input  wire [`ALP_FINE_W-1:0]                       cfg_fine_init,
    input  wire                                         cfg_pga_manual_en,
    input  wire [`ALP_PGA_W-1:0]                        cfg_pga_manual,
    input  wire [3:0]                                   cfg_ffe_cursor,
    input  wire [`ALP_FFE_C_W-1:0]                      cfg_ffe_init,
    input  wire [`ALP_FFE_C_W-1:0]                      cfg_ffe_far,
    input  wire [9:0]                                   cfg_preset_level,
    input  wire [`ALP_FINE_W-1:0]                       cfg_preset_fine,
    input  wire                                         cfg_preset_scale,
    input  wire                                         preset_write,
    input  wire                                         preset_load,
    input  wire                                         preset_use_far,

    // Coefficient transfer: bank order ec, next0, next1, next2, ffe, dfe
    input  wire [5:0]                                   op_sel,
    input  wire                                         op_snapshot,
    input  wire                                         op_preload,
    input  wire [`ALP_XFER_W-1:0]                       pre_data,
    output wire                                         cap_valid,
    output wire [`ALP_GROUP_W-1:0]                      cap_group,
    output wire [`ALP_XFER_W-1:0]                       cap_data,

    // Receive outputs
    output wire [2*`ALP_ADC_W-1:0]                      rx_dc,
    output wire [2*`ALP_FFE_X_W-1:0]                    ffe_x,
    output wire [2*`ALP_SYM_W-1:0]                      dec_sym,
    output wire [2*`ALP_SOFT_W-1:0]                     dec_soft,
    output wire [2*`ALP_EQERR_W-1:0]                    eq_err,
    output wire [`ALP_FINE_W-1:0]                       fine_gain,
    output wire [`ALP_TILT_W-1:0]                       ffe_tilt,
    output wire [1:0]                                   clip_inc,
    output wire                                         agc_settled,
    output wire [9:0]                                   log_far,
    output wire                                         level_far,
    output wire [`ALP_SAT_W-1:0]                        sat_event
);

    localparam integer LW = `ALP_LINE_W;

    wire [2*`ALP_CANC_W-1:0]  ec_est;
    wire [2*`ALP_CANC_W-1:0]  next_est;
    wire [2*`ALP_CERR_W-1:0]  canc_err;
    wire [2*`ALP_FFE_Y_W-1:0] ffe_y;
    wire                      ec_cap_valid;
    wire [`ALP_GROUP_W-1:0]   ec_cap_group;
    wire [`ALP_XFER_W-1:0]    ec_cap_data;
    wire                      next_cap_valid;
    wire [`ALP_GROUP_W-1:0]   next_cap_group;
    wire [`ALP_XFER_W-1:0]    next_cap_data;
    wire                      ffe_cap_valid;
    wire [`ALP_GROUP_W-1:0]   ffe_cap_group;
    wire [`ALP_XFER_W-1:0]    ffe_cap_data;
    wire                      dfe_cap_valid;
    wire [`ALP_GROUP_W-1:0]   dfe_cap_group;
    wire [`ALP_XFER_W-1:0]    dfe_cap_data;

    wire                      ec_sat;
    wire                      next_sat;
    wire                      ffe_sat;
    wire                      dfe_sat;
    wire                      afe_sat;
    wire                      ffe_negative;

    // Cursor preset of an acquisition clear, else FFE_INIT
    wire [`ALP_FFE_C_W-1:0]   preset_near;
    wire [`ALP_FFE_C_W-1:0]   preset_far;
    wire [`ALP_FFE_C_W-1:0]   ffe_clear_init;

    assign ffe_clear_init = !preset_load ? cfg_ffe_init : preset_use_far ? preset_far : preset_near;

    // Register the update slot for the equalizers; the cancellers keep their own copies
    wire [`ALP_GROUP_W-1:0]   grp_phase;
    reg  [`ALP_GROUP_W-1:0]   grp_phase_reg;

    always @(posedge clk) begin
        grp_phase_reg <= grp_next;
    end

    assign grp_phase = grp_phase_reg;

    // Select the other pairs' lines for NEXT, in ascending pair order
    wire [3*LW-1:0]           other_lines;

    generate
        if (PAIR == 0) begin : g_other0
            assign other_lines = tx_lines[4*LW-1:1*LW];
        end else if (PAIR == 3) begin : g_other3
            assign other_lines = tx_lines[3*LW-1:0];
        end else begin : g_other_mid
            assign other_lines = {tx_lines[4*LW-1:(PAIR+1)*LW], tx_lines[PAIR*LW-1:0]};
        end
    endgenerate

    // Converter control
    alp_afe_ctl #(
        .BUILD_T(BUILD_T)
    ) u_afe_ctl (
        .clk              (clk),
        .rst_n            (rst_n),
        .adc_sample       (adc_sample),
        .dac_code         (dac_code),
        .dec_sym          (dec_sym),
        .eq_err           (eq_err),
        .agc_mu           (agc_mu),
        .blw_mu           (blw_mu),
        .agc_clear        (agc_clear),
        .agc_meas_echo    (agc_meas_echo),
        .agc_meas_far     (agc_meas_far),
        .agc_set          (agc_set),
        .blw_run          (blw_run),
        .ffe_negative     (ffe_negative),
        .dc_hold          (dc_hold),
        .gain_hold        (gain_hold),
        .held_load        (held_load),
        .held_pga         (held_pga),
        .held_fine        (held_fine),
        .cfg_loopback     (cfg_loopback),
        .cfg_mode_100tx   (cfg_mode_100tx),
        .cfg_agc_target   (cfg_agc_target),
        .cfg_pga_manual_en(cfg_pga_manual_en),
        .cfg_pga_manual   (cfg_pga_manual),
        .cfg_fine_init    (cfg_fine_init),
        .cfg_ffe_init     (cfg_ffe_init),
        .cfg_ffe_far      (cfg_ffe_far),
        .cfg_preset_level (cfg_preset_level),
        .cfg_preset_fine  (cfg_preset_fine),
        .cfg_preset_scale (cfg_preset_scale),
        .preset_write     (preset_write),
        .rx_dc            (rx_dc),
        .ffe_x            (ffe_x),
        .pga_code         (pga_code),
        .fine_gain        (fine_gain),
        .clip_inc         (clip_inc),
        .agc_settled      (agc_settled),
        .sat_event        (afe_sat),
        .log_far          (log_far),
        .level_far        (level_far),
        .preset_near      (preset_near),
        .preset_far       (preset_far)
    );

    // Echo canceller
    alp_ec u_ec (
        .clk        (clk),
        .rst_n      (rst_n),
        .tx_line    (tx_lines[PAIR*LW +: LW]),
        .canc_err   (canc_err),
        .mu         (ec_mu),
        .adapt      (ec_adapt),
        .canc_off   (canc_off),
        .clear      (coef_clear[0]),
        .grp_next   (grp_next),
        .op_sel     (op_sel[0]),
        .op_snapshot(op_snapshot),
        .op_preload (op_preload),
        .pre_data   (pre_data),
        .cap_valid  (ec_cap_valid),
        .cap_group  (ec_cap_group),
        .cap_data   (ec_cap_data),
        .est        (ec_est),
        .sat_event  (ec_sat)
    );

    // NEXT cancellers
    alp_next u_next (
        .clk        (clk),
        .rst_n      (rst_n),
        .tx_lines   (other_lines),
        .canc_err   (canc_err),
        .mu         (next_mu),
        .adapt      (next_adapt),
        .canc_off   (canc_off),
        .clear      (coef_clear[3:1]),
        .grp_next   (grp_next),
        .op_sel     (op_sel[3:1]),
        .op_snapshot(op_snapshot),
        .op_preload (op_preload),
        .pre_data   (pre_data),
        .cap_valid  (next_cap_valid),
        .cap_group  (next_cap_group),
        .cap_data   (next_cap_data),
        .est        (next_est),
        .sat_event  (next_sat)
    );

    // Feed-forward equalizer
    alp_ffe u_ffe (
        .clk        (clk),
        .rst_n      (rst_n),
        .x          (ffe_x),
        .eq_err     (eq_err),
        .mu         (ffe_mu),
        .adapt      (ffe_adapt),
        .clear      (coef_clear[4]),
        .hold_cursor(ffe_hold),
        .cfg_cursor (cfg_ffe_cursor),
        .cfg_init   (ffe_clear_init),
        .grp_phase  (grp_phase),
        .op_sel     (op_sel[4]),
        .op_snapshot(op_snapshot),
        .op_preload (op_preload),
        .pre_data   (pre_data),
        .cap_valid  (ffe_cap_valid),
        .cap_group  (ffe_cap_group),
        .cap_data   (ffe_cap_data),
        .y          (ffe_y),
        .cursor_sign(ffe_negative),
        .ffe_tilt   (ffe_tilt),
        .sat_event  (ffe_sat)
    );

    // Subtraction point, decision-feedback equalizer and slicer
    alp_dfe #(
        .BUILD_T(BUILD_T)
    ) u_dfe (
        .clk           (clk),
        .rst_n         (rst_n),
        .y             (ffe_y),
        .ec_est        (ec_est),
        .next_est      (next_est),
        .mu            (dfe_mu),
        .adapt         (dfe_adapt),
        .clear         (coef_clear[5]),
        .far_silent    (far_silent),
        .five_level    (five_level),
        .err_shift     (err_shift),
        .cfg_mode_100tx(cfg_mode_100tx),
        .grp_phase     (grp_phase),
        .op_sel        (op_sel[5]),
        .op_snapshot   (op_snapshot),
        .op_preload    (op_preload),
        .pre_data      (pre_data),
        .cap_valid     (dfe_cap_valid),
        .cap_group     (dfe_cap_group),
        .cap_data      (dfe_cap_data),
        .dec_sym       (dec_sym),
        .dec_soft      (dec_soft),
        .eq_err        (eq_err),
        .canc_err      (canc_err),
        .sat_event     (dfe_sat)
    );

    // Combine the capture buses by OR, since only the selected bank drives them
    assign cap_valid = ec_cap_valid | next_cap_valid | ffe_cap_valid | dfe_cap_valid;
    assign cap_group = ec_cap_group | next_cap_group | ffe_cap_group | dfe_cap_group;
    assign cap_data  = ec_cap_data | next_cap_data | ffe_cap_data | dfe_cap_data;

    // Collect saturation events by class
    assign sat_event = {1'b0, afe_sat, dfe_sat, ffe_sat, next_sat, ec_sat};

endmodule
