// Converter control gain test

`timescale 1ns / 1ps
`include "alp_defines.vh"

module tb_afe_agc #(
    parameter integer BUILD_T = 0
);

    localparam integer WATCHDOG = 600000;
    localparam integer PGA_LAT = 2;
    localparam integer GLITCH_CLKS = 8;
    localparam integer MEAS_CLKS = 4096;
    localparam integer SET_TO_CODE = 21;
    localparam integer SET_TO_IDLE = 53;
    localparam integer FINE_INIT = 683;
    localparam integer PRESET_NEAR = 14'h1200;
    localparam integer PRESET_FAR = -14'sd4915;
    localparam integer PRESET_FINE = 310;
    localparam integer PRESET_LEVEL = 420;

    logic        clk = 1'b0;
    logic        rst_n = 1'b0;

    logic [19:0] adc_sample;
    logic [ 3:0] agc_mu;
    logic        agc_clear;
    logic        agc_meas_echo;
    logic        agc_meas_far;
    logic        agc_set;
    logic        gain_hold;
    logic        held_load;
    logic [ 4:0] held_pga;
    logic [11:0] held_fine;
    logic [15:0] cfg_agc_target;
    logic        manual_en;
    logic        mode_100tx;

    wire  [19:0] rx_dc;
    wire  [19:0] ffe_x;
    wire  [ 4:0] pga_code;
    wire  [11:0] fine_gain;
    wire  [ 1:0] clip_inc;
    wire         agc_settled;
    wire         sat_event;
    wire  [ 9:0] log_far;
    wire         level_far;
    wire  [13:0] preset_near;
    wire  [13:0] preset_far;

    always #8 clk = ~clk;

    alp_afe_ctl #(
        .BUILD_T(BUILD_T)
    ) dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .adc_sample       (adc_sample),
        .dac_code         (16'd0),
        .dec_sym          (6'd0),
        .eq_err           (24'd0),
        .agc_mu           (agc_mu),
        .blw_mu           (4'd15),
        .agc_clear        (agc_clear),
        .agc_meas_echo    (agc_meas_echo),
        .agc_meas_far     (agc_meas_far),
        .agc_set          (agc_set),
        .blw_run          (1'b0),
        .ffe_negative     (1'b0),
        .dc_hold          (1'b0),
        .gain_hold        (gain_hold),
        .held_load        (held_load),
        .held_pga         (held_pga),
        .held_fine        (held_fine),
        .cfg_loopback     (1'b0),
        .cfg_mode_100tx   (mode_100tx),
        .cfg_agc_target   (cfg_agc_target),
        .cfg_fine_init    (12'(FINE_INIT)),
        .cfg_pga_manual_en(manual_en),
        .cfg_pga_manual   (5'd9),
        .cfg_ffe_init     (14'(PRESET_NEAR)),
        .cfg_ffe_far      (14'(PRESET_FAR)),
        .cfg_preset_level (10'(PRESET_LEVEL)),
        .cfg_preset_fine  (12'(PRESET_FINE)),
        .cfg_preset_scale (1'b1),
        .preset_write     (1'b0),
        .rx_dc            (rx_dc),
        .ffe_x            (ffe_x),
        .pga_code         (pga_code),
        .fine_gain        (fine_gain),
        .clip_inc         (clip_inc),
        .agc_settled      (agc_settled),
        .sat_event        (sat_event),
        .log_far          (log_far),
        .level_far        (level_far),
        .preset_near      (preset_near),
        .preset_far       (preset_far)
    );

    // AFE model: two sources through a PGA of gain 2^((code - 16) / 8)
    real    echo_rms;
    real    far_rms;
    real    dc_offset;
    bit     echo_on;
    bit     far_on;
    bit     glitch_on;
    bit     clip_burst;
    int     code_line        [PGA_LAT + 1];
    int     glitch_left;
    int     symbol_state;
    int     echo_hist        [          3];
    int     far_hist         [          3];

    int     cycle;
    int     errors;
    int     port_clips;
    int     counted_clips;
    int     step_clips;
    int     sat_count;

    // Reference pipeline and level measurement, written from the unit page
    longint ref_adc          [          2];
    bit     ref_in_valid;
    longint ref_base;
    bit     ref_base_valid;
    longint ref_dc;
    bit     ref_update;
    bit     ref_update_echo;
    bit     ref_fresh;
    bit     ref_capture;
    bit     ref_capture_echo;
    longint ref_mean;
    int     ref_log_echo;
    int     ref_log_far;
    int     ref_limit;
    int     ref_mult;
    bit     ref_scale_en;
    bit     ref_echo_last;

    // True mean magnitude at the ADC over the last window of each source
    real    true_sum;
    int     true_count;
    real    true_peak;
    real    true_echo;
    real    true_far;
    int     true_echo_code;
    int     true_far_code;

    function automatic longint floor_div(longint value, int shift);
        longint divisor;
        divisor = longint'(1) << shift;
        if (value >= 0) return value / divisor;
        return -((-value + divisor - 1) / divisor);
    endfunction

    function automatic longint clamp(longint value, int width);
        longint top;
        top = (longint'(1) << (width - 1)) - 1;
        if (value > top) return top;
        if (value < -top - 1) return -top - 1;
        return value;
    endfunction

    // Divide by 2^shift, rounding half up
    function automatic longint round_shift(longint value, int shift);
        if (shift == 0) return value;
        return floor_div(value + (longint'(1) << (shift - 1)), shift);
    endfunction

    function automatic int short_gain(int gain);
        return (gain > 1024) ? 128 : gain / 8;
    endfunction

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
            if (i == 0 && (agc_meas_echo || agc_meas_far)) begin
                true_sum += (gain * line_value >= 0.0) ? gain * line_value : -gain * line_value;
                true_count++;
                if (gain * line_value > true_peak) true_peak = gain * line_value;
                if (-gain * line_value > true_peak) true_peak = -gain * line_value;
            end
            if (glitch_left > 0 || clip_burst) sample[i] = (i == 0) ? 10'h1ff : 10'h200;
            if (sample[i] == 10'h1ff || sample[i] == 10'h200) port_clips++;
        end
        if (glitch_left > 0) glitch_left--;
        adc_sample = {sample[1], sample[0]};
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

    // Follow the input and base registers, the DC loop and the level measurement for one edge
    task automatic reference_step();
        longint x_dc[2];
        longint level;
        longint start;
        bit measuring;
        bit update;
        bit switching;
        measuring = agc_meas_echo || agc_meas_far;
        for (int i = 0; i < 2; i++) x_dc[i] = 4 * ref_adc[i] - floor_div(ref_dc, 17);

        // Measurement, from the base sample of this clock
        update = ref_update && ref_base_valid;
        if (ref_capture) begin
            if (ref_capture_echo) ref_log_echo = 2 * log_sixteenths(ref_mean) + 4 * (31 - pga_code);
            else ref_log_far = 2 * log_sixteenths(ref_mean) + 4 * (31 - pga_code);
            ref_echo_last = ref_capture_echo;
        end
        if (update) begin
            level = (ref_base < 0) ? -ref_base - 1 : ref_base;
            start = ref_fresh ? 0 : ref_mean;
            if (BUILD_T != 0 && mode_100tx) ref_mean = (8 * level > start) ? 8 * level : start;
            else ref_mean = start + round_shift(level * 32 - start, agc_mu);
        end
        if (clip_inc != 0 && measuring && pga_code - 1 < ref_limit) ref_limit = (pga_code > 0) ? pga_code - 1 : 0;
        switching        = ref_update && measuring && (agc_meas_echo != ref_update_echo);
        ref_capture      = update && (!measuring || switching);
        ref_capture_echo = ref_update_echo;
        ref_fresh        = measuring && (!ref_update || switching);
        ref_update       = measuring;
        ref_update_echo  = agc_meas_echo;
        if (agc_clear) begin
            ref_log_echo = 0;
            ref_log_far  = 0;
            ref_limit    = 31;
            ref_echo_last = 1'b0;
            if (!gain_hold && !held_load) begin
                ref_mult     = short_gain(FINE_INIT);
                ref_scale_en = 1'b0;
            end
        end

        // Pipeline, with the blw integrator at zero; the level reads the base in half an LSB
        ref_base = floor_div(clamp(x_dc[0], 13), 1);
        ref_base_valid = ref_in_valid;
        if (ref_in_valid) ref_dc = clamp(ref_dc + x_dc[0] + x_dc[1], 29);
        ref_in_valid = 1'b1;
        ref_adc[0]   = signed10(adc_sample[9:0]);
        ref_adc[1]   = signed10(adc_sample[19:10]);
    endtask

    // Add both measurements in the log domain
    function automatic int log_sum();
        int add_table[23] = '{15, 13, 12, 10, 9, 8, 6, 6, 5, 4, 3, 3, 3, 2, 2, 2, 1, 1, 1, 1, 1, 1, 0};
        int gap;
        gap = (ref_log_echo > ref_log_far) ? ref_log_echo - ref_log_far : ref_log_far - ref_log_echo;
        gap = (gap / 4 > 22) ? 22 : gap / 4;
        return ((ref_log_echo >= ref_log_far) ? ref_log_echo : ref_log_far) + add_table[gap];
    endfunction

    function automatic int expected_code(int target);
        int result;
        result = 31 + int'(floor_div(longint'(log_sixteenths(target) + 194 - log_sum()), 2));
        if (result < 0) result = 0;
        if (result > 31) result = 31;
        if (result > ref_limit) result = ref_limit;
        return result;
    endfunction

    // New short fine gain after a move of the given codes; flags a saturation at 1.0
    function automatic int expected_mult(int mult, int move, output bit saturated);
        int ratio[8] = '{2048, 1878, 1722, 1579, 1448, 1328, 1218, 1117};
        int octave;
        int index;
        longint acc;
        saturated = 1'b0;
        octave = int'(floor_div(move, 3));
        index = move - 8 * octave;
        acc = (longint'(mult) * ratio[index]) / 1024;
        for (int k = 0; k < -octave; k++) begin
            if (2 * acc > 256) begin
                acc = 256;
                saturated = 1'b1;
            end else begin
                acc = 2 * acc;
            end
        end
        for (int k = 0; k < octave; k++) acc = acc / 2;
        return int'((acc + 1) / 2);
    endfunction

    // Master's cursor preset after a step: the shortfall below r_max in whole codes scales the base
    function automatic int expected_preset(int base, int span);
        int ratio[8] = '{2048, 1878, 1722, 1579, 1448, 1328, 1218, 1117};
        int rmax_log;
        int shortfall;
        int codes;
        rmax_log = 2 * (161 - log_sixteenths(PRESET_FINE));
        if (rmax_log < 0) rmax_log = 0;
        shortfall = (span >= rmax_log) ? 0 : rmax_log - span;
        codes = (shortfall + 2) / 4;
        return int'(floor_div(longint'(base) * ratio[codes % 8], 11 + codes / 8));
    endfunction

    // One clock: apply inputs, take the edge, follow the outputs
    task automatic tick();
        afe_drive();
        reference_step();
        @(posedge clk);
        #1;
        counted_clips += clip_inc;
        sat_count += int'(sat_event);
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

    // Measure one source over a window and note its true mean magnitude
    task automatic measure(bit echo);
        echo_on = echo;
        far_on = !echo;
        true_sum = 0.0;
        true_count = 0;
        true_peak = 0.0;
        if (echo) agc_meas_echo = 1'b1;
        else agc_meas_far = 1'b1;
        run_clocks(MEAS_CLKS);
        agc_meas_echo = 1'b0;
        agc_meas_far  = 1'b0;
        run_clocks(4);
        if (echo) begin
            true_echo = true_sum / true_count;
            true_echo_code = pga_code;
        end else begin
            true_far = true_sum / true_count;
            true_far_code = pga_code;
        end
        $display("cycle %0d: %s level measured at code %0d, log %0d, true mean magnitude %.1f", cycle,
                 echo ? "echo" : "far", pga_code, echo ? ref_log_echo : ref_log_far, echo ? true_echo : true_far);
    endtask

    // Measure the echo and then the far end with no clock between the windows
    task automatic measure_back_to_back();
        echo_on = 1'b1;
        far_on = 1'b0;
        true_sum = 0.0;
        true_count = 0;
        agc_meas_echo = 1'b1;
        run_clocks(MEAS_CLKS);
        true_echo = true_sum / true_count;
        true_echo_code = pga_code;
        agc_meas_echo = 1'b0;
        echo_on = 1'b0;
        far_on = 1'b1;
        true_sum = 0.0;
        true_count = 0;
        agc_meas_far = 1'b1;
        run_clocks(MEAS_CLKS);
        agc_meas_far = 1'b0;
        run_clocks(4);
        true_far = true_sum / true_count;
        true_far_code = pga_code;
        $display("cycle %0d: echo and far levels measured back to back at code %0d, logs %0d and %0d", cycle, pga_code,
                 ref_log_echo, ref_log_far);
    endtask

    // Take a PGA step; check its timing, code and fine gain against the reference
    task automatic gain_step(int target, output int move);
        int code_before;
        int mult_before;
        int want_code;
        int want_mult;
        int clips_before;
        int sat_before;
        int want_near;
        int want_far;
        bit want_sat;
        cfg_agc_target = 16'(target);
        code_before = pga_code;
        mult_before = ref_mult;
        want_code = expected_code(target);
        want_near = expected_preset(PRESET_NEAR, log_sum() - ref_log_far);
        want_far = expected_preset(PRESET_FAR, log_sum() - ref_log_far);
        move = want_code - code_before;
        // A step is compensated after an own-echo measurement or a held-state load
        want_mult = (ref_scale_en || ref_echo_last) ? expected_mult(mult_before, move, want_sat) : mult_before;
        if (!(ref_scale_en || ref_echo_last)) want_sat = 1'b0;
        $display("cycle %0d: step from code %0d fine %0d, logs echo %0d far %0d, limit %0d, scaling %0b", cycle,
                 code_before, fine_gain, ref_log_echo, ref_log_far, ref_limit, ref_scale_en);
        clips_before = counted_clips;
        sat_before = sat_count;

        agc_set = 1'b1;
        tick();
        agc_set = 1'b0;
        for (int k = 1; k < SET_TO_IDLE; k++) begin
            if (agc_settled) begin
                errors++;
                $display("cycle %0d: agc_settled high %0d clocks after agc_set", cycle, k);
            end
            if (k < SET_TO_CODE && (pga_code != code_before || fine_gain != 12'(8 * mult_before))) begin
                errors++;
                $display("cycle %0d: code or fine gain moved early", cycle);
            end
            tick();
        end
        if (!agc_settled) begin
            errors++;
            $display("cycle %0d: agc_settled low %0d clocks after agc_set", cycle, SET_TO_IDLE);
        end
        if (pga_code != want_code || fine_gain != 12'(8 * want_mult)) begin
            errors++;
            $display("cycle %0d: code %0d fine %0d, expected %0d and %0d", cycle, pga_code, fine_gain, want_code,
                     8 * want_mult);
        end
        if ((sat_count != sat_before) != want_sat) begin
            errors++;
            $display("cycle %0d: %0d saturation events, expected %0b", cycle, sat_count - sat_before, want_sat);
        end
        if (int'($signed(preset_near)) != want_near || int'($signed(preset_far)) != want_far) begin
            errors++;
            $display("cycle %0d: presets %0d and %0d, expected %0d and %0d", cycle, $signed(preset_near),
                     $signed(preset_far), want_near, want_far);
        end
        if (log_far != 10'(ref_log_far) || level_far != (ref_log_far == 0 || ref_log_far < PRESET_LEVEL)) begin
            errors++;
            $display("cycle %0d: far log %0d level bit %0b, expected %0d", cycle, log_far, level_far, ref_log_far);
        end
        $display("cycle %0d: presets %0d and %0d from the span %0d, level bit %0b", cycle, $signed(preset_near),
                 $signed(preset_far), log_sum() - ref_log_far, level_far);
        ref_mult = want_mult;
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

    // Ideal code for the summed level of both sources, from the true magnitudes
    function automatic real ideal_code(int code, int target);
        real echo;
        real far;
        echo = true_echo * 2.0 ** (real'(code - true_echo_code) / 8.0);
        far  = true_far * 2.0 ** (real'(code - true_far_code) / 8.0);
        return real'(code) + 8.0 * $ln($sqrt(real'(target)) / $sqrt(echo ** 2 + far ** 2)) / $ln(2.0);
    endfunction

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
        $display("clipped samples on the port %0d, counted %0d", port_clips, counted_clips);
        if (port_clips - counted_clips < 0 || port_clips - counted_clips > 2) errors++;
    endtask

    task automatic check_clean(int clocks);
        int clean_clips;
        echo_on = 1'b1;
        far_on = 1'b1;
        clean_clips = counted_clips;
        run_clocks(clocks);
        $display("clipped samples in %0d clocks with both sources after the step: %0d", clocks,
                 counted_clips - clean_clips);
        if (counted_clips != clean_clips) errors++;
    endtask

    // Nothing moves while the gain is held; a held load still applies
    task automatic check_hold();
        int code_before;
        int fine_before;
        int settled_low;
        code_before = pga_code;
        fine_before = fine_gain;
        gain_hold   = 1'b1;
        run_clocks(10);

        // Measure, clear, clip and step while held
        echo_on = 1'b1;
        far_on = 1'b1;
        clip_burst = 1'b1;
        agc_meas_far = 1'b1;
        run_clocks(500);
        agc_meas_far = 1'b0;
        clip_burst   = 1'b0;
        run_clocks(4);
        agc_clear = 1'b1;
        tick();
        agc_clear   = 1'b0;
        settled_low = 0;
        for (int n = 0; n < 5; n++) begin
            agc_set = 1'b1;
            tick();
            agc_set = 1'b0;
            for (int k = 0; k < 60; k++) begin
                settled_low += int'(!agc_settled);
                tick();
            end
        end
        $display("cycle %0d: held: code %0d fine %0d (were %0d and %0d), agc_settled low in %0d clocks", cycle,
                 pga_code, fine_gain, code_before, fine_before, settled_low);
        if (pga_code != code_before || fine_gain != fine_before || settled_low != 0) errors++;

        // A step already running when the hold rises is abandoned
        gain_hold = 1'b0;
        measure(1'b0);
        agc_set = 1'b1;
        tick();
        agc_set = 1'b0;
        run_clocks(8);
        gain_hold = 1'b1;
        run_clocks(SET_TO_IDLE + 10);
        $display("cycle %0d: step abandoned by the hold: code %0d fine %0d, settled %0b", cycle, pga_code, fine_gain,
                 agc_settled);
        if (pga_code != code_before || fine_gain != fine_before || !agc_settled) errors++;

        // A held-state load is the one change allowed
        held_pga  = 5'd11;
        held_fine = 12'd900;
        held_load = 1'b1;
        tick();
        held_load = 1'b0;
        ref_mult  = short_gain(900);
        ref_scale_en = 1'b1;
        run_clocks(40);
        $display("cycle %0d: held load while held: code %0d fine %0d", cycle, pga_code, fine_gain);
        if (pga_code != 11 || fine_gain != 12'(8 * ref_mult)) errors++;
        gain_hold = 1'b0;
    endtask

    initial begin
        string scenario;
        int move;
        real ideal;
        real mean_before;
        real mean_after;
        real ratio;
        int clip_code;

        if (!$value$plusargs("scenario=%s", scenario)) scenario = "set";
        $display("tb_afe_agc: scenario %s", scenario);
        errors = 0;
        cycle = 0;
        port_clips = 0;
        counted_clips = 0;
        sat_count = 0;
        symbol_state = 1;
        echo_hist = '{0, 0, 0};
        far_hist = '{0, 0, 0};
        code_line = '{16, 16, 16};
        glitch_left = 0;
        glitch_on = 1'b0;
        clip_burst = 1'b0;
        ref_in_valid = 1'b0;
        ref_base_valid = 1'b0;
        ref_dc = 0;
        ref_update = 1'b0;
        ref_update_echo = 1'b0;
        ref_fresh = 1'b0;
        ref_capture = 1'b0;
        ref_capture_echo = 1'b0;
        ref_mean = 0;
        ref_log_echo = 0;
        ref_log_far = 0;
        ref_limit = 31;
        ref_mult = 128;
        ref_scale_en = 1'b0;
        ref_echo_last = 1'b0;
        true_echo = 0.0;
        true_far = 0.0;
        true_echo_code = 16;
        true_far_code = 16;
        agc_mu = 4'd8;
        agc_clear = 1'b0;
        agc_meas_echo = 1'b0;
        agc_meas_far = 1'b0;
        agc_set = 1'b0;
        gain_hold = 1'b0;
        held_load = 1'b0;
        held_pga = 5'd0;
        held_fine = 12'd0;
        manual_en = 1'b0;
        mode_100tx = 1'b0;
        cfg_agc_target = 16'd4096;
        echo_on = 1'b0;
        far_on = 1'b0;

        // Start from power-up values that saturate the pipeline, then reset for one clock only
        dut.adc_reg = {10'h200, 10'h1ff};
        dut.dc_acc_reg = 29'h10000000;
        dut.blw_acc_reg = 24'h7fffff;
        run_clocks(1);
        rst_n = 1'b1;
        ref_in_valid = 1'b0;
        ref_base_valid = 1'b0;
        ref_dc = 0;
        ref_update = 1'b0;
        ref_fresh = 1'b0;
        ref_capture = 1'b0;
        wait_settled(100);
        if (sat_count != 0) begin
            errors++;
            $display("sat_event pulsed %0d times after reset", sat_count);
        end

        glitch_on = (scenario == "clip");
        agc_clear = 1'b1;
        tick();
        agc_clear = 1'b0;

        if (scenario == "set" || scenario == "clip") begin
            // A strong echo clips at the reset code, the far end is weaker
            echo_rms  = 300.0;
            far_rms   = 80.0;
            dc_offset = 6.0;
            if (scenario == "set") begin
                measure_back_to_back();
            end else begin
                measure(1'b1);
                measure(1'b0);
            end
            ideal = ideal_code(pga_code, 6000);
            gain_step(6000, move);
            $display("ideal code %.2f for the summed level, applied %0d", ideal, pga_code);
            if (real'(pga_code) > ideal + 1.5 || real'(pga_code) < ideal - 1.5) begin
                errors++;
                $display("code too far from the ideal");
            end
            if (fine_gain != 12'(8 * short_gain(FINE_INIT))) begin
                errors++;
                $display("the first step after a clear changed the fine gain");
            end
            check_clean(20000);
            if (scenario == "clip" && step_clips < GLITCH_CLKS * 2) begin
                errors++;
                $display("the PGA glitch was not counted");
            end
            check_clip_count();
            if (scenario == "set") check_manual();
        end else if (scenario == "stepclip") begin
            // The ADC clips through a step: the step uses the levels measured before, and every clip is counted
            echo_rms  = 60.0;
            far_rms   = 40.0;
            dc_offset = 2.0;
            measure(1'b0);
            gain_step(6000, move);
            measure(1'b1);
            cfg_agc_target = 16'd6000;
            fork
                gain_step(6000, move);
                begin
                    @(negedge clk);
                    clip_burst = 1'b1;
                    repeat (SET_TO_CODE + 4) @(negedge clk);
                    clip_burst = 1'b0;
                end
            join
            $display("cycle %0d: %0d clipped samples counted during the step", cycle, step_clips);
            if (step_clips < 2 * SET_TO_CODE) begin
                errors++;
                $display("clipping during the step was not counted");
            end
            if (ref_limit != 31) begin
                errors++;
                $display("clipping outside a measurement set the limit");
            end

            // A few clipped samples during a measurement keep the next code below the clipping one
            echo_rms = 100.0;
            fork
                measure(1'b1);
                begin
                    repeat (MEAS_CLKS / 2) @(negedge clk);
                    clip_burst = 1'b1;
                    repeat (3) @(negedge clk);
                    clip_burst = 1'b0;
                end
            join
            clip_code = pga_code;
            gain_step(65535, move);
            $display("cycle %0d: code %0d after clipping at code %0d", cycle, pga_code, clip_code);
            if (pga_code >= clip_code) errors++;
            check_clip_count();
        end else if (scenario == "peak") begin
            // MLT-3 in 100BASE-TX mode: the far end's peak sets the code, a quarter of it at the target
            if (BUILD_T == 0) begin
                errors++;
                $display("the peak scenario needs build T");
            end
            mode_100tx = 1'b1;
            echo_rms   = 0.0;
            far_rms    = 40.0;
            dc_offset  = 2.0;
            measure(1'b0);
            ideal = real'(pga_code) + 8.0 * $ln($sqrt(6000.0) / (true_peak / 4.0)) / $ln(2.0);
            $display("far end peak %.1f, mean magnitude %.1f at code %0d", true_peak, true_far, pga_code);
            gain_step(6000, move);
            $display("peak code %0d, ideal %.2f for a quarter of the peak at the target", pga_code, ideal);
            if (real'(pga_code) > ideal + 1.5 || real'(pga_code) < ideal - 1.5) begin
                errors++;
                $display("code too far from the ideal");
            end
            check_clean(20000);
        end else if (scenario == "provisional") begin
            // Slave order: far end alone and a provisional step, then the own echo and the final step
            echo_rms  = 40.0;
            far_rms   = 40.0;
            dc_offset = 2.0;
            measure(1'b0);
            gain_step(6000, move);
            run_clocks(2000);
            measure(1'b1);
            ideal = ideal_code(pga_code, 6000);
            gain_step(6000, move);
            $display("final code %0d, ideal %.2f for the summed level", pga_code, ideal);
            if (real'(pga_code) > ideal + 1.5 || real'(pga_code) < ideal - 1.5) errors++;
            check_clean(20000);
        end else if (scenario == "hold") begin
            echo_rms  = 60.0;
            far_rms   = 40.0;
            dc_offset = 3.0;
            measure(1'b0);
            gain_step(6000, move);
            measure(1'b1);
            gain_step(6000, move);
            check_hold();
            check_clip_count();
        end else begin
            // Keep the start gain on a far-end step, then compensate the steps after own-echo measurements
            echo_rms  = 60.0;
            far_rms   = 60.0;
            dc_offset = 0.0;
            measure(1'b0);
            gain_step(1600, move);
            if (fine_gain != 12'(8 * short_gain(FINE_INIT))) begin
                errors++;
                $display("a step after a far-end measurement changed the fine gain");
            end
            measure(1'b1);
            gain_step(1600, move);
            run_clocks(30000);
            measure_output(77, mean_before);
            measure(1'b1);
            gain_step(3000, move);
            run_clocks(30000);
            measure_output(77, mean_after);
            ratio = $sqrt(mean_after / mean_before);
            $display("output rms before %.3f, after %.3f, ratio %.4f", $sqrt(mean_before), $sqrt(mean_after), ratio);
            if (move == 0 || ratio > 1.01 || ratio < 0.99) errors++;
            measure(1'b1);
            gain_step(1700, move);
            run_clocks(30000);
            measure_output(77, mean_after);
            ratio = $sqrt(mean_after / mean_before);
            $display("output rms after the second step %.3f, ratio %.4f", $sqrt(mean_after), ratio);
            if (move == 0 || ratio > 1.01 || ratio < 0.99) errors++;

            // A step that would raise the fine gain above 1.0 stops at 1.0 and reports it
            measure(1'b1);
            gain_step(100, move);
            $display("fine gain after a large step down: %0d", fine_gain);
            if (fine_gain != 12'd1024) errors++;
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
