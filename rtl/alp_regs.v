// APB register file

`include "alp_defines.vh"
`include "alp_regs_map.vh"

module alp_regs #(
    parameter integer BUILD_T = 0
) (
    input  wire                                          clk,
    input  wire                                          apb_rst_n,
    input  wire                                          core_rst_n,
    input  wire [11:0]                                   s_apb_paddr,
    input  wire                                          s_apb_psel,
    input  wire                                          s_apb_penable,
    input  wire                                          s_apb_pwrite,
    input  wire [31:0]                                   s_apb_pwdata,
    output wire [31:0]                                   s_apb_prdata,
    output wire                                          s_apb_pready,
    output wire                                          s_apb_pslverr,
    output wire                                          irq,
    output wire                                          cfg_link_en,
    output wire                                          cfg_role_master,
    output wire                                          cfg_retrain_held,
    output wire                                          cfg_use_loaded,
    output wire                                          cfg_restart,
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
    output wire                                          cfg_diag_start,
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
    output wire [`ALP_GEARS*`ALP_MU_W-1:0]                           cfg_gear_ko,
    output wire                                          op_start,
    output wire [1:0]                                    op_code,
    output wire [`ALP_FILT_W-1:0]                        op_filter,
    input  wire                                          op_busy,
    input  wire                                          op_done,
    input  wire                                          op_error,
    input  wire                                          op_aborted,
    input  wire [`ALP_FILTERS-1:0]                       bank_valid,
    input  wire                                          shadow_wr_en,
    input  wire [`ALP_GROUP_W-1:0]                       shadow_wr_group,
    input  wire [`ALP_XFER_W-1:0]                        shadow_wr_data,
    input  wire [`ALP_GROUP_W-1:0]                       shadow_rd_group,
    output wire [`ALP_XFER_W-1:0]                        shadow_rd_data,
    input  wire                                          scan_busy,
    input  wire [`ALP_SHADOW_ADDR_W-1:0]                 scan_addr,
    output wire [`ALP_COEF_W-1:0]                        scan_data,
    input  wire [4:0]                                    seq_state,
    input  wire [`ALP_GEAR_W-1:0]                        seq_gear,
    input  wire [`ALP_RSN_W-1:0]                         seq_reason,
    input  wire [15:0]                                   acq_status,
    input  wire [`ALP_PAIRS-1:0]                         acq_preset,
    input  wire [`ALP_PAIRS*10-1:0]                      far_log,
    input  wire                                          link_up,
    input  wire                                          ev_link_up,
    input  wire                                          ev_link_down,
    input  wire                                          ev_restart,
    input  wire                                          diag_busy,
    input  wire                                          diag_done,
    input  wire                                          fault_found,
    input  wire [7:0]                                    fault_tap,
    input  wire                                          fault_short,
    input  wire [15:0]                                   fault_amp,
    input  wire [`ALP_PAIRS*`ALP_MSE_W-1:0]              mse,
    input  wire [`ALP_PAIRS*`ALP_SNR_W-1:0]              snr,
    input  wire [`ALP_PAIRS*`ALP_SNR_W-1:0]              snr_margin,
    input  wire [`ALP_PAIRS-1:0]                         energy_det,
    input  wire [`ALP_PAIRS*`ALP_PGA_W-1:0]              pga_code,
    input  wire [`ALP_PAIRS*`ALP_PHASE_W-1:0]            phase_code,
    input  wire [`ALP_PAIRS*`ALP_FINE_W-1:0]             fine_gain,
    input  wire [`ALP_FREQ_W-1:0]                        loop_freq,
    input  wire [`ALP_PAIRS*2-1:0]                       clip_inc,
    input  wire [3:0]                                    tx_illegal_inc,
    input  wire [`ALP_PAIRS*4-1:0]                       dsk_offset,
    input  wire [`ALP_PAIRS-1:0]                         pattern_ok,
    input  wire [`ALP_PAIRS-1:0]                         pair_inverted,
    input  wire [`ALP_SAT_W-1:0]                         sat_event
);

    localparam integer NP = `ALP_PAIRS;

    // Reset values
    localparam [31:0] ID_VALUE = 32'h414C_5048;
    localparam [3:0] MAP_VERSION = 4'd4;
    localparam [`ALP_SHADOW_ADDR_W-1:0] LAST_WORD = 7'd95;
    localparam integer CW = 16;

    // Command fields
    localparam [1:0] OP_SNAPSHOT = 2'd1;
    localparam [1:0] OP_PRELOAD = 2'd2;
    localparam integer START_BIT = 31;

    // APB transfer state
    reg                                 decided_reg;
    reg  [31:0]                         prdata_reg;
    reg                                 pslverr_reg;
    reg  [31:0]                         read_value;
    reg                                 mapped;

    // Command pulses
    reg                                 restart_reg;
    reg                                 diag_start_reg;

    // Coefficient window
    reg  [`ALP_FILT_W-1:0]              coef_filter_reg;
    reg  [1:0]                          coef_op_reg;
    reg                                 op_start_reg;
    reg                                 coef_done_reg;
    reg                                 coef_error_reg;
    reg                                 coef_aborted_reg;
    reg  [`ALP_SHADOW_ADDR_W-1:0]       coef_addr_reg;

    // Status, counters and interrupts
    wire [NP*CW-1:0]                    clip_count;
    wire [CW-1:0]                       illegal_count;
    wire [`ALP_SAT_W-1:0]               sat_status;
    wire [`ALP_IRQ_W-1:0]               irq_status;
    wire [`ALP_IRQ_W-1:0]               irq_enable;

    wire                                decide;
    wire                                window_access;
    wire                                command_write;
    wire                                diag_start_write;
    wire                                core_blocked;
    wire                                busy;
    wire                                bad_command;
    wire                                bad_address;
    wire                                access_error;
    wire                                do_write;
    wire                                do_read;
    wire [31:0]                         wdata;
    wire [11:0]                         addr;
    wire                                shadow_write;
    wire                                shadow_step;
    wire [`ALP_COEF_W-1:0]              shadow_word;
    wire [NP*8-1:0]                     live_pga_word;
    wire [NP*8-1:0]                     live_phase_word;
    wire [NP*8-1:0]                     held_pga_word;
    wire [NP*8-1:0]                     held_phase_word;

    assign addr  = s_apb_paddr;
    assign wdata = s_apb_pwdata;

    // Decide an access at the end of its setup phase, or in an access phase that has no decision
    assign decide = s_apb_psel && (!s_apb_penable || !decided_reg) && apb_rst_n;

    // Classify accesses that need the core or the shadow buffer
    assign busy             = op_busy || op_start_reg;
    assign window_access    = addr == `ALP_A_COEF_ADDR || addr == `ALP_A_COEF_DATA;
    assign command_write    = s_apb_pwrite && addr == `ALP_A_COEF_CMD;
    assign diag_start_write = s_apb_pwrite && addr == `ALP_A_DIAG_CTRL && wdata[0];
    assign core_blocked     = (window_access || command_write || diag_start_write) && (!core_rst_n || busy);
    assign bad_command      = command_write && wdata[START_BIT] &&
                              ((wdata[9:8] != OP_SNAPSHOT && wdata[9:8] != OP_PRELOAD) ||
                               wdata[4:0] >= `ALP_FILTERS);
    assign bad_address      = s_apb_pwrite && addr == `ALP_A_COEF_ADDR && wdata[6:0] > LAST_WORD;
    assign access_error     = !mapped || core_blocked || (diag_start_write && diag_busy) || bad_command ||
                              bad_address;
    assign do_write         = decide && s_apb_pwrite && !access_error;
    assign do_read          = decide && !s_apb_pwrite && !access_error;

    // Pack the per-pair byte fields
    genvar p;
    generate
        for (p = 0; p < NP; p = p + 1) begin : g_byte
            assign live_pga_word[p*8+:8]   = {3'd0, pga_code[p*`ALP_PGA_W+:`ALP_PGA_W]};
            assign live_phase_word[p*8+:8] = {1'b0, phase_code[p*`ALP_PHASE_W+:`ALP_PHASE_W]};
            assign held_pga_word[p*8+:8]   = {3'd0, cfg_held_pga[p*`ALP_PGA_W+:`ALP_PGA_W]};
            assign held_phase_word[p*8+:8] = {1'b0, cfg_held_phase[p*`ALP_PHASE_W+:`ALP_PHASE_W]};
        end
    endgenerate

    // Read multiplexer
    always @(*) begin
        mapped     = 1'b1;
        read_value = 32'd0;
        case (addr)
            `ALP_A_ID:            read_value = ID_VALUE;
            `ALP_A_BUILD:         read_value = {20'd0, MAP_VERSION, 7'd0, BUILD_T != 0};
            `ALP_A_CTRL:          read_value = {23'd0, cfg_loopback, cfg_rx_pair, cfg_mode_100tx, 1'b0,
                                           cfg_use_loaded, cfg_retrain_held, cfg_role_master, cfg_link_en};
            `ALP_A_TX_CTRL:       read_value = {14'd0, cfg_diag_ext_pair, 3'd0, cfg_diag_ext_en, cfg_bulk_delay,
                                           cfg_silence, 2'd0, cfg_pattern_sel};
            `ALP_A_TX_PATTERN:    read_value = {8'd0, cfg_fixed_pattern};
            `ALP_A_TX_SHAPE:      read_value = cfg_shape_taps;
            `ALP_A_T_QUIET:       read_value = {16'd0, cfg_t_quiet};
            `ALP_A_T_W1:          read_value = {16'd0, cfg_t_w1};
            `ALP_A_T_W2:          read_value = {16'd0, cfg_t_w2};
            `ALP_A_T_W2SUB:       read_value = {16'd0, cfg_t_w2sub};
            `ALP_A_T_W3:          read_value = {16'd0, cfg_t_w3};
            `ALP_A_T_W4:          read_value = {16'd0, cfg_t_w4};
            `ALP_A_T_READY:       read_value = {16'd0, cfg_t_ready};
            `ALP_A_SEQ_THRESH:    read_value = {13'd0, cfg_short_shift, cfg_marker_quiet, cfg_mse_windows, cfg_ready_k,
                                           cfg_flag_filter};
            `ALP_A_MSE_THRESH:    read_value = {16'd0, cfg_mse_thresh};
            `ALP_A_ENERGY_THRESH: read_value = {cfg_ed_hi, cfg_ed_lo};
            `ALP_A_SNR_REQ:       read_value = {24'd0, cfg_snr_req};
            `ALP_A_AGC:           read_value = {7'd0, cfg_pga_manual_en, 3'd0, cfg_pga_manual, cfg_agc_target};
            `ALP_A_FFE_INIT:      read_value = {12'd0, cfg_ffe_cursor, 2'd0, cfg_ffe_init};
            `ALP_A_FFE_PRESET:    read_value = {6'd0, cfg_preset_level, 2'd0, cfg_ffe_far};
            `ALP_A_CANC:          read_value = {16'd0, cfg_err_shift_gear};
            `ALP_A_FINE_INIT:     read_value = {20'd0, cfg_fine_init};
            `ALP_A_CLIP_THRESH:   read_value = {16'd0, cfg_clip_thresh};
            `ALP_A_GEAR0:         read_value = cfg_gear[0*32+:32];
            `ALP_A_GEAR0 + 12'h4: read_value = cfg_gear[1*32+:32];
            `ALP_A_GEAR0 + 12'h8: read_value = cfg_gear[2*32+:32];
            `ALP_A_GEAR0 + 12'hC: read_value = cfg_gear[3*32+:32];
            `ALP_A_GEAR_T0:       read_value = {16'd0, cfg_gear_timer[0*16+:16]};
            `ALP_A_GEAR_T0 + 12'h4: read_value = {16'd0, cfg_gear_timer[1*16+:16]};
            `ALP_A_GEAR_T0 + 12'h8: read_value = {16'd0, cfg_gear_timer[2*16+:16]};
            `ALP_A_GEAR_CTRL:     read_value = {26'd0, cfg_gear_force, 3'd0, cfg_gear_manual};
            `ALP_A_FORCE:         read_value = {25'd0, cfg_force_window, 3'd0, cfg_force_en};
            `ALP_A_LIVE_PGA:      read_value = live_pga_word;
            `ALP_A_LIVE_PHASE:    read_value = live_phase_word;
            `ALP_A_LIVE_FINE_AB:  read_value = {4'd0, fine_gain[1*12+:12], 4'd0, fine_gain[0*12+:12]};
            `ALP_A_LIVE_FINE_CD:  read_value = {4'd0, fine_gain[3*12+:12], 4'd0, fine_gain[2*12+:12]};
            `ALP_A_LIVE_FREQ:     read_value = {16'd0, loop_freq};
            `ALP_A_LIVE_FAR_AB:   read_value = {6'd0, far_log[1*10+:10], 6'd0, far_log[0*10+:10]};
            `ALP_A_LIVE_FAR_CD:   read_value = {6'd0, far_log[3*10+:10], 6'd0, far_log[2*10+:10]};
            `ALP_A_HELD_PGA:      read_value = held_pga_word;
            `ALP_A_HELD_PHASE:    read_value = held_phase_word;
            `ALP_A_HELD_FINE_AB:  read_value = {4'd0, cfg_held_fine[1*12+:12], 4'd0, cfg_held_fine[0*12+:12]};
            `ALP_A_HELD_FINE_CD:  read_value = {4'd0, cfg_held_fine[3*12+:12], 4'd0, cfg_held_fine[2*12+:12]};
            `ALP_A_HELD_FREQ:     read_value = {16'd0, cfg_held_freq};
            `ALP_A_HELD_VALID:    read_value = {31'd0, cfg_held_valid};
            `ALP_A_STATUS:        read_value = {14'd0, diag_busy, link_up, seq_reason, 2'd0, seq_gear, 3'd0, seq_state};
            `ALP_A_PAIR_STATUS:   read_value = {dsk_offset, 4'd0, pair_inverted, pattern_ok, energy_det};
            `ALP_A_MSE_AB:        read_value = mse[0*32+:32];
            `ALP_A_MSE_CD:        read_value = mse[1*32+:32];
            `ALP_A_SNR:           read_value = snr;
            `ALP_A_SNR_MARGIN:    read_value = snr_margin;
            `ALP_A_CLIP_A:        read_value = {16'd0, clip_count[0*CW+:CW]};
            `ALP_A_CLIP_A + 12'h4: read_value = {16'd0, clip_count[1*CW+:CW]};
            `ALP_A_CLIP_A + 12'h8: read_value = {16'd0, clip_count[2*CW+:CW]};
            `ALP_A_CLIP_A + 12'hC: read_value = {16'd0, clip_count[3*CW+:CW]};
            `ALP_A_ILLEGAL:       read_value = {16'd0, illegal_count};
            `ALP_A_SAT_STATUS:    read_value = {26'd0, sat_status};
            `ALP_A_IRQ_STATUS:    read_value = {24'd0, irq_status};
            `ALP_A_IRQ_ENABLE:    read_value = {24'd0, irq_enable};
            `ALP_A_COEF_CMD:      read_value = {22'd0, coef_op_reg, 3'd0, coef_filter_reg};
            `ALP_A_COEF_STATUS:   read_value = {28'd0, coef_aborted_reg, coef_error_reg, coef_done_reg, busy};
            `ALP_A_COEF_ADDR:     read_value = {25'd0, coef_addr_reg};
            `ALP_A_COEF_DATA:     read_value = {16'd0, shadow_word};
            `ALP_A_BANK_VALID:    read_value = {8'd0, bank_valid};
            `ALP_A_DIAG_CTRL:     read_value = {11'd0, cfg_diag_pga, 1'b0, cfg_diag_start_tap, 2'd0, cfg_diag_pair, 4'd0};
            `ALP_A_DIAG_THRESH:   read_value = {16'd0, cfg_diag_thresh};
            `ALP_A_ACQ_CTRL:      read_value = {8'd0, cfg_acq_dd_windows, cfg_tim_ka, cfg_acq_retries, cfg_acq_zero_band,
                                                cfg_acq_log2, 4'd0};
            `ALP_A_ACQ_THRESH:    read_value = {22'd0, cfg_acq_check};
            `ALP_A_T_ACQ:         read_value = {cfg_t_w2wait, cfg_t_acq};
            `ALP_A_GEAR_KO:       read_value = {16'd0, cfg_gear_ko};
            `ALP_A_ACQ_STATUS:    read_value = {12'd0, acq_preset, acq_status};
            `ALP_A_DIAG_RESULT:   read_value = {fault_amp, fault_tap, 6'd0, fault_short, fault_found};
            default:         mapped = 1'b0;
        endcase
    end

    // APB response
    always @(posedge clk) begin
        if (!apb_rst_n) begin
            decided_reg <= 1'b0;
            prdata_reg  <= 32'd0;
            pslverr_reg <= 1'b0;
        end else begin
            decided_reg <= decide;
            prdata_reg  <= do_read ? read_value : 32'd0;
            pslverr_reg <= decide && access_error;
        end
    end

    assign s_apb_pready  = decided_reg;
    assign s_apb_prdata  = prdata_reg;
    assign s_apb_pslverr = pslverr_reg;

    // Configuration registers
    alp_regs_cfg #(
        .BUILD_T(BUILD_T)
    ) u_cfg (
        .clk               (clk),
        .apb_rst_n         (apb_rst_n),
        .write_en          (do_write),
        .addr              (addr),
        .wdata             (wdata),
        .cfg_link_en       (cfg_link_en),
        .cfg_role_master   (cfg_role_master),
        .cfg_retrain_held  (cfg_retrain_held),
        .cfg_use_loaded    (cfg_use_loaded),
        .cfg_mode_100tx    (cfg_mode_100tx),
        .cfg_rx_pair       (cfg_rx_pair),
        .cfg_loopback      (cfg_loopback),
        .cfg_pattern_sel   (cfg_pattern_sel),
        .cfg_fixed_pattern (cfg_fixed_pattern),
        .cfg_silence       (cfg_silence),
        .cfg_shape_taps    (cfg_shape_taps),
        .cfg_bulk_delay    (cfg_bulk_delay),
        .cfg_diag_ext_en   (cfg_diag_ext_en),
        .cfg_diag_ext_pair (cfg_diag_ext_pair),
        .cfg_flag_filter   (cfg_flag_filter),
        .cfg_ready_k       (cfg_ready_k),
        .cfg_mse_windows   (cfg_mse_windows),
        .cfg_marker_quiet  (cfg_marker_quiet),
        .cfg_short_shift   (cfg_short_shift),
        .cfg_t_quiet       (cfg_t_quiet),
        .cfg_t_w1          (cfg_t_w1),
        .cfg_t_w2          (cfg_t_w2),
        .cfg_t_w2sub       (cfg_t_w2sub),
        .cfg_t_w3          (cfg_t_w3),
        .cfg_t_w4          (cfg_t_w4),
        .cfg_t_ready       (cfg_t_ready),
        .cfg_gear          (cfg_gear),
        .cfg_gear_timer    (cfg_gear_timer),
        .cfg_gear_manual   (cfg_gear_manual),
        .cfg_gear_force    (cfg_gear_force),
        .cfg_force_en      (cfg_force_en),
        .cfg_force_window  (cfg_force_window),
        .cfg_err_shift_gear(cfg_err_shift_gear),
        .cfg_fine_init     (cfg_fine_init),
        .cfg_clip_thresh   (cfg_clip_thresh),
        .cfg_ed_hi         (cfg_ed_hi),
        .cfg_ed_lo         (cfg_ed_lo),
        .cfg_mse_thresh    (cfg_mse_thresh),
        .cfg_snr_req       (cfg_snr_req),
        .cfg_agc_target    (cfg_agc_target),
        .cfg_pga_manual_en (cfg_pga_manual_en),
        .cfg_pga_manual    (cfg_pga_manual),
        .cfg_ffe_cursor    (cfg_ffe_cursor),
        .cfg_ffe_init      (cfg_ffe_init),
        .cfg_ffe_far       (cfg_ffe_far),
        .cfg_preset_level  (cfg_preset_level),
        .cfg_preset_write  (cfg_preset_write),
        .cfg_held_pga      (cfg_held_pga),
        .cfg_held_phase    (cfg_held_phase),
        .cfg_held_fine     (cfg_held_fine),
        .cfg_held_freq     (cfg_held_freq),
        .cfg_held_valid    (cfg_held_valid),
        .cfg_diag_pair     (cfg_diag_pair),
        .cfg_diag_start_tap(cfg_diag_start_tap),
        .cfg_diag_thresh   (cfg_diag_thresh),
        .cfg_diag_pga      (cfg_diag_pga),
        .cfg_acq_log2      (cfg_acq_log2),
        .cfg_acq_zero_band (cfg_acq_zero_band),
        .cfg_acq_retries   (cfg_acq_retries),
        .cfg_acq_dd_windows(cfg_acq_dd_windows),
        .cfg_tim_ka        (cfg_tim_ka),
        .cfg_acq_check     (cfg_acq_check),
        .cfg_t_acq         (cfg_t_acq),
        .cfg_t_w2wait      (cfg_t_w2wait),
        .cfg_gear_ko       (cfg_gear_ko)
    );

    // Produce the one-clock command pulses
    always @(posedge clk) begin
        if (!apb_rst_n) begin
            restart_reg    <= 1'b0;
            diag_start_reg <= 1'b0;
            op_start_reg   <= 1'b0;
        end else begin
            restart_reg    <= do_write && addr == `ALP_A_CTRL && wdata[4];
            diag_start_reg <= do_write && diag_start_write;
            op_start_reg   <= do_write && command_write && wdata[START_BIT];
        end
    end

    // Coefficient command and status
    always @(posedge clk) begin
        if (!apb_rst_n) begin
            coef_filter_reg  <= {`ALP_FILT_W{1'b0}};
            coef_op_reg      <= 2'd0;
            coef_done_reg    <= 1'b0;
            coef_error_reg   <= 1'b0;
            coef_aborted_reg <= 1'b0;
        end else if (do_write && command_write) begin
            coef_filter_reg <= wdata[4:0];
            coef_op_reg     <= wdata[9:8];
            if (wdata[START_BIT]) begin
                coef_done_reg    <= 1'b0;
                coef_error_reg   <= 1'b0;
                coef_aborted_reg <= 1'b0;
            end
        end else begin
            coef_done_reg    <= coef_done_reg || op_done;
            coef_error_reg   <= coef_error_reg || op_error;
            coef_aborted_reg <= coef_aborted_reg || op_aborted;
        end
    end

    // Step the shadow address after each data access. The write is decoded from the window conditions
    // alone, which are the only errors a COEF_DATA access can raise, to keep the full address check out of
    // the shadow write path.
    assign shadow_write = decide && s_apb_pwrite && addr == `ALP_A_COEF_DATA && core_rst_n && !busy;
    assign shadow_step  = (do_write || do_read) && addr == `ALP_A_COEF_DATA;

    always @(posedge clk) begin
        if (!apb_rst_n) begin
            coef_addr_reg <= {`ALP_SHADOW_ADDR_W{1'b0}};
        end else if (do_write && addr == `ALP_A_COEF_ADDR) begin
            coef_addr_reg <= wdata[6:0];
        end else if (shadow_step) begin
            coef_addr_reg <= coef_addr_reg == LAST_WORD ? {`ALP_SHADOW_ADDR_W{1'b0}} : coef_addr_reg + 1'b1;
        end
    end

    // Shadow buffer
    alp_regs_shadow u_shadow (
        .clk            (clk),
        .capture_en     (shadow_wr_en),
        .capture_group  (shadow_wr_group),
        .capture_data   (shadow_wr_data),
        .write_en       (shadow_write),
        .address        (coef_addr_reg),
        .write_data     (wdata[`ALP_COEF_W-1:0]),
        .transfer_active(busy),
        .transfer_group (shadow_rd_group),
        .scan_active    (scan_busy),
        .scan_address   (scan_addr),
        .group_data     (shadow_rd_data),
        .word_data      (shadow_word)
    );

    assign scan_data = shadow_word;

    // Counters, saturation status and interrupts
    alp_regs_status u_status (
        .clk           (clk),
        .apb_rst_n     (apb_rst_n),
        .write_en      (do_write),
        .addr          (addr),
        .wdata         (wdata[`ALP_IRQ_W-1:0]),
        .clip_inc      (clip_inc),
        .tx_illegal_inc(tx_illegal_inc),
        .sat_event     (sat_event),
        .ev_link_up    (ev_link_up),
        .ev_link_down  (ev_link_down),
        .ev_restart    (ev_restart),
        .op_done       (op_done),
        .op_error      (op_error),
        .diag_done     (diag_done),
        .clip_count    (clip_count),
        .illegal_count (illegal_count),
        .sat_status    (sat_status),
        .irq_status    (irq_status),
        .irq_enable    (irq_enable),
        .irq           (irq)
    );

    // Command outputs
    assign cfg_restart    = restart_reg;
    assign cfg_diag_start = diag_start_reg;
    assign op_start       = op_start_reg;
    assign op_code        = coef_op_reg;
    assign op_filter      = coef_filter_reg;

endmodule
