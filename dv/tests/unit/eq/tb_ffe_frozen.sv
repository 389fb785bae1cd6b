// FFE frozen convolution test

`timescale 1ns / 1ps
`include "alp_defines.vh"

module tb_ffe_frozen;

    localparam int TAPS = `ALP_FFE_TAPS;
    localparam int X_W = `ALP_FFE_X_W;
    localparam int C_W = `ALP_FFE_C_W;
    localparam int Y_W = `ALP_FFE_Y_W;
    localparam int WORD_W = `ALP_COEF_W;
    localparam int LATENCY = `ALP_FFE_LAT;
    localparam int SHIFT = 11 - `ALP_FFE_Y_FRAC;
    localparam longint Y_MAX = (longint'(1) << (Y_W - 1)) - 1;
    localparam int CLOCKS_PER_SET = 3000;
    localparam int WATCHDOG = 100000;

    logic clk = 1'b0;
    logic rst_n = 1'b0;
    logic [2*X_W-1:0] x = '0;
    logic [2*`ALP_EQERR_W-1:0] eq_err = '0;
    logic [`ALP_MU_W-1:0] mu = '0;
    logic adapt = 1'b0;
    logic clear = 1'b0;
    logic [3:0] cfg_cursor = '0;
    logic [C_W-1:0] cfg_init = '0;
    logic [`ALP_GROUP_W-1:0] grp_phase = '0;
    logic op_sel = 1'b0;
    logic op_snapshot = 1'b0;
    logic op_preload = 1'b0;
    logic [`ALP_XFER_W-1:0] pre_data = '0;
    wire cap_valid;
    wire [`ALP_GROUP_W-1:0] cap_group;
    wire [`ALP_XFER_W-1:0] cap_data;
    wire [2*Y_W-1:0] y;
    wire sat_event;

    int coef[TAPS];
    int samples[$];
    int expected_y[$];
    int expected_sat[$];
    int cycles = 0;
    int checks = 0;
    int errors = 0;
    int saturated = 0;
    int unsaturated = 0;

    alp_ffe dut (
        .clk        (clk),
        .rst_n      (rst_n),
        .x          (x),
        .eq_err     (eq_err),
        .mu         (mu),
        .adapt      (adapt),
        .clear      (clear),
        .hold_cursor(1'b0),
        .cfg_cursor (cfg_cursor),
        .cfg_init   (cfg_init),
        .grp_phase  (grp_phase),
        .op_sel     (op_sel),
        .op_snapshot(op_snapshot),
        .op_preload (op_preload),
        .pre_data   (pre_data),
        .cap_valid  (cap_valid),
        .cap_group  (cap_group),
        .cap_data   (cap_data),
        .y          (y),
        .sat_event  (sat_event)
    );

    always #8 clk = ~clk;

    // Stop a hung run
    always @(posedge clk) begin
        cycles <= cycles + 1;
        if (cycles > WATCHDOG) begin
            $display("tb_ffe_frozen: watchdog expired");
            $display("tb_ffe_frozen: FAIL");
            $fatal(1);
        end
    end

    // Count the update slots
    always @(posedge clk) begin
        grp_phase <= rst_n ? grp_phase + 1'b1 : '0;
    end

    function automatic int saturate(input longint value, input int width);
        longint top = (longint'(1) << (width - 1)) - 1;
        if (value > top) return int'(top);
        if (value < -top - 1) return int'(-top - 1);
        return int'(value);
    endfunction

    function automatic int random_range(input int low, input int high);
        return low + int'($urandom_range(high - low));
    endfunction

    // Direct-form output of symbol n of the sample queue
    function automatic int direct_form(input int n, output bit clipped);
        longint acc = 0;
        longint shifted;
        for (int k = 0; k < TAPS; k++) begin
            acc += longint'(coef[k]) * longint'(samples[n-k]);
        end
        shifted = acc >>> SHIFT;
        clipped = (shifted > Y_MAX) || (shifted < -Y_MAX - 1);
        return saturate(shifted, Y_W);
    endfunction

    // Preload one word per tap through the lanes
    task automatic preload(input int words[TAPS]);
        while (grp_phase != 2'd3) @(posedge clk);
        for (int slot = 0; slot < `ALP_GROUPS; slot++) begin
            op_sel <= 1'b1;
            op_preload <= 1'b1;
            pre_data <= '0;
            for (int l = 0; l < `ALP_FFE_LANES; l++) begin
                pre_data[l*WORD_W+:WORD_W] <= WORD_W'(words[4*l+slot]);
            end
            @(posedge clk);
        end
        op_sel <= 1'b0;
        op_preload <= 1'b0;
        pre_data <= '0;
        for (int k = 0; k < TAPS; k++) coef[k] = saturate(words[k], C_W);
        repeat (4) @(posedge clk);
    endtask

    // Drive samples of one kind and compare every output
    task automatic run_samples(input int kind, input string name);
        int local_checks = 0;
        int local_errors = 0;
        samples.delete();
        expected_y.delete();
        for (int t = 0; t < CLOCKS_PER_SET; t++) begin
            int pair[2];
            for (int s = 0; s < 2; s++) begin
                case (kind)
                    0: pair[s] = random_range(-512, 511);
                    1: pair[s] = -512;
                    2: pair[s] = ($urandom_range(1) != 0) ? 511 : -512;
                    3: pair[s] = ((t + s) % 2 != 0) ? 511 : -512;
                    default: pair[s] = random_range(-48, 47);
                endcase
                samples.push_back(pair[s]);
            end
            x <= {X_W'(pair[1]), X_W'(pair[0])};
            @(posedge clk);
            if (t >= LATENCY + TAPS) begin
                int n = 2 * (t - LATENCY);
                bit clip_even;
                bit clip_odd;
                int want_even = direct_form(n, clip_even);
                int want_odd = direct_form(n + 1, clip_odd);
                int got_even = int'($signed(y[Y_W-1:0]));
                int got_odd = int'($signed(y[2*Y_W-1:Y_W]));
                local_checks++;
                if (clip_even || clip_odd) saturated++;
                else unsaturated++;
                if ((got_even != want_even) || (got_odd != want_odd) || (sat_event != (clip_even | clip_odd))) begin
                    local_errors++;
                    if (local_errors <= 5) begin
                        $display("tb_ffe_frozen: %s clock %0d: y %0d %0d sat %0b, expected %0d %0d sat %0b", name, t,
                                 got_even, got_odd, sat_event, want_even, want_odd, clip_even | clip_odd);
                    end
                end
            end
        end
        checks += local_checks;
        errors += local_errors;
        $display("tb_ffe_frozen: %s: %0d clocks compared, %0d mismatches", name, local_checks, local_errors);
    endtask

    task automatic run_all_samples(input string set_name);
        run_samples(0, {set_name, ", random samples"});
        run_samples(1, {set_name, ", all -512"});
        run_samples(2, {set_name, ", random full scale"});
        run_samples(3, {set_name, ", alternating full scale"});
        run_samples(4, {set_name, ", small random samples"});
    endtask

    initial begin
        int words[TAPS];

        $display("tb_ffe_frozen: reset");
        repeat (8) @(posedge clk);
        rst_n <= 1'b1;
        repeat (4) @(posedge clk);

        $display("tb_ffe_frozen: random coefficients");
        for (int k = 0; k < TAPS; k++) words[k] = random_range(-8192, 8191);
        preload(words);
        run_all_samples("random coefficients");

        $display("tb_ffe_frozen: all coefficients -8192");
        for (int k = 0; k < TAPS; k++) words[k] = -8192;
        preload(words);
        run_all_samples("coefficients -8192");

        $display("tb_ffe_frozen: all coefficients 8191");
        for (int k = 0; k < TAPS; k++) words[k] = 8191;
        preload(words);
        run_all_samples("coefficients 8191");

        $display("tb_ffe_frozen: alternating extreme coefficients");
        for (int k = 0; k < TAPS; k++) words[k] = (k % 2 != 0) ? 8191 : -8192;
        preload(words);
        run_all_samples("alternating coefficients");

        $display("tb_ffe_frozen: small coefficients, out-of-range preload words");
        for (int k = 0; k < TAPS; k++) begin
            words[k] = (k % 3 == 0) ? random_range(-32768, 32767) : random_range(-600, 600);
        end
        words[3] = 2048;
        preload(words);
        run_all_samples("small coefficients");

        $display("tb_ffe_frozen: %0d clocks compared, %0d with saturation, %0d without, %0d mismatches", checks,
                 saturated, unsaturated, errors);
        if ((errors == 0) && (checks > 0) && (saturated > 0) && (unsaturated > 0)) begin
            $display("tb_ffe_frozen: PASS");
            $finish;
        end else begin
            $display("tb_ffe_frozen: FAIL");
            $fatal(1);
        end
    end

endmodule
