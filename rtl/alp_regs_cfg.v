// APB configuration registers

`include "alp_defines.vh"
`include "alp_regs_map.vh"

module alp_regs_cfg #(
    parameter integer BUILD_T = 0
) (
    input  wire                                          clk,
    input  wire                                          apb_rst_n,
    input  wire                                          write_en,
    input  wire [11:0]                                   addr,
    input  wire [31:0]                                   wdata,
    output wire                                          cfg_link_en,
    output wire                                          cfg_role_master,
    output wire                                          cfg_retrain_held,
    output wire                                          cfg_use_loaded,
    output wire                                          cfg_mode_100tx,
    output wire [1:0]                                    cfg_rx_pair,
    output wire                                          cfg_loopback,
    output wire [1:0]                                    cfg_pattern_sel,
    output wire [23:0]                                   cfg_fixed_pattern,
    output wire [`ALP_PAIRS-1:0]                         cfg_silence,
    output wire [31:0]                                   cfg_shape_taps,
    output wire [`ALP_BULK_W-1:0]                        cfg_bulk_delay,
    output wire                                          cfg_diag_ext_en,
    output wire [1:0]                                    cfg_diag_ext_pair,
    output wire [3:0]                                    cfg_flag_filter,
    output wire [3:0]                                    cfg_ready_k,
    output wire [3:0]                                    cfg_mse_windows,
    output wire [3:0]                                    cfg_marker_quiet,
    output wire [2:0]                                    cfg_short_shift,
    output wire [`ALP_TIMER_W-1:0]                       cfg_t_quiet,
    output wire [`ALP_TIMER_W-1:0]                       cfg_t_w1,
    output wire [`ALP_TIMER_W-1:0]                       cfg_t_w2,
    output wire [`ALP_TIMER_W-1:0]                       cfg_t_w2sub,
    output wire [`ALP_TIMER_W-1:0]                       cfg_t_w3,
    output wire [`ALP_TIMER_W-1:0]                       cfg_t_w4,
    output wire [`ALP_TIMER_W-1:0]                       cfg_t_ready,
    output wire [`ALP_GEARS*32-1:0]                      cfg_gear,
    output wire [(`ALP_GEARS-1)*`ALP_TIMER_W-1:0]        cfg_gear_timer,
    output wire                                          cfg_gear_manual,
    output wire [`ALP_GEAR_W-1:0]                        cfg_gear_force,
    output wire                                          cfg_force_en,
    output wire [2:0]                                    cfg_force_window,
    output wire [`ALP_GEARS*4-1:0]                       cfg_err_shift_gear,
    output wire [`ALP_FINE_W-1:0]                        cfg_fine_init,
    output wire [15:0]                                   cfg_clip_thresh,
    output wire [15:0]                                   cfg_ed_hi,
    output wire [15:0]                                   cfg_ed_lo,
    output wire [`ALP_MSE_W-1:0]                         cfg_mse_thresh,
    output wire [`ALP_SNR_W-1:0]                         cfg_snr_req,
    output wire [15:0]                                   cfg_agc_target,
    output wire                                          cfg_pga_manual_en,
    output wire [`ALP_PGA_W-1:0]                         cfg_pga_manual,
    output wire [3:0]                                    cfg_ffe_cursor,
    output wire [`ALP_FFE_C_W-1:0]                       cfg_ffe_init,
    output wire [`ALP_FFE_C_W-1:0]                       cfg_ffe_far,
    output wire [9:0]                                    cfg_preset_level,
    output wire                                          cfg_preset_write,
    output wire [`ALP_PAIRS*`ALP_PGA_W-1:0]              cfg_held_pga,
    output wire [`ALP_PAIRS*`ALP_PHASE_W-1:0]            cfg_held_phase,
    output wire [`ALP_PAIRS*`ALP_FINE_W-1:0]             cfg_held_fine,
    output wire [`ALP_FREQ_W-1:0]                        cfg_held_freq,
    output wire                                          cfg_held_valid,
    output wire [1:0]                                    cfg_diag_pair,
    output wire [`ALP_SHADOW_ADDR_W-1:0]                 cfg_diag_start_tap,
    output wire [15:0]                                   cfg_diag_thresh,
    output wire [`ALP_PGA_W-1:0]                         cfg_diag_pga,
    output wire [3:0]                                                cfg_acq_log2,
    output wire [3:0]                                                cfg_acq_zero_band,
    output wire [3:0]                                                cfg_acq_retries,
    output wire [3:0]                                                cfg_acq_dd_windows,
    output wire [`ALP_MU_W-1:0]                                      cfg_tim_ka,
    output wire [`ALP_ACQ_THRESH_W-1:0]                              cfg_acq_check,
    output wire [`ALP_TIMER_W-1:0]                                   cfg_t_acq,
    output wire [`ALP_TIMER_W-1:0]                                   cfg_t_w2wait,
    output wire [`ALP_GEARS*`ALP_MU_W-1:0]                           cfg_gear_ko
);

    localparam integer NP = `ALP_PAIRS;

    // Reset values
    localparam [1:0] RX_PAIR_RESET = 2'd1;
    localparam [31:0] SHAPE_RESET = 32'h0000_1848;
    localparam [`ALP_TIMER_W-1:0] T_QUIET_RESET = 16'h0400;
    localparam [`ALP_TIMER_W-1:0] T_W1_RESET = 16'h1000;
    localparam [`ALP_TIMER_W-1:0] T_W2_RESET = 16'h2000;
    localparam [`ALP_TIMER_W-1:0] T_W2SUB_RESET = 16'h0080;
    localparam [`ALP_TIMER_W-1:0] T_W3_RESET = 16'h2000;
    localparam [`ALP_TIMER_W-1:0] T_W4_RESET = 16'h1000;
    localparam [`ALP_TIMER_W-1:0] T_READY_RESET = 16'h0400;
    localparam [18:0] SEQ_THRESH_RESET = 19'h2_4242;
    localparam [`ALP_MSE_W-1:0] MSE_THRESH_RESET = 16'h2000;
    localparam [15:0] ED_LO_RESET = 16'h000C;
    localparam [15:0] ED_HI_RESET = 16'h0010;
    localparam [`ALP_SNR_W-1:0] SNR_REQ_RESET = 8'h50;
    localparam [15:0] AGC_TARGET_RESET = 16'h2000;
    localparam [`ALP_FFE_C_W-1:0] FFE_INIT_RESET = 14'h1200;
    localparam [3:0] FFE_CURSOR_RESET = 4'd2;
    localparam [`ALP_FFE_C_W-1:0] FFE_FAR_RESET = 14'h1933;
    localparam [9:0] PRESET_LEVEL_RESET = 10'd461;
    localparam [`ALP_GEARS*4-1:0] ERR_SHIFT_RESET = 16'h1246;
    localparam [`ALP_FINE_W-1:0] FINE_INIT_RESET = 12'h366;
    localparam [15:0] CLIP_THRESH_RESET = 16'h0010;
    localparam [`ALP_BULK_W-1:0] BULK_DELAY_RESET = 4'd14;
    localparam [`ALP_GEARS*32-1:0] GEAR_RESET = 128'h58AA8755_378A6499_267942BB_156741DD;
    localparam [3*`ALP_TIMER_W-1:0] GEAR_TIMER_RESET = 48'h0400_0400_0200;
    localparam [`ALP_FINE_W-1:0] FINE_ONE = 12'h400;
    localparam [6:0] DIAG_TAP_RESET = 7'd8;
    localparam [15:0] DIAG_THRESH_RESET = 16'h000C;
    localparam [`ALP_PGA_W-1:0] DIAG_PGA_RESET = 5'd0;
    localparam [19:0] ACQ_CTRL_RESET = 20'h5_633A;
    localparam [`ALP_GEARS*`ALP_MU_W-1:0] GEAR_KO_RESET = 16'h9876;
    localparam [`ALP_ACQ_THRESH_W-1:0] ACQ_CHECK_RESET = 10'd26;
    localparam [`ALP_TIMER_W-1:0] T_ACQ_RESET = 16'h0E00;
    localparam [`ALP_TIMER_W-1:0] T_W2WAIT_RESET = 16'h0100;

    // Register state
    reg                                 link_en_reg;
    reg                                 role_master_reg;
    reg                                 retrain_held_reg;
    reg                                 use_loaded_reg;
    reg                                 mode_100tx_reg;
    reg  [1:0]                          rx_pair_reg;
    reg                                 loopback_reg;
    reg  [1:0]                          pattern_sel_reg;
    reg  [NP-1:0]                       silence_reg;
    reg  [`ALP_BULK_W-1:0]              bulk_delay_reg;
    reg                                 diag_ext_en_reg;
    reg  [1:0]                          diag_ext_pair_reg;
    reg  [23:0]                         fixed_pattern_reg;
    reg  [31:0]                         shape_taps_reg;
    reg  [`ALP_TIMER_W-1:0]             t_quiet_reg;
    reg  [`ALP_TIMER_W-1:0]             t_w1_reg;
    reg  [`ALP_TIMER_W-1:0]             t_w2_reg;
    reg  [`ALP_TIMER_W-1:0]             t_w2sub_reg;
    reg  [`ALP_TIMER_W-1:0]             t_w3_reg;
    reg  [`ALP_TIMER_W-1:0]             t_w4_reg;
    reg  [`ALP_TIMER_W-1:0]             t_ready_reg;
    reg  [18:0]                         seq_thresh_reg;
    reg  [`ALP_MSE_W-1:0]               mse_thresh_reg;
    reg  [15:0]                         ed_lo_reg;
    reg  [15:0]                         ed_hi_reg;
    reg  [`ALP_SNR_W-1:0]               snr_req_reg;
    reg  [15:0]                         agc_target_reg;
    reg  [`ALP_PGA_W-1:0]               pga_manual_reg;
    reg                                 pga_manual_en_reg;
    reg  [`ALP_FFE_C_W-1:0]             ffe_init_reg;
    reg  [3:0]                          ffe_cursor_reg;
    reg  [`ALP_FFE_C_W-1:0]             ffe_far_reg;
    reg  [9:0]                          preset_level_reg;
    reg                                 preset_write_reg;
    reg  [`ALP_GEARS*4-1:0]             err_shift_reg;
    reg  [`ALP_FINE_W-1:0]              fine_init_reg;
    reg  [15:0]                         clip_thresh_reg;
    reg  [`ALP_GEARS*32-1:0]            gear_reg;
    reg  [3*`ALP_TIMER_W-1:0]           gear_timer_reg;
    reg                                 gear_manual_reg;
    reg  [`ALP_GEAR_W-1:0]              gear_force_reg;
    reg                                 force_en_reg;
    reg  [2:0]                          force_window_reg;
    reg  [NP*`ALP_PGA_W-1:0]            held_pga_reg;
    reg  [NP*`ALP_PHASE_W-1:0]          held_phase_reg;
    reg  [NP*`ALP_FINE_W-1:0]           held_fine_reg;
    reg  [`ALP_FREQ_W-1:0]              held_freq_reg;
    reg                                 held_valid_reg;
    reg  [1:0]                          diag_pair_reg;
    reg  [`ALP_SHADOW_ADDR_W-1:0]       diag_start_tap_reg;
    reg  [15:0]                         diag_thresh_reg;
    reg  [`ALP_PGA_W-1:0]               diag_pga_reg;
    reg  [19:0]                         acq_ctrl_reg;
    reg  [`ALP_GEARS*`ALP_MU_W-1:0]     gear_ko_reg;
    reg  [`ALP_ACQ_THRESH_W-1:0]        acq_check_reg;
    reg  [`ALP_TIMER_W-1:0]             t_acq_reg;
    reg  [`ALP_TIMER_W-1:0]             t_w2wait_reg;

    wire reset;

    // Load a register in reset or on its write. In reset each field takes its reset value in place of the
    // write data, which costs one multiplexer per bit where a separate reset branch costs two.
    function automatic load;
        input [11:0] register_addr;
        begin
            load = reset || (write_en && addr == register_addr);
        end
    endfunction

    assign reset = !apb_rst_n;

    // Control and transmit registers
    always @(posedge clk) begin
        if (load(`ALP_A_CTRL)) begin
            link_en_reg      <= apb_rst_n ? wdata[0] : 1'b0;
            role_master_reg  <= apb_rst_n ? wdata[1] : 1'b0;
            retrain_held_reg <= apb_rst_n ? wdata[2] : 1'b0;
            use_loaded_reg   <= apb_rst_n ? wdata[3] : 1'b0;
            mode_100tx_reg   <= apb_rst_n ? wdata[5] : 1'b0;
            rx_pair_reg      <= apb_rst_n ? wdata[7:6] : RX_PAIR_RESET;
            loopback_reg     <= apb_rst_n ? wdata[8] : 1'b0;
        end
        if (load(`ALP_A_TX_CTRL)) begin
            pattern_sel_reg   <= apb_rst_n ? wdata[1:0] : 2'd0;
            silence_reg       <= apb_rst_n ? wdata[7:4] : {NP{1'b0}};
            bulk_delay_reg    <= apb_rst_n ? wdata[11:8] : BULK_DELAY_RESET;
            diag_ext_en_reg   <= apb_rst_n ? wdata[12] : 1'b0;
            diag_ext_pair_reg <= apb_rst_n ? wdata[17:16] : 2'd0;
        end
        if (load(`ALP_A_TX_PATTERN)) begin
            fixed_pattern_reg <= apb_rst_n ? wdata[23:0] : 24'd0;
        end
        if (load(`ALP_A_TX_SHAPE)) begin
            shape_taps_reg <= apb_rst_n ? wdata : SHAPE_RESET;
        end
    end

    // Sequencer timers and thresholds
    always @(posedge clk) begin
        if (load(`ALP_A_T_QUIET)) begin
            t_quiet_reg <= apb_rst_n ? wdata[15:0] : T_QUIET_RESET;
        end
        if (load(`ALP_A_T_W1)) begin
            t_w1_reg <= apb_rst_n ? wdata[15:0] : T_W1_RESET;
        end
        if (load(`ALP_A_T_W2)) begin
            t_w2_reg <= apb_rst_n ? wdata[15:0] : T_W2_RESET;
        end
        if (load(`ALP_A_T_W2SUB)) begin
            t_w2sub_reg <= apb_rst_n ? wdata[15:0] : T_W2SUB_RESET;
        end
        if (load(`ALP_A_T_W3)) begin
            t_w3_reg <= apb_rst_n ? wdata[15:0] : T_W3_RESET;
        end
        if (load(`ALP_A_T_W4)) begin
            t_w4_reg <= apb_rst_n ? wdata[15:0] : T_W4_RESET;
        end
        if (load(`ALP_A_T_READY)) begin
            t_ready_reg <= apb_rst_n ? wdata[15:0] : T_READY_RESET;
        end
        if (load(`ALP_A_SEQ_THRESH)) begin
            seq_thresh_reg <= apb_rst_n ? wdata[18:0] : SEQ_THRESH_RESET;
        end
        if (load(`ALP_A_MSE_THRESH)) begin
            mse_thresh_reg <= apb_rst_n ? wdata[15:0] : MSE_THRESH_RESET;
        end
        if (load(`ALP_A_ENERGY_THRESH)) begin
            ed_lo_reg <= apb_rst_n ? wdata[15:0] : ED_LO_RESET;
            ed_hi_reg <= apb_rst_n ? wdata[31:16] : ED_HI_RESET;
        end
        if (load(`ALP_A_SNR_REQ)) begin
            snr_req_reg <= apb_rst_n ? wdata[7:0] : SNR_REQ_RESET;
        end
        if (load(`ALP_A_AGC)) begin
            agc_target_reg    <= apb_rst_n ? wdata[15:0] : AGC_TARGET_RESET;
            pga_manual_reg    <= apb_rst_n ? wdata[20:16] : `ALP_PGA_RESET;
            pga_manual_en_reg <= apb_rst_n ? wdata[24] : 1'b0;
        end
        if (load(`ALP_A_FFE_INIT)) begin
            ffe_init_reg   <= apb_rst_n ? wdata[13:0] : FFE_INIT_RESET;
            ffe_cursor_reg <= apb_rst_n ? wdata[19:16] : FFE_CURSOR_RESET;
        end
        if (load(`ALP_A_FFE_PRESET)) begin
            ffe_far_reg      <= apb_rst_n ? wdata[13:0] : FFE_FAR_RESET;
            preset_level_reg <= apb_rst_n ? wdata[25:16] : PRESET_LEVEL_RESET;
        end
        if (load(`ALP_A_CANC)) begin
            err_shift_reg <= apb_rst_n ? wdata[15:0] : ERR_SHIFT_RESET;
        end
        if (load(`ALP_A_FINE_INIT)) begin
            fine_init_reg <= apb_rst_n ? wdata[11:0] : FINE_INIT_RESET;
        end
        if (load(`ALP_A_CLIP_THRESH)) begin
            clip_thresh_reg <= apb_rst_n ? wdata[15:0] : CLIP_THRESH_RESET;
        end
    end

    // Tell the pair slices to scale their presets again; set throughout a reset
    always @(posedge clk) begin
        preset_write_reg <= load(`ALP_A_FFE_INIT) || load(`ALP_A_FFE_PRESET);
    end

    // Gears and gear timers
    genvar n;
    generate
        for (n = 0; n < `ALP_GEARS; n = n + 1) begin : g_gear
            always @(posedge clk) begin
                if (load(`ALP_A_GEAR0 + 12'd4 * n[11:0])) begin
                    gear_reg[n*32+:32] <= apb_rst_n ? wdata : GEAR_RESET[n*32+:32];
                end
            end
        end

        for (n = 0; n < `ALP_GEARS - 1; n = n + 1) begin : g_gear_timer
            always @(posedge clk) begin
                if (load(`ALP_A_GEAR_T0 + 12'd4 * n[11:0])) begin
                    gear_timer_reg[n*`ALP_TIMER_W+:`ALP_TIMER_W] <= apb_rst_n ? wdata[15:0] :
                        GEAR_TIMER_RESET[n*`ALP_TIMER_W+:`ALP_TIMER_W];
                end
            end
        end
    endgenerate

    // Force and held state
    always @(posedge clk) begin
        if (load(`ALP_A_GEAR_CTRL)) begin
            gear_manual_reg <= apb_rst_n ? wdata[0] : 1'b0;
            gear_force_reg  <= apb_rst_n ? wdata[5:4] : {`ALP_GEAR_W{1'b0}};
        end
        if (load(`ALP_A_FORCE)) begin
            force_en_reg     <= apb_rst_n ? wdata[0] : 1'b0;
            force_window_reg <= apb_rst_n ? wdata[6:4] : 3'd0;
        end
        if (load(`ALP_A_HELD_PGA)) begin
            held_pga_reg <= apb_rst_n ? {wdata[28:24], wdata[20:16], wdata[12:8], wdata[4:0]} :
                {NP{`ALP_PGA_RESET}};
        end
        if (load(`ALP_A_HELD_PHASE)) begin
            held_phase_reg <= apb_rst_n ? {wdata[30:24], wdata[22:16], wdata[14:8], wdata[6:0]} :
                {(NP * `ALP_PHASE_W) {1'b0}};
        end
        if (load(`ALP_A_HELD_FINE_AB)) begin
            held_fine_reg[0+:24] <= apb_rst_n ? {wdata[27:16], wdata[11:0]} : {2{FINE_ONE}};
        end
        if (load(`ALP_A_HELD_FINE_CD)) begin
            held_fine_reg[24+:24] <= apb_rst_n ? {wdata[27:16], wdata[11:0]} : {2{FINE_ONE}};
        end
        if (load(`ALP_A_HELD_FREQ)) begin
            held_freq_reg <= apb_rst_n ? wdata[15:0] : {`ALP_FREQ_W{1'b0}};
        end
        if (load(`ALP_A_HELD_VALID)) begin
            held_valid_reg <= apb_rst_n ? wdata[0] : 1'b0;
        end
    end

    // Diagnostic control
    always @(posedge clk) begin
        if (load(`ALP_A_DIAG_CTRL)) begin
            diag_pair_reg      <= apb_rst_n ? wdata[5:4] : 2'd0;
            diag_start_tap_reg <= apb_rst_n ? wdata[14:8] : DIAG_TAP_RESET;
            diag_pga_reg       <= apb_rst_n ? wdata[20:16] : DIAG_PGA_RESET;
        end
        if (load(`ALP_A_DIAG_THRESH)) begin
            diag_thresh_reg <= apb_rst_n ? wdata[15:0] : DIAG_THRESH_RESET;
        end
    end

    // Acquisition control, thresholds and timers
    always @(posedge clk) begin
        if (load(`ALP_A_ACQ_CTRL)) begin
            acq_ctrl_reg <= apb_rst_n ? wdata[23:4] : ACQ_CTRL_RESET;
        end
        if (load(`ALP_A_ACQ_THRESH)) begin
            acq_check_reg <= apb_rst_n ? wdata[9:0] : ACQ_CHECK_RESET;
        end
        if (load(`ALP_A_T_ACQ)) begin
            t_acq_reg    <= apb_rst_n ? wdata[15:0] : T_ACQ_RESET;
            t_w2wait_reg <= apb_rst_n ? wdata[31:16] : T_W2WAIT_RESET;
        end
        if (load(`ALP_A_GEAR_KO)) begin
            gear_ko_reg <= apb_rst_n ? wdata[15:0] : GEAR_KO_RESET;
        end
    end

    // Outputs
    assign cfg_link_en        = link_en_reg;
    assign cfg_role_master    = role_master_reg;
    assign cfg_retrain_held   = retrain_held_reg;
    assign cfg_use_loaded     = use_loaded_reg;
    assign cfg_mode_100tx     = (BUILD_T != 0) && mode_100tx_reg;
    assign cfg_rx_pair        = rx_pair_reg;
    assign cfg_loopback       = loopback_reg;
    assign cfg_pattern_sel    = pattern_sel_reg;
    assign cfg_fixed_pattern  = fixed_pattern_reg;
    assign cfg_silence        = silence_reg;
    assign cfg_shape_taps     = shape_taps_reg;
    assign cfg_bulk_delay     = bulk_delay_reg;
    assign cfg_diag_ext_en    = diag_ext_en_reg;
    assign cfg_diag_ext_pair  = diag_ext_pair_reg;
    assign cfg_flag_filter    = seq_thresh_reg[3:0];
    assign cfg_ready_k        = seq_thresh_reg[7:4];
    assign cfg_mse_windows    = seq_thresh_reg[11:8];
    assign cfg_marker_quiet   = seq_thresh_reg[15:12];
    assign cfg_short_shift    = seq_thresh_reg[18:16];
    assign cfg_t_quiet        = t_quiet_reg;
    assign cfg_t_w1           = t_w1_reg;
    assign cfg_t_w2           = t_w2_reg;
    assign cfg_t_w2sub        = t_w2sub_reg;
    assign cfg_t_w3           = t_w3_reg;
    assign cfg_t_w4           = t_w4_reg;
    assign cfg_t_ready        = t_ready_reg;
    assign cfg_gear           = gear_reg;
    assign cfg_gear_timer     = gear_timer_reg;
    assign cfg_gear_manual    = gear_manual_reg;
    assign cfg_gear_force     = gear_force_reg;
    assign cfg_force_en       = force_en_reg;
    assign cfg_force_window   = force_window_reg;
    assign cfg_err_shift_gear = err_shift_reg;
    assign cfg_fine_init      = fine_init_reg;
    assign cfg_clip_thresh    = clip_thresh_reg;
    assign cfg_ed_hi          = ed_hi_reg;
    assign cfg_ed_lo          = ed_lo_reg;
    assign cfg_mse_thresh     = mse_thresh_reg;
    assign cfg_snr_req        = snr_req_reg;
    assign cfg_agc_target     = agc_target_reg;
    assign cfg_pga_manual_en  = pga_manual_en_reg;
    assign cfg_pga_manual     = pga_manual_reg;
    assign cfg_ffe_cursor     = ffe_cursor_reg;
    assign cfg_ffe_init       = ffe_init_reg;
    assign cfg_ffe_far        = ffe_far_reg;
    assign cfg_preset_level   = preset_level_reg;
    assign cfg_preset_write   = preset_write_reg;
    assign cfg_held_pga       = held_pga_reg;
    assign cfg_held_phase     = held_phase_reg;
    assign cfg_held_fine      = held_fine_reg;
    assign cfg_held_freq      = held_freq_reg;
    assign cfg_held_valid     = held_valid_reg;
    assign cfg_diag_pair      = diag_pair_reg;
    assign cfg_diag_start_tap = diag_start_tap_reg;
    assign cfg_diag_thresh    = diag_thresh_reg;
    assign cfg_diag_pga       = diag_pga_reg;
    assign cfg_acq_log2       = acq_ctrl_reg[3:0];
    assign cfg_acq_zero_band  = acq_ctrl_reg[7:4];
    assign cfg_acq_retries    = acq_ctrl_reg[11:8];
    assign cfg_tim_ka         = acq_ctrl_reg[15:12];
    assign cfg_acq_dd_windows = acq_ctrl_reg[19:16];
    assign cfg_acq_check      = acq_check_reg;
    assign cfg_t_acq          = t_acq_reg;
    assign cfg_t_w2wait       = t_w2wait_reg;
    assign cfg_gear_ko        = gear_ko_reg;

endmodule
