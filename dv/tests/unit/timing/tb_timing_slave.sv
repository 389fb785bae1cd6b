// Slave timing loop test

`timescale 1ns / 1ps
`include "alp_defines.vh"

module tb_timing_slave;

    localparam integer AFE_LAT = 2;
    localparam integer RX_LAT = 9;
    localparam integer HIST = AFE_LAT + RX_LAT + 1;
    localparam integer DWELL = 32;
    localparam integer LOCK_CLKS = 40000;
    localparam integer ALL_CLKS = 40000;
    localparam integer HOLD_CLKS = 5000;
    localparam integer WATCHDOG = 250000;
    localparam real PI = 3.14159265358979;
    localparam real BETA = 0.3;

    logic        clk = 1'b0;
    logic        rst_n = 1'b0;

    logic [79:0] ffe_x;
    logic [23:0] dec_sym;
    logic [95:0] eq_err;
    logic [ 3:0] kp;
    logic [ 3:0] ki;
    logic        search_start;
    logic        loop_run;
    logic        loop_hold;
    logic        mode_100tx;
    logic [ 3:0] energy_det = 4'b1111;
    wire  [ 3:0] det_mask;

    wire         search_done;
    wire  [27:0] phase_code;
    wire  [15:0] loop_freq;
    wire         sat_event;

    always #8 clk = ~clk;

    // Include pair A until the search ends, or the receive pair in 100BASE-TX mode
    assign det_mask = mode_100tx ? 4'b0010 : search_done ? 4'b1111 : 4'b0001;

    alp_timing dut (
        .clk            (clk),
        .rst_n          (rst_n),
        .cfg_role_master(1'b0),
        .cfg_mode_100tx (mode_100tx),
        .cfg_t_dwell    (16'(DWELL)),
        .ffe_x          (ffe_x),
        .dec_sym        (dec_sym),
        .eq_err         (eq_err),
        .kp             (kp),
        .ki             (ki),
        .search_start   (search_start),
        .loop_run       (loop_run),
        .loop_hold      (loop_hold),
        .det_mask       (det_mask),
        .energy_det     (energy_det),
        .held_load      (1'b0),
        .held_phase     (28'd0),
        .held_freq      (16'd0),
        .search_done    (search_done),
        .phase_code     (phase_code),
        .loop_freq      (loop_freq),
        .sat_event      (sat_event)
    );

    // Timing model: sampling offset of pair A from the far-end symbols, in symbols
    real ppm;
    real offset_a;
    real offset_hist[HIST];
    int  code_prev;
    int  code_hist  [   4] [HIST];
    int  skew       [   4];
    int  symbols    [   4] [   5];
    int  cycle;
    int  errors;
    int  wraps_up;
    int  wraps_down;
    int  big_steps;

    function automatic real pulse(real t);
        real denominator;
        real sinc;
        if (t > -1.0e-9 && t < 1.0e-9) return 1.0;
        sinc = $sin(PI * t) / (PI * t);
        denominator = 1.0 - (2.0 * BETA * t) ** 2;
        if (denominator > -1.0e-6 && denominator < 1.0e-6) return sinc * PI / 4.0;
        return sinc * $cos(PI * BETA * t) / denominator;
    endfunction

    function automatic real wrap_half(real value);
        while (value >= 0.5) value -= 1.0;
        while (value < -0.5) value += 1.0;
        return value;
    endfunction

    function automatic int gauss_noise(real sigma);
        real total;
        total = 0.0;
        for (int k = 0; k < 4; k++) total += real'($urandom_range(0, 1000)) / 1000.0 - 0.5;
        return int'(total * sigma * 1.732);
    endfunction

    // Advance the far-end symbols and form this clock's receiver outputs
    task automatic drive();
        int step;
        for (int k = HIST - 1; k > 0; k--) offset_hist[k] = offset_hist[k-1];
        for (int p = 0; p < 4; p++) begin
            for (int k = HIST - 1; k > 0; k--) code_hist[p][k] = code_hist[p][k-1];
            code_hist[p][0] = phase_code[7*p+:7];
        end

        // Each code step of pair A moves the clock by 1/128 symbol; the far end drifts by ppm
        step = (code_hist[0][0] - code_prev) & 127;
        if (step == 1) begin
            offset_a += 1.0 / 128.0;
            if (code_hist[0][0] == 0) wraps_up++;
        end else if (step == 127) begin
            offset_a -= 1.0 / 128.0;
            if (code_hist[0][0] == 127) wraps_down++;
        end else if (step != 0 && cycle > 5) begin
            big_steps++;
        end
        code_prev = code_hist[0][0];
        offset_a -= 2.0 * ppm * 1.0e-6;
        offset_hist[0] = offset_a;

        for (int p = 0; p < 4; p++) begin
            real tau;
            tau = offset_hist[HIST-1];
            if (p > 0) tau = wrap_half(tau + real'(code_hist[p][HIST-1] - skew[p]) / 128.0);

            // Pair A is not received in 100BASE-TX mode; give it a false phase the loop must ignore
            if (p == 0 && mode_100tx) tau = wrap_half(tau + 0.3);
            for (int s = 0; s < 2; s++) begin
                real y;
                int  soft_value;
                int  decision;
                int  level;
                for (int k = 4; k > 0; k--) symbols[p][k] = symbols[p][k-1];
                symbols[p][0] = int'($urandom_range(0, 4)) - 2;
                y = 0.0;
                for (int k = 0; k < 5; k++) y += real'(symbols[p][k]) * pulse(real'(k - 2) + tau);
                soft_value = int'(128.0 * y) + gauss_noise(3.0);
                decision   = (soft_value + 64 + 1024) / 128 - 8;
                if (decision > 2) decision = 2;
                if (decision < -2) decision = -2;
                level = soft_value - 128 * decision;
                if (level > 2047) level = 2047;
                if (level < -2048) level = -2048;
                dec_sym[6*p+3*s+:3] = 3'(decision);
                eq_err[24*p+12*s+:12] = 12'(level);
                ffe_x[20*p+10*s+:10] = 10'(int'((40.0 + 180.0 * $cos(PI * tau) ** 2) * (soft_value >= 0 ? 1.0 : -1.0)));
            end
        end
    endtask

    task automatic tick();
        drive();
        @(posedge clk);
        #1;
        cycle++;
    endtask

    task automatic report(string phase);
        $display("cycle %0d: %s, code A %0d, offset %.2f codes, loop_freq %0d, wraps up %0d down %0d", cycle, phase,
                 phase_code[6:0], offset_a * 128.0, $signed(loop_freq), wraps_up, wraps_down);
    endtask

    // Run and track the worst offset of pair A
    task automatic run_tracking(int clocks, string phase, real limit);
        real worst;
        worst = 0.0;
        for (int n = 0; n < clocks; n++) begin
            tick();
            if (n > clocks / 2) begin
                if (offset_a * 128.0 > worst) worst = offset_a * 128.0;
                if (-offset_a * 128.0 > worst) worst = -offset_a * 128.0;
            end
            if (n % 10000 == 0) report(phase);
        end
        $display("%s: worst offset in the second half %.2f codes, limit %.1f", phase, worst, limit);
        if (worst > limit) errors++;
    endtask

    initial begin
        real freq_expected;
        real freq_error;
        if (!$value$plusargs("ppm=%f", ppm)) ppm = 200.0;
        mode_100tx = $test$plusargs("mode_100tx");
        errors = 0;
        cycle = 0;
        wraps_up = 0;
        wraps_down = 0;
        big_steps = 0;
        offset_a = 0.08;
        code_prev = 0;
        skew = mode_100tx ? '{0, 0, 100, 60} : '{0, 20, 100, 60};
        for (int k = 0; k < HIST; k++) offset_hist[k] = offset_a;
        for (int p = 0; p < 4; p++) begin
            for (int k = 0; k < HIST; k++) code_hist[p][k] = 0;
            for (int k = 0; k < 5; k++) symbols[p][k] = 0;
        end
        kp = 4'd5;
        ki = 4'd1;
        search_start = 1'b0;
        loop_run = 1'b0;
        loop_hold = 1'b0;
        $display("tb_timing_slave: far end offset %.1f ppm, skews %0d %0d %0d, 100BASE-TX mode %0b", ppm, skew[1],
                 skew[2], skew[3], mode_100tx);

        repeat (4) tick();
        rst_n = 1'b1;
        repeat (4) tick();

        // Lock on pair A alone, or on pair B alone in 100BASE-TX mode
        loop_run = 1'b1;
        run_tracking(LOCK_CLKS, mode_100tx ? "pair B lock" : "pair A lock", 4.0);

        if (!mode_100tx) begin
            // Search the offsets of pairs B to D while pair A stays locked
            search_start = 1'b1;
            tick();
            search_start = 1'b0;
            while (!search_done) begin
                tick();
                if (cycle > WATCHDOG) $fatal(1, "FAIL: search did not finish");
            end
            report("search done");
            for (int p = 1; p < 4; p++) begin
                int found;
                found = phase_code[7*p+:7];
                $display("pair %0d: code %0d, skew %0d", p, found, skew[p]);
                if (((found - skew[p] + 2) & 127) > 4) errors++;
            end

            // Sum the detectors of all pairs with gains a quarter as large
            kp = 4'd7;
            ki = 4'd3;
            run_tracking(ALL_CLKS, "all pairs", 3.0);
        end

        // Hold the frequency: the code keeps moving with the far end
        freq_expected = 2.0 * ppm * 1.0e-6 * 128.0 * 65536.0;
        $display("loop_freq %0d, expected about %.0f", $signed(loop_freq), freq_expected);
        freq_error = real'($signed(loop_freq)) - freq_expected;
        if (freq_error * freq_error > (0.1 * freq_expected) ** 2 + 400.0) errors++;
        if ($test$plusargs("energy_loss")) begin
            int freq_before;

            // Lose the energy of one included pair: the loop must hold as with loop_hold
            freq_before = $signed(loop_freq);
            energy_det = mode_100tx ? 4'b1101 : 4'b1011;
            run_tracking(HOLD_CLKS, "energy lost", 6.0);
            $display("loop_freq %0d before and %0d after the energy loss", freq_before, $signed(loop_freq));
            if ($signed(loop_freq) != freq_before) errors++;

            // Lose the energy of a pair outside the detector: the loop must keep adapting
            energy_det = mode_100tx ? 4'b1110 : 4'b1111;
            run_tracking(HOLD_CLKS, "energy back", 6.0);
        end else begin
            loop_hold = 1'b1;
            run_tracking(HOLD_CLKS, "held", 6.0);
        end

        $display("wraps 127 to 0: %0d, 0 to 127: %0d, steps over one code: %0d", wraps_up, wraps_down, big_steps);
        if (big_steps != 0) errors++;
        if (ppm > 0.0 && wraps_up < 5) errors++;
        if (ppm < 0.0 && wraps_down < 5) errors++;
        if (sat_event) errors++;

        if (errors == 0) begin
            $display("PASS: tb_timing_slave");
            $finish;
        end else begin
            $fatal(1, "FAIL: tb_timing_slave with %0d errors", errors);
        end
    end

    initial begin
        #(WATCHDOG * 16);
        $fatal(1, "FAIL: tb_timing_slave watchdog");
    end

endmodule
