// Sequencer checker

`include "alp_defines.vh"
`include "alp_seq_states.vh"

module alp_seq_check (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       cfg_role_master,
    input wire                       cfg_mode_100tx,
    input wire [1:0]                 cfg_rx_pair,
    input wire                       cfg_force_en,
    input wire [`ALP_TIMER_W-1:0]    cfg_t_quiet,
    input wire [`ALP_TIMER_W-1:0]    cfg_t_w1,
    input wire [`ALP_TIMER_W-1:0]    cfg_t_w2,
    input wire [`ALP_TIMER_W-1:0]    cfg_t_w2sub,
    input wire [`ALP_TIMER_W-1:0]    cfg_t_w3,
    input wire [`ALP_TIMER_W-1:0]    cfg_t_w4,
    input wire [`ALP_TIMER_W-1:0]    cfg_t_ready,
    input wire [1:0]                 tx_mode,
    input wire                       acq_done,
    input wire                       tx_ready_flag,
    input wire                       tx_eot_flag,
    input wire [`ALP_PAIRS-1:0]      rx_far_silent,
    input wire                       dc_hold,
    input wire                       gain_hold,
    input wire                       armed,
    input wire [`ALP_PAIRS-1:0]      ec_adapt,
    input wire [`ALP_PAIRS-1:0]      next_adapt,
    input wire [`ALP_PAIRS-1:0]      ffe_adapt,
    input wire [`ALP_PAIRS-1:0]      dfe_adapt,
    input wire [`ALP_FILTERS-1:0]    coef_clear,
    input wire [`ALP_FILTERS-1:0]    bank_cleared,
    input wire                       agc_meas_echo,
    input wire                       agc_meas_far,
    input wire                       agc_set,
    input wire                       agc_clear,
    input wire                       held_load,
    input wire                       held_attempt,
    input wire                       tim_loop_run,
    input wire                       tim_loop_hold,
    input wire                       dsk_start,
    input wire                       rx_enable,
    input wire                       diag_snap_req,
    input wire                       seq_idle,
    input wire [4:0]                 state,
    input wire [`ALP_RSN_W-1:0]      reason,
    input wire                       link_up,
    input wire                       ev_link_up,
    input wire                       ev_link_down,
    input wire                       ev_restart
);

    localparam [4:0] ST_IDLE = `ALP_SEQ_IDLE;
    localparam [4:0] ST_QUIET = `ALP_SEQ_QUIET;
    localparam [4:0] ST_LISTEN = `ALP_SEQ_LISTEN;
    localparam [4:0] ST_W1 = `ALP_SEQ_W1;
    localparam [4:0] ST_W2 = `ALP_SEQ_W2;
    localparam [4:0] ST_W3 = `ALP_SEQ_W3;
    localparam [4:0] ST_W4 = `ALP_SEQ_W4;
    localparam [4:0] ST_READY = `ALP_SEQ_READY;
    localparam [4:0] ST_LINK = `ALP_SEQ_LINK;
    localparam [4:0] ST_DIAG = `ALP_SEQ_DIAG;
    localparam integer UNIT = 1 << `ALP_TIMER_UNIT_LOG2;
    localparam integer GUARD = `ALP_SEQ_GUARD;

    // Pulses last one clock
    assert property (@(posedge clk) disable iff (!rst_n) ev_restart |=> !ev_restart)
        else $error("alp_seq_check: ev_restart longer than one clock");
    assert property (@(posedge clk) disable iff (!rst_n) ev_link_up |=> !ev_link_up)
        else $error("alp_seq_check: ev_link_up longer than one clock");
    assert property (@(posedge clk) disable iff (!rst_n) ev_link_down |=> !ev_link_down)
        else $error("alp_seq_check: ev_link_down longer than one clock");
    assert property (@(posedge clk) disable iff (!rst_n) agc_set |=> !agc_set)
        else $error("alp_seq_check: agc_set longer than one clock");
    assert property (@(posedge clk) disable iff (!rst_n) agc_clear |=> !agc_clear)
        else $error("alp_seq_check: agc_clear longer than one clock");
    assert property (@(posedge clk) disable iff (!rst_n) held_load |=> !held_load)
        else $error("alp_seq_check: held_load longer than one clock");
    assert property (@(posedge clk) disable iff (!rst_n) dsk_start |=> !dsk_start)
        else $error("alp_seq_check: dsk_start longer than one clock");
    assert property (@(posedge clk) disable iff (!rst_n) diag_snap_req |=> !diag_snap_req)
        else $error("alp_seq_check: diag_snap_req longer than one clock");

    // Hold every clear for at least four clocks, and report a bank only after 8 clocks of clear
    genvar i;
    generate
        for (i = 0; i < `ALP_FILTERS; i = i + 1) begin : g_bank
            assert property (@(posedge clk) disable iff (!rst_n)
                             $rose(coef_clear[i]) |-> coef_clear[i] [* 4])
                else $error("alp_seq_check: clear of bank %0d shorter than four clocks", i);
            assert property (@(posedge clk) disable iff (!rst_n)
                             bank_cleared[i] |-> $past(coef_clear[i], 1) && $past(coef_clear[i], 2) &&
                                                 $past(coef_clear[i], 3) && $past(coef_clear[i], 4) &&
                                                 $past(coef_clear[i], 5) && $past(coef_clear[i], 6) &&
                                                 $past(coef_clear[i], 7) && $past(coef_clear[i], 8))
                else $error("alp_seq_check: bank %0d reported cleared after fewer than 8 clocks of clear", i);

            // A quiet-state clear runs to its report, also when the link is disabled during it
            assert property (@(posedge clk) disable iff (!rst_n)
                             $past(state == ST_QUIET && rst_n) && $fell(coef_clear[i]) |-> bank_cleared[i])
                else $error("alp_seq_check: quiet-state clear of bank %0d ended without its report", i);
        end
    endgenerate

    // Legal modes and commands
    assert property (@(posedge clk) disable iff (!rst_n) tx_mode != 2'd3)
        else $error("alp_seq_check: illegal tx_mode");

    // Allow PCS data before the link only where a 100BASE-TX end sends it
    wire fx_early_data;

    assign fx_early_data = cfg_mode_100tx &&
                           ((cfg_role_master && (state == ST_LISTEN || state == ST_W1)) || (state == ST_W1 && acq_done));

    assert property (@(posedge clk) disable iff (!rst_n)
                     (tx_mode == `ALP_TXM_DATA) == (link_up || fx_early_data) && rx_enable == link_up)
        else $error("alp_seq_check: PCS data outside the link state");
    assert property (@(posedge clk) disable iff (!rst_n) !(agc_meas_echo && agc_meas_far))
        else $error("alp_seq_check: both AGC measurements at once");
    assert property (@(posedge clk) disable iff (!rst_n) !(tim_loop_run && tim_loop_hold))
        else $error("alp_seq_check: timing loop run and hold at once");
    assert property (@(posedge clk) disable iff (!rst_n) state <= ST_DIAG)
        else $error("alp_seq_check: illegal state %0d", state);
    assert property (@(posedge clk) disable iff (!rst_n) tx_ready_flag |-> state == ST_READY)
        else $error("alp_seq_check: ready flag outside the ready state");
    assert property (@(posedge clk) disable iff (!rst_n) tx_eot_flag |-> tx_ready_flag)
        else $error("alp_seq_check: end-of-training flag without the ready flag");
    assert property (@(posedge clk) disable iff (!rst_n)
                     $rose(tx_mode == `ALP_TXM_DATA) && $past(tx_mode == `ALP_TXM_TRAIN) |-> $past(tx_eot_flag))
        else $error("alp_seq_check: data without an end-of-training frame before it");

    // Cancellers acquire with the DC estimate held and the far end silent
    assert property (@(posedge clk) disable iff (!rst_n) dc_hold |-> ec_adapt != 0 && rx_far_silent != 0)
        else $error("alp_seq_check: DC estimate held outside canceller acquisition");
    assert property (@(posedge clk) disable iff (!rst_n)
                     rx_far_silent != 0 |-> ffe_adapt == 0 && dfe_adapt == 0)
        else $error("alp_seq_check: equalizers adapt with the decisions forced");

    // Nothing runs while the sequencer is idle
    assert property (@(posedge clk) disable iff (!rst_n)
                     seq_idle |-> tx_mode == `ALP_TXM_SILENT && ec_adapt == 0 && next_adapt == 0 &&
                                  ffe_adapt == 0 && dfe_adapt == 0 && coef_clear == 0)
        else $error("alp_seq_check: activity while idle");

    // Pass the quiet or diagnostic clear before any adaptation out of reset
    reg quiet_seen_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            quiet_seen_reg <= 1'b0;
        end else if (state == ST_QUIET || state == ST_DIAG) begin
            quiet_seen_reg <= 1'b1;
        end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
                     (|{ec_adapt, next_adapt, ffe_adapt, dfe_adapt}) |-> quiet_seen_reg)
        else $error("alp_seq_check: adaptation before the banks were cleared");

    // Hold the gain from the first canceller training until the next attempt or idle
    assert property (@(posedge clk) disable iff (!rst_n) dc_hold |-> gain_hold)
        else $error("alp_seq_check: canceller training without gain_hold");
    assert property (@(posedge clk) disable iff (!rst_n)
                     $fell(gain_hold) |-> state == ST_QUIET || state == ST_IDLE)
        else $error("alp_seq_check: gain_hold dropped before a restart");

    // Bound every window by its timer, in clocks from the entry
    reg [4:0] last_state_reg;
    integer   last_limit_reg;
    integer   state_clks;
    integer   state_limit;
    integer   write_bound_reg;
    integer   write_bound;
    wire      master_path;
    wire      limit_moved;
    wire      bounded;

    assign master_path = cfg_role_master && !cfg_mode_100tx;

    // A timer lowered below the units already spent ends the window within one unit of the write
    assign limit_moved = state == last_state_reg && state_limit != last_limit_reg;
    assign write_bound = limit_moved ? state_clks + UNIT + 2 : write_bound_reg;

    // Count again from a restart, which enters the quiet state anew, and while FORCE holds the window
    always @(posedge clk) begin
        last_state_reg <= state;
        last_limit_reg <= state_limit;
        if (!rst_n || state != last_state_reg || ev_restart || cfg_force_en) begin
            state_clks      <= 0;
            write_bound_reg <= 0;
        end else begin
            state_clks      <= state_clks + 1;
            write_bound_reg <= write_bound;
        end
    end

    always @(*) begin
        case (state)
            ST_QUIET:  state_limit = cfg_t_quiet + 1;
            ST_LISTEN: state_limit = cfg_t_w1;
            ST_W1:     state_limit = (master_path || cfg_mode_100tx) ? cfg_t_w1 : cfg_t_w1 + GUARD;
            ST_W2:     state_limit = cfg_t_w2sub + cfg_t_w2 + (master_path ? 3 * GUARD : GUARD);
            ST_W3:     state_limit = master_path ? cfg_t_w3 : cfg_t_w3 + GUARD;
            ST_W4:     state_limit = cfg_t_w4;
            ST_DIAG:   state_limit = 2 * (cfg_t_w3 + cfg_t_ready + `ALP_SEQ_DIAG_FILL + 2);
            default:   state_limit = cfg_t_ready;
        endcase
    end

    // The link is bounded only until its training-frame check is armed
    assign bounded = !cfg_force_en && state != ST_IDLE &&
                     !(state == ST_LINK && (armed || cfg_mode_100tx));

    assert property (@(posedge clk) disable iff (!rst_n)
                     bounded && state == last_state_reg |-> state_clks <= UNIT * state_limit + 2 ||
                                                            state_clks <= write_bound)
        else $error("alp_seq_check: state %0d ran past its timer", state);

    // Allow a held attempt that is not loaded only with the role, mode and receive pair unchanged since the
    // last link entry
    reg [3:0] config_last_reg;
    reg       config_linked_reg;
    wire      quiet_entry;

    assign quiet_entry = state == ST_QUIET && (last_state_reg != ST_QUIET || ev_restart);

    always @(posedge clk) begin
        config_last_reg <= {cfg_role_master, cfg_mode_100tx, cfg_rx_pair};
        if (!rst_n || {cfg_role_master, cfg_mode_100tx, cfg_rx_pair} != config_last_reg) begin
            config_linked_reg <= 1'b0;
        end else if (state == ST_LINK && last_state_reg != ST_LINK) begin
            config_linked_reg <= 1'b1;
        end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
                     quiet_entry && held_attempt && !held_load |-> config_linked_reg)
        else $error("alp_seq_check: held attempt after a change of role, mode or receive pair");

    // Change the reason only with a restart, or to none by a reset
    assert property (@(posedge clk) disable iff (!rst_n)
                     $changed(reason) |-> ev_restart || (!$past(rst_n) && reason == `ALP_RSN_NONE))
        else $error("alp_seq_check: reason changed without a restart");

endmodule

bind alp_seq alp_seq_check u_alp_seq_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_role_master (cfg_role_master),
    .cfg_mode_100tx  (cfg_mode_100tx),
    .cfg_rx_pair     (cfg_rx_pair),
    .cfg_force_en    (cfg_force_en),
    .cfg_t_quiet     (cfg_t_quiet),
    .cfg_t_w1        (cfg_t_w1),
    .cfg_t_w2        (cfg_t_w2),
    .cfg_t_w2sub     (cfg_t_w2sub),
    .cfg_t_w3        (cfg_t_w3),
    .cfg_t_w4        (cfg_t_w4),
    .cfg_t_ready     (cfg_t_ready),
    .tx_mode         (tx_mode),
    .acq_done        (acq_done),
    .tx_ready_flag   (tx_ready_flag),
    .tx_eot_flag     (tx_eot_flag),
    .rx_far_silent   (rx_far_silent),
    .dc_hold         (dc_hold),
    .gain_hold       (gain_hold),
    .armed           (armed),
    .ec_adapt        (ec_adapt),
    .next_adapt      (next_adapt),
    .ffe_adapt       (ffe_adapt),
    .dfe_adapt       (dfe_adapt),
    .coef_clear      (coef_clear),
    .bank_cleared    (bank_cleared),
    .agc_meas_echo   (agc_meas_echo),
    .agc_meas_far    (agc_meas_far),
    .agc_set         (agc_set),
    .agc_clear       (agc_clear),
    .held_load       (held_load),
    .held_attempt    (held_attempt),
    .tim_loop_run    (tim_loop_run),
    .tim_loop_hold   (tim_loop_hold),
    .dsk_start       (dsk_start),
    .rx_enable       (rx_enable),
    .diag_snap_req   (diag_snap_req),
    .seq_idle        (seq_idle),
    .state           (state),
    .reason          (reason),
    .link_up         (link_up),
    .ev_link_up      (ev_link_up),
    .ev_link_down    (ev_link_down),
    .ev_restart      (ev_restart)
);
