// Pair deskew

`include "alp_defines.vh"

module alp_deskew #(
    parameter integer BUILD_T = `ALP_BUILD_T_DEFAULT
) (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire [`ALP_PAIRS*2*`ALP_SYM_W-1:0]            dec_sym,
    input  wire [`ALP_PAIRS*2*`ALP_SOFT_W-1:0]           dec_soft,
    input  wire                                          start,
    input  wire                                          rx_enable,
    input  wire                                          cfg_mode_100tx,
    input  wire [1:0]                                    cfg_rx_pair,
    input  wire                                          cfg_loopback,
    output wire [`ALP_PAIRS*2*`ALP_SYM_W-1:0]            m_pcs_rx_symbol,
    output wire [`ALP_PAIRS*2*`ALP_SOFT_W-1:0]           m_pcs_rx_soft,
    output wire                                          m_pcs_rx_valid,
    output wire                                          done,
    output wire                                          fail_skew,
    output wire                                          fail_timeout,
    output wire [`ALP_PAIRS*4-1:0]                       offset,
    output wire [`ALP_PAIRS-1:0]                         pattern_ok,
    output wire [`ALP_PAIRS-1:0]                         inverted,
    output wire                                          marker_seen,
    output wire                                          far_flags_valid,
    output wire                                          far_ready,
    output wire                                          far_short,
    output wire                                          far_eot,
    output wire [2*`ALP_PAIRS-1:0]                       rx_five_level
);

    localparam integer NP = `ALP_PAIRS;
    localparam integer SW = `ALP_SYM_W;
    localparam integer FW = `ALP_SOFT_W;
    localparam integer XW = SW + FW;
    localparam integer DELAY_MAX = 8;
    localparam integer HIST_SYMS = DELAY_MAX + 2;
    localparam integer OLD_SYMS = HIST_SYMS - 2;
    localparam integer LAG_W = 8;
    localparam integer OFS_W = 4;
    localparam integer TIMEOUT_W = 11;
    localparam integer POS_W = 8;
    localparam integer RECENT_SYMS = `ALP_MARKER_SYMS + 1;

    localparam signed [LAG_W:0] SKEW_MAX = 9'sd8;
    localparam [FW-1:0] SOFT_MIN = {1'b1, {(FW - 1) {1'b0}}};
    localparam [FW-1:0] SOFT_MAX = {1'b0, {(FW - 1) {1'b1}}};

    // Search states
    localparam [2:0] ST_IDLE = 3'd0;
    localparam [2:0] ST_SEARCH = 3'd1;
    localparam [2:0] ST_MEASURE = 3'd2;
    localparam [2:0] ST_APPLY = 3'd3;
    localparam [2:0] ST_DONE = 3'd4;

    // Build T receive mode
    wire mode_100tx;

    generate
        if (BUILD_T != 0) begin : g_build_t
            assign mode_100tx = cfg_mode_100tx;
        end else begin : g_build_g
            assign mode_100tx = 1'b0;
        end
    endgenerate

    reg  [2:0]                 state_reg;
    wire [NP-1:0]              pattern_ok_all;
    wire [NP-1:0]              frame_inverted;
    wire [NP*POS_W-1:0]        position;
    wire [NP-1:0]              frame_end;
    wire [2:0]                 flags_a;
    wire [NP*XW-1:0]           current_even;
    wire [NP*XW-1:0]           current_odd;
    reg  [NP*OLD_SYMS*XW-1:0]  history_reg;
    wire [NP*HIST_SYMS*XW-1:0] history_all;
    reg  [NP*OFS_W-1:0]        offset_reg;
    wire [2*NP-1:0]            frame_five_level;

    // Frame checker per pair
    genvar p;
    generate
        for (p = 0; p < NP; p = p + 1) begin : g_check
            wire [HIST_SYMS*XW-1:0] history;
            wire [RECENT_SYMS*SW-1:0] recent;
            wire [2:0]              flags;
            genvar k;

            assign current_even[p*XW+:XW] = {dec_soft[p*2*FW+:FW], dec_sym[p*2*SW+:SW]};
            assign current_odd[p*XW+:XW] = {dec_soft[p*2*FW+FW+:FW], dec_sym[p*2*SW+SW+:SW]};
            assign history = {history_reg[p*OLD_SYMS*XW+:OLD_SYMS*XW], current_even[p*XW+:XW], current_odd[p*XW+:XW]};
            assign history_all[p*HIST_SYMS*XW+:HIST_SYMS*XW] = history;

            // Keep the last symbols, newest at index 0
            always @(posedge clk) begin
                history_reg[p*OLD_SYMS*XW+:OLD_SYMS*XW] <= history[OLD_SYMS*XW-1:0];
            end

            for (k = 0; k < RECENT_SYMS; k = k + 1) begin : g_recent
                assign recent[k*SW+:SW] = history[k*XW+:SW];
            end

            alp_deskew_frame u_frame (
                .clk        (clk),
                .rst_n      (rst_n),
                .start      (start),
                .symbols    (recent),
                .frame_end  (frame_end[p]),
                .frame_flags(flags),
                .position   (position[p*POS_W+:POS_W]),
                .pattern_ok (pattern_ok_all[p]),
                .inverted   (frame_inverted[p]),
                .five_level (frame_five_level[2*p+:2])
            );

            // Take the far flags from pair A alone
            if (p == 0) begin : g_flags_a
                assign flags_a = flags;
            end else begin : g_flags_other
                wire [2:0] unused_flags;

                assign unused_flags = flags;
            end
        end
    endgenerate

    // Report frame events and the flags of pair A
    reg marker_seen_reg;
    reg far_flags_valid_reg;
    reg far_ready_reg;
    reg far_short_reg;
    reg far_eot_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            marker_seen_reg <= 1'b0;
            far_flags_valid_reg <= 1'b0;
            far_ready_reg <= 1'b0;
            far_short_reg <= 1'b0;
            far_eot_reg <= 1'b0;
        end else begin
            marker_seen_reg <= |frame_end;
            far_flags_valid_reg <= frame_end[0];
            far_eot_reg <= frame_end[0] && flags_a[2];
            if (frame_end[0]) begin
                far_ready_reg <= flags_a[0];
                far_short_reg <= flags_a[1];
            end
        end
    end

    // Measure the lag of every pair behind pair A, and note the sign of its frames
    reg  [NP*LAG_W-1:0] lag_reg;
    reg  [NP-1:0]       found_inverted_reg;
    wire                found;

    assign found = (&pattern_ok_all) || mode_100tx;

    always @(posedge clk) begin
        if (state_reg == ST_SEARCH && found) begin
            found_inverted_reg <= mode_100tx ? {NP{1'b0}} : frame_inverted;
            lag_reg[0+:LAG_W] <= {LAG_W{1'b0}};
            lag_reg[LAG_W+:LAG_W] <= mode_100tx ? {LAG_W{1'b0}} : position[0+:LAG_W] - position[POS_W+:LAG_W];
            lag_reg[2*LAG_W+:LAG_W] <= mode_100tx ? {LAG_W{1'b0}} : position[0+:LAG_W] - position[2*POS_W+:LAG_W];
            lag_reg[3*LAG_W+:LAG_W] <= mode_100tx ? {LAG_W{1'b0}} : position[0+:LAG_W] - position[3*POS_W+:LAG_W];
        end
    end

    // Find the latest and earliest pairs
    wire signed [LAG_W-1:0] lag [0:NP-1];
    wire signed [LAG_W-1:0] max_ab;
    wire signed [LAG_W-1:0] max_cd;
    wire signed [LAG_W-1:0] min_ab;
    wire signed [LAG_W-1:0] min_cd;
    wire signed [LAG_W-1:0] lag_max;
    wire signed [LAG_W-1:0] lag_min;
    wire signed [LAG_W:0]   skew;
    wire                    skew_fail;

    generate
        for (p = 0; p < NP; p = p + 1) begin : g_lag
            assign lag[p] = $signed(lag_reg[p*LAG_W+:LAG_W]);
        end
    endgenerate

    assign max_ab = (lag[0] > lag[1]) ? lag[0] : lag[1];
    assign max_cd = (lag[2] > lag[3]) ? lag[2] : lag[3];
    assign min_ab = (lag[0] < lag[1]) ? lag[0] : lag[1];
    assign min_cd = (lag[2] < lag[3]) ? lag[2] : lag[3];
    assign lag_max = (max_ab > max_cd) ? max_ab : max_cd;
    assign lag_min = (min_ab < min_cd) ? min_ab : min_cd;
    assign skew = $signed({lag_max[LAG_W-1], lag_max}) - $signed({lag_min[LAG_W-1], lag_min});
    assign skew_fail = (skew > SKEW_MAX);

    // Run the search
    reg  [TIMEOUT_W-1:0] timeout_reg;
    reg                  fail_skew_reg;
    reg                  fail_timeout_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg <= ST_IDLE;
            timeout_reg <= {TIMEOUT_W{1'b0}};
            fail_skew_reg <= 1'b0;
            fail_timeout_reg <= 1'b0;
        end else if (start) begin
            state_reg <= ST_SEARCH;
            timeout_reg <= {TIMEOUT_W{1'b0}};
            fail_skew_reg <= 1'b0;
            fail_timeout_reg <= 1'b0;
        end else begin
            case (state_reg)
                ST_SEARCH: begin
                    timeout_reg <= timeout_reg + 1'b1;
                    if (found) begin
                        state_reg <= ST_MEASURE;
                    end else if (&timeout_reg) begin
                        state_reg <= ST_IDLE;
                        fail_timeout_reg <= 1'b1;
                    end
                end
                ST_MEASURE: begin
                    if (skew_fail) begin
                        state_reg <= ST_IDLE;
                        fail_skew_reg <= 1'b1;
                    end else begin
                        state_reg <= ST_APPLY;
                    end
                end
                ST_APPLY: begin
                    state_reg <= ST_DONE;
                end
                ST_DONE: begin
                    state_reg <= ST_DONE;
                end
                default: begin
                    state_reg <= ST_IDLE;
                end
            endcase
        end
    end

    // Set the offsets from the latest pair, or hold them at zero in loopback
    always @(posedge clk) begin
        if (!rst_n || cfg_loopback) begin
            offset_reg <= {(NP * OFS_W) {1'b0}};
        end else if (state_reg == ST_MEASURE && !start && !skew_fail) begin
            offset_reg[0+:OFS_W] <= lag_max[OFS_W-1:0] - lag[0][OFS_W-1:0];
            offset_reg[OFS_W+:OFS_W] <= lag_max[OFS_W-1:0] - lag[1][OFS_W-1:0];
            offset_reg[2*OFS_W+:OFS_W] <= lag_max[OFS_W-1:0] - lag[2][OFS_W-1:0];
            offset_reg[3*OFS_W+:OFS_W] <= lag_max[OFS_W-1:0] - lag[3][OFS_W-1:0];
        end
    end

    // Take the pair signs with the offsets, and clear them for the next search
    reg [NP-1:0] inverted_reg;

    always @(posedge clk) begin
        if (!rst_n || start || cfg_loopback) begin
            inverted_reg <= {NP{1'b0}};
        end else if (state_reg == ST_MEASURE && !skew_fail) begin
            inverted_reg <= found_inverted_reg;
        end
    end

    // Negate a decision, and a soft value with -128 saturating to +127
    function automatic [XW-1:0] negate(input [XW-1:0] value);
        reg [SW-1:0] decision;
        reg [FW-1:0] soft_value;
        begin
            decision = -value[SW-1:0];
            soft_value = (value[XW-1:SW] == SOFT_MIN) ? SOFT_MAX : -value[XW-1:SW];
            negate = {soft_value, decision};
        end
    endfunction

    // Read every pair at its delay
    reg [NP*2*SW-1:0] out_sym_reg;
    reg [NP*2*FW-1:0] out_soft_reg;

    generate
        for (p = 0; p < NP; p = p + 1) begin : g_read
            wire [OFS_W-1:0] delay;
            wire [XW-1:0]    read_even;
            wire [XW-1:0]    read_odd;
            wire [XW-1:0]    signed_even;
            wire [XW-1:0]    signed_odd;
            wire [XW-1:0]    pass_even;
            wire [XW-1:0]    pass_odd;
            wire [XW-1:0]    stored [0:HIST_SYMS-1];
            genvar k;

            for (k = 0; k < HIST_SYMS; k = k + 1) begin : g_stored
                assign stored[k] = history_all[(p*HIST_SYMS+k)*XW+:XW];
            end

            assign delay = offset_reg[p*OFS_W+:OFS_W];
            assign read_odd = stored[delay];
            assign read_even = stored[delay+1'b1];
            assign signed_odd = inverted_reg[p] ? negate(read_odd) : read_odd;
            assign signed_even = inverted_reg[p] ? negate(read_even) : read_even;

            // Pass the 100BASE-TX pair through in the pair A slot
            if (p == 0) begin : g_pass_a
                wire [XW-1:0] even_of [0:NP-1];
                wire [XW-1:0] odd_of [0:NP-1];

                for (k = 0; k < NP; k = k + 1) begin : g_of
                    assign even_of[k] = current_even[k*XW+:XW];
                    assign odd_of[k] = current_odd[k*XW+:XW];
                end

                assign pass_even = even_of[cfg_rx_pair];
                assign pass_odd = odd_of[cfg_rx_pair];
            end else begin : g_pass_other
                assign pass_even = {XW{1'b0}};
                assign pass_odd = {XW{1'b0}};
            end

            // Halve the three-level decisions to the -1 to +1 of 100BASE-TX
            always @(posedge clk) begin
                if (mode_100tx) begin
                    out_sym_reg[p*2*SW+:2*SW] <= {pass_odd[SW-1], pass_odd[SW-1:1], pass_even[SW-1], pass_even[SW-1:1]};
                    out_soft_reg[p*2*FW+:2*FW] <= {pass_odd[XW-1:SW], pass_even[XW-1:SW]};
                end else begin
                    out_sym_reg[p*2*SW+:2*SW] <= {signed_odd[SW-1:0], signed_even[SW-1:0]};
                    out_soft_reg[p*2*FW+:2*FW] <= {signed_odd[XW-1:SW], signed_even[XW-1:SW]};
                end
            end
        end
    endgenerate

    // Slice at five levels from the entry to a gigabit loopback link until the next start
    reg loop_five_reg;

    always @(posedge clk) begin
        if (!rst_n || start) begin
            loop_five_reg <= 1'b0;
        end else if (cfg_loopback && rx_enable && !mode_100tx) begin
            loop_five_reg <= 1'b1;
        end
    end

    assign rx_five_level = frame_five_level | {(2 * NP) {loop_five_reg}};

    assign m_pcs_rx_symbol = out_sym_reg;
    assign m_pcs_rx_soft = out_soft_reg;
    // Drop the results in the clock of start, so a sequencer that starts and waits in one
    // step never sees the results of the previous search
    assign done = (state_reg == ST_DONE) && !start;
    assign fail_skew = fail_skew_reg && !start;
    assign fail_timeout = fail_timeout_reg && !start;
    assign m_pcs_rx_valid = rst_n && rx_enable && (done || mode_100tx || cfg_loopback);
    assign offset = offset_reg;
    assign pattern_ok = pattern_ok_all;
    assign inverted = inverted_reg;
    assign marker_seen = marker_seen_reg;
    assign far_flags_valid = far_flags_valid_reg;
    assign far_ready = far_ready_reg;
    assign far_short = far_short_reg;
    assign far_eot = far_eot_reg;

endmodule
