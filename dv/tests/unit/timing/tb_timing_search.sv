// Phase search test

`timescale 1ns / 1ps
`include "alp_defines.vh"

module tb_timing_search;

    localparam integer DWELL = 48;
    localparam integer PERIOD = 33 + DWELL;
    localparam integer SEARCH = 128 * PERIOD;
    localparam integer LATENCY = 6;
    localparam integer WATCHDOG = 10 * SEARCH;
    localparam real PI = 3.14159265358979;

    logic        clk = 1'b0;
    logic        rst_n = 1'b0;

    logic        cfg_role_master;
    logic [79:0] ffe_x;
    logic        search_start;
    logic        held_load;
    logic [27:0] held_phase;

    wire         search_done;
    wire  [27:0] phase_code;
    wire  [15:0] loop_freq;
    wire         sat_event;

    always #8 clk = ~clk;

    alp_timing dut (
        .clk            (clk),
        .rst_n          (rst_n),
        .cfg_role_master(cfg_role_master),
        .cfg_mode_100tx (1'b0),
        .cfg_t_dwell    (16'(DWELL)),
        .ffe_x          (ffe_x),
        .dec_sym        (24'd0),
        .eq_err         (96'd0),
        .kp             (4'd6),
        .ki             (4'd2),
        .search_start   (search_start),
        .loop_run       (1'b0),
        .loop_hold      (1'b0),
        .det_mask       (4'b0001),
        .energy_det     (4'b1111),
        .held_load      (held_load),
        .held_phase     (held_phase),
        .held_freq      (16'd0),
        .search_done    (search_done),
        .phase_code     (phase_code),
        .loop_freq      (loop_freq),
        .sat_event      (sat_event)
    );

    int peak[4];
    int code_hist[4][LATENCY + 1];
    longint energy[4][128];
    int cycle;
    int start_cycle;
    int errors;

    function automatic int circular(int a, int b);
        int d;
        d = (a - b) & 127;
        return (d > 64) ? 128 - d : d;
    endfunction

    // Pulse-shaped amplitude around each pair's best code
    function automatic real amplitude(int pair, int code);
        real c;
        c = $cos(PI * real'(circular(code, peak[pair])) / 128.0);
        return 40.0 + 180.0 * c * c;
    endfunction

    function automatic int magnitude(logic [9:0] x);
        int value;
        value = (x >= 10'h200) ? int'(x) - 1024 : int'(x);
        return (value < 0) ? -value - 1 : value;
    endfunction

    // Drive the FFE inputs that the codes of LATENCY clocks ago produce
    task automatic drive();
        for (int p = 0; p < 4; p++) begin
            for (int k = LATENCY; k > 0; k--) code_hist[p][k] = code_hist[p][k-1];
            code_hist[p][0] = phase_code[7*p+:7];
            for (int s = 0; s < 2; s++) begin
                real value;
                int  sample;
                value = amplitude(p, code_hist[p][LATENCY]) * (($urandom_range(0, 1) != 0) ? 1.0 : -1.0) +
                    real'(int'($urandom_range(0, 6)) - 3);
                sample = int'(value);
                ffe_x[20*p+10*s+:10] = 10'(sample);
            end
        end
    endtask

    // Accumulate the reference energy in the dwell window of each code
    task automatic note_energy();
        int offset;
        int code;
        if (start_cycle < 0) return;
        offset = cycle - start_cycle - 1;
        if (offset < 0 || offset >= SEARCH) return;
        code = offset / PERIOD;
        if (offset % PERIOD < 32 || offset % PERIOD >= 32 + DWELL) return;
        for (int p = 0; p < 4; p++) begin
            energy[p][code] += (magnitude(ffe_x[20*p+:10]) + magnitude(ffe_x[20*p+10+:10])) / 4;
        end
    endtask

    task automatic tick();
        drive();
        note_energy();
        @(posedge clk);
        #1;
        cycle++;
    endtask

    // Search and compare with the reference maximum and the profile peak
    task automatic search(bit master);
        int done_at;
        int searched_low;
        int code_a_before;
        cfg_role_master = master;
        searched_low = master ? 0 : 1;
        code_a_before = phase_code[6:0];
        for (int p = 0; p < 4; p++) for (int c = 0; c < 128; c++) energy[p][c] = 0;
        search_start = 1'b1;
        start_cycle  = cycle;
        tick();
        search_start = 1'b0;
        done_at = -1;
        while (done_at < 0) begin
            if (search_done) done_at = cycle;
            if (cycle - start_cycle > SEARCH + 100) begin
                $fatal(1, "FAIL: search_done did not rise");
            end
            if ((cycle - start_cycle) % 5000 == 0) $display("cycle %0d: searching, codes %h", cycle, phase_code);
            tick();
        end
        $display("search %s done %0d clocks after search_start, expected %0d", master ? "master" : "slave",
                 done_at - start_cycle, SEARCH + 1);
        if (done_at - start_cycle != SEARCH + 1) errors++;
        for (int p = 0; p < 4; p++) begin
            int best;
            best = 0;
            for (int c = 1; c < 128; c++) if (energy[p][c] > energy[p][best]) best = c;
            if (p < searched_low) begin
                $display("pair %0d: code %0d, not searched (was %0d)", p, phase_code[7*p+:7], code_a_before);
                if (phase_code[7*p+:7] != code_a_before) errors++;
            end else begin
                $display("pair %0d: code %0d, reference maximum at %0d, profile peak %0d", p, phase_code[7*p+:7], best,
                         peak[p]);
                if (phase_code[7*p+:7] != best || circular(best, peak[p]) > 2) errors++;
            end
        end
    endtask

    initial begin
        errors = 0;
        cycle = 0;
        start_cycle = -1;
        search_start = 1'b0;
        held_load = 1'b0;
        held_phase = 28'd0;
        cfg_role_master = 1'b1;
        peak = '{5, 64, 127, 100};
        for (int p = 0; p < 4; p++) for (int k = 0; k <= LATENCY; k++) code_hist[p][k] = 0;
        $display("tb_timing_search: dwell %0d clocks, peaks %0d %0d %0d %0d", DWELL, peak[0], peak[1], peak[2],
                 peak[3]);

        repeat (4) tick();
        rst_n = 1'b1;
        repeat (10) tick();

        search(1'b1);

        // Hold the codes, then load and search again in slave mode
        repeat (500) tick();
        if (!search_done) errors++;
        held_phase = {7'd3, 7'd2, 7'd1, 7'd77};
        held_load  = 1'b1;
        tick();
        held_load = 1'b0;
        if (phase_code != held_phase || !search_done) begin
            errors++;
            $display("held_load gave codes %h", phase_code);
        end
        peak = '{5, 30, 90, 1};
        search(1'b0);

        if (errors == 0) begin
            $display("PASS: tb_timing_search");
            $finish;
        end else begin
            $fatal(1, "FAIL: tb_timing_search with %0d errors", errors);
        end
    end

    initial begin
        #(WATCHDOG * 16);
        $fatal(1, "FAIL: tb_timing_search watchdog");
    end

endmodule
