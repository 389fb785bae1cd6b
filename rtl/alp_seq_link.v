// Sequencer flag handshake and link monitor

`include "alp_defines.vh"
`include "alp_seq_states.vh"

module alp_seq_link (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             cfg_mode_100tx,
    input  wire [3:0]                       cfg_flag_filter,
    input  wire [3:0]                       cfg_ready_k,
    input  wire [3:0]                       cfg_mse_windows,
    input  wire [3:0]                       cfg_marker_quiet,
    input  wire [`ALP_MSE_W-1:0]            cfg_mse_thresh,
    input  wire [`ALP_PAIRS-1:0]            used_pairs,
    input  wire [4:0]                       state,
    input  wire                             window_enter,
    input  wire                             enter_quiet,
    input  wire                             enter_link,
    input  wire                             tx_train,
    input  wire                             frame_tick,
    input  wire                             win_started,
    input  wire [`ALP_PAIRS*`ALP_MSE_W-1:0] mse,
    input  wire                             mse_valid,
    input  wire                             dsk_done,
    input  wire                             marker_seen,
    input  wire                             far_flags_valid,
    input  wire                             far_ready,
    input  wire                             far_short,
    input  wire                             far_eot,
    input  wire                             clip_over,
    output wire                             flag_seen,
    output wire                             own_ready,
    output wire                             eot_flag,
    output wire                             ready_done,
    output wire                             armed,
    output wire                             mse_lost,
    output wire                             clip_lost,
    output wire                             marker_lost
);

    localparam integer NP = `ALP_PAIRS;
    localparam integer MSE_W = `ALP_MSE_W;
    localparam integer FRAME_W = 7;
    localparam [FRAME_W-1:0] FRAME_LAST = {FRAME_W{1'b1}};
    localparam [4:0] ST_READY = `ALP_SEQ_READY;
    localparam [4:0] ST_LINK = `ALP_SEQ_LINK;

    reg [3:0]         flag_count_reg;
    reg [FRAME_W-1:0] tx_frame_reg;
    reg               dsk_seen_reg;
    reg               mse_ok_reg;
    reg               own_ready_reg;
    reg [4:0]         ready_count_reg;
    reg               eot_seen_reg;
    reg [4:0]         quiet_count_reg;
    reg               armed_reg;
    reg [3:0]         mse_bad_reg;

    // MSE against the threshold
    wire [NP-1:0] mse_over;

    genvar p;
    generate
        for (p = 0; p < NP; p = p + 1) begin : g_mse
            assign mse_over[p] = used_pairs[p] && (mse[p*MSE_W+:MSE_W] > cfg_mse_thresh);
        end
    endgenerate

    // Far flag filter, ready flag in the ready state and short flag before it
    wire [3:0] flag_need;
    wire       flag_value;

    assign flag_need  = (cfg_flag_filter == 4'd0) ? 4'd1 : cfg_flag_filter;
    assign flag_seen  = (flag_count_reg >= flag_need);
    assign flag_value = (state == ST_READY) ? far_ready : far_short;

    // Own frame boundaries, counted as alp_tx counts its training clocks
    wire frame_end;

    assign frame_end = tx_train && (tx_frame_reg == FRAME_LAST);

    // Handshake count, the end-of-training frame last
    wire [4:0] eot_count;
    wire       counting;

    assign eot_count  = {1'b0, cfg_ready_k} + 5'd1;
    assign counting   = own_ready_reg && flag_seen;
    assign eot_flag   = (state == ST_READY) && counting && (ready_count_reg == eot_count);
    assign ready_done = eot_flag && frame_end;

    // Thresholds of the monitor
    wire [4:0] quiet_need;
    wire [3:0] mse_need;
    wire       in_link;

    assign quiet_need = (cfg_marker_quiet == 4'd0) ? 5'd2 : {1'b0, cfg_marker_quiet} + 5'd1;
    assign mse_need   = (cfg_mse_windows == 4'd0) ? 4'd1 : cfg_mse_windows;
    assign in_link    = (state == ST_LINK) && (eot_seen_reg || cfg_mode_100tx);

    always @(posedge clk) begin
        if (!rst_n || !tx_train) begin
            tx_frame_reg <= {FRAME_W{1'b0}};
        end else begin
            tx_frame_reg <= tx_frame_reg + 1'b1;
        end
    end

    // Observations within a window
    always @(posedge clk) begin
        if (!rst_n || window_enter) begin
            flag_count_reg  <= 4'd0;
            dsk_seen_reg    <= 1'b0;
            own_ready_reg   <= 1'b0;
            ready_count_reg <= 5'd0;
        end else begin
            // Filter the far flag
            if (far_flags_valid && !flag_seen) begin
                flag_count_reg <= flag_value ? flag_count_reg + 1'b1 : 4'd0;
            end

            // Own receiver ready, then the flagged frames
            if (state == ST_READY && dsk_done && win_started) begin
                dsk_seen_reg <= 1'b1;
            end
            if (state == ST_READY && dsk_seen_reg && mse_ok_reg) begin
                own_ready_reg <= 1'b1;
            end
            if (counting && frame_end && ready_count_reg != eot_count) begin
                ready_count_reg <= ready_count_reg + 1'b1;
            end
        end
    end

    // Far end-of-training frame, kept from the ready state into the link
    always @(posedge clk) begin
        if (!rst_n) begin
            eot_seen_reg <= 1'b0;
        end else if (window_enter && !enter_link) begin
            eot_seen_reg <= 1'b0;
        end else if (far_eot && (state == ST_READY || state == ST_LINK)) begin
            eot_seen_reg <= 1'b1;
        end
    end

    // Monitor MSE and arm the training-frame check
    always @(posedge clk) begin
        if (!rst_n) begin
            mse_ok_reg      <= 1'b0;
            mse_bad_reg     <= 4'd0;
            quiet_count_reg <= 5'd0;
            armed_reg       <= 1'b0;
        end else begin
            if (enter_quiet) begin
                mse_ok_reg <= 1'b0;
            end else if (mse_valid) begin
                mse_ok_reg <= ~|mse_over;
            end

            if (enter_link) begin
                mse_bad_reg <= 4'd0;
            end else if (mse_valid && in_link) begin
                if (|mse_over) begin
                    mse_bad_reg <= (mse_bad_reg == 4'hf) ? mse_bad_reg : mse_bad_reg + 1'b1;
                end else begin
                    mse_bad_reg <= 4'd0;
                end
            end

            // Count whole frame periods without a training frame once in link. The first tick
            // only starts the count, because a later pair's last frame can end just after it.
            if (enter_link) begin
                quiet_count_reg <= 5'd0;
                armed_reg       <= 1'b0;
            end else if (in_link && !armed_reg) begin
                if (marker_seen) begin
                    quiet_count_reg <= 5'd0;
                end else if (frame_tick) begin
                    quiet_count_reg <= quiet_count_reg + 1'b1;
                end
                if (quiet_count_reg >= quiet_need) begin
                    armed_reg <= 1'b1;
                end
            end
        end
    end

    assign own_ready   = own_ready_reg;
    assign armed       = armed_reg;
    assign mse_lost    = (mse_bad_reg >= mse_need);
    assign clip_lost   = in_link && clip_over;
    assign marker_lost = armed_reg && !cfg_mode_100tx && marker_seen;

endmodule
