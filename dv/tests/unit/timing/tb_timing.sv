// Timing recovery unit test

`timescale 1ns / 1ps
`include "alp_defines.vh"

module tb_timing;

    localparam integer NP = 4;
    localparam integer HIST = 12;
    localparam integer GRID = 1024;
    localparam integer SPAN = 5;
    localparam integer WATCHDOG = 400000;
    localparam real PI = 3.14159265358979;
    localparam real BETA = 0.3;
    localparam real NOISE = 3.0;
    localparam real TILT_PER_SYMBOL = 3770.0;
    localparam integer TILT_PRESET = 1024;
    localparam integer START_CLOCKS = 57344;
    localparam integer LOCK_CLOCKS = 512;
    localparam integer TRAIN_CLOCKS = 256;
    localparam integer TRAINED_GAP = 480;
    localparam integer TRAINED_SWING = 160;

    logic        clk = 1'b0;
    logic        rst_n = 1'b0;
    logic        full_rst_n = 1'b0;

    logic        role_master;
    logic        mode_100tx;
    logic [ 1:0] rx_pair;
    logic [23:0] dec_sym;
    logic [95:0] eq_err;
    logic [59:0] ffe_tilt;
    logic [ 3:0] kp;
    logic [ 3:0] ki;
    logic [ 3:0] ko;
    logic [ 3:0] ka;
    logic        loop_run;
    logic        loop_hold;
    logic [ 3:0] common_mask;
    logic [ 3:0] offset_run;
    logic [ 3:0] pair_start;
    logic [ 3:0] pair_retry;
    logic [ 3:0] cursor_hold;
    logic [ 3:0] energy_det;
    logic        loop_clear;
    logic        held_load;
    logic [27:0] held_phase;
    logic [15:0] held_freq;

    wire  [27:0] phase_code;
    wire  [ 3:0] code_walking;
    wire  [15:0] loop_freq;
    wire         sat_event;

    always #8 clk = ~clk;

    alp_timing dut (
        .clk            (clk),
        .rst_n          (rst_n),
        .full_rst_n     (full_rst_n),
        .cfg_role_master(role_master),
        .cfg_mode_100tx (mode_100tx),
        .cfg_rx_pair    (rx_pair),
        .dec_sym        (dec_sym),
        .eq_err         (eq_err),
        .ffe_tilt       (ffe_tilt),
        .kp             (kp),
        .ki             (ki),
        .ko             (ko),
        .ka             (ka),
        .loop_run       (loop_run),
        .loop_hold      (loop_hold),
        .common_mask    (common_mask),
        .offset_run     (offset_run),
        .pair_start     (pair_start),
        .pair_retry     (pair_retry),
        .cursor_hold    (cursor_hold),
        .energy_det     (energy_det),
        .loop_clear     (loop_clear),
        .held_load      (held_load),
        .held_phase     (held_phase),
        .held_freq      (held_freq),
        .phase_code     (phase_code),
        .code_walking   (code_walking),
        .loop_freq      (loop_freq),
        .sat_event      (sat_event)
    );

    // Model the phase of each pair in symbols. The end's clock phase moves with code A in slave
    // role and drifts against the far end by ppm. Pair p samples at that phase, plus its own code
    // where the code is an offset, less its cable skew[p]/128, less the delay its FFE absorbs.
    real    ppm;
    real    clock_phase;
    real    phase_hist  [HIST];
    int     code_hist   [  NP] [HIST];
    int     code_prev   [  NP];
    int     skew        [  NP];
    real    ffe_delay   [  NP];
    real    ffe_drift;
    real    ffe_mu;
    real    tau_eff     [  NP];
    real    pulse_table [SPAN] [GRID];
    int     symbols     [  NP] [SPAN];
    int     cycle;
    int     errors;
    int     wraps_up;
    int     wraps_down;
    int     big_steps;
    bit     load_clock;
    logic [3:0] held_check;
    int     held_codes  [  NP];
    int     tilt_offset [  NP];
    int     tilt_swing;
    bit     quiet_err   [  NP];
    bit     silent      [  NP];
    longint average;
    string  scenario;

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

    function automatic int code_of(int p);
        return int'(phase_code[7*p+:7]);
    endfunction

    // Distance of a code from a target, modulo 128
    function automatic int code_distance(int code, int target);
        int difference;
        difference = (code - target) & 127;
        return difference >= 64 ? 128 - difference : difference;
    endfunction

    // Is code p an offset from the clock, rather than the clock itself?
    function automatic bit is_offset(int p);
        return role_master || p != 0;
    endfunction

    // Advance the far-end symbols and form this clock's receiver outputs
    task automatic drive();
        int step;
        for (int k = HIST - 1; k > 0; k--) phase_hist[k] = phase_hist[k-1];
        for (int p = 0; p < NP; p++) begin
            for (int k = HIST - 1; k > 0; k--) code_hist[p][k] = code_hist[p][k-1];
            code_hist[p][0] = code_of(p);
            step = (code_hist[p][0] - code_prev[p]) & 127;
            if (step != 0 && step != 1 && step != 127 && cycle > 5 && !load_clock) big_steps++;
            if (p == 0 && !role_master) begin
                if (step == 1) begin
                    clock_phase += 1.0 / 128.0;
                    if (code_hist[0][0] == 0) wraps_up++;
                end else if (step == 127) begin
                    clock_phase -= 1.0 / 128.0;
                    if (code_hist[0][0] == 127) wraps_down++;
                end
            end
            code_prev[p] = code_hist[p][0];
        end
        load_clock = held_load | !full_rst_n;
        clock_phase -= 2.0 * ppm * 1.0e-6;
        phase_hist[0] = clock_phase;

        for (int p = 0; p < NP; p++) begin
            real tau;
            int  index;
            int  swing;
            tau = phase_hist[HIST-1] - real'(skew[p]) / 128.0 - ffe_delay[p];
            if (is_offset(p)) tau += real'(code_hist[p][HIST-1]) / 128.0;
            tau = wrap_half(tau);
            tau_eff[p] = tau;

            // Let the FFE absorb part of the phase error and drift along its taps
            ffe_delay[p] += ffe_mu * tau + (p == 0 ? ffe_drift : 0.0);
            swing = int'(TILT_PER_SYMBOL * ffe_delay[p]);
            if (swing > tilt_swing) swing = tilt_swing;
            if (swing < -tilt_swing) swing = -tilt_swing;
            ffe_tilt[15*p+:15] = 15'(TILT_PRESET + tilt_offset[p] - swing);

            index = int'((tau + 0.5) * GRID);
            if (index >= GRID) index = GRID - 1;
            for (int s = 0; s < 2; s++) begin
                real y;
                int  soft_value;
                int  decision;
                int  level;
                for (int k = SPAN - 1; k > 0; k--) symbols[p][k] = symbols[p][k-1];
                symbols[p][0] = int'($urandom_range(0, 4)) - 2;
                y = 0.0;
                for (int k = 0; k < SPAN; k++) y += real'(symbols[p][k]) * pulse_table[k][index];
                soft_value = int'(128.0 * y) + gauss_noise(NOISE);
                decision   = (soft_value + 64 + 1024) / 128 - 8;
                if (decision > 2) decision = 2;
                if (decision < -2) decision = -2;
                level = soft_value - 128 * decision;
                if (level > 2047) level = 2047;
                if (level < -2048) level = -2048;
                if (silent[p]) decision = 0;
                if (silent[p] || quiet_err[p]) level = 0;
                dec_sym[6*p+3*s+:3] = 3'(decision);
                eq_err[24*p+12*s+:12] = 12'(level);
            end
        end
    endtask

    // Keep the running average of loop_freq that a hold starts from, as the timing page gives it
    task automatic update_average();
        logic [NP-1:0] summed;
        summed = common_mask & ~offset_run;
        if (!rst_n) begin
            average = 0;
        end else if (held_load) begin
            average = longint'($signed(held_freq)) <<< 12;
        end else if (loop_clear || (!role_master && pair_retry[0] && !pair_start[0])) begin
            average = 0;
        end else if (!role_master && loop_run && !loop_hold && (summed & ~energy_det) == '0) begin
            average += ((longint'($signed(loop_freq)) <<< 12) - average) >>> 12;
        end
    endtask

    // Form each clock's receiver outputs and average in one process, so that the simulator
    // builds their loops once and not again at every call of tick
    int drive_asked;
    int drive_done;
    initial forever begin
        wait (drive_asked != drive_done);
        drive();
        if (!mode_100tx) update_average();
        drive_done = drive_asked;
    end

    task automatic tick();
        drive_asked++;
        wait (drive_done == drive_asked);
        @(posedge clk);
        #1;
        cycle++;
        pair_start = 4'b0000;
        pair_retry = 4'b0000;
        held_load  = 1'b0;
        for (int p = 0; p < NP; p++) begin
            if (held_check[p] && code_of(p) != held_codes[p]) begin
                $display("ERROR: cycle %0d: code %0d moved from %0d to %0d while it should hold", cycle, p,
                         held_codes[p], code_of(p));
                errors++;
                held_codes[p] = code_of(p);
            end
        end
        if (cycle > WATCHDOG) $fatal(1, "FAIL: tb_timing watchdog at cycle %0d", cycle);
    endtask

    // Expect the given codes to hold from now on
    task automatic hold_codes(logic [3:0] pairs);
        for (int p = 0; p < NP; p++) held_codes[p] = code_of(p);
        held_check = pairs;
        $display("cycle %0d: codes %b must hold from here", cycle, pairs);
    endtask

    task automatic report(string phase);
        $display("cycle %0d: %s, codes %0d %0d %0d %0d, phase errors %.1f %.1f %.1f %.1f codes, loop_freq %0d",
                 cycle, phase, code_of(0), code_of(1), code_of(2), code_of(3), tau_eff[0] * 128.0,
                 tau_eff[1] * 128.0, tau_eff[2] * 128.0, tau_eff[3] * 128.0, $signed(loop_freq));
    endtask

    // Run and check the worst phase error of the given pairs over the second half
    task automatic run_tracking(int clocks, string phase, logic [3:0] pairs, real limit);
        real worst[NP];
        for (int p = 0; p < NP; p++) worst[p] = 0.0;
        for (int n = 0; n < clocks; n++) begin
            tick();
            if (n >= clocks / 2) begin
                for (int p = 0; p < NP; p++) begin
                    if (tau_eff[p] * 128.0 > worst[p]) worst[p] = tau_eff[p] * 128.0;
                    if (-tau_eff[p] * 128.0 > worst[p]) worst[p] = -tau_eff[p] * 128.0;
                end
            end
            if (n % 10000 == 0) report(phase);
        end
        for (int p = 0; p < NP; p++) begin
            if (pairs[p]) begin
                $display("%s: pair %0d worst phase error in the second half %.2f codes, limit %.1f", phase, p,
                         worst[p], limit);
                if (worst[p] > limit) errors++;
            end
        end
    endtask

    task automatic expect_true(bit condition, string what);
        if (!condition) begin
            $display("ERROR: %s", what);
            errors++;
        end
    endtask

    task automatic check_frequency();
        real expected;
        real difference;
        expected   = 2.0 * ppm * 1.0e-6 * 128.0 * 65536.0;
        difference = real'($signed(loop_freq)) - expected;
        $display("loop_freq %0d, expected about %.0f", $signed(loop_freq), expected);
        expect_true(difference * difference <= (0.1 * expected) ** 2 + 400.0, "loop_freq off by over 10 percent");
    endtask

    // Lock pair A alone in slave role, or the receive pair in 100BASE-TX mode
    task automatic slave_lock(int rx);
        loop_run   = 1'b1;
        pair_start = 4'b0001 << rx;
        tick();
        run_tracking(40000, "lock", 4'b0001 << rx, 4.0);
    endtask

    // Start the offset loops of the given pairs and let them settle
    task automatic offset_acquire(logic [3:0] pairs, int clocks, logic [3:0] checked);
        pair_start = pairs;
        tick();
        offset_run = pairs;
        run_tracking(clocks, "offset loops", checked, 4.0);
        offset_run = 4'b0000;
    endtask

    // Walk a retry of pair p and check every clock of it
    task automatic check_walk(int p);
        int start;
        int target;
        int code_before;
        int first;
        int steps;
        start  = code_of(p);
        target = (start + 32) & 127;
        pair_start[p] = 1'b1;
        tick();
        pair_retry[p] = 1'b1;
        tick();
        first = code_of(p);
        steps = 0;
        while (code_walking[p]) begin
            code_before = code_of(p);
            tick();
            expect_true(code_of(p) == ((code_before + 1) & 127), $sformatf("pair %0d walked from %0d to %0d", p,
                                                                       code_before, code_of(p)));
            steps++;
            if (steps > 40) break;
        end
        $display("retry of pair %0d: walked %0d steps from %0d to %0d, start code %0d, target %0d", p, steps, first,
                 code_of(p), start, target);
        expect_true(code_of(p) == target, "retry walk ended away from the start code plus 32");
        expect_true(steps == ((target - first) & 127), "retry walk took a step count other than its distance");
    endtask

    task automatic scenario_slave();
        bit energy_loss;
        energy_loss = $test$plusargs("energy_loss");
        slave_lock(0);

        // Keep B to D in the mask while their offset loops run, so the unit must leave them out
        common_mask = 4'b1111;
        offset_acquire(4'b1110, 12000, 4'b1111);
        for (int p = 1; p < NP; p++) begin
            $display("pair %0d: code %0d, skew %0d", p, code_of(p), skew[p]);
        end

        // Sum every pair with gains a quarter as large while the offset codes hold
        kp = 4'd7;
        ki = 4'd3;
        hold_codes(4'b1110);
        run_tracking(40000, "all pairs", 4'b1111, 3.0);
        check_frequency();

        if (energy_loss) begin
            int freq_before;

            // Lose the energy of a pair in the sum: the loop holds its frequency
            freq_before = $signed(loop_freq);
            energy_det  = 4'b1011;
            run_tracking(5000, "energy lost", 4'b0001, 6.0);
            $display("loop_freq %0d before and %0d after the energy loss", freq_before, $signed(loop_freq));
            expect_true($signed(loop_freq) == freq_before, "loop_freq moved while energy was lost");

            // Leave pair C out of the sum: its lost energy no longer holds the loop
            common_mask = 4'b1011;
            run_tracking(5000, "pair C out", 4'b0001, 4.0);
            expect_true($signed(loop_freq) != freq_before, "loop_freq held with the silent pair out of the sum");
        end else begin
            int freq_before;

            loop_hold = 1'b1;
            run_tracking(5000, "held", 4'b0001, 6.0);

            // Stop the loop as well: the held phase must still turn at the held frequency
            freq_before = $signed(loop_freq);
            loop_run    = 1'b0;
            run_tracking(5000, "held and stopped", 4'b0001, 6.0);
            expect_true($signed(loop_freq) == freq_before, "loop_freq moved while held and stopped");
            loop_run = 1'b1;
        end

        $display("wraps 127 to 0: %0d, 0 to 127: %0d", wraps_up, wraps_down);
        if (ppm > 0.0) expect_true(wraps_up >= 5, "fewer than five wraps from 127 to 0");
        if (ppm < 0.0) expect_true(wraps_down >= 5, "fewer than five wraps from 0 to 127");
    endtask

    task automatic scenario_master();
        // The loop inputs must not move code A in master role
        loop_run    = 1'b1;
        common_mask = 4'b1111;
        offset_acquire(4'b1111, 12000, 4'b1111);
        for (int p = 0; p < NP; p++) begin
            $display("pair %0d: code %0d, skew %0d", p, code_of(p), skew[p]);
        end
        hold_codes(4'b1111);
        repeat (10000) tick();
        expect_true(loop_freq == 16'd0, "loop_freq moved in master role");
    endtask

    task automatic scenario_slave_100tx();
        int freq_before;
        rx_pair = 2'd1;

        // Every mask bit set: the unit must take the receive pair alone
        common_mask = 4'b1111;
        offset_run  = 4'b1101;
        hold_codes(4'b1110);
        slave_lock(1);
        offset_run = 4'b0000;
        run_tracking(20000, "receive pair alone", 4'b0010, 3.0);
        check_frequency();
        expect_true(wraps_up + wraps_down >= 5, "code A wrapped fewer than five times");
        if ($test$plusargs("energy_loss")) begin
            // Lose the receive pair's energy, then pair A's, which is outside the sum
            freq_before = $signed(loop_freq);
            energy_det  = 4'b1101;
            run_tracking(5000, "energy lost", 4'b0010, 6.0);
            expect_true($signed(loop_freq) == freq_before, "loop_freq moved while energy was lost");
            energy_det = 4'b1110;
            run_tracking(5000, "energy of pair A lost", 4'b0010, 4.0);
            expect_true($signed(loop_freq) != freq_before, "loop_freq held on the energy of pair A");
        end else begin
            loop_hold = 1'b1;
            run_tracking(5000, "held", 4'b0010, 6.0);
        end
    endtask

    task automatic scenario_master_100tx();
        rx_pair     = 2'd1;
        loop_run    = 1'b1;
        common_mask = 4'b1111;
        hold_codes(4'b1101);
        offset_acquire(4'b1111, 12000, 4'b0010);
        $display("receive pair: code %0d, skew %0d", code_of(1), skew[1]);
        hold_codes(4'b1111);
        repeat (10000) tick();
        expect_true(loop_freq == 16'd0, "loop_freq moved in master role");
    endtask

    task automatic scenario_retry();
        // Load codes near the wrap and walk pair B through it
        held_phase = {7'd0, 7'd64, 7'd110, 7'd5};
        held_freq  = 16'd0;
        held_load  = 1'b1;
        tick();
        held_load = 1'b0;
        repeat (128) tick();
        expect_true(phase_code == {7'd0, 7'd64, 7'd110, 7'd5}, "held_load did not walk to the codes");
        expect_true(code_walking == 4'b0000, "a walk to the held codes did not end");
        check_walk(1);

        // A second retry goes a further quarter symbol from the new start
        pair_retry[1] = 1'b1;
        tick();
        repeat (40) tick();
        $display("second retry of pair B: code %0d", code_of(1));
        expect_true(code_of(1) == 46, "second retry did not end at 46");

        // Walk code A in slave role while the loop runs
        slave_lock(0);
        check_walk(0);

        // Walk a code in master role, then let its offset loop acquire from there
        role_master = 1'b1;
        ppm         = 0.0;
        skew[3]     = 80;
        check_walk(3);
        offset_acquire(4'b1000, 12000, 4'b1000);
        $display("pair D: code %0d, skew %0d", code_of(3), skew[3]);
    endtask

    task automatic scenario_anchor();
        real walk_limit;
        real worst_delay;
        ffe_mu    = 1.0 / 256.0;
        ffe_drift = 1.0 / 128.0 / 500.0;
        slave_lock(0);
        worst_delay = 0.0;
        for (int n = 0; n < 100000; n++) begin
            tick();
            if (n >= 50000 && (ffe_delay[0] > worst_delay || -ffe_delay[0] > worst_delay)) begin
                worst_delay = ffe_delay[0] < 0.0 ? -ffe_delay[0] : ffe_delay[0];
            end
            if (n % 20000 == 0) begin
                report("drifting FFE");
                $display("FFE delay of pair A %.2f codes, tilt %0d", ffe_delay[0] * 128.0,
                         TILT_PRESET - int'(TILT_PER_SYMBOL * ffe_delay[0]));
            end
        end
        walk_limit = 3.0;
        $display("anchor: FFE delay of pair A at most %.2f codes in the second half, limit %.1f; unanchored it would walk %.1f codes",
                 worst_delay * 128.0, walk_limit, 140000.0 * ffe_drift * 128.0);
        expect_true(worst_delay * 128.0 <= walk_limit, "the FFE walked past the limit");
        expect_true(tau_eff[0] * 128.0 < 4.0 && tau_eff[0] * 128.0 > -4.0, "pair A lost lock");
    endtask

    task automatic scenario_hold_average();
        int   lowest;
        int   highest;
        int   last;
        int   expected;
        real  ideal;

        // Lock pair A with a large integral gain, so that loop_freq wanders
        slave_lock(0);
        lowest  = 32767;
        highest = -32768;
        repeat (8192) begin
            tick();
            if ($signed(loop_freq) < lowest) lowest = $signed(loop_freq);
            if ($signed(loop_freq) > highest) highest = $signed(loop_freq);
        end
        last     = $signed(loop_freq);
        expected = int'(average >>> 12);
        ideal    = 2.0 * ppm * 1.0e-6 * 128.0 * 65536.0;
        $display("loop_freq %0d to %0d over the last 8192 clocks, %0d last, running average %0d, ideal %.1f",
                 lowest, highest, last, expected, ideal);

        // Start the hold: loop_freq takes the average in the next clock and keeps it
        loop_hold = 1'b1;
        tick();
        $display("loop_freq %0d in the first held clock", $signed(loop_freq));
        expect_true($signed(loop_freq) == expected, "the hold did not start at the running average");
        run_tracking(20000, "held at the average", 4'b0001, 4.0);
        expect_true($signed(loop_freq) == expected, "loop_freq moved while held");

        // Leave the hold and hold again: the second hold starts at the average of the clocks between
        loop_hold = 1'b0;
        run_tracking(20000, "running again", 4'b0001, 4.0);
        expected  = int'(average >>> 12);
        loop_hold = 1'b1;
        tick();
        expect_true($signed(loop_freq) == expected, "the second hold did not start at the running average");
        loop_hold = 1'b0;
    endtask

    // Run n clocks and give the move of code p, modulo 128
    task automatic run_move(int p, int clocks, output int move);
        int first_code;
        first_code = code_of(p);
        repeat (clocks) tick();
        move = (code_of(p) - first_code) & 127;
        if (move >= 64) move -= 128;
    endtask

    task automatic scenario_holdoff();
        int move;

        // Let the anchor alone drive the offset loop of pair D: its slicer errors are zero
        quiet_err[3] = 1'b1;
        offset_run   = 4'b1000;
        pair_start   = 4'b1000;
        hold_codes(4'b1000);
        repeat (200) tick();
        tilt_offset[3] = 640;
        repeat (900) tick();
        report("hold-off over");
        held_check = 4'b0000;

        // The reference holds the tilt of the last hold-off clock, so a tilt step now drives the code
        tilt_offset[3] = 0;
        run_move(3, 200, move);
        $display("code D moved %0d codes in 200 clocks after a tilt step of -640, expected -20 to -40", move);
        expect_true(move <= -20 && move >= -40, "the anchor did not act after the hold-off");

        // Drop the anchor with both decisions zero
        silent[3] = 1'b1;
        repeat (3) tick();
        hold_codes(4'b1000);
        repeat (300) tick();
        held_check = 4'b0000;
        silent[3]  = 1'b0;

        // After a core reset the anchor stays off until the pair starts
        rst_n = 1'b0;
        repeat (3) tick();
        rst_n          = 1'b1;
        tilt_offset[3] = 640;
        repeat (1200) tick();
        tilt_offset[3] = 0;
        hold_codes(4'b1000);
        repeat (300) tick();
        held_check = 4'b0000;
        pair_start = 4'b1000;
        run_move(3, 200, move);
        $display("code D moved %0d codes in 200 clocks after its start", move);
        expect_true(move == 0, "the anchor acted in the hold-off after a start");
    endtask

    task automatic scenario_bound();
        int move;

        // Drive the offset loop of pair D by its anchor alone, against a reference that no code reaches
        quiet_err[3] = 1'b1;
        offset_run   = 4'b1000;
        pair_start   = 4'b1000;
        repeat (1100) tick();
        tilt_offset[3] = -3000;
        run_move(3, 600, move);
        $display("code D moved %0d codes modulo 128 in 600 clocks after a tilt step of -3000, expected 16 (-112)",
                 move);
        expect_true(move == 16, "the offset loop went other than 112 codes below its start code");

        // Hold the code with the reference taken again at the bound, then act on a tilt step from it
        run_move(3, 300, move);
        $display("code D moved %0d codes in the next 300 clocks, expected 0", move);
        expect_true(move == 0, "the anchor still pushed at the bound");
        tilt_offset[3] = -2360;
        run_move(3, 200, move);
        $display("code D moved %0d codes in 200 clocks after a tilt step of +640, expected 20 to 40", move);
        expect_true(move >= 20 && move <= 40, "the anchor did not act from the reference taken at the bound");

        // Stop 112 codes above a new start
        pair_start = 4'b1000;
        repeat (1100) tick();
        tilt_offset[3] = 1000;
        run_move(3, 600, move);
        $display("code D moved %0d codes modulo 128 in 600 clocks after a tilt step of +3360, expected -16 (112)",
                 move);
        expect_true(move == -16, "the offset loop went other than 112 codes above its start code");
    endtask

    task automatic scenario_follow_100tx();
        int move;

        // Let the anchor alone drive the receive pair's offset loop, with its cursor held past the hold-off
        rx_pair      = 2'd1;
        quiet_err[1] = 1'b1;
        offset_run   = 4'b0010;
        pair_start   = 4'b0010;
        cursor_hold  = 4'b0010;
        hold_codes(4'b0010);
        repeat (1200) tick();
        tilt_offset[1] = 640;
        repeat (300) tick();
        report("cursor held");
        held_check = 4'b0000;

        // The reference holds the tilt of the last held clock, so a tilt step now drives the code
        cursor_hold    = 4'b0000;
        tilt_offset[1] = 0;
        run_move(1, 200, move);
        $display("code B moved %0d codes in 200 clocks after a tilt step of -640, expected -20 to -40", move);
        expect_true(move <= -20 && move >= -40, "the anchor did not act after the cursor was released");

        // In gigabit mode a held cursor leaves the hold-off as it is
        mode_100tx     = 1'b0;
        quiet_err[3]   = 1'b1;
        offset_run     = 4'b1000;
        pair_start     = 4'b1000;
        cursor_hold    = 4'b1000;
        repeat (1200) tick();
        tilt_offset[3] = -640;
        run_move(3, 200, move);
        $display("gigabit: code D moved %0d codes in 200 clocks with its cursor held, expected -20 to -40", move);
        expect_true(move <= -20 && move >= -40, "a held cursor stopped the anchor in gigabit mode");
    endtask

    task automatic scenario_leak();
        int move;

        // Let the anchor alone drive the common loop from pair A, with a small integral gain
        ki           = 4'd15;
        quiet_err[0] = 1'b1;
        quiet_err[1] = 1'b1;
        loop_run     = 1'b1;
        cursor_hold  = 4'b0001;
        pair_start   = 4'b0001;
        repeat (100) tick();

        // With the cursor held the reference leaks to the tilt, and the anchor stops the code
        tilt_offset[0] = -160;
        run_move(0, 3000, move);
        $display("code A moved %0d codes in 3000 held clocks after a tilt step of -160, expected -8 to -20", move);
        expect_true(move <= -8 && move >= -20, "the reference of pair A did not leak to the tilt");
        run_move(0, 1000, move);
        $display("code A moved %0d codes in the next 1000 held clocks, expected -1 to 1", move);
        expect_true(move <= 1 && move >= -1, "the anchor of pair A still acted after the leak");

        // Once the cursor is released the reference holds, and a tilt step drives the code
        cursor_hold    = 4'b0000;
        tilt_offset[0] = -320;
        run_move(0, 200, move);
        $display("code A moved %0d codes in 200 released clocks after a tilt step of -160, expected -8 to -16", move);
        expect_true(move <= -8 && move >= -16, "the reference of pair A moved after the release");

        // An offset pair with its cursor held keeps its reference after the hold-off
        loop_run    = 1'b0;
        offset_run  = 4'b0010;
        cursor_hold = 4'b0010;
        pair_start  = 4'b0010;
        repeat (1100) tick();
        tilt_offset[1] = -160;
        repeat (1000) tick();
        run_move(1, 500, move);
        $display("code B moved %0d codes in 500 held clocks from 1000 after a tilt step of -160, expected -10 to -20",
                 move);
        expect_true(move <= -10 && move >= -20, "the reference of an offset pair leaked in slave role");

        // So does code A in master role
        offset_run     = 4'b0000;
        role_master    = 1'b1;
        tilt_offset[0] = 0;
        offset_run     = 4'b0001;
        cursor_hold    = 4'b0001;
        pair_start     = 4'b0001;
        repeat (1100) tick();
        tilt_offset[0] = -160;
        repeat (1000) tick();
        run_move(0, 500, move);
        $display("master: code A moved %0d codes in 500 held clocks from 1000 after a tilt step of -160, expected -10 to -20",
                 move);
        expect_true(move <= -10 && move >= -20, "the reference of code A leaked in master role");
    endtask

    task automatic scenario_clear();
        int code_before;
        slave_lock(0);
        check_frequency();

        // A retry of pair B leaves the common loop alone
        pair_retry = 4'b0010;
        tick();
        $display("loop_freq %0d after a retry of pair B", $signed(loop_freq));
        check_frequency();

        // A retry of pair A with its start is ignored, and one alone clears the loop
        pair_start = 4'b0001;
        pair_retry = 4'b0001;
        tick();
        $display("loop_freq %0d after a start and retry of pair A", $signed(loop_freq));
        check_frequency();
        pair_retry = 4'b0001;
        tick();
        $display("loop_freq %0d after a retry of pair A", $signed(loop_freq));
        expect_true(loop_freq == 16'd0, "a retry of pair A left the loop frequency");
        repeat (40) tick();
        expect_true(code_walking == 4'b0000, "the retry walk of pair A did not end");

        // Lock again from zero frequency
        pair_start = 4'b0001;
        tick();
        run_tracking(40000, "relock", 4'b0001, 4.0);
        check_frequency();

        // A loop clear sets the frequency to zero whatever the update, and keeps it there with the loop off
        loop_clear = 1'b1;
        tick();
        $display("loop_freq %0d after a loop clear with the loop running", $signed(loop_freq));
        expect_true(loop_freq == 16'd0, "a loop clear left the loop frequency");
        loop_run = 1'b0;
        code_before = code_of(0);
        repeat (200) tick();
        $display("loop_freq %0d and code A %0d after 200 clocks of loop clear", $signed(loop_freq), code_of(0));
        expect_true(loop_freq == 16'd0, "the loop frequency moved under a loop clear");
        expect_true(code_of(0) == code_before, "code A moved under a loop clear with the loop off");

        // Lock again from the clear, as a new cleared attempt does
        loop_clear = 1'b0;
        slave_lock(0);
        check_frequency();

        // A held load in a clock of loop clear loads the held frequency
        held_freq  = 16'd1234;
        held_load  = 1'b1;
        loop_clear = 1'b1;
        tick();
        loop_clear = 1'b0;
        $display("loop_freq %0d after a held load with a loop clear", $signed(loop_freq));
        expect_true(loop_freq == 16'd1234, "a loop clear overrode the held load");
    endtask

    // Count the steps of code A without the wrap
    task automatic count_steps(inout int last, inout int unwrapped);
        int step;
        step = (code_of(0) - last) & 127;
        unwrapped += step >= 64 ? step - 128 : step;
        last = code_of(0);
    endtask

    task automatic scenario_unreachable();
        int last;
        int unwrapped;
        int lock_code;
        int lowest;
        int highest;
        int worst;
        logic signed [14:0] tilt;
        string line;

        // Start pair A with its cursor held and its FFE model absorbing the phase error
        ffe_mu         = 1.0 / 256.0;
        tilt_swing     = TRAINED_SWING;
        loop_run       = 1'b1;
        cursor_hold[0] = 1'b1;
        pair_start     = 4'b0001;
        last           = code_of(0);
        unwrapped      = 0;
        lock_code      = 0;
        lowest         = 0;
        highest        = 0;
        $display("cycle %0d: pair A starts at code %0d with the preset's tilt %0d", cycle, last, TILT_PRESET);
        for (int n = 0; n < START_CLOCKS; n++) begin
            // Move the FFE's weight away from the preset once the loop has locked. The trained tilt
            // lies TRAINED_GAP below the preset's and moves at most TRAINED_SWING with the delay that
            // the FFE absorbs, so no sampling phase gives the start's tilt back.
            if (n >= LOCK_CLOCKS && n < LOCK_CLOCKS + TRAIN_CLOCKS) begin
                tilt_offset[0] = -(TRAINED_GAP * (n - LOCK_CLOCKS + 1)) / TRAIN_CLOCKS;
            end
            tick();
            count_steps(last, unwrapped);

            // Take the lock
            if (n == LOCK_CLOCKS - 1) begin
                report("locked on the preset");
                expect_true(tau_eff[0] * 128.0 < 4.0 && tau_eff[0] * 128.0 > -4.0, "pair A did not lock on the preset");
                lock_code = unwrapped;
                lowest    = unwrapped;
                highest   = unwrapped;
            end
            if (unwrapped < lowest) lowest = unwrapped;
            if (unwrapped > highest) highest = unwrapped;
            if (n % 4096 == 4095) begin
                tilt = ffe_tilt[14:0];
                line = $sformatf("cycle %0d: code A %0d, %0d without the wrap, %0d from its lock", cycle, code_of(0),
                                 unwrapped, unwrapped - lock_code);
                $display("%s, phase error %.1f codes, tilt %0d, loop_freq %0d", line, tau_eff[0] * 128.0, tilt,
                         $signed(loop_freq));
            end
        end

        // Check the range of code A after its lock
        worst = highest - lock_code > lock_code - lowest ? highest - lock_code : lock_code - lowest;
        line = $sformatf("unreachable: code A without the wrap from %0d to %0d after its lock at %0d", lowest, highest,
                         lock_code);
        $display("%s, at most %0d codes (%.2f symbols) from it, limit below 128 (one symbol)", line, worst,
                 real'(worst) / 128.0);
        expect_true(worst < 128, "code A moved a symbol or more from its lock");
    endtask

    // Follow every code forward to 0 after a core reset, one step per clock with code_walking high
    task automatic check_reset_walk();
        int previous[NP];
        int clocks;
        clocks = 0;
        while (phase_code != '0 && clocks < 130) begin
            for (int p = 0; p < NP; p++) previous[p] = code_of(p);
            for (int p = 0; p < NP; p++) begin
                expect_true(code_walking[p] == (previous[p] != 0), $sformatf("pair %0d code_walking %0b at code %0d",
                                                                        p, code_walking[p], previous[p]));
            end
            tick();
            clocks++;
            for (int p = 0; p < NP; p++) begin
                expect_true(code_of(p) == (previous[p] == 0 ? 0 : (previous[p] + 1) & 127),
                            $sformatf("pair %0d walked from %0d to %0d after the reset", p, previous[p], code_of(p)));
            end
        end
        $display("cycle %0d: every code walked to 0 in %0d clocks after the reset", cycle, clocks);
        expect_true(phase_code == '0 && code_walking == '0, "the codes did not walk to 0 after the reset");
        expect_true(clocks <= 124, "a walk after the three-clock reset took more than 124 clocks");
    endtask

    task automatic scenario_reset();
        slave_lock(0);

        // Run offset loops and a walk, then reset the core in the middle of them
        common_mask = 4'b1111;
        pair_start  = 4'b1110;
        tick();
        offset_run = 4'b1110;
        repeat (500) tick();
        pair_retry = 4'b0100;
        tick();
        repeat (5) tick();
        expect_true(code_walking[2], "pair C is not walking before the reset");
        $display("cycle %0d: core reset with codes %0d %0d %0d %0d and loop_freq %0d", cycle, code_of(0), code_of(1),
                 code_of(2), code_of(3), $signed(loop_freq));
        rst_n = 1'b0;
        repeat (3) tick();
        expect_true(loop_freq == '0, "reset left the loop frequency");
        rst_n      = 1'b1;
        offset_run = 4'b0000;
        check_reset_walk();

        // Start and retry pair B from the first clock after a one-clock reset, then lock again
        rst_n = 1'b0;
        tick();
        rst_n = 1'b1;
        check_walk(1);
        common_mask = 4'b0001;
        slave_lock(0);
    endtask

    initial begin
        if (!$value$plusargs("ppm=%f", ppm)) ppm = 0.0;
        if (!$value$plusargs("scenario=%s", scenario)) scenario = "slave";
        role_master = $test$plusargs("master");
        mode_100tx  = $test$plusargs("mode_100tx");
        errors      = 0;
        cycle       = 0;
        wraps_up    = 0;
        wraps_down  = 0;
        big_steps   = 0;
        clock_phase = 0.08;
        ffe_drift   = 0.0;
        ffe_mu      = 0.0;
        tilt_swing  = 32767;
        skew        = role_master ? '{12, 116, 36, 90} : '{0, 24, 100, 40};
        for (int k = 0; k < SPAN; k++) begin
            for (int i = 0; i < GRID; i++) begin
                pulse_table[k][i] = pulse(real'(k - 2) + (real'(i) + 0.5) / real'(GRID) - 0.5);
            end
        end
        for (int k = 0; k < HIST; k++) phase_hist[k] = clock_phase;
        for (int p = 0; p < NP; p++) begin
            for (int k = 0; k < HIST; k++) code_hist[p][k] = 0;
            for (int k = 0; k < SPAN; k++) symbols[p][k] = 0;
            code_prev[p] = 0;
            ffe_delay[p] = 0.0;
            tau_eff[p]   = 0.0;
            tilt_offset[p] = 0;
            quiet_err[p]   = 1'b0;
            silent[p]      = 1'b0;
        end
        rx_pair     = 2'd0;
        kp          = 4'd5;
        ki          = 4'd1;
        ko          = 4'd6;
        ka          = 4'd6;
        loop_run    = 1'b0;
        loop_hold   = 1'b0;
        common_mask = 4'b0001;
        offset_run  = 4'b0000;
        pair_start  = 4'b0000;
        pair_retry  = 4'b0000;
        energy_det  = 4'b1111;
        held_load   = 1'b0;
        loop_clear  = 1'b0;
        cursor_hold = 4'b0000;
        load_clock  = 1'b0;
        held_check  = 4'b0000;
        held_phase  = 28'd0;
        held_freq   = 16'd0;
        average     = 0;
        $display("tb_timing: scenario %s, far end offset %.1f ppm, master %0b, 100BASE-TX %0b", scenario, ppm,
                 role_master, mode_100tx);

        repeat (4) tick();
        rst_n      = 1'b1;
        full_rst_n = 1'b1;
        repeat (4) tick();

        case (scenario)
            "slave":        scenario_slave();
            "master":       scenario_master();
            "slave_100tx":  scenario_slave_100tx();
            "master_100tx": scenario_master_100tx();
            "retry":        scenario_retry();
            "anchor":       scenario_anchor();
            "reset":        scenario_reset();
            "holdoff":      scenario_holdoff();
            "bound":        scenario_bound();
            "follow_100tx": scenario_follow_100tx();
            "clear":        scenario_clear();
            "hold_average": scenario_hold_average();
            "leak":         scenario_leak();
            "unreachable":  scenario_unreachable();
            default:        $fatal(1, "FAIL: unknown scenario %s", scenario);
        endcase

        $display("steps over one code: %0d, sat_event %0b", big_steps, sat_event);
        expect_true(big_steps == 0, "a code moved more than one step in a clock");
        expect_true(!sat_event, "sat_event raised");

        if (errors == 0) begin
            $display("PASS: tb_timing %s", scenario);
            $finish;
        end else begin
            $fatal(1, "FAIL: tb_timing %s with %0d errors", scenario, errors);
        end
    end

endmodule
