// Link diagnostics

`include "alp_defines.vh"
`include "alp_canc_taper.vh"

module alp_diag (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire [`ALP_PAIRS*2*`ALP_SOFT_W-1:0]           dec_soft,
    input  wire [`ALP_PAIRS*2*`ALP_EQERR_W-1:0]          eq_err,
    input  wire [`ALP_PAIRS*2-1:0]                       clip_inc,
    input  wire [15:0]                                   cfg_ed_hi,
    input  wire [15:0]                                   cfg_ed_lo,
    input  wire [`ALP_SNR_W-1:0]                         cfg_snr_req,
    input  wire [`ALP_SHADOW_ADDR_W-1:0]                 cfg_diag_start_tap,
    input  wire [15:0]                                   cfg_diag_thresh,
    input  wire [15:0]                                   cfg_clip_thresh,
    output wire [`ALP_PAIRS*`ALP_MSE_W-1:0]              mse,
    output wire                                          mse_valid,
    output wire                                          clip_over,
    output wire [`ALP_PAIRS*`ALP_SNR_W-1:0]              snr,
    output wire [`ALP_PAIRS*`ALP_SNR_W-1:0]              snr_margin,
    output wire [`ALP_PAIRS-1:0]                         energy_det,
    input  wire                                          scan_start,
    input  wire                                          scan_pass,
    output wire [`ALP_SHADOW_ADDR_W-1:0]                 scan_addr,
    input  wire [`ALP_COEF_W-1:0]                        scan_data,
    output wire                                          scan_busy,
    output wire                                          scan_done,
    output wire                                          fault_found,
    output wire [7:0]                                    fault_tap,
    output wire                                          fault_short,
    output wire [15:0]                                   fault_amp
);

    localparam integer NP = `ALP_PAIRS;
    localparam integer ERR_W = `ALP_EQERR_W;
    localparam integer SOFT_W = `ALP_SOFT_W;
    localparam integer MSE_W = `ALP_MSE_W;
    localparam integer SNR_W = `ALP_SNR_W;
    localparam integer ADDR_W = `ALP_SHADOW_ADDR_W;
    localparam integer COEF_W = `ALP_COEF_W;

    // MSE window of 2^15 clocks, energy window of 2^8 clocks
    localparam integer WINDOW_W = 15;
    localparam integer ED_WINDOW_W = 8;
    localparam integer MAG_W = ERR_W - 1;
    localparam integer SQ_W = 2 * MAG_W;
    localparam integer SOFT_MAG_W = SOFT_W - 1;
    localparam integer ED_ACC_W = SOFT_MAG_W + ED_WINDOW_W + 1;
    localparam integer ED_SHIFT = ED_WINDOW_W - 1;
    localparam integer ED_LEVEL_W = ED_ACC_W - ED_SHIFT;
    localparam integer CLIP_W = WINDOW_W + 2;

    // MSE in 1/8 slicer unit squared, the window sum over 2^13
    localparam integer MSE_SHIFT = 13;
    localparam integer MSE_ACC_W = MSE_SHIFT + MSE_W;
    localparam [MSE_ACC_W-1:0] MSE_HALF = {{MSE_W{1'b0}}, 1'b1, {(MSE_SHIFT - 1) {1'b0}}};

    // SNR of 2^18 over the MSE in sixteenths of a quarter dB
    localparam [11:0] SNR_FULL = 12'd3468;
    localparam integer SNR_SUM_W = 12;
    localparam integer LAST_TAP = `ALP_SHADOW_WORDS - 1;
    localparam [2:0] SNR_LAST = 3'd3;
    localparam [2:0] SNR_DONE = 3'd4;

    // Window counter and the window flags of the accumulator stage
    reg [WINDOW_W-1:0] window_count_reg;
    reg                acc_first_reg;
    reg                acc_last_reg;
    reg                ed_first_reg;
    reg                ed_last_reg;
    reg                mse_update_reg;
    reg                ed_update_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            window_count_reg <= {WINDOW_W{1'b0}};
            acc_first_reg    <= 1'b0;
            acc_last_reg     <= 1'b0;
            ed_first_reg     <= 1'b0;
            ed_last_reg      <= 1'b0;
            mse_update_reg   <= 1'b0;
            ed_update_reg    <= 1'b0;
        end else begin
            window_count_reg <= window_count_reg + 1'b1;
            acc_first_reg    <= (window_count_reg == {WINDOW_W{1'b0}});
            acc_last_reg     <= (window_count_reg == {WINDOW_W{1'b1}});
            ed_first_reg     <= (window_count_reg[ED_WINDOW_W-1:0] == {ED_WINDOW_W{1'b0}});
            ed_last_reg      <= (window_count_reg[ED_WINDOW_W-1:0] == {ED_WINDOW_W{1'b1}});
            mse_update_reg   <= acc_last_reg;
            ed_update_reg    <= ed_last_reg;
        end
    end

    // Count -2048, which the DFE never produces, as 2047
    function [MAG_W-1:0] magnitude;
        input [ERR_W-1:0] value;
        reg   [ERR_W-1:0] negated;
        begin
            negated   = ~value + 1'b1;
            magnitude = !value[ERR_W-1] ? value[MAG_W-1:0] :
                        negated[ERR_W-1] ? {MAG_W{1'b1}} : negated[MAG_W-1:0];
        end
    endfunction

    // Square by the symmetric partial products, m^2 = sum of m_i 4^i (4 (m >> (i + 1)) + 1)
    function [SQ_W-1:0] square;
        input [MAG_W-1:0] value;
        integer           i;
        reg   [SQ_W-1:0]  row;
        begin
            square = {SQ_W{1'b0}};
            for (i = 0; i < MAG_W; i = i + 1) begin
                row    = {{(SQ_W - MAG_W - 2) {1'b0}}, value >> (i + 1), 2'b01} << (2 * i);
                square = square + (value[i] ? row : {SQ_W{1'b0}});
            end
        end
    endfunction

    // Per-pair MSE, clip count and energy detect
    wire [NP*MSE_W-1:0] mse_value;
    wire [NP-1:0]       clip_high;
    wire [MSE_W-1:0]    mse_pair         [0:NP-1];
    reg                 mse_seen_reg;
    reg                 mse_valid_reg;

    genvar p;
    generate
        for (p = 0; p < NP; p = p + 1) begin : g_pair
            wire [ERR_W-1:0]     err_even;
            wire [ERR_W-1:0]     err_odd;
            wire [SOFT_W-1:0]    soft_even;
            wire [SOFT_W-1:0]    soft_odd;
            wire [MAG_W-1:0]     mag_even;
            wire [MAG_W-1:0]     mag_odd;
            wire [SOFT_MAG_W-1:0] level_even;
            wire [SOFT_MAG_W-1:0] level_odd;
            wire [SQ_W:0]        err_sq;
            reg  [SQ_W:0]        err_sq_reg;
            reg  [SOFT_MAG_W:0]  level_reg;
            reg  [MSE_ACC_W-1:0] mse_acc_reg;
            reg                  mse_over_reg;
            reg  [MSE_W-1:0]     mse_reg;
            reg  [ED_ACC_W-1:0]  ed_acc_reg;
            reg                  energy_reg;
            wire [MSE_ACC_W:0]   mse_sum;
            wire [MSE_ACC_W-1:0] mse_base;
            wire                 mse_over;
            wire [ED_ACC_W-1:0]  ed_base;
            wire [ED_ACC_W-1:0]  ed_sum;
            wire [ED_LEVEL_W-1:0] ed_level;
            reg  [1:0]           clip_reg;
            reg  [CLIP_W-1:0]    clip_acc_reg;
            wire [CLIP_W-1:0]    clip_base;

            assign err_even = eq_err[(2*p)*ERR_W +: ERR_W];
            assign err_odd  = eq_err[(2*p+1)*ERR_W +: ERR_W];
            assign soft_even = dec_soft[(2*p)*SOFT_W +: SOFT_W];
            assign soft_odd  = dec_soft[(2*p+1)*SOFT_W +: SOFT_W];

            // Square both symbols
            assign mag_even = magnitude(err_even);
            assign mag_odd  = magnitude(err_odd);
            assign err_sq   = {1'b0, square(mag_even)} + {1'b0, square(mag_odd)};

            // Take one's complement magnitudes, which need no adder and keep -128 in 7 bits
            assign level_even = soft_even[SOFT_MAG_W-1:0] ^ {SOFT_MAG_W{soft_even[SOFT_W-1]}};
            assign level_odd  = soft_odd[SOFT_MAG_W-1:0] ^ {SOFT_MAG_W{soft_odd[SOFT_W-1]}};

            always @(posedge clk) begin
                err_sq_reg <= err_sq;
                level_reg  <= {1'b0, level_even} + {1'b0, level_odd};
            end

            // Accumulate the squared error with a sticky overflow, from half an MSE step to round
            assign mse_base = acc_first_reg ? MSE_HALF : mse_acc_reg;
            assign mse_sum  = {1'b0, mse_base} + {{(MSE_ACC_W - SQ_W) {1'b0}}, err_sq_reg};
            assign mse_over = (mse_over_reg && !acc_first_reg) || mse_sum[MSE_ACC_W];

            always @(posedge clk) begin
                mse_acc_reg  <= mse_sum[MSE_ACC_W-1:0];
                mse_over_reg <= mse_over;
            end

            // Scale the window sum to the MSE
            always @(posedge clk) begin
                if (mse_update_reg) begin
                    mse_reg <= mse_over_reg ? {MSE_W{1'b1}} : mse_acc_reg[MSE_ACC_W-1:MSE_SHIFT];
                end
            end

            // Count the clipped samples of the window
            assign clip_base = acc_first_reg ? {CLIP_W{1'b0}} : clip_acc_reg;

            always @(posedge clk) begin
                clip_reg     <= clip_inc[2*p+:2];
                clip_acc_reg <= clip_base + {{(CLIP_W - 2) {1'b0}}, clip_reg};
            end

            assign clip_high[p] = (clip_acc_reg > {{(CLIP_W - 16) {1'b0}}, cfg_clip_thresh});

            // Accumulate the magnitude, read out in slicer units
            assign ed_base  = ed_first_reg ? {ED_ACC_W{1'b0}} : ed_acc_reg;
            assign ed_sum   = ed_base + {{(ED_ACC_W - SOFT_MAG_W - 1) {1'b0}}, level_reg};
            assign ed_level = ed_acc_reg[ED_ACC_W-1:ED_SHIFT];

            always @(posedge clk) begin
                ed_acc_reg <= ed_sum;
            end

            // Compare with the hysteresis thresholds
            always @(posedge clk) begin
                if (!rst_n) begin
                    energy_reg <= 1'b0;
                end else if (ed_update_reg) begin
                    if ({{(16 - ED_LEVEL_W) {1'b0}}, ed_level} >= cfg_ed_hi) begin
                        energy_reg <= 1'b1;
                    end else if ({{(16 - ED_LEVEL_W) {1'b0}}, ed_level} < cfg_ed_lo) begin
                        energy_reg <= 1'b0;
                    end
                end
            end

            assign mse_value[p*MSE_W +: MSE_W] = mse_reg;
            assign mse_pair[p]                  = mse_reg;
            assign energy_det[p]                = energy_reg;
        end
    endgenerate

    // Flag the first complete window and a window with too many clips
    reg clip_over_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            mse_seen_reg  <= 1'b0;
            mse_valid_reg <= 1'b0;
            clip_over_reg <= 1'b0;
        end else begin
            mse_valid_reg <= mse_update_reg;
            clip_over_reg <= mse_update_reg && |clip_high;
            if (mse_update_reg) begin
                mse_seen_reg <= 1'b1;
            end
        end
    end

    assign mse       = mse_seen_reg ? mse_value : {(NP * MSE_W) {1'b0}};
    assign mse_valid = mse_valid_reg;
    assign clip_over = clip_over_reg;

    // Fault scan over the taps before the extension, then over the extended line
    localparam integer EXT = `ALP_DIAG_EXT_SYMS;
    localparam integer FIRST_LAST = EXT - 1;
    localparam integer TAP_W = 8;
    localparam integer SEGMENTS = `ALP_EC_TAPS / `ALP_CANC_SEG_TAPS;
    localparam integer SEG_W = ADDR_W - 3;
    localparam integer SHIFT_W = 5;
    localparam [SEGMENTS*8-1:0] SEG_WIDTHS = `ALP_EC_SEG_WIDTHS;

    // Shift that takes a snapshot word of a segment to its used value
    function [SHIFT_W-1:0] used_shift;
        input [SEG_W-1:0] segment;
        integer           s;
        begin
            used_shift = {SHIFT_W{1'b0}};
            for (s = 0; s < SEGMENTS; s = s + 1) begin
                if (segment == s[SEG_W-1:0]) begin
                    used_shift = COEF_W[SHIFT_W-1:0] - SEG_WIDTHS[s*8+:SHIFT_W];
                end
            end
        end
    endfunction

    reg                  scan_issue_reg;
    reg                  scan_tail_reg;
    reg                  scan_done_reg;
    reg                  scan_pass_reg;
    reg [ADDR_W-1:0]     scan_addr_reg;
    reg [ADDR_W-1:0]     scan_last_reg;
    reg                  stage_valid_reg;
    reg [COEF_W-1:0]     stage_data_reg;
    reg [ADDR_W-1:0]     stage_tap_reg;
    reg [15:0]           best_amp_reg;
    reg [ADDR_W-1:0]     best_tap_reg;
    reg                  best_pass_reg;
    reg                  best_short_reg;
    reg                  found_reg;
    reg [15:0]           result_amp_reg;
    reg [TAP_W-1:0]      result_tap_reg;
    reg                  result_short_reg;
    wire                 scan_begin;
    wire [ADDR_W-1:0]    scan_first;
    wire [ADDR_W-1:0]    scan_last;
    wire                 scan_empty;
    wire                 scan_final;
    wire [COEF_W-1:0]    stage_used;
    wire [COEF_W-1:0]    stage_amp;
    wire                 stage_better;
    wire [15:0]          best_amp_next;
    wire [ADDR_W-1:0]    best_tap_next;
    wire                 best_pass_next;
    wire [TAP_W-1:0]     best_position;
    wire                 best_short_next;

    // First and last tap of the pass, from the start position on the line
    assign scan_first = !scan_pass ? cfg_diag_start_tap :
                        (cfg_diag_start_tap > FIRST_LAST[ADDR_W-1:0]) ? cfg_diag_start_tap - EXT[ADDR_W-1:0] : {ADDR_W{1'b0}};
    assign scan_last  = !scan_pass ? FIRST_LAST[ADDR_W-1:0] : LAST_TAP[ADDR_W-1:0];
    assign scan_begin = scan_start && !scan_issue_reg && !scan_tail_reg;
    assign scan_empty = (scan_first > scan_last);
    assign scan_final = (scan_addr_reg == scan_last_reg);

    // Scale each segment's used bits to 1/16 slicer unit before the compare
    assign stage_used     = $unsigned($signed(stage_data_reg) >>> used_shift(stage_tap_reg[ADDR_W-1:3]));
    assign stage_amp      = stage_used[COEF_W-1] ? (~stage_used + 1'b1) : stage_used;
    assign stage_better   = stage_valid_reg && (stage_amp > best_amp_reg);

    assign best_amp_next   = stage_better ? stage_amp : best_amp_reg;
    assign best_tap_next   = stage_better ? stage_tap_reg : best_tap_reg;
    assign best_pass_next  = stage_better ? scan_pass_reg : best_pass_reg;
    assign best_short_next = stage_better ? stage_used[COEF_W-1] : best_short_reg;
    assign best_position   = {1'b0, best_tap_next} + (best_pass_next ? EXT[TAP_W-1:0] : {TAP_W{1'b0}});

    always @(posedge clk) begin
        if (!rst_n) begin
            scan_issue_reg  <= 1'b0;
            scan_tail_reg   <= 1'b0;
            scan_done_reg   <= 1'b0;
            scan_pass_reg   <= 1'b0;
            scan_addr_reg   <= {ADDR_W{1'b0}};
            scan_last_reg   <= {ADDR_W{1'b0}};
            stage_valid_reg <= 1'b0;
            best_amp_reg    <= 16'd0;
            best_tap_reg    <= {ADDR_W{1'b0}};
            best_pass_reg   <= 1'b0;
            best_short_reg  <= 1'b0;
        end else begin
            scan_done_reg   <= scan_tail_reg;
            stage_valid_reg <= scan_issue_reg;

            // Start a pass, the first one from no peak
            if (scan_begin) begin
                scan_issue_reg <= !scan_empty;
                scan_tail_reg  <= scan_empty;
                scan_pass_reg  <= scan_pass;
                scan_addr_reg  <= scan_first;
                scan_last_reg  <= scan_last;
                if (!scan_pass) begin
                    best_amp_reg   <= 16'd0;
                    best_tap_reg   <= cfg_diag_start_tap;
                    best_pass_reg  <= 1'b0;
                    best_short_reg <= 1'b0;
                end
            end else begin
                scan_tail_reg <= scan_issue_reg && scan_final;
                if (scan_issue_reg) begin
                    if (scan_final) begin
                        scan_issue_reg <= 1'b0;
                    end else begin
                        scan_addr_reg <= scan_addr_reg + 1'b1;
                    end
                end

                // Keep the largest magnitude, the lower position on a tie
                best_amp_reg   <= best_amp_next;
                best_tap_reg   <= best_tap_next;
                best_pass_reg  <= best_pass_next;
                best_short_reg <= best_short_next;
            end
        end
    end

    // Report the peak of both passes at the end of the second
    always @(posedge clk) begin
        if (!rst_n) begin
            found_reg        <= 1'b0;
            result_amp_reg   <= 16'd0;
            result_tap_reg   <= {TAP_W{1'b0}};
            result_short_reg <= 1'b0;
        end else if (scan_tail_reg && scan_pass_reg) begin
            found_reg        <= (best_amp_next > cfg_diag_thresh);
            result_amp_reg   <= best_amp_next;
            result_tap_reg   <= best_position;
            result_short_reg <= best_short_next;
        end
    end

    // Register the entry read this clock
    always @(posedge clk) begin
        stage_data_reg <= scan_data;
        stage_tap_reg  <= scan_addr_reg;
    end

    assign scan_addr   = scan_addr_reg;
    assign scan_busy   = scan_issue_reg || scan_tail_reg;
    assign scan_done   = scan_done_reg;
    assign fault_found = found_reg;
    assign fault_tap   = result_tap_reg;
    assign fault_short = result_short_reg;
    assign fault_amp   = result_amp_reg;

    // SNR, one pair per clock after the window end
    reg  [2:0]           snr_pair_reg;
    reg                  snr_seen_reg;
    reg  [SNR_W-1:0]     snr_reg          [0:NP-1];
    wire [MSE_W-1:0]     snr_mse;
    reg  [3:0]           snr_exponent;
    reg  [5:0]           snr_mantissa;
    wire [11:0]          snr_exp_term;
    wire [7:0]           snr_mant_term;
    wire [SNR_SUM_W-1:0] snr_sum;
    wire [SNR_W-1:0]     snr_value;
    reg  [4:0]           bit_index;
    reg  [3:0]           mant_index;

    assign snr_mse = mse_pair[snr_pair_reg[1:0]];

    // Find the leading one
    always @(*) begin
        snr_exponent = 4'd0;
        for (bit_index = 5'd1; bit_index < 5'd16; bit_index = bit_index + 5'd1) begin
            if (snr_mse[bit_index[3:0]]) begin
                snr_exponent = bit_index[3:0];
            end
        end
    end

    // Take the six bits below the leading one
    always @(*) begin
        snr_mantissa = 6'd0;
        for (mant_index = 4'd0; mant_index < 4'd6; mant_index = mant_index + 4'd1) begin
            if (snr_exponent > mant_index) begin
                snr_mantissa[3'd5-mant_index[2:0]] = snr_mse[snr_exponent-4'd1-mant_index];
            end
        end
    end

    alp_diag_log u_log (
        .exponent (snr_exponent),
        .mantissa (snr_mantissa),
        .exp_term (snr_exp_term),
        .mant_term(snr_mant_term)
    );

    // The sum lies between 396 and 3476, so it needs no clamp
    assign snr_sum = SNR_FULL + 12'd8 - snr_exp_term - {4'd0, snr_mant_term};

    // Give 255 for an MSE of zero
    assign snr_value = (snr_mse == {MSE_W{1'b0}}) ? {SNR_W{1'b1}} : snr_sum[SNR_SUM_W-1:4];

    always @(posedge clk) begin
        if (!rst_n) begin
            snr_pair_reg <= 3'd0;
            snr_seen_reg <= 1'b0;
        end else if (mse_valid_reg) begin
            snr_pair_reg <= 3'd1;
        end else if (snr_pair_reg != 3'd0) begin
            snr_pair_reg <= (snr_pair_reg == SNR_DONE) ? 3'd0 : snr_pair_reg + 3'd1;
            if (snr_pair_reg == SNR_LAST) begin
                snr_seen_reg <= 1'b1;
            end
        end
    end

    // Store one pair per clock
    always @(posedge clk) begin
        if (mse_valid_reg || (snr_pair_reg != 3'd0 && snr_pair_reg != SNR_DONE)) begin
            snr_reg[snr_pair_reg[1:0]] <= snr_value;
        end
    end

    // Margin over the required SNR
    generate
        for (p = 0; p < NP; p = p + 1) begin : g_margin
            wire signed [SNR_W+1:0] margin_full;
            wire [SNR_W-1:0]        snr_shown;

            assign snr_shown   = snr_seen_reg ? snr_reg[p] : {SNR_W{1'b0}};
            assign margin_full = $signed({2'b00, snr_shown}) - $signed({2'b00, cfg_snr_req});
            assign snr[p*SNR_W +: SNR_W] = snr_shown;
            assign snr_margin[p*SNR_W +: SNR_W] =
                !snr_seen_reg                       ? {SNR_W{1'b0}} :
                (margin_full > $signed(10'sd127))   ? 8'sd127 :
                (margin_full < -$signed(10'sd128))  ? -8'sd128 :
                margin_full[SNR_W-1:0];
        end
    endgenerate

endmodule
