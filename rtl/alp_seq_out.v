// Sequencer window outputs

`include "alp_defines.vh"
`include "alp_seq_states.vh"

module alp_seq_out (
    input  wire                        cfg_role_master,
    input  wire                        cfg_mode_100tx,
    input  wire [1:0]                  cfg_rx_pair,
    input  wire [1:0]                  cfg_diag_pair,
    input  wire                        diag_ext,
    input  wire [`ALP_GEARS*32-1:0]    cfg_gear,
    input  wire [`ALP_GEARS*`ALP_MU_W-1:0] cfg_gear_ko,
    input  wire [`ALP_GEARS*4-1:0]     cfg_err_shift_gear,
    input  wire                        cfg_gear_manual,
    input  wire [`ALP_GEAR_W-1:0]      cfg_gear_force,
    input  wire [`ALP_FILTERS-1:0]     bank_valid,
    input  wire [4:0]                  state,
    input  wire [2:0]                  step,
    input  wire [`ALP_GEAR_W-1:0]      gear_count,
    input  wire                        held_attempt,
    input  wire                        short_mode,
    input  wire [3:0]                  clear_count,
    input  wire [`ALP_FILTERS-1:0]     clear_banks,
    input  wire                        canc_clear_soon,
    input  wire                        acq_lead_live,
    output wire                        gears_run,
    output wire                        canc_train,
    output wire [1:0]                  tx_mode,
    output wire                        tx_short_flag,
    output wire [`ALP_PAIRS-1:0]       tx_silence,
    output wire [`ALP_PAIRS-1:0]       ec_adapt,
    output wire [`ALP_PAIRS-1:0]       next_adapt,
    output wire [`ALP_PAIRS-1:0]       ffe_adapt,
    output wire [`ALP_PAIRS-1:0]       dfe_adapt,
    output wire                        canc_off,
    output wire [`ALP_FILTERS-1:0]     clear_need,
    output wire [`ALP_FILTERS-1:0]     coef_clear,
    output wire [`ALP_FILTERS-1:0]     bank_cleared,
    output wire [`ALP_MU_W-1:0]        ec_mu,
    output wire [`ALP_MU_W-1:0]        next_mu,
    output wire [`ALP_MU_W-1:0]        ffe_mu,
    output wire [`ALP_MU_W-1:0]        dfe_mu,
    output wire [`ALP_MU_W-1:0]        agc_mu,
    output wire [`ALP_MU_W-1:0]        blw_mu,
    output wire [`ALP_MU_W-1:0]        tim_kp,
    output wire [`ALP_MU_W-1:0]        tim_ki,
    output wire [`ALP_MU_W-1:0]        tim_ko,
    output wire [3:0]                  err_shift,
    output wire [`ALP_PAIRS-1:0]       rx_far_silent,
    output wire                        dc_hold,
    output wire                        agc_meas_echo,
    output wire                        agc_meas_far,
    output wire                        blw_run,
    output wire                        tim_loop_run,
    output wire                        tim_loop_hold,
    output wire                        tim_loop_clear,
    output wire [`ALP_GEAR_W-1:0]      gear
);

    localparam integer NP = `ALP_PAIRS;
    localparam integer NF = `ALP_FILTERS;
    localparam integer GW = `ALP_GEAR_W;
    localparam [3:0] CLEAR_CLKS = 4'd8;
    localparam [GW-1:0] GEAR_TRACK = 2'd3;
    localparam [GW-1:0] GEAR_FIRST = 2'd0;

    // States and steps decoded here
    localparam [4:0] ST_QUIET = `ALP_SEQ_QUIET;
    localparam [4:0] ST_W1 = `ALP_SEQ_W1;
    localparam [4:0] ST_W2 = `ALP_SEQ_W2;
    localparam [4:0] ST_W3 = `ALP_SEQ_W3;
    localparam [4:0] ST_W4 = `ALP_SEQ_W4;
    localparam [4:0] ST_READY = `ALP_SEQ_READY;
    localparam [4:0] ST_LINK = `ALP_SEQ_LINK;
    localparam [4:0] ST_DIAG = `ALP_SEQ_DIAG;
    localparam [2:0] STEP_WAIT = `ALP_SEQ_STEP_WAIT;
    localparam [2:0] STEP_GAP = `ALP_SEQ_STEP_GAP;
    localparam [2:0] STEP_MEAS = `ALP_SEQ_STEP_MEAS;
    localparam [2:0] STEP_RUN = `ALP_SEQ_STEP_RUN;

    // Role and pairs in use
    wire          master_path;
    wire [NP-1:0] used_pairs;
    wire [NP-1:0] diag_onehot;
    wire          in_run;

    assign master_path = cfg_role_master && !cfg_mode_100tx;
    assign used_pairs  = cfg_mode_100tx ? (4'b0001 << cfg_rx_pair) : {NP{1'b1}};
    assign diag_onehot = 4'b0001 << cfg_diag_pair;
    assign in_run      = (step == STEP_RUN);

    // Adaptation phases of the current window
    wire canc_window;
    wire canc_acquire;
    wire canc_track;
    wire rx_acquire;
    wire rx_track;
    wire joint;
    wire diag_train;

    assign canc_window  = !cfg_mode_100tx && ((master_path && state == ST_W3) || (!master_path && state == ST_W2));
    assign canc_acquire = in_run && canc_window;
    assign canc_track   = !cfg_mode_100tx && (state == ST_READY || state == ST_LINK);
    assign rx_acquire   = in_run && ((master_path && state == ST_W2) || (!master_path && state == ST_W1) ||
                                     (!master_path && !cfg_mode_100tx && state == ST_W3));
    assign rx_track     = (state == ST_READY || state == ST_LINK);
    assign joint        = in_run && !cfg_mode_100tx && state == ST_W4;
    assign diag_train   = (state == ST_DIAG) && in_run;
    assign gears_run    = canc_acquire || rx_acquire || joint || diag_train;
    assign canc_train   = canc_acquire || diag_train;

    // Step exponents of the gear in use
    wire measuring;

    assign measuring = (step == STEP_MEAS) && !held_attempt;

    wire [GW-1:0] gear_used;
    wire [GW-1:0] canc_gear;
    wire [GW-1:0] rx_gear;
    wire [7:0]    canc_word;
    wire [23:0]   rx_word;
    wire [7:0]    gear_word_low  [0:`ALP_GEARS-1];
    wire [23:0]   gear_word_high [0:`ALP_GEARS-1];
    wire [`ALP_MU_W-1:0] ko_word     [0:`ALP_GEARS-1];

    genvar g;
    generate
        for (g = 0; g < `ALP_GEARS; g = g + 1) begin : g_gear_word
            assign gear_word_low[g]  = cfg_gear[g*32 +: 8];
            assign gear_word_high[g] = cfg_gear[g*32+8 +: 24];
            assign ko_word[g]        = cfg_gear_ko[g*`ALP_MU_W +: `ALP_MU_W];
        end
    endgenerate

    assign gear_used = cfg_gear_manual ? cfg_gear_force : gear_count;
    assign canc_gear = (cfg_gear_manual || canc_acquire || joint || diag_train) ? gear_used : GEAR_TRACK;
    // A PGA measurement step averages with the gear 0 exponent, because its parts are short
    assign rx_gear   = (cfg_gear_manual || rx_acquire || joint) ? gear_used :
                       measuring ? GEAR_FIRST : GEAR_TRACK;
    assign canc_word = gear_word_low[canc_gear];
    assign rx_word   = gear_word_high[rx_gear];

    assign ec_mu   = canc_word[3:0];
    assign next_mu = canc_word[7:4];
    assign ffe_mu  = rx_word[3:0];
    assign dfe_mu  = rx_word[7:4];
    assign agc_mu  = rx_word[11:8];
    assign blw_mu  = rx_word[15:12];
    assign tim_kp  = rx_word[19:16];
    assign tim_ki  = rx_word[23:20];
    assign tim_ko  = ko_word[rx_gear];
    assign gear    = gear_used;

    // Canceller error shift of the canceller gear
    wire [3:0] shift_word [0:`ALP_GEARS-1];

    generate
        for (g = 0; g < `ALP_GEARS; g = g + 1) begin : g_shift_word
            assign shift_word[g] = cfg_err_shift_gear[g*4+:4];
        end
    endgenerate

    assign err_shift = shift_word[canc_gear];

    // Transmitter
    wire transmit;

    assign transmit = (master_path && (state == ST_W1 || state == ST_W3)) ||
                      (!master_path && !cfg_mode_100tx && state == ST_W2 && step != STEP_GAP) ||
                      (!cfg_mode_100tx && (state == ST_W4 || state == ST_READY)) ||
                      diag_train;

    assign tx_mode       = (state == ST_LINK) ? `ALP_TXM_DATA : transmit ? `ALP_TXM_TRAIN : `ALP_TXM_SILENT;
    assign tx_short_flag = held_attempt &&
                           ((!master_path && state == ST_W2) || (master_path && state == ST_W3 && short_mode));
    assign tx_silence    = (state == ST_DIAG) ? ~diag_onehot : {NP{1'b0}};

    // Adaptation enables
    wire canc_on;
    wire rx_on;

    assign canc_on = canc_acquire || joint || canc_track;
    assign rx_on   = rx_acquire || joint || rx_track;

    assign ec_adapt   = (canc_on ? used_pairs : {NP{1'b0}}) | (diag_train ? diag_onehot : {NP{1'b0}});
    // The second diagnostic pass also trains the diagnosed pair's NEXT cancellers, whose lines then
    // carry that pair's symbols before the extension, so that they cancel its hybrid echo
    assign next_adapt = (canc_on ? used_pairs : {NP{1'b0}}) | ((diag_train && diag_ext) ? diag_onehot : {NP{1'b0}});
    assign ffe_adapt  = rx_on ? used_pairs : {NP{1'b0}};
    assign dfe_adapt  = rx_on ? used_pairs : {NP{1'b0}};
    assign blw_run    = rx_on;

    // Far end silent while the cancellers acquire, DC estimate held
    assign rx_far_silent = (canc_window || state == ST_DIAG) ? {NP{1'b1}} : {NP{1'b0}};
    assign dc_hold       = canc_train;

    // Coefficient clearing
    wire [NF-1:0] mode_banks;
    wire          clearing;

    assign mode_banks    = (cfg_mode_100tx && state != ST_DIAG) ? {{(NF - `ALP_FILT_FFE) {1'b1}}, {`ALP_FILT_FFE{1'b0}}} :
                                                                 {NF{1'b1}};
    assign clear_need    = held_attempt ? (mode_banks & ~bank_valid) : mode_banks;
    assign clearing      = (state == ST_QUIET) || (state == ST_DIAG && step == STEP_WAIT);
    assign coef_clear    = (clearing && clear_count < CLEAR_CLKS) ? clear_banks : {NF{1'b0}};
    assign bank_cleared  = (clearing && clear_count == CLEAR_CLKS) ? clear_banks : {NF{1'b0}};
    // Open the canceller banks to a clear in 100BASE-TX mode, so that the clear writes what it reports
    assign canc_off      = cfg_mode_100tx && !canc_clear_soon;

    // AGC measurements and timing loop
    assign agc_meas_echo = (master_path && state == ST_W1 && !held_attempt) ||
                           (!master_path && state == ST_W2 && measuring);
    assign agc_meas_far  = measuring && ((master_path && state == ST_W2) || (!master_path && state == ST_W1));
    // A master in 100BASE-TX mode also runs its clock free, so only the slave role closes the loop. In W1
    // the loop waits for the lead pair's start and stops while that pair is cleared and its code walks.
    assign tim_loop_run  = !cfg_role_master &&
                           ((state == ST_W1 && in_run && acq_lead_live) || state == ST_W3 || state == ST_W4 ||
                            state == ST_READY || state == ST_LINK);
    assign tim_loop_hold = !cfg_role_master && state == ST_W2;
    // A held attempt keeps the loop frequency as part of its held state
    assign tim_loop_clear = state == ST_QUIET && !held_attempt;

endmodule
