// Diagnostics unit testbench

`timescale 1ns / 1ps

`include "alp_defines.vh"

module tb_diag;

    localparam integer NP = `ALP_PAIRS;
    localparam integer WINDOW = 32768;
    localparam integer ED_WINDOW = 256;
    localparam integer WATCHDOG = 400000;

    reg clk = 1'b0;
    reg rst_n = 1'b0;

    always #8 clk = ~clk;

    reg  [NP*2*8-1:0]   dec_soft = '0;
    reg  [NP*2*12-1:0]  eq_err = '0;
    reg  [NP*2-1:0]     clip_inc = '0;
    reg  [15:0]         cfg_clip_thresh = 16'd100;
    reg  [15:0]         cfg_ed_hi = 16'd16;
    reg  [15:0]         cfg_ed_lo = 16'd12;
    reg  [7:0]          cfg_snr_req = 8'd100;
    reg  [6:0]          cfg_diag_start_tap = 7'd10;
    reg  [15:0]         cfg_diag_thresh = 16'd500;
    reg                 scan_start = 1'b0;
    reg  [15:0]         shadow [0:127];
    reg                 scan_pass = 1'b0;
    wire [NP*16-1:0]    mse;
    wire                mse_valid;
    wire                clip_over;
    wire [NP*8-1:0]     snr;
    wire [NP*8-1:0]     snr_margin;
    wire [NP-1:0]       energy_det;
    wire [6:0]          scan_addr;
    wire                scan_busy;
    wire                scan_done;
    wire                fault_found;
    wire [7:0]          fault_tap;
    wire                fault_short;
    wire [15:0]         fault_amp;

    alp_diag u_diag (
        .clk               (clk),
        .rst_n             (rst_n),
        .dec_soft          (dec_soft),
        .eq_err            (eq_err),
        .clip_inc          (clip_inc),
        .cfg_ed_hi         (cfg_ed_hi),
        .cfg_ed_lo         (cfg_ed_lo),
        .cfg_snr_req       (cfg_snr_req),
        .cfg_diag_start_tap(cfg_diag_start_tap),
        .cfg_diag_thresh   (cfg_diag_thresh),
        .cfg_clip_thresh   (cfg_clip_thresh),
        .mse               (mse),
        .mse_valid         (mse_valid),
        .clip_over         (clip_over),
        .snr               (snr),
        .snr_margin        (snr_margin),
        .energy_det        (energy_det),
        .scan_start        (scan_start),
        .scan_pass         (scan_pass),
        .scan_addr         (scan_addr),
        .scan_data         (shadow[scan_addr]),
        .scan_busy         (scan_busy),
        .scan_done         (scan_done),
        .fault_found       (fault_found),
        .fault_tap         (fault_tap),
        .fault_short       (fault_short),
        .fault_amp         (fault_amp)
    );

    integer errors = 0;
    integer checks = 0;
    integer cycle = 0;
    string  test_name;

    initial begin
        repeat (WATCHDOG) @(posedge clk);
        $display("FAIL %s: watchdog after %0d clocks", test_name, WATCHDOG);
        $finish;
    end

    always @(posedge clk) cycle <= cycle + 1;

    task automatic check(input string what, input longint seen, input longint expected);
        begin
            checks = checks + 1;
            if (seen != expected) begin
                errors = errors + 1;
                $display("[%0d] ERROR %s: %0d, expected %0d", cycle, what, seen, expected);
            end
        end
    endtask

    // Reference SNR from the specification's formula and tables
    function automatic integer ref_snr(input integer value);
        integer exponent;
        integer mantissa;
        integer exp_term;
        integer mant_term;
        integer sum;
        begin
            if (value == 0) begin
                return 255;
            end
            exponent = 0;
            for (int b = 0; b < 16; b++) if (value >= (1 << b)) exponent = b;
            mantissa  = (exponent >= 6) ? ((value >> (exponent - 6)) & 63) : ((value << (6 - exponent)) & 63);
            exp_term  = $rtoi(16.0 * 40.0 * $log10(2.0) * exponent + 0.5);
            mant_term = $rtoi(16.0 * 40.0 * $log10(1.0 + mantissa / 64.0) + 0.5);
            sum       = 3468 - exp_term - mant_term + 8;
            sum       = (sum < 0) ? -((-sum + 15) / 16) : sum / 16;
            if (sum < 0) return 0;
            if (sum > 255) return 255;
            return sum;
        end
    endfunction

    // Reset and release on a clock edge so that clock 0 is the first window clock
    task automatic do_reset;
        begin
            rst_n = 1'b0;
            repeat (3) @(posedge clk);
            #1 rst_n = 1'b1;
        end
    endtask

    // Error of a window with sums on either side of a rounding step, by pair and symbol
    function automatic integer step_error(input integer pair, input integer symbol);
        integer magnitude;
        begin
            case (pair)
                0: magnitude = (symbol < 4096) ? 1 : 0;
                1: magnitude = (symbol < 4095) ? 1 : 0;
                2: magnitude = (symbol < 2000) ? 64 : (symbol < 6095) ? 1 : 0;
                default: magnitude = (symbol < 2001) ? 64 : 0;
            endcase
            return symbol[0] ? -magnitude : magnitude;
        end
    endfunction

    // MSE, SNR and margin over three windows of random errors and one at the rounding steps
    task automatic test_mse;
        longint sum [0:NP-1];
        integer amplitude;
        integer value;
        integer expected_mse;
        integer exact_qdb;
        begin
            do_reset();
            for (int w = 0; w < 4; w++) begin
                amplitude = (w == 0) ? 40 : (w == 1) ? 2047 : 3;
                for (int p = 0; p < NP; p++) sum[p] = 0;
                if (w == 3) begin
                    $display("[%0d] window %0d, sums 4096, 4095, 1000 * 8192 + 4095 and 1000 * 8192 + 4096", cycle, w);
                end else begin
                    $display("[%0d] window %0d, error amplitude %0d", cycle, w, amplitude);
                end
                for (int c = 0; c < WINDOW; c++) begin
                    for (int i = 0; i < 2 * NP; i++) begin
                        value = $urandom_range(2 * amplitude, 0) - amplitude;
                        if (w == 1 && c == 7) value = -2048;
                        if (w == 0 && i / 2 == 3) value = value / 4;
                        if (w == 0 && i / 2 == 2) value = $urandom_range(310, 0) - 155;
                        if (w == 3) value = step_error(i / 2, 2 * c + i % 2);
                        eq_err[i*12 +: 12] = value[11:0];
                        // The specification counts -2048 as 2047
                        sum[i/2] = sum[i/2] + ((value == -2048) ? 2047 * 2047 : value * value);
                    end
                    @(posedge clk);
                    #1;
                end

                // Wait for the window end and the SNR pass
                eq_err = '0;
                while (!mse_valid) begin
                    @(posedge clk);
                    #1;
                end
                for (int p = 0; p < NP; p++) begin
                    expected_mse = ((sum[p] + 4096) >> 13) > 65535 ? 65535 : ((sum[p] + 4096) >> 13);
                    check($sformatf("window %0d pair %0d mse", w, p), mse[p*16 +: 16], expected_mse);
                end
                repeat (6) @(posedge clk);
                #1;
                for (int p = 0; p < NP; p++) begin
                    expected_mse = mse[p*16 +: 16];
                    check($sformatf("window %0d pair %0d snr", w, p), snr[p*8 +: 8], ref_snr(expected_mse));
                    check($sformatf("window %0d pair %0d margin", w, p), $signed(snr_margin[p*8 +: 8]),
                          (int'(snr[p*8 +: 8]) - int'(cfg_snr_req) > 127) ? 127 :
                          (int'(snr[p*8 +: 8]) - int'(cfg_snr_req) < -128) ? -128 :
                          int'(snr[p*8 +: 8]) - int'(cfg_snr_req));
                    if (expected_mse > 0 && expected_mse < 65535) begin
                        exact_qdb = $rtoi(40.0 * $log10(262144.0 / expected_mse));
                        if (snr[p*8 +: 8] < exact_qdb - 1 || snr[p*8 +: 8] > exact_qdb + 2) begin
                            errors = errors + 1;
                            $display("[%0d] ERROR snr %0d far from the exact %0d", cycle, snr[p*8 +: 8], exact_qdb);
                        end
                    end
                    $display("[%0d] window %0d pair %0d: mse %0d, snr %0d quarter dB, margin %0d", cycle, w, p,
                             mse[p*16 +: 16], snr[p*8 +: 8], $signed(snr_margin[p*8 +: 8]));
                end
                // Realign to the next window start
                while (u_diag.window_count_reg != 0) begin
                    @(posedge clk);
                    #1;
                end
                cfg_snr_req = 8'd200;
            end

            // Sweep every error value through the squarer by the accumulator step
            while (u_diag.window_count_reg != 16) begin
                @(posedge clk);
                #1;
            end
            for (int value = -2048; value < 2048; value++) begin
                longint square;
                eq_err = '0;
                eq_err[11:0] = value[11:0];
                eq_err[12 +: 12] = value[11:0];
                @(posedge clk);
                #1;
                square = (value == -2048) ? 2047 * 2047 : value * value;
                check($sformatf("square of %0d", value), u_diag.g_pair[0].err_sq_reg, 2 * square);
                if (errors > 10) break;
            end
            eq_err = '0;

            // Sweep the SNR conversion over every MSE value
            for (int value = 0; value < 65536; value++) begin
                force u_diag.snr_mse = value[15:0];
                #1;
                check($sformatf("snr of mse %0d", value), u_diag.snr_value, ref_snr(value));
                if (errors > 10) break;
            end
            release u_diag.snr_mse;
        end
    endtask

    // Clip count per window against the threshold
    integer clip_pulses = 0;

    always @(posedge clk) begin
        if (rst_n && clip_over) begin
            clip_pulses <= clip_pulses + 1;
            if (!mse_valid) begin
                errors = errors + 1;
                $display("[%0d] ERROR clip_over outside the window end", cycle);
            end
        end
    end

    task automatic test_clip;
        integer count [0:NP-1];
        integer target [0:NP-1];
        integer pulses;
        reg     expected;
        begin
            do_reset();
            check("clip_over after reset", clip_over, 0);
            for (int w = 0; w < 3; w++) begin
                // Window 0 ends at the threshold, window 1 one above it, window 2 clips every sample
                cfg_clip_thresh = (w == 2) ? 16'hffff : 16'd100;
                for (int p = 0; p < NP; p++) begin
                    count[p]  = 0;
                    target[p] = (w == 0) ? 100 - p : (w == 1) ? ((p == 2) ? 101 : 60) : ((p == 1) ? 65536 : 0);
                end
                expected = (w != 0);
                for (int c = 0; c < WINDOW; c++) begin
                    for (int p = 0; p < NP; p++) begin
                        integer value;
                        value = 0;
                        if (count[p] < target[p] && (w == 2 || $urandom_range(200, 0) == 0 || WINDOW - c <= target[p] - count[p])) begin
                            value = (target[p] - count[p] >= 2 && $urandom_range(1, 0) == 1) || w == 2 ? 2 : 1;
                        end
                        clip_inc[2*p +: 2] = value[1:0];
                        count[p] = count[p] + value;
                    end
                    @(posedge clk);
                    #1;
                end
                for (int p = 0; p < NP; p++) check($sformatf("window %0d pair %0d clips driven", w, p), count[p], target[p]);
                clip_inc = '0;
                pulses = clip_pulses;
                while (!mse_valid) begin
                    @(posedge clk);
                    #1;
                end
                check($sformatf("window %0d clip_over", w), clip_pulses - pulses, 0);
                @(posedge clk);
                #1;
                check($sformatf("window %0d clip_over at the window end", w), clip_pulses - pulses, expected);
                $display("[%0d] window %0d: threshold %0d, clip_over %0d", cycle, w, cfg_clip_thresh, clip_pulses - pulses);

                // Realign to the next window start
                while (u_diag.window_count_reg != 0) begin
                    @(posedge clk);
                    #1;
                end
            end
        end
    endtask

    // Energy detect with hysteresis on the mean soft magnitude
    task automatic test_energy;
        integer amplitude [0:NP-1];
        integer target [0:NP-1];
        longint sum [0:NP-1];
        reg [NP-1:0] expected;
        reg [NP-1:0] expected_next;
        integer value;
        integer level;
        begin
            do_reset();
            expected = '0;
            expected_next = '0;
            check("energy after reset", energy_det, 0);
            for (int w = 0; w < 40; w++) begin
                for (int p = 0; p < NP; p++) begin
                    case ($urandom_range(4, 0))
                        0: amplitude[p] = 4;
                        1: amplitude[p] = 8;
                        2: amplitude[p] = 20;
                        3: amplitude[p] = 127;
                        default: amplitude[p] = 0;
                    endcase

                    // Place a zero-amplitude window exactly at or one below a threshold
                    case ($urandom_range(3, 0))
                        0: target[p] = cfg_ed_hi;
                        1: target[p] = cfg_ed_hi - 1;
                        2: target[p] = cfg_ed_lo;
                        default: target[p] = cfg_ed_lo - 1;
                    endcase
                    target[p] = target[p] * 128 + $urandom_range(127, 0);
                    sum[p] = 0;
                end
                for (int c = 0; c < ED_WINDOW; c++) begin
                    for (int i = 0; i < 2 * NP; i++) begin
                        value = $urandom_range(2 * amplitude[i/2], 0) - amplitude[i/2];
                        if (amplitude[i/2] == 0) begin
                            value = target[i/2] / 512 + ((2 * c + i % 2) < target[i/2] % 512);
                            if ($urandom_range(1, 0)) value = -1 - value;
                        end
                        if (c == 3 && amplitude[i/2] == 127) value = -128;
                        dec_soft[i*8 +: 8] = value[7:0];
                        sum[i/2] = sum[i/2] + ((value < 0) ? -1 - value : value);
                    end
                    @(posedge clk);
                    #1;
                    if (c == 0) begin
                        check($sformatf("window %0d energy two clocks after the window before", w), energy_det,
                              expected_next);
                    end
                    if (c == 1 || c == 200) begin
                        check($sformatf("window %0d energy of the window before", w), energy_det, expected);
                    end
                    if (c == 0) check("window alignment", u_diag.window_count_reg[7:0], 1);
                end
                expected_next = expected;
                for (int p = 0; p < NP; p++) begin
                    level = sum[p] >> 7;
                    if (level >= cfg_ed_hi) expected[p] = 1'b1;
                    else if (level < cfg_ed_lo) expected[p] = 1'b0;
                end
                $display("[%0d] window %0d: amplitudes %0d %0d %0d %0d, levels %0d %0d %0d %0d, expected energy %b",
                         cycle, w, amplitude[0], amplitude[1], amplitude[2], amplitude[3], sum[0] >> 7, sum[1] >> 7,
                         sum[2] >> 7, sum[3] >> 7, expected);
            end
            repeat (2) @(posedge clk);
            #1;
            check("last window energy", energy_det, expected);
        end
    endtask

    // Fault scan of two passes against a running maximum in 1/16 slicer unit
    localparam integer EXT = 48;
    localparam integer SEG_WIDTH[12] = '{13, 10, 10, 7, 6, 6, 6, 5, 5, 5, 5, 5};

    reg [15:0] shadow_first [0:95];
    reg [15:0] shadow_second [0:95];

    function automatic integer used_value(input logic [15:0] word, input integer tap);
        return $signed(word) >>> (16 - SEG_WIDTH[tap / 8]);
    endfunction

    // Run one pass and check its length and that the results keep their values until the last pass
    task automatic run_pass(input string what, input bit second, input integer start_tap);
        integer clocks;
        integer length;
        logic [24:0] held;
        begin
            scan_pass = second;
            for (int t = 0; t < 96; t++) shadow[t] = second ? shadow_second[t] : shadow_first[t];
            held = {fault_found, fault_tap, fault_amp};
            scan_start = 1'b1;
            @(posedge clk);
            #1;
            scan_start = 1'b0;
            clocks = 1;
            while (!scan_done && clocks < 200) begin
                if (!scan_busy) begin
                    errors = errors + 1;
                    $display("[%0d] ERROR %s: busy low before done", cycle, what);
                end
                @(posedge clk);
                #1;
                clocks = clocks + 1;
            end
            if (second) begin
                length = start_tap > EXT ? 96 - (start_tap - EXT) : 96;
            end else begin
                length = start_tap < EXT ? EXT - start_tap : 0;
            end
            check({what, second ? " second pass clocks" : " first pass clocks"}, clocks, length + 2);
            if (!second) begin
                check({what, " results held after the first pass"}, {fault_found, fault_tap, fault_amp}, held);
            end
            @(posedge clk);
            #1;
        end
    endtask

    task automatic run_scan(input string what, input integer start_tap);
        integer best_amp;
        integer best_position;
        integer best_neg;
        integer used;
        integer magnitude;
        begin
            cfg_diag_start_tap = start_tap[6:0];
            best_amp = 0;
            best_position = start_tap;
            best_neg = 0;
            for (int position = start_tap; position < 96 + EXT; position++) begin
                if (position < EXT) begin
                    used = used_value(shadow_first[position], position);
                end else begin
                    used = used_value(shadow_second[position - EXT], position - EXT);
                end
                magnitude = used < 0 ? -used : used;
                if (magnitude > best_amp) begin
                    best_amp = magnitude;
                    best_position = position;
                    best_neg = used < 0;
                end
            end
            run_pass(what, 1'b0, start_tap);
            run_pass(what, 1'b1, start_tap);
            check({what, " tap"}, fault_tap, best_position);
            check({what, " amplitude"}, fault_amp, best_amp);
            check({what, " short"}, fault_short, best_neg);
            check({what, " found"}, fault_found, best_amp > cfg_diag_thresh);
            $display("[%0d] %s: tap %0d, amplitude %0d, short %0d, found %0d", cycle, what, fault_tap,
                     fault_amp, fault_short, fault_found);
        end
    endtask

    // Fill both passes with used values of -3 to 3 and the hybrid echo at the first taps of the first pass
    function automatic logic [15:0] small_word(input integer tap);
        integer shift;
        integer value;
        shift = 16 - SEG_WIDTH[tap / 8];
        value = (($urandom_range(6, 0) - 3) <<< shift) + $urandom_range((1 << shift) - 1, 0);
        return value[15:0];
    endfunction

    task automatic fill_shadow;
        begin
            for (int t = 0; t < 96; t++) begin
                shadow_first[t]  = small_word(t);
                shadow_second[t] = small_word(t);
            end
            for (int t = 0; t < 8; t++) shadow_first[t] = 16'h2000;
        end
    endtask

    task automatic test_scan;
        begin
            do_reset();
            cfg_diag_thresh = 16'd10;
            check("fault result after reset", {fault_found, fault_tap, fault_short, fault_amp}, 0);

            // A second pass right after reset goes on from a peak of 0 at position 0
            for (int t = 0; t < 96; t++) shadow_second[t] = 16'd0;
            cfg_diag_start_tap = 7'd8;
            run_pass("second pass after reset", 1'b1, 8);
            check("second pass after reset", {fault_found, fault_tap, fault_short, fault_amp}, 0);
            fill_shadow();
            shadow_first[20] = 16'd3000;
            run_scan("open in the first pass", 8);
            fill_shadow();
            shadow_second[70] = -16'sd30000;
            run_scan("short in the second pass", 8);
            fill_shadow();
            run_scan("no fault", 8);
            fill_shadow();
            shadow_second[95] = 16'h8000;
            run_scan("full scale at the last tap", 8);

            // Raw words against used values: 0x7FFF at tap 40 is 31, 0x0100 at tap 2 is 32
            fill_shadow();
            shadow_first[40] = 16'h7FFF;
            shadow_second[2] = 16'h0100;
            run_scan("segments compared in one scale", 8);
            fill_shadow();
            shadow_first[40] = 16'h7FFF;
            shadow_second[2] = 16'h00F0;
            run_scan("larger used value in a narrow segment", 8);
            fill_shadow();
            shadow_first[30] = 16'h2000;
            shadow_second[60] = 16'h8000;
            run_scan("tie across the passes keeps the lower position", 8);
            fill_shadow();
            shadow_first[47] = 16'h7FFF;
            shadow_second[0] = 16'h0100;
            run_scan("peak at the boundary", 8);
            fill_shadow();
            shadow_first[47] = 16'h7FFF;
            shadow_second[0] = 16'h00F0;
            run_scan("peak before the boundary", 8);
            fill_shadow();
            shadow_second[20] = -16'sd5000;
            run_scan("first pass empty", 60);
            run_scan("second pass from its last tap", 127);
            run_scan("from tap 0", 0);
            run_scan("first pass of one entry", 47);

            // A start while busy is ignored
            fill_shadow();
            shadow_first[30] = 16'd20000;
            cfg_diag_start_tap = 7'd20;
            scan_pass = 1'b0;
            for (int t = 0; t < 96; t++) shadow[t] = shadow_first[t];
            scan_start = 1'b1;
            @(posedge clk);
            #1;
            repeat (5) @(posedge clk);
            #1;
            cfg_diag_start_tap = 7'd40;
            repeat (3) @(posedge clk);
            #1;
            scan_start = 1'b0;
            while (!scan_done) @(posedge clk);
            #1;
            cfg_diag_start_tap = 7'd20;
            run_pass("start while busy", 1'b1, 20);
            check("start while busy ignored", fault_tap, 30);
        end
    endtask

    initial begin
        if (!$value$plusargs("test=%s", test_name)) test_name = "mse";
        $display("tb_diag: running %s", test_name);
        case (test_name)
            "mse":    test_mse();
            "energy": test_energy();
            "scan":   test_scan();
            "clip":   test_clip();
            default: begin
                errors = errors + 1;
                $display("ERROR unknown test %s", test_name);
            end
        endcase
        $display("tb_diag: %0d checks", checks);
        if (errors == 0 && checks > 0) begin
            $display("PASS %s", test_name);
        end else begin
            $display("FAIL %s: %0d errors", test_name, errors);
        end
        $finish;
    end

endmodule
