// Converter control gain test

`timescale 1ns / 1ps
`include "alp_defines.vh"

module tb_afe_agc;

    localparam integer WATCHDOG = 400000;
    localparam integer PGA_LAT = 2;
    localparam integer GLITCH_CLKS = 8;
    localparam integer MEAS_CLKS = 4096;
    localparam integer SET_TO_CODE = 18;
    localparam integer SET_TO_IDLE = 50;

    logic        clk = 1'b0;
    logic        rst_n = 1'b0;

    logic [19:0] adc_sample;
    logic [ 3:0] agc_mu;
    logic        agc_clear;
    logic        agc_meas_echo;
    logic        agc_meas_far;
    logic        agc_set;
    logic        fine_run;
    logic [15:0] cfg_agc_target;
    logic        manual_en;

    wire  [11:0] canc_err;
    wire  [19:0] rx_dc;
    wire  [19:0] ffe_x;
    wire  [ 4:0] pga_code;
    wire  [11:0] fine_gain;
    wire  [ 1:0] clip_inc;
    wire         agc_settled;
    wire         sat_event;

    always #8 clk = ~clk;

    alp_afe_ctl #(
        .BUILD_T(0)
    ) dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .adc_sample       (adc_sample),
        .dac_code         (16'd0),
        .ec_est           (32'd0),
        .next_est         (32'd0),
        .dec_sym          (6'd0),
        .eq_err           (24'd0),
        .agc_mu           (agc_mu),
        .blw_mu           (4'd15),
        .agc_clear        (agc_clear),
        .agc_meas_echo    (agc_meas_echo),
        .agc_meas_far     (agc_meas_far),
        .agc_set          (agc_set),
        .fine_run         (fine_run),
        .blw_run          (1'b0),
        .held_load        (1'b0),
        .held_pga         (5'd0),
        .held_fine        (12'd0),
        .cfg_loopback     (1'b0),
        .cfg_mode_100tx   (1'b0),
        .cfg_err_shift    (4'd3),
        .cfg_agc_target   (cfg_agc_target),
        .cfg_pga_manual_en(manual_en),
        .cfg_pga_manual   (5'd9),
        .canc_err         (canc_err),
        .rx_dc            (rx_dc),
        .ffe_x            (ffe_x),
        .pga_code         (pga_code),
        .fine_gain        (fine_gain),
        .clip_inc         (clip_inc),
        .agc_settled      (agc_settled),
        .sat_event        (sat_event)
    );

    // AFE model: two sources through a PGA of gain 2^((code - 16) / 8)
    real    echo_rms;
    real    far_rms;
    real    dc_offset;
    bit     echo_on;
    bit     far_on;
    bit     glitch_on;
    int     code_line       [PGA_LAT + 1];
    int     glitch_left;
    int     symbol_state;
    int     echo_hist       [          3];
    int     far_hist        [          3];

    int     cycle;
    int     errors;
    int     port_clips;
    int     counted_clips;
    int     last_port_clips;
    int     step_clips;

    // Reference power measurement from rx_dc
    longint ref_echo;
    longint ref_far;
    bit     ref_clip;
    bit     ref_src_echo;
    bit     ref_src_far;
    int     ref_code_echo;
    int     ref_code_far;
    longint ref_square;

    function automatic int next_symbol();
        symbol_state = symbol_state * 1103515245 + 12345;
        return ((symbol_state >>> 16) & 32'h7fff) % 5 - 2;
    endfunction

    function automatic real shaped(ref int hist[3]);
        hist[2] = hist[1];
        hist[1] = hist[0];
        hist[0] = next_symbol();
        return (0.8 * hist[0] + 0.45 * hist[1] - 0.25 * hist[2]) / 1.3454;
    endfunction

    function automatic logic [9:0] convert(real value);
        int code;
        code = int'(value);
        if (code > 511) code = 511;
        if (code < -512) code = -512;
        return code[9:0];
    endfunction

    function automatic int signed10(logic [9:0] value);
        return (value >= 10'h200) ? int'(value) - 1024 : int'(value);
    endfunction

    // Produce the ADC samples for this clock
    task automatic afe_drive();
        real gain;
        logic [9:0] sample[2];
        int applied;
        applied = code_line[PGA_LAT];
        for (int k = PGA_LAT; k > 0; k--) code_line[k] = code_line[k-1];
        code_line[0] = pga_code;
        if (code_line[PGA_LAT] != applied && glitch_on) glitch_left = GLITCH_CLKS;
        gain = 2.0 ** ((real'(code_line[PGA_LAT]) - 16.0) / 8.0);
        for (int i = 0; i < 2; i++) begin
            real line_value;
            line_value = 0.0;
            if (echo_on) line_value += echo_rms * shaped(echo_hist);
            if (far_on) line_value += far_rms * shaped(far_hist);
            sample[i] = convert(gain * line_value + dc_offset);
            if (glitch_left > 0) sample[i] = (i == 0) ? 10'h1ff : 10'h200;
            if (sample[i] == 10'h1ff || sample[i] == 10'h200) port_clips++;
        end
        if (glitch_left > 0) glitch_left--;
        adc_sample = {sample[1], sample[0]};
    endtask

    // Divide by 2^shift, rounding half up
    function automatic longint round_shift(longint value, int shift);
        longint divisor;
        longint shifted;
        if (shift == 0) return value;
        divisor = longint'(1) << shift;
        shifted = value + divisor / 2;
        if (shifted >= 0) return shifted / divisor;
        return -((-shifted + divisor - 1) / divisor);
    endfunction

    // Follow the measurement from the rx_dc port
    task automatic reference_measure();
        longint q;
        if (ref_src_echo) begin
            ref_echo += round_shift(ref_square * 64 - ref_echo, agc_mu);
            ref_code_echo = pga_code;
        end else if (ref_src_far) begin
            ref_far += round_shift(ref_square * 64 - ref_far, agc_mu);
            ref_code_far = pga_code;
        end
        q = signed10(rx_dc[9:0]);
        ref_square = q * q;
        ref_src_echo = agc_meas_echo;
        ref_src_far = agc_meas_far;
        if ((agc_meas_echo || agc_meas_far) && clip_inc != 0) ref_clip = 1'b1;
        if (agc_clear) begin
            ref_echo = 0;
            ref_far = 0;
            ref_clip = 1'b0;
            ref_code_echo = pga_code;
            ref_code_far = pga_code;
        end
    endtask

    function automatic int log_sixteenths(longint value);
        int table_value[16] = '{1, 2, 3, 5, 6, 7, 8, 9, 10, 11, 12, 13, 13, 14, 15, 16};
        int e;
        longint m;
        if (value < 1) value = 1;
        e = 0;
        while ((longint'(1) << (e + 1)) <= value) e++;
        if (e >= 4) m = (value >> (e - 4)) - 16;
        else m = (value << (4 - e)) - 16;
        return 16 * e + table_value[m];
    endfunction

    // Add both measurements in the log domain, each referred to the present code
    function automatic int log_power_sum(int code);
        int add_table[23] = '{15, 13, 12, 10, 9, 8, 6, 6, 5, 4, 3, 3, 3, 2, 2, 2, 1, 1, 1, 1, 1, 1, 0};
        int log_echo;
        int log_far;
        int gap;
        log_echo = log_sixteenths(ref_echo) + 4 * (code - ref_code_echo);
        log_far = log_sixteenths(ref_far) + 4 * (code - ref_code_far);
        gap = (log_echo > log_far) ? log_echo - log_far : log_far - log_echo;
        gap = (gap / 4 > 22) ? 22 : gap / 4;
        return ((log_echo >= log_far) ? log_echo : log_far) + add_table[gap];
    endfunction

    function automatic int expected_code(int code, int target);
        int move;
        int result;
        int diff;
        diff   = log_sixteenths(longint'(target) * 64) - log_power_sum(code) + 2;
        move   = (diff >= 0) ? diff / 4 : -((-diff + 3) / 4);
        result = code + move;
        if (result < 0) result = 0;
        if (result > 31) result = 31;
        if (ref_clip && result > ((code > 0) ? code - 1 : 0)) result = (code > 0) ? code - 1 : 0;
        return result;
    endfunction

    function automatic int expected_fine(int fine, int move);
        int ratio[8] = '{2048, 1878, 1722, 1579, 1448, 1328, 1218, 1117};
        int octave;
        int index;
        longint scaled;
        octave = (move >= 0) ? move / 8 : -((-move + 7) / 8);
        index  = move - 8 * octave;
        scaled = (longint'(fine) * ratio[index]) / 2048;
        if (octave < 0) scaled = scaled << (-octave);
        else scaled = scaled >> octave;
        return (scaled > 4095) ? 4095 : int'(scaled);
    endfunction

    // One clock: apply inputs, take the edge, follow the outputs
    task automatic tick();
        afe_drive();
        reference_measure();
        @(posedge clk);
        #1;
        counted_clips += clip_inc;
        cycle++;
    endtask

    task automatic run_clocks(int count);
        repeat (count) tick();
    endtask

    task automatic wait_settled(int limit);
        int waited;
        waited = 0;
        while (!agc_settled) begin
            tick();
            waited++;
            if (waited > limit) begin
                $fatal(1, "FAIL: agc_settled did not rise within %0d clocks", limit);
            end
        end
    endtask

    // Measure both powers and take a PGA step; check its timing and result
    task automatic gain_step(bit clear_first, bit echo_phase, bit far_phase, int target, output int move);
        int code_before;
        int fine_before;
        int want_code;
        int want_fine;
        int clips_before;
        cfg_agc_target = 16'(target);
        agc_clear = clear_first;
        tick();
        agc_clear = 1'b0;
        if (echo_phase) begin
            echo_on = 1'b1;
            far_on = 1'b0;
            agc_meas_echo = 1'b1;
            run_clocks(MEAS_CLKS);
            agc_meas_echo = 1'b0;
            run_clocks(4);
        end
        if (far_phase) begin
            echo_on = 1'b0;
            far_on = 1'b1;
            agc_meas_far = 1'b1;
            run_clocks(MEAS_CLKS);
            agc_meas_far = 1'b0;
            run_clocks(4);
        end
        echo_on = echo_phase;
        far_on = far_phase;
        code_before = pga_code;
        fine_before = fine_gain;
        want_code = expected_code(code_before, target);
        move = want_code - code_before;
        want_fine = expected_fine(fine_before, move);
        $display("cycle %0d: step from code %0d fine %0d, echo power %0d far power %0d (1/64 LSB^2), clip flag %0b",
                 cycle, code_before, fine_before, ref_echo, ref_far, ref_clip);
        clips_before = counted_clips;

        agc_set = 1'b1;
        tick();
        agc_set = 1'b0;
        for (int k = 1; k < SET_TO_IDLE; k++) begin
            if (agc_settled) begin
                errors++;
                $display("cycle %0d: agc_settled high %0d clocks after agc_set", cycle, k);
            end
            if (k < SET_TO_CODE && pga_code != code_before) begin
                errors++;
                $display("cycle %0d: code moved early", cycle);
            end
            tick();
        end
        if (!agc_settled) begin
            errors++;
            $display("cycle %0d: agc_settled low %0d clocks after agc_set", cycle, SET_TO_IDLE);
        end
        if (pga_code != want_code || fine_gain != want_fine) begin
            errors++;
            $display("cycle %0d: code %0d fine %0d, expected %0d and %0d", cycle, pga_code, fine_gain, want_code,
                     want_fine);
        end
        step_clips = counted_clips - clips_before;
        $display("cycle %0d: applied code %0d fine %0d (move %0d), %0d clipped samples counted during the step", cycle,
                 pga_code, fine_gain, move, step_clips);
    endtask

    // Mean square of ffe_x over a fixed symbol sequence
    task automatic measure_output(int seed, output real mean_square);
        real total;
        symbol_state = seed;
        far_hist = '{0, 0, 0};
        run_clocks(64);
        total = 0.0;
        for (int n = 0; n < 16384; n++) begin
            tick();
            total += real'(signed10(ffe_x[9:0])) ** 2 + real'(signed10(ffe_x[19:10])) ** 2;
        end
        mean_square = total / 32768.0;
    endtask

    // A manual code overrides the output; agc_set then only waits the settle time
    task automatic check_manual();
        int code_before;
        int fine_before;
        code_before = pga_code;
        fine_before = fine_gain;
        manual_en   = 1'b1;
        run_clocks(100);
        if (pga_code != 9) errors++;
        agc_set = 1'b1;
        tick();
        agc_set = 1'b0;
        for (int k = 1; k < 33; k++) begin
            if (agc_settled) errors++;
            tick();
        end
        if (!agc_settled || fine_gain != fine_before) errors++;
        manual_en = 1'b0;
        tick();
        $display("cycle %0d: manual code 9 held, back to code %0d (was %0d), fine %0d (was %0d)", cycle, pga_code,
                 code_before, fine_gain, fine_before);
        if (pga_code != code_before) errors++;
    endtask

    task automatic check_clip_count();
        // clip_inc reports a port sample one clock later, so allow the last clock's samples
        if (port_clips - counted_clips < 0 || port_clips - counted_clips > 2) begin
            errors++;
            $display("clipped samples on the port %0d, counted %0d", port_clips, counted_clips);
        end else begin
            $display("clipped samples on the port %0d, counted %0d", port_clips, counted_clips);
        end
    endtask

    initial begin
        string scenario;
        int move;
        real ideal;
        real mean_before;
        real mean_after;
        real ratio;
        int clean_clips;

        if (!$value$plusargs("scenario=%s", scenario)) scenario = "set";
        $display("tb_afe_agc: scenario %s", scenario);
        errors = 0;
        cycle = 0;
        port_clips = 0;
        counted_clips = 0;
        symbol_state = 1;
        echo_hist = '{0, 0, 0};
        far_hist = '{0, 0, 0};
        code_line = '{16, 16, 16};
        glitch_left = 0;
        glitch_on = (scenario == "clip");
        ref_echo = 0;
        ref_far = 0;
        ref_clip = 1'b0;
        ref_src_echo = 1'b0;
        ref_src_far = 1'b0;
        ref_square = 0;
        ref_code_echo = 16;
        ref_code_far = 16;
        agc_mu = 4'd8;
        agc_clear = 1'b0;
        agc_meas_echo = 1'b0;
        agc_meas_far = 1'b0;
        agc_set = 1'b0;
        fine_run = 1'b0;
        manual_en = 1'b0;
        cfg_agc_target = 16'd6000;
        echo_on = 1'b0;
        far_on = 1'b0;

        run_clocks(4);
        rst_n = 1'b1;
        wait_settled(100);

        if (scenario == "set" || scenario == "clip") begin
            // A strong echo clips at the reset code, the far end is weaker
            echo_rms  = 300.0;
            far_rms   = 80.0;
            dc_offset = 6.0;
            run_clocks(20000);
            gain_step(1'b1, 1'b1, 1'b1, 12000, move);
            ideal = 4.0 * $ln(12000.0 / (echo_rms * echo_rms + far_rms * far_rms)) / $ln(2.0);
            $display("ideal move %.2f codes, applied %0d", ideal, move);
            if (move > ideal + 1.5 || move < ideal - 1.5) begin
                errors++;
                $display("move too far from the ideal");
            end
            clean_clips = counted_clips;
            run_clocks(20000);
            $display("clipped samples in 20000 clocks after the step: %0d", counted_clips - clean_clips);
            if (counted_clips != clean_clips) begin
                errors++;
            end
            if (scenario == "clip" && step_clips < GLITCH_CLKS * 2) begin
                errors++;
                $display("the PGA glitch was not counted");
            end
            check_clip_count();
            if (scenario == "set") check_manual();
        end else if (scenario == "provisional") begin
            // Slave order: far end alone and a provisional step, then the own echo and the final step
            echo_rms  = 60.0;
            far_rms   = 40.0;
            dc_offset = 2.0;
            run_clocks(20000);
            gain_step(1'b1, 1'b0, 1'b1, 12000, move);
            run_clocks(2000);
            gain_step(1'b0, 1'b1, 1'b0, 12000, move);
            ideal = 16.0 + 4.0 * $ln(12000.0 / (echo_rms * echo_rms + far_rms * far_rms)) / $ln(2.0);
            $display("final code %0d, ideal %.2f for the summed power", pga_code, ideal);
            if (real'(pga_code) > ideal + 1.5 || real'(pga_code) < ideal - 1.5) errors++;
            echo_on = 1'b1;
            far_on = 1'b1;
            clean_clips = counted_clips;
            run_clocks(20000);
            $display("clipped samples in 20000 clocks after the final step: %0d", counted_clips - clean_clips);
            if (counted_clips != clean_clips) errors++;
        end else if (scenario == "track") begin
            // Let the fine gain bring the output power to the target
            echo_rms       = 0.0;
            far_rms        = 60.0;
            dc_offset      = 3.0;
            far_on         = 1'b1;
            cfg_agc_target = 16'd5000;
            run_clocks(2000);
            fine_run = 1'b1;
            for (int n = 0; n < 6; n++) begin
                run_clocks(10000);
                $display("cycle %0d: tracking, fine gain %0d", cycle, fine_gain);
            end
            measure_output(91, mean_after);
            ratio = mean_after / 5000.0;
            $display("output mean square %.1f, target 5000, ratio %.4f", mean_after, ratio);
            if (ratio > 1.03 || ratio < 0.97) errors++;
            fine_run = 1'b0;
        end else begin
            // Compensate the fine gain so the output keeps its scale
            echo_rms  = 0.0;
            far_rms   = 60.0;
            dc_offset = 0.0;
            far_on    = 1'b1;
            run_clocks(30000);
            measure_output(77, mean_before);
            gain_step(1'b1, 1'b0, 1'b1, 10182, move);
            run_clocks(30000);
            measure_output(77, mean_after);
            ratio = $sqrt(mean_after / mean_before);
            $display("output rms before %.3f, after %.3f, ratio %.4f", $sqrt(mean_before), $sqrt(mean_after), ratio);
            if (move == 0 || ratio > 1.01 || ratio < 0.99) errors++;
            gain_step(1'b1, 1'b0, 1'b1, 2140, move);
            run_clocks(30000);
            measure_output(77, mean_after);
            ratio = $sqrt(mean_after / mean_before);
            $display("output rms after the second step %.3f, ratio %.4f", $sqrt(mean_after), ratio);
            if (move == 0 || ratio > 1.01 || ratio < 0.99) errors++;
        end

        if (errors == 0) begin
            $display("PASS: tb_afe_agc %s", scenario);
            $finish;
        end else begin
            $fatal(1, "FAIL: tb_afe_agc %s with %0d errors", scenario, errors);
        end
    end

    initial begin
        #(WATCHDOG * 16);
        $fatal(1, "FAIL: tb_afe_agc watchdog");
    end

endmodule
