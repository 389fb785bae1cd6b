// APB register file

`include "alp_defines.vh"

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
    output wire [`ALP_TIMER_W-1:0]                       cfg_t_dwell,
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
    output wire [`ALP_PAIRS*`ALP_PGA_W-1:0]              cfg_held_pga,
    output wire [`ALP_PAIRS*`ALP_PHASE_W-1:0]            cfg_held_phase,
    output wire [`ALP_PAIRS*`ALP_FINE_W-1:0]             cfg_held_fine,
    output wire [`ALP_FREQ_W-1:0]                        cfg_held_freq,
    output wire                                          cfg_held_valid,
    output wire                                          cfg_diag_start,
    output wire [1:0]                                    cfg_diag_pair,
    output wire [`ALP_SHADOW_ADDR_W-1:0]                 cfg_diag_start_tap,
    output wire [15:0]                                   cfg_diag_thresh,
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
    input  wire [`ALP_SAT_W-1:0]                         sat_event
);

    localparam integer NP = `ALP_PAIRS;
    localparam integer CW = 16;

    // Register addresses
    localparam [11:0] A_ID = 12'h000;
    localparam [11:0] A_BUILD = 12'h004;
    localparam [11:0] A_CTRL = 12'h010;
    localparam [11:0] A_TX_CTRL = 12'h014;
    localparam [11:0] A_TX_PATTERN = 12'h018;
    localparam [11:0] A_TX_SHAPE = 12'h01C;
    localparam [11:0] A_T_QUIET = 12'h040;
    localparam [11:0] A_T_W1 = 12'h044;
    localparam [11:0] A_T_W2 = 12'h048;
    localparam [11:0] A_T_W2SUB = 12'h04C;
    localparam [11:0] A_T_W3 = 12'h050;
    localparam [11:0] A_T_W4 = 12'h054;
    localparam [11:0] A_T_READY = 12'h058;
    localparam [11:0] A_T_DWELL = 12'h05C;
    localparam [11:0] A_SEQ_THRESH = 12'h060;
    localparam [11:0] A_MSE_THRESH = 12'h064;
    localparam [11:0] A_ENERGY_THRESH = 12'h068;
    localparam [11:0] A_SNR_REQ = 12'h06C;
    localparam [11:0] A_AGC = 12'h070;
    localparam [11:0] A_FFE_INIT = 12'h074;
    localparam [11:0] A_CANC = 12'h078;
    localparam [11:0] A_FINE_INIT = 12'h07C;
    localparam [11:0] A_GEAR0 = 12'h080;
    localparam [11:0] A_GEAR_T0 = 12'h090;
    localparam [11:0] A_GEAR_CTRL = 12'h09C;
    localparam [11:0] A_FORCE = 12'h0A0;
    localparam [11:0] A_CLIP_THRESH = 12'h0A4;
    localparam [11:0] A_LIVE_PGA = 12'h0C0;
    localparam [11:0] A_LIVE_PHASE = 12'h0C4;
    localparam [11:0] A_LIVE_FINE_AB = 12'h0C8;
    localparam [11:0] A_LIVE_FINE_CD = 12'h0CC;
    localparam [11:0] A_LIVE_FREQ = 12'h0D0;
    localparam [11:0] A_HELD_PGA = 12'h0E0;
    localparam [11:0] A_HELD_PHASE = 12'h0E4;
    localparam [11:0] A_HELD_FINE_AB = 12'h0E8;
    localparam [11:0] A_HELD_FINE_CD = 12'h0EC;
    localparam [11:0] A_HELD_FREQ = 12'h0F0;
    localparam [11:0] A_HELD_VALID = 12'h0F4;
    localparam [11:0] A_STATUS = 12'h100;
    localparam [11:0] A_PAIR_STATUS = 12'h104;
    localparam [11:0] A_MSE_AB = 12'h108;
    localparam [11:0] A_MSE_CD = 12'h10C;
    localparam [11:0] A_SNR = 12'h110;
    localparam [11:0] A_SNR_MARGIN = 12'h114;
    localparam [11:0] A_CLIP_A = 12'h120;
    localparam [11:0] A_ILLEGAL = 12'h130;
    localparam [11:0] A_SAT_STATUS = 12'h134;
    localparam [11:0] A_IRQ_STATUS = 12'h140;
    localparam [11:0] A_IRQ_ENABLE = 12'h144;
    localparam [11:0] A_COEF_CMD = 12'h180;
    localparam [11:0] A_COEF_STATUS = 12'h184;
    localparam [11:0] A_COEF_ADDR = 12'h188;
    localparam [11:0] A_COEF_DATA = 12'h18C;
    localparam [11:0] A_BANK_VALID = 12'h190;
    localparam [11:0] A_DIAG_CTRL = 12'h1C0;
    localparam [11:0] A_DIAG_THRESH = 12'h1C4;
    localparam [11:0] A_DIAG_RESULT = 12'h1C8;

    // Identification
    localparam [31:0] ID_VALUE = 32'h414C_5048;
    localparam [3:0] MAP_VERSION = 4'd2;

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
    localparam [`ALP_TIMER_W-1:0] T_DWELL_RESET = 16'h0100;
    localparam [18:0] SEQ_THRESH_RESET = 19'h2_4242;
    localparam [`ALP_MSE_W-1:0] MSE_THRESH_RESET = 16'h0400;
    localparam [15:0] ED_LO_RESET = 16'h0008;
    localparam [15:0] ED_HI_RESET = 16'h0010;
    localparam [`ALP_SNR_W-1:0] SNR_REQ_RESET = 8'h50;
    localparam [15:0] AGC_TARGET_RESET = 16'h4000;
    localparam [`ALP_FFE_C_W-1:0] FFE_INIT_RESET = 14'h0800;
    localparam [3:0] FFE_CURSOR_RESET = 4'd2;
    localparam [`ALP_GEARS*4-1:0] ERR_SHIFT_RESET = 16'h4444;
    localparam [`ALP_FINE_W-1:0] FINE_INIT_RESET = 12'h2AB;
    localparam [15:0] CLIP_THRESH_RESET = 16'h0010;
    localparam [`ALP_BULK_W-1:0] BULK_DELAY_RESET = 4'd14;
    localparam [`ALP_GEARS*32-1:0] GEAR_RESET = 128'h58AA9899_378A76CC_267965EE_156854FF;
    localparam [3*`ALP_TIMER_W-1:0] GEAR_TIMER_RESET = 48'h1000_0400_0100;
    localparam [`ALP_FINE_W-1:0] FINE_ONE = 12'h400;
    localparam [6:0] DIAG_TAP_RESET = 7'd8;
    localparam [15:0] DIAG_THRESH_RESET = 16'h0100;
    localparam [`ALP_SHADOW_ADDR_W-1:0] LAST_WORD = 7'd95;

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

    // Configuration registers
    reg                                 link_en_reg;
    reg                                 role_master_reg;
    reg                                 retrain_held_reg;
    reg                                 use_loaded_reg;
    reg                                 restart_reg;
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
    reg  [`ALP_TIMER_W-1:0]             t_dwell_reg;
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
    reg                                 diag_start_reg;
    reg  [1:0]                          diag_pair_reg;
    reg  [`ALP_SHADOW_ADDR_W-1:0]       diag_start_tap_reg;
    reg  [15:0]                         diag_thresh_reg;

    // Coefficient window
    reg  [`ALP_FILT_W-1:0]              coef_filter_reg;
    reg  [1:0]                          coef_op_reg;
    reg                                 op_start_reg;
    reg                                 coef_done_reg;
    reg                                 coef_error_reg;
    reg                                 coef_aborted_reg;
    reg  [`ALP_SHADOW_ADDR_W-1:0]       coef_addr_reg;

    // Status, counters and interrupts
    reg  [NP*CW-1:0]                    clip_count_reg;
    reg  [CW-1:0]                       illegal_count_reg;
    reg  [`ALP_SAT_W-1:0]               sat_status_reg;
    reg  [`ALP_IRQ_W-1:0]               irq_status_reg;
    reg  [`ALP_IRQ_W-1:0]               irq_enable_reg;
    reg                                 irq_reg;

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
    wire [`ALP_IRQ_W-1:0]               irq_event;

    assign addr  = s_apb_paddr;
    assign wdata = s_apb_pwdata;

    // Decide an access at the end of its setup phase, or in an access phase that has no decision
    assign decide = s_apb_psel && (!s_apb_penable || !decided_reg) && apb_rst_n;

    // Classify accesses that need the core or the shadow buffer
    assign busy             = op_busy || op_start_reg;
    assign window_access    = addr == A_COEF_ADDR || addr == A_COEF_DATA;
    assign command_write    = s_apb_pwrite && addr == A_COEF_CMD;
    assign diag_start_write = s_apb_pwrite && addr == A_DIAG_CTRL && wdata[0];
    assign core_blocked     = (window_access || command_write || diag_start_write) && (!core_rst_n || busy);
    assign bad_command      = command_write && wdata[START_BIT] &&
                              ((wdata[9:8] != OP_SNAPSHOT && wdata[9:8] != OP_PRELOAD) ||
                               wdata[4:0] >= `ALP_FILTERS);
    assign bad_address      = s_apb_pwrite && addr == A_COEF_ADDR && wdata[6:0] > LAST_WORD;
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
            assign held_pga_word[p*8+:8]   = {3'd0, held_pga_reg[p*`ALP_PGA_W+:`ALP_PGA_W]};
            assign held_phase_word[p*8+:8] = {1'b0, held_phase_reg[p*`ALP_PHASE_W+:`ALP_PHASE_W]};
        end
    endgenerate

    // Read multiplexer
    always @(*) begin
        mapped     = 1'b1;
        read_value = 32'd0;
        case (addr)
            A_ID:            read_value = ID_VALUE;
            A_BUILD:         read_value = {20'd0, MAP_VERSION, 7'd0, BUILD_T != 0};
            A_CTRL:          read_value = {23'd0, loopback_reg, rx_pair_reg, cfg_mode_100tx, 1'b0,
                                           use_loaded_reg, retrain_held_reg, role_master_reg, link_en_reg};
            A_TX_CTRL:       read_value = {14'd0, diag_ext_pair_reg, 3'd0, diag_ext_en_reg, bulk_delay_reg,
                                           silence_reg, 2'd0, pattern_sel_reg};
            A_TX_PATTERN:    read_value = {8'd0, fixed_pattern_reg};
            A_TX_SHAPE:      read_value = shape_taps_reg;
            A_T_QUIET:       read_value = {16'd0, t_quiet_reg};
            A_T_W1:          read_value = {16'd0, t_w1_reg};
            A_T_W2:          read_value = {16'd0, t_w2_reg};
            A_T_W2SUB:       read_value = {16'd0, t_w2sub_reg};
            A_T_W3:          read_value = {16'd0, t_w3_reg};
            A_T_W4:          read_value = {16'd0, t_w4_reg};
            A_T_READY:       read_value = {16'd0, t_ready_reg};
            A_T_DWELL:       read_value = {16'd0, t_dwell_reg};
            A_SEQ_THRESH:    read_value = {13'd0, seq_thresh_reg};
            A_MSE_THRESH:    read_value = {16'd0, mse_thresh_reg};
            A_ENERGY_THRESH: read_value = {ed_hi_reg, ed_lo_reg};
            A_SNR_REQ:       read_value = {24'd0, snr_req_reg};
            A_AGC:           read_value = {7'd0, pga_manual_en_reg, 3'd0, pga_manual_reg, agc_target_reg};
            A_FFE_INIT:      read_value = {12'd0, ffe_cursor_reg, 2'd0, ffe_init_reg};
            A_CANC:          read_value = {16'd0, err_shift_reg};
            A_FINE_INIT:     read_value = {20'd0, fine_init_reg};
            A_CLIP_THRESH:   read_value = {16'd0, clip_thresh_reg};
            A_GEAR0:         read_value = gear_reg[0*32+:32];
            A_GEAR0 + 12'h4: read_value = gear_reg[1*32+:32];
            A_GEAR0 + 12'h8: read_value = gear_reg[2*32+:32];
            A_GEAR0 + 12'hC: read_value = gear_reg[3*32+:32];
            A_GEAR_T0:       read_value = {16'd0, gear_timer_reg[0*16+:16]};
            A_GEAR_T0 + 12'h4: read_value = {16'd0, gear_timer_reg[1*16+:16]};
            A_GEAR_T0 + 12'h8: read_value = {16'd0, gear_timer_reg[2*16+:16]};
            A_GEAR_CTRL:     read_value = {26'd0, gear_force_reg, 3'd0, gear_manual_reg};
            A_FORCE:         read_value = {25'd0, force_window_reg, 3'd0, force_en_reg};
            A_LIVE_PGA:      read_value = live_pga_word;
            A_LIVE_PHASE:    read_value = live_phase_word;
            A_LIVE_FINE_AB:  read_value = {4'd0, fine_gain[1*12+:12], 4'd0, fine_gain[0*12+:12]};
            A_LIVE_FINE_CD:  read_value = {4'd0, fine_gain[3*12+:12], 4'd0, fine_gain[2*12+:12]};
            A_LIVE_FREQ:     read_value = {16'd0, loop_freq};
            A_HELD_PGA:      read_value = held_pga_word;
            A_HELD_PHASE:    read_value = held_phase_word;
            A_HELD_FINE_AB:  read_value = {4'd0, held_fine_reg[1*12+:12], 4'd0, held_fine_reg[0*12+:12]};
            A_HELD_FINE_CD:  read_value = {4'd0, held_fine_reg[3*12+:12], 4'd0, held_fine_reg[2*12+:12]};
            A_HELD_FREQ:     read_value = {16'd0, held_freq_reg};
            A_HELD_VALID:    read_value = {31'd0, held_valid_reg};
            A_STATUS:        read_value = {14'd0, diag_busy, link_up, seq_reason, 2'd0, seq_gear, 3'd0, seq_state};
            A_PAIR_STATUS:   read_value = {dsk_offset, 8'd0, pattern_ok, energy_det};
            A_MSE_AB:        read_value = mse[0*32+:32];
            A_MSE_CD:        read_value = mse[1*32+:32];
            A_SNR:           read_value = snr;
            A_SNR_MARGIN:    read_value = snr_margin;
            A_CLIP_A:        read_value = {16'd0, clip_count_reg[0*CW+:CW]};
            A_CLIP_A + 12'h4: read_value = {16'd0, clip_count_reg[1*CW+:CW]};
            A_CLIP_A + 12'h8: read_value = {16'd0, clip_count_reg[2*CW+:CW]};
            A_CLIP_A + 12'hC: read_value = {16'd0, clip_count_reg[3*CW+:CW]};
            A_ILLEGAL:       read_value = {16'd0, illegal_count_reg};
            A_SAT_STATUS:    read_value = {26'd0, sat_status_reg};
            A_IRQ_STATUS:    read_value = {24'd0, irq_status_reg};
            A_IRQ_ENABLE:    read_value = {24'd0, irq_enable_reg};
            A_COEF_CMD:      read_value = {22'd0, coef_op_reg, 3'd0, coef_filter_reg};
            A_COEF_STATUS:   read_value = {28'd0, coef_aborted_reg, coef_error_reg, coef_done_reg, busy};
            A_COEF_ADDR:     read_value = {25'd0, coef_addr_reg};
            A_COEF_DATA:     read_value = {16'd0, shadow_word};
            A_BANK_VALID:    read_value = {8'd0, bank_valid};
            A_DIAG_CTRL:     read_value = {17'd0, diag_start_tap_reg, 2'd0, diag_pair_reg, 4'd0};
            A_DIAG_THRESH:   read_value = {16'd0, diag_thresh_reg};
            A_DIAG_RESULT:   read_value = {fault_amp, fault_tap, 6'd0, fault_short, fault_found};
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

    // Control and transmit registers
    always @(posedge clk) begin
        if (!apb_rst_n) begin
            link_en_reg       <= 1'b0;
            role_master_reg   <= 1'b0;
            retrain_held_reg  <= 1'b0;
            use_loaded_reg    <= 1'b0;
            mode_100tx_reg    <= 1'b0;
            rx_pair_reg       <= RX_PAIR_RESET;
            loopback_reg      <= 1'b0;
            pattern_sel_reg   <= 2'd0;
            silence_reg       <= {NP{1'b0}};
            bulk_delay_reg    <= BULK_DELAY_RESET;
            diag_ext_en_reg   <= 1'b0;
            diag_ext_pair_reg <= 2'd0;
            fixed_pattern_reg <= 24'd0;
            shape_taps_reg    <= SHAPE_RESET;
        end else if (do_write) begin
            case (addr)
                A_CTRL: begin
                    link_en_reg      <= wdata[0];
                    role_master_reg  <= wdata[1];
                    retrain_held_reg <= wdata[2];
                    use_loaded_reg   <= wdata[3];
                    mode_100tx_reg   <= wdata[5];
                    rx_pair_reg      <= wdata[7:6];
                    loopback_reg     <= wdata[8];
                end
                A_TX_CTRL: begin
                    pattern_sel_reg   <= wdata[1:0];
                    silence_reg       <= wdata[7:4];
                    bulk_delay_reg    <= wdata[11:8];
                    diag_ext_en_reg   <= wdata[12];
                    diag_ext_pair_reg <= wdata[17:16];
                end
                A_TX_PATTERN: fixed_pattern_reg <= wdata[23:0];
                A_TX_SHAPE:   shape_taps_reg <= wdata;
                default: begin
                end
            endcase
        end
    end

    // Sequencer timers and thresholds
    always @(posedge clk) begin
        if (!apb_rst_n) begin
            t_quiet_reg       <= T_QUIET_RESET;
            t_w1_reg          <= T_W1_RESET;
            t_w2_reg          <= T_W2_RESET;
            t_w2sub_reg       <= T_W2SUB_RESET;
            t_w3_reg          <= T_W3_RESET;
            t_w4_reg          <= T_W4_RESET;
            t_ready_reg       <= T_READY_RESET;
            t_dwell_reg       <= T_DWELL_RESET;
            seq_thresh_reg    <= SEQ_THRESH_RESET;
            mse_thresh_reg    <= MSE_THRESH_RESET;
            ed_lo_reg         <= ED_LO_RESET;
            ed_hi_reg         <= ED_HI_RESET;
            snr_req_reg       <= SNR_REQ_RESET;
            agc_target_reg    <= AGC_TARGET_RESET;
            pga_manual_reg    <= `ALP_PGA_RESET;
            pga_manual_en_reg <= 1'b0;
            ffe_init_reg      <= FFE_INIT_RESET;
            ffe_cursor_reg    <= FFE_CURSOR_RESET;
            err_shift_reg     <= ERR_SHIFT_RESET;
            fine_init_reg     <= FINE_INIT_RESET;
            clip_thresh_reg   <= CLIP_THRESH_RESET;
        end else if (do_write) begin
            case (addr)
                A_T_QUIET:    t_quiet_reg <= wdata[15:0];
                A_T_W1:       t_w1_reg <= wdata[15:0];
                A_T_W2:       t_w2_reg <= wdata[15:0];
                A_T_W2SUB:    t_w2sub_reg <= wdata[15:0];
                A_T_W3:       t_w3_reg <= wdata[15:0];
                A_T_W4:       t_w4_reg <= wdata[15:0];
                A_T_READY:    t_ready_reg <= wdata[15:0];
                A_T_DWELL:    t_dwell_reg <= wdata[15:0];
                A_SEQ_THRESH: seq_thresh_reg <= wdata[18:0];
                A_MSE_THRESH: mse_thresh_reg <= wdata[15:0];
                A_ENERGY_THRESH: begin
                    ed_lo_reg <= wdata[15:0];
                    ed_hi_reg <= wdata[31:16];
                end
                A_SNR_REQ: snr_req_reg <= wdata[7:0];
                A_AGC: begin
                    agc_target_reg    <= wdata[15:0];
                    pga_manual_reg    <= wdata[20:16];
                    pga_manual_en_reg <= wdata[24];
                end
                A_FFE_INIT: begin
                    ffe_init_reg   <= wdata[13:0];
                    ffe_cursor_reg <= wdata[19:16];
                end
                A_CANC:        err_shift_reg <= wdata[15:0];
                A_FINE_INIT:   fine_init_reg <= wdata[11:0];
                A_CLIP_THRESH: clip_thresh_reg <= wdata[15:0];
                default: begin
                end
            endcase
        end
    end

    // Gears, force and held state
    always @(posedge clk) begin
        if (!apb_rst_n) begin
            gear_reg         <= GEAR_RESET;
            gear_timer_reg   <= GEAR_TIMER_RESET;
            gear_manual_reg  <= 1'b0;
            gear_force_reg   <= {`ALP_GEAR_W{1'b0}};
            force_en_reg     <= 1'b0;
            force_window_reg <= 3'd0;
            held_pga_reg     <= {NP{`ALP_PGA_RESET}};
            held_phase_reg   <= {(NP * `ALP_PHASE_W) {1'b0}};
            held_fine_reg    <= {NP{FINE_ONE}};
            held_freq_reg    <= {`ALP_FREQ_W{1'b0}};
            held_valid_reg   <= 1'b0;
        end else if (do_write) begin
            case (addr)
                A_GEAR0:           gear_reg[0*32+:32] <= wdata;
                A_GEAR0 + 12'h4:   gear_reg[1*32+:32] <= wdata;
                A_GEAR0 + 12'h8:   gear_reg[2*32+:32] <= wdata;
                A_GEAR0 + 12'hC:   gear_reg[3*32+:32] <= wdata;
                A_GEAR_T0:         gear_timer_reg[0*16+:16] <= wdata[15:0];
                A_GEAR_T0 + 12'h4: gear_timer_reg[1*16+:16] <= wdata[15:0];
                A_GEAR_T0 + 12'h8: gear_timer_reg[2*16+:16] <= wdata[15:0];
                A_GEAR_CTRL: begin
                    gear_manual_reg <= wdata[0];
                    gear_force_reg  <= wdata[5:4];
                end
                A_FORCE: begin
                    force_en_reg     <= wdata[0];
                    force_window_reg <= wdata[6:4];
                end
                A_HELD_PGA: begin
                    held_pga_reg <= {wdata[28:24], wdata[20:16], wdata[12:8], wdata[4:0]};
                end
                A_HELD_PHASE: begin
                    held_phase_reg <= {wdata[30:24], wdata[22:16], wdata[14:8], wdata[6:0]};
                end
                A_HELD_FINE_AB: held_fine_reg[0+:24] <= {wdata[27:16], wdata[11:0]};
                A_HELD_FINE_CD: held_fine_reg[24+:24] <= {wdata[27:16], wdata[11:0]};
                A_HELD_FREQ:    held_freq_reg <= wdata[15:0];
                A_HELD_VALID:   held_valid_reg <= wdata[0];
                default: begin
                end
            endcase
        end
    end

    // Diagnostic control
    always @(posedge clk) begin
        if (!apb_rst_n) begin
            diag_pair_reg      <= 2'd0;
            diag_start_tap_reg <= DIAG_TAP_RESET;
            diag_thresh_reg    <= DIAG_THRESH_RESET;
        end else if (do_write && addr == A_DIAG_CTRL) begin
            diag_pair_reg      <= wdata[5:4];
            diag_start_tap_reg <= wdata[14:8];
        end else if (do_write && addr == A_DIAG_THRESH) begin
            diag_thresh_reg <= wdata[15:0];
        end
    end

    // Produce the one-clock command pulses
    always @(posedge clk) begin
        if (!apb_rst_n) begin
            restart_reg    <= 1'b0;
            diag_start_reg <= 1'b0;
            op_start_reg   <= 1'b0;
        end else begin
            restart_reg    <= do_write && addr == A_CTRL && wdata[4];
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

    // Step the shadow address after each data access
    assign shadow_write = do_write && addr == A_COEF_DATA;
    assign shadow_step  = (do_write || do_read) && addr == A_COEF_DATA;

    always @(posedge clk) begin
        if (!apb_rst_n) begin
            coef_addr_reg <= {`ALP_SHADOW_ADDR_W{1'b0}};
        end else if (do_write && addr == A_COEF_ADDR) begin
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
        .transfer_active(op_busy),
        .transfer_group (shadow_rd_group),
        .scan_active    (scan_busy),
        .scan_address   (scan_addr),
        .group_data     (shadow_rd_data),
        .word_data      (shadow_word)
    );

    assign scan_data = shadow_word;

    // Count clipped samples and illegal symbols
    genvar c;
    generate
        for (c = 0; c < NP; c = c + 1) begin : g_clip
            localparam [11:0] CLIP_ADDR = A_CLIP_A + 12'd4 * c[11:0];

            wire [CW:0] clip_sum;

            assign clip_sum = {1'b0, clip_count_reg[c*CW+:CW]} + {{(CW - 1) {1'b0}}, clip_inc[c*2+:2]};

            always @(posedge clk) begin
                if (!apb_rst_n) begin
                    clip_count_reg[c*CW+:CW] <= {CW{1'b0}};
                end else if (do_write && addr == CLIP_ADDR) begin
                    clip_count_reg[c*CW+:CW] <= {{(CW - 2) {1'b0}}, clip_inc[c*2+:2]};
                end else begin
                    clip_count_reg[c*CW+:CW] <= clip_sum[CW] ? {CW{1'b1}} : clip_sum[CW-1:0];
                end
            end
        end
    endgenerate

    wire [CW:0] illegal_sum;

    assign illegal_sum = {1'b0, illegal_count_reg} + {{(CW - 3) {1'b0}}, tx_illegal_inc};

    always @(posedge clk) begin
        if (!apb_rst_n) begin
            illegal_count_reg <= {CW{1'b0}};
        end else if (do_write && addr == A_ILLEGAL) begin
            illegal_count_reg <= {{(CW - 4) {1'b0}}, tx_illegal_inc};
        end else begin
            illegal_count_reg <= illegal_sum[CW] ? {CW{1'b1}} : illegal_sum[CW-1:0];
        end
    end

    // Collect sticky saturation and interrupt events
    assign irq_event[`ALP_IRQ_LINK_UP]    = ev_link_up;
    assign irq_event[`ALP_IRQ_LINK_DOWN]  = ev_link_down;
    assign irq_event[`ALP_IRQ_RESTART]    = ev_restart;
    assign irq_event[`ALP_IRQ_COEF_DONE]  = op_done;
    assign irq_event[`ALP_IRQ_COEF_ERROR] = op_error;
    assign irq_event[`ALP_IRQ_DIAG_DONE]  = diag_done;
    assign irq_event[`ALP_IRQ_SATURATION] = |sat_event;
    assign irq_event[`ALP_IRQ_CLIP]       = |clip_inc;

    always @(posedge clk) begin
        if (!apb_rst_n) begin
            sat_status_reg <= {`ALP_SAT_W{1'b0}};
            irq_status_reg <= {`ALP_IRQ_W{1'b0}};
            irq_enable_reg <= {`ALP_IRQ_W{1'b0}};
            irq_reg        <= 1'b0;
        end else begin
            if (do_write && addr == A_SAT_STATUS) begin
                sat_status_reg <= (sat_status_reg & ~wdata[`ALP_SAT_W-1:0]) | sat_event;
            end else begin
                sat_status_reg <= sat_status_reg | sat_event;
            end
            if (do_write && addr == A_IRQ_STATUS) begin
                irq_status_reg <= (irq_status_reg & ~wdata[`ALP_IRQ_W-1:0]) | irq_event;
            end else begin
                irq_status_reg <= irq_status_reg | irq_event;
            end
            if (do_write && addr == A_IRQ_ENABLE) begin
                irq_enable_reg <= wdata[`ALP_IRQ_W-1:0];
            end
            irq_reg <= |(irq_status_reg & irq_enable_reg);
        end
    end

    assign irq = irq_reg;

    // Configuration outputs
    assign cfg_link_en        = link_en_reg;
    assign cfg_role_master    = role_master_reg;
    assign cfg_retrain_held   = retrain_held_reg;
    assign cfg_use_loaded     = use_loaded_reg;
    assign cfg_restart        = restart_reg;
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
    assign cfg_t_dwell        = t_dwell_reg;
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
    assign cfg_held_pga       = held_pga_reg;
    assign cfg_held_phase     = held_phase_reg;
    assign cfg_held_fine      = held_fine_reg;
    assign cfg_held_freq      = held_freq_reg;
    assign cfg_held_valid     = held_valid_reg;
    assign cfg_diag_start     = diag_start_reg;
    assign cfg_diag_pair      = diag_pair_reg;
    assign cfg_diag_start_tap = diag_start_tap_reg;
    assign cfg_diag_thresh    = diag_thresh_reg;
    assign op_start           = op_start_reg;
    assign op_code            = coef_op_reg;
    assign op_filter          = coef_filter_reg;

endmodule
