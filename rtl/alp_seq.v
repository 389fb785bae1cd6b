// Startup sequencer

`include "alp_defines.vh"

module alp_seq (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire                                          cfg_link_en,
    input  wire                                          cfg_role_master,
    input  wire                                          cfg_retrain_held,
    input  wire                                          cfg_use_loaded,
    input  wire                                          cfg_held_valid,
    input  wire                                          cfg_restart,
    input  wire                                          cfg_mode_100tx,
    input  wire [1:0]                                    cfg_rx_pair,
    input  wire [3:0]                                    cfg_flag_filter,
    input  wire [3:0]                                    cfg_ready_k,
    input  wire [3:0]                                    cfg_mse_windows,
    input  wire [3:0]                                    cfg_marker_quiet,
    input  wire [2:0]                                    cfg_short_shift,
    input  wire [`ALP_TIMER_W-1:0]                       cfg_t_quiet,
    input  wire [`ALP_TIMER_W-1:0]                       cfg_t_w1,
    input  wire [`ALP_TIMER_W-1:0]                       cfg_t_w2,
    input  wire [`ALP_TIMER_W-1:0]                       cfg_t_w2sub,
    input  wire [`ALP_TIMER_W-1:0]                       cfg_t_w3,
    input  wire [`ALP_TIMER_W-1:0]                       cfg_t_w4,
    input  wire [`ALP_TIMER_W-1:0]                       cfg_t_ready,
    input  wire [`ALP_GEARS*32-1:0]                      cfg_gear,
    input  wire [(`ALP_GEARS-1)*`ALP_TIMER_W-1:0]        cfg_gear_timer,
    input  wire                                          cfg_gear_manual,
    input  wire [`ALP_GEAR_W-1:0]                        cfg_gear_force,
    input  wire                                          cfg_force_en,
    input  wire [2:0]                                    cfg_force_window,
    input  wire [`ALP_MSE_W-1:0]                         cfg_mse_thresh,
    input  wire                                          cfg_diag_start,
    input  wire [1:0]                                    cfg_diag_pair,
    input  wire [`ALP_PAIRS-1:0]                         energy_det,
    input  wire [`ALP_PAIRS*`ALP_MSE_W-1:0]              mse,
    input  wire                                          mse_valid,
    input  wire [`ALP_PAIRS-1:0]                         agc_settled,
    input  wire                                          tim_search_done,
    input  wire                                          dsk_done,
    input  wire                                          dsk_fail_skew,
    input  wire                                          dsk_fail_timeout,
    input  wire                                          marker_seen,
    input  wire                                          far_flags_valid,
    input  wire                                          far_ready,
    input  wire                                          far_short,
    input  wire [`ALP_FILTERS-1:0]                       bank_valid,
    input  wire                                          diag_done,
    output wire [1:0]                                    tx_mode,
    output wire                                          tx_ready_flag,
    output wire                                          tx_short_flag,
    output wire [`ALP_PAIRS-1:0]                         tx_silence,
    output wire [`ALP_PAIRS-1:0]                         ec_adapt,
    output wire [`ALP_PAIRS-1:0]                         next_adapt,
    output wire [`ALP_PAIRS-1:0]                         ffe_adapt,
    output wire [`ALP_PAIRS-1:0]                         dfe_adapt,
    output wire                                          canc_off,
    output wire [`ALP_FILTERS-1:0]                       coef_clear,
    output wire [`ALP_FILTERS-1:0]                       bank_cleared,
    output wire [`ALP_MU_W-1:0]                          ec_mu,
    output wire [`ALP_MU_W-1:0]                          next_mu,
    output wire [`ALP_MU_W-1:0]                          ffe_mu,
    output wire [`ALP_MU_W-1:0]                          dfe_mu,
    output wire [`ALP_MU_W-1:0]                          agc_mu,
    output wire [`ALP_MU_W-1:0]                          blw_mu,
    output wire [`ALP_MU_W-1:0]                          tim_kp,
    output wire [`ALP_MU_W-1:0]                          tim_ki,
    output wire                                          agc_clear,
    output wire                                          agc_meas_echo,
    output wire                                          agc_meas_far,
    output wire                                          agc_set,
    output wire                                          fine_run,
    output wire                                          blw_run,
    output wire                                          held_load,
    output wire                                          tim_search_start,
    output wire                                          tim_loop_run,
    output wire                                          tim_loop_hold,
    output wire                                          dsk_start,
    output wire                                          rx_enable,
    output wire                                          diag_snap_req,
    output wire                                          diag_busy,
    output wire                                          seq_idle,
    output wire [4:0]                                    state,
    output wire [`ALP_GEAR_W-1:0]                        gear,
    output wire [`ALP_RSN_W-1:0]                         reason,
    output wire                                          link_up,
    output wire                                          ev_link_up,
    output wire                                          ev_link_down,
    output wire                                          ev_restart
);

    // Interface stub: outputs held at zero until the unit body lands
    assign tx_mode = {($bits(tx_mode)){1'b0}};
    assign tx_ready_flag = {($bits(tx_ready_flag)){1'b0}};
    assign tx_short_flag = {($bits(tx_short_flag)){1'b0}};
    assign tx_silence = {($bits(tx_silence)){1'b0}};
    assign ec_adapt = {($bits(ec_adapt)){1'b0}};
    assign next_adapt = {($bits(next_adapt)){1'b0}};
    assign ffe_adapt = {($bits(ffe_adapt)){1'b0}};
    assign dfe_adapt = {($bits(dfe_adapt)){1'b0}};
    assign canc_off = {($bits(canc_off)){1'b0}};
    assign coef_clear = {($bits(coef_clear)){1'b0}};
    assign bank_cleared = {($bits(bank_cleared)){1'b0}};
    assign ec_mu = {($bits(ec_mu)){1'b0}};
    assign next_mu = {($bits(next_mu)){1'b0}};
    assign ffe_mu = {($bits(ffe_mu)){1'b0}};
    assign dfe_mu = {($bits(dfe_mu)){1'b0}};
    assign agc_mu = {($bits(agc_mu)){1'b0}};
    assign blw_mu = {($bits(blw_mu)){1'b0}};
    assign tim_kp = {($bits(tim_kp)){1'b0}};
    assign tim_ki = {($bits(tim_ki)){1'b0}};
    assign agc_clear = {($bits(agc_clear)){1'b0}};
    assign agc_meas_echo = {($bits(agc_meas_echo)){1'b0}};
    assign agc_meas_far = {($bits(agc_meas_far)){1'b0}};
    assign agc_set = {($bits(agc_set)){1'b0}};
    assign fine_run = {($bits(fine_run)){1'b0}};
    assign blw_run = {($bits(blw_run)){1'b0}};
    assign held_load = {($bits(held_load)){1'b0}};
    assign tim_search_start = {($bits(tim_search_start)){1'b0}};
    assign tim_loop_run = {($bits(tim_loop_run)){1'b0}};
    assign tim_loop_hold = {($bits(tim_loop_hold)){1'b0}};
    assign dsk_start = {($bits(dsk_start)){1'b0}};
    assign rx_enable = {($bits(rx_enable)){1'b0}};
    assign diag_snap_req = {($bits(diag_snap_req)){1'b0}};
    assign diag_busy = {($bits(diag_busy)){1'b0}};
    assign seq_idle = {($bits(seq_idle)){1'b0}};
    assign state = {($bits(state)){1'b0}};
    assign gear = {($bits(gear)){1'b0}};
    assign reason = {($bits(reason)){1'b0}};
    assign link_up = {($bits(link_up)){1'b0}};
    assign ev_link_up = {($bits(ev_link_up)){1'b0}};
    assign ev_link_down = {($bits(ev_link_down)){1'b0}};
    assign ev_restart = {($bits(ev_restart)){1'b0}};

endmodule
