// Held FFE cursor in a decision-directed start on a synthetic ISI channel

`timescale 1ns / 1ps
`include "alp_defines.vh"

module tb_eq_hold;

    localparam int X_W = `ALP_FFE_X_W;
    localparam int C_W = `ALP_FFE_C_W;
    localparam int FFE_Y_W = `ALP_FFE_Y_W;
    localparam int ERR_W = `ALP_EQERR_W;
    localparam int SYM_W = `ALP_SYM_W;
    localparam int CHANNEL_TAPS = 5;
    localparam real LEVEL_IN_X = 64.0;
    localparam int WINDOW = 4096;
    localparam int ACQUIRE_CLOCKS = 60000;
    localparam int TRACK_CLOCKS = 30000;
    localparam int MEASURE_CLOCKS = 8192;
    localparam int MAX_DELAY = 24;
    // The cursor that puts the training levels at the slicer levels
    localparam int CURSOR_PRESET = 4096;
    localparam int HOLD_CLOCKS = 40000;
    localparam int WATCHDOG = 200000;

    // Precursor, cursor and three postcursors
    localparam real CHANNEL[CHANNEL_TAPS] = '{0.05, 1.0, 0.25, 0.10, 0.04};

    logic clk = 1'b0;
    logic rst_n = 1'b0;
    logic [2*X_W-1:0] x = '0;
    logic [`ALP_MU_W-1:0] ffe_mu = 4'd5;
    logic [`ALP_MU_W-1:0] dfe_mu = 4'd5;
    logic adapt = 1'b0;
    logic clear = 1'b0;
    logic [`ALP_GROUP_W-1:0] grp_phase = '0;
    logic dfe_adapt = 1'b0;
    logic hold = 1'b0;
    int hold_changes = 0;
    longint zero_count = 0;
    logic [C_W-1:0] cursor_held;

    wire [2*FFE_Y_W-1:0] ffe_y;
    wire [2*ERR_W-1:0] eq_err;
    wire [2*`ALP_CERR_W-1:0] canc_err;
    wire [2*SYM_W-1:0] dec_sym;
    wire [2*`ALP_SOFT_W-1:0] dec_soft;
    wire ffe_cap_valid;
    wire [`ALP_GROUP_W-1:0] ffe_cap_group;
    wire [`ALP_XFER_W-1:0] ffe_cap_data;
    wire ffe_sat;
    wire dfe_cap_valid;
    wire [`ALP_GROUP_W-1:0] dfe_cap_group;
    wire [`ALP_XFER_W-1:0] dfe_cap_data;
    wire dfe_sat;

    int symbols[$];
    int decisions[$];
    int cycles = 0;
    longint error_energy = 0;
    int error_count = 0;
    bit measuring = 1'b0;

    alp_ffe u_ffe (
        .clk        (clk),
        .rst_n      (rst_n),
        .x          (x),
        .eq_err     (eq_err),
        .mu         (ffe_mu),
        .adapt      (adapt),
        .clear      (clear),
        .hold_cursor(hold),
        .cfg_cursor (4'd3),
        .cfg_init   (C_W'(CURSOR_PRESET)),
        .grp_phase  (grp_phase),
        .op_sel     (1'b0),
        .op_snapshot(1'b0),
        .op_preload (1'b0),
        .pre_data   ('0),
        .cap_valid  (ffe_cap_valid),
        .cap_group  (ffe_cap_group),
        .cap_data   (ffe_cap_data),
        .y          (ffe_y),
        .sat_event  (ffe_sat)
    );

    alp_dfe #(
        .BUILD_T(0)
    ) u_dfe (
        .clk           (clk),
        .rst_n         (rst_n),
        .y             (ffe_y),
        .ec_est        ('0),
        .next_est      ('0),
        .mu            (dfe_mu),
        .adapt         (dfe_adapt),
        .clear         (clear),
        .far_silent    (1'b0),
        .five_level    (2'b00),
        .err_shift     (4'd0),
        .cfg_mode_100tx(1'b0),
        .grp_phase     (grp_phase),
        .op_sel        (1'b0),
        .op_snapshot   (1'b0),
        .op_preload    (1'b0),
        .pre_data      ('0),
        .cap_valid     (dfe_cap_valid),
        .cap_group     (dfe_cap_group),
        .cap_data      (dfe_cap_data),
        .dec_sym       (dec_sym),
        .dec_soft      (dec_soft),
        .eq_err        (eq_err),
        .canc_err      (canc_err),
        .sat_event     (dfe_sat)
    );

    always #8 clk = ~clk;

    // Stop a hung run
    always @(posedge clk) begin
        cycles <= cycles + 1;
        if (cycles > WATCHDOG) begin
            $display("tb_eq_hold: watchdog expired");
            $display("tb_eq_hold: FAIL");
            $fatal(1);
        end
    end

    always @(posedge clk) begin
        grp_phase <= rst_n ? grp_phase + 1'b1 : '0;
    end

    // Roughly Gaussian noise of about one ADC LSB
    function automatic real noise();
        real sum = 0.0;
        for (int i = 0; i < 4; i++) sum += (real'($urandom_range(1000)) / 1000.0) - 0.5;
        return sum * 1.7;
    endfunction

    // Send two symbols through the channel each clock
    always @(posedge clk) begin
        int  sample[2];
        real value;
        for (int s = 0; s < 2; s++) begin
            value = 0.0;
            // Training alphabet 2 (b0 - b1): zero half the time
            symbols.push_back(2 * (int'($urandom_range(1)) - int'($urandom_range(1))));
            for (int i = 0; i < CHANNEL_TAPS; i++) begin
                if (symbols.size() > i) value += CHANNEL[i] * real'(symbols[symbols.size()-1-i]);
            end
            sample[s] = int'($floor(value * LEVEL_IN_X + noise() + 0.5));
            if (sample[s] > 511) sample[s] = 511;
            if (sample[s] < -512) sample[s] = -512;
        end
        x <= {X_W'(sample[1]), X_W'(sample[0])};
    end

    // Collect decisions and error energy in the middle of the clock
    always @(negedge clk) begin
        int e;
        if (rst_n) begin
            decisions.push_back(int'($signed(dec_sym[SYM_W-1:0])));
            decisions.push_back(int'($signed(dec_sym[2*SYM_W-1:SYM_W])));
            for (int s = 0; s < 2; s++) begin
                int d;
                e = int'($signed(eq_err[s*ERR_W+:ERR_W]));
                d = int'($signed(dec_sym[s*SYM_W+:SYM_W]));
                error_energy += longint'(e * e);
                error_count++;
                if (d == 0) zero_count++;
            end
            if (hold && u_ffe.coef[3*C_W+:C_W] != cursor_held) hold_changes++;
        end
    end

    task automatic run_window(input int clocks, input string phase);
        error_energy = 0;
        error_count  = 0;
        zero_count   = 0;
        repeat (clocks) @(posedge clk);
        $display("tb_eq_hold: %s, clock %0d: MSE %0.1f, zero share %0.3f", phase, cycles,
                 real'(error_energy) / real'(error_count), real'(zero_count) / real'(error_count));
    endtask

    // Find the decision delay with the fewest symbol errors over the last decisions
    task automatic count_symbol_errors(input int count, output int best_delay, output int best_errors);
        best_errors = count + 1;
        best_delay  = -1;
        for (int delay = 0; delay <= MAX_DELAY; delay++) begin
            int errors = 0;
            for (int i = 0; i < count; i++) begin
                int d = decisions.size() - 1 - i;
                int n = d - delay;
                if (decisions[d] != symbols[n]) errors++;
            end
            if (errors < best_errors) begin
                best_errors = errors;
                best_delay  = delay;
            end
        end
    endtask

    initial begin
        real mse;
        real zero_share;
        int  delay;
        int  symbol_errors;
        int  errors;
        logic [C_W-1:0] neighbour;

        errors = 0;
        $display("tb_eq_hold: reset");
        repeat (8) @(posedge clk);
        rst_n <= 1'b1;
        symbols.delete();
        decisions.delete();

        $display("tb_eq_hold: clear, FFE cursor %0d at tap 3, three-level slicer", CURSOR_PRESET);
        clear <= 1'b1;
        repeat (4) @(posedge clk);
        clear <= 1'b0;
        run_window(1024, "before adaptation");

        $display("tb_eq_hold: decision-directed start with the cursor held, step exponents 5 and 5");
        cursor_held = u_ffe.coef[3*C_W+:C_W];
        neighbour = u_ffe.coef[4*C_W+:C_W];
        hold <= 1'b1;
        adapt <= 1'b1;
        dfe_adapt <= 1'b1;
        for (int w = 0; w < HOLD_CLOCKS / WINDOW; w++) run_window(WINDOW, "held");

        $display("tb_eq_hold: cursor released, tracking with step exponents 9 and 8");
        hold <= 1'b0;
        ffe_mu <= 4'd9;
        dfe_mu <= 4'd8;
        for (int w = 0; w < ACQUIRE_CLOCKS / WINDOW / 2; w++) run_window(WINDOW, "tracking");
        run_window(MEASURE_CLOCKS, "final");
        mse = real'(error_energy) / real'(error_count);
        zero_share = real'(zero_count) / real'(error_count);
        count_symbol_errors(2 * MEASURE_CLOCKS, delay, symbol_errors);
        $display("tb_eq_hold: final MSE %0.1f, zero share %0.3f, %0d symbol errors in %0d at delay %0d", mse,
                 zero_share, symbol_errors, 2 * MEASURE_CLOCKS, delay);
        $display("tb_eq_hold: cursor tap %0d held, %0d clocks with a change; tap 4 from %0d to %0d",
                 $signed(cursor_held), hold_changes, $signed(neighbour), $signed(u_ffe.coef[4*C_W+:C_W]));
        if (symbol_errors != 0) errors++;
        if (zero_share < 0.45 || zero_share > 0.55) errors++;
        if (hold_changes != 0) errors++;
        if (u_ffe.coef[4*C_W+:C_W] == neighbour) errors++;
        if (u_ffe.coef[3*C_W+:C_W] == cursor_held) errors++;
        if (errors == 0) begin
            $display("tb_eq_hold: PASS");
            $finish;
        end else begin
            $display("tb_eq_hold: FAIL with %0d errors", errors);
            $fatal(1);
        end
    end

endmodule
