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
    output wire [3:0]                                    cfg_err_shift,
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

    // Interface stub: outputs held at zero until the unit body lands
    assign s_apb_prdata = {($bits(s_apb_prdata)){1'b0}};
    assign s_apb_pready = {($bits(s_apb_pready)){1'b0}};
    assign s_apb_pslverr = {($bits(s_apb_pslverr)){1'b0}};
    assign irq = {($bits(irq)){1'b0}};
    assign cfg_link_en = {($bits(cfg_link_en)){1'b0}};
    assign cfg_role_master = {($bits(cfg_role_master)){1'b0}};
    assign cfg_retrain_held = {($bits(cfg_retrain_held)){1'b0}};
    assign cfg_use_loaded = {($bits(cfg_use_loaded)){1'b0}};
    assign cfg_restart = {($bits(cfg_restart)){1'b0}};
    assign cfg_mode_100tx = {($bits(cfg_mode_100tx)){1'b0}};
    assign cfg_rx_pair = {($bits(cfg_rx_pair)){1'b0}};
    assign cfg_loopback = {($bits(cfg_loopback)){1'b0}};
    assign cfg_pattern_sel = {($bits(cfg_pattern_sel)){1'b0}};
    assign cfg_fixed_pattern = {($bits(cfg_fixed_pattern)){1'b0}};
    assign cfg_silence = {($bits(cfg_silence)){1'b0}};
    assign cfg_shape_taps = {($bits(cfg_shape_taps)){1'b0}};
    assign cfg_bulk_delay = {($bits(cfg_bulk_delay)){1'b0}};
    assign cfg_diag_ext_en = {($bits(cfg_diag_ext_en)){1'b0}};
    assign cfg_diag_ext_pair = {($bits(cfg_diag_ext_pair)){1'b0}};
    assign cfg_flag_filter = {($bits(cfg_flag_filter)){1'b0}};
    assign cfg_ready_k = {($bits(cfg_ready_k)){1'b0}};
    assign cfg_mse_windows = {($bits(cfg_mse_windows)){1'b0}};
    assign cfg_marker_quiet = {($bits(cfg_marker_quiet)){1'b0}};
    assign cfg_short_shift = {($bits(cfg_short_shift)){1'b0}};
    assign cfg_t_quiet = {($bits(cfg_t_quiet)){1'b0}};
    assign cfg_t_w1 = {($bits(cfg_t_w1)){1'b0}};
    assign cfg_t_w2 = {($bits(cfg_t_w2)){1'b0}};
    assign cfg_t_w2sub = {($bits(cfg_t_w2sub)){1'b0}};
    assign cfg_t_w3 = {($bits(cfg_t_w3)){1'b0}};
    assign cfg_t_w4 = {($bits(cfg_t_w4)){1'b0}};
    assign cfg_t_ready = {($bits(cfg_t_ready)){1'b0}};
    assign cfg_t_dwell = {($bits(cfg_t_dwell)){1'b0}};
    assign cfg_gear = {($bits(cfg_gear)){1'b0}};
    assign cfg_gear_timer = {($bits(cfg_gear_timer)){1'b0}};
    assign cfg_gear_manual = {($bits(cfg_gear_manual)){1'b0}};
    assign cfg_gear_force = {($bits(cfg_gear_force)){1'b0}};
    assign cfg_force_en = {($bits(cfg_force_en)){1'b0}};
    assign cfg_force_window = {($bits(cfg_force_window)){1'b0}};
    assign cfg_err_shift = {($bits(cfg_err_shift)){1'b0}};
    assign cfg_ed_hi = {($bits(cfg_ed_hi)){1'b0}};
    assign cfg_ed_lo = {($bits(cfg_ed_lo)){1'b0}};
    assign cfg_mse_thresh = {($bits(cfg_mse_thresh)){1'b0}};
    assign cfg_snr_req = {($bits(cfg_snr_req)){1'b0}};
    assign cfg_agc_target = {($bits(cfg_agc_target)){1'b0}};
    assign cfg_pga_manual_en = {($bits(cfg_pga_manual_en)){1'b0}};
    assign cfg_pga_manual = {($bits(cfg_pga_manual)){1'b0}};
    assign cfg_ffe_cursor = {($bits(cfg_ffe_cursor)){1'b0}};
    assign cfg_ffe_init = {($bits(cfg_ffe_init)){1'b0}};
    assign cfg_held_pga = {($bits(cfg_held_pga)){1'b0}};
    assign cfg_held_phase = {($bits(cfg_held_phase)){1'b0}};
    assign cfg_held_fine = {($bits(cfg_held_fine)){1'b0}};
    assign cfg_held_freq = {($bits(cfg_held_freq)){1'b0}};
    assign cfg_held_valid = {($bits(cfg_held_valid)){1'b0}};
    assign cfg_diag_start = {($bits(cfg_diag_start)){1'b0}};
    assign cfg_diag_pair = {($bits(cfg_diag_pair)){1'b0}};
    assign cfg_diag_start_tap = {($bits(cfg_diag_start_tap)){1'b0}};
    assign cfg_diag_thresh = {($bits(cfg_diag_thresh)){1'b0}};
    assign op_start = {($bits(op_start)){1'b0}};
    assign op_code = {($bits(op_code)){1'b0}};
    assign op_filter = {($bits(op_filter)){1'b0}};
    assign shadow_rd_data = {($bits(shadow_rd_data)){1'b0}};
    assign scan_data = {($bits(scan_data)){1'b0}};

endmodule
