// Converter control datapath test

`timescale 1ns / 1ps
`include "alp_defines.vh"

module tb_afe_datapath;

    parameter integer BUILD_T = 0;

    localparam integer CYCLES = 200000;
    localparam integer DC_TAU = 65536;
    localparam integer DC_CYCLES = 8 * DC_TAU;
    localparam integer WATCHDOG = CYCLES + DC_CYCLES + 1000;
    localparam integer ADC_IMPULSE = 8;
    localparam integer IMPULSE_END = 40;
    localparam real DC_TARGET = 37.5;
    localparam real DC_SCALE = 524288.0;

    logic        clk = 1'b0;
    logic        rst_n = 1'b0;

    logic [19:0] adc_sample;
    logic [15:0] dac_code;
    logic [ 5:0] dec_sym;
    logic [23:0] eq_err;
    logic [ 3:0] agc_mu;
    logic [ 3:0] blw_mu;
    logic        blw_run;
    logic        ffe_negative;
    logic        held_load;
    logic        dc_hold;
    logic        gain_hold;
    logic        agc_clear;
    logic [11:0] fine_init;
    logic [ 4:0] held_pga;
    logic [11:0] held_fine;
    logic        cfg_loopback;
    logic        cfg_mode_100tx;

    wire  [19:0] rx_dc;
    wire  [19:0] ffe_x;
    wire  [ 4:0] pga_code;
    wire  [11:0] fine_gain;
    wire  [ 1:0] clip_inc;
    wire         agc_settled;
    wire         sat_event;

    always #8 clk = ~clk;

    alp_afe_ctl #(
        .BUILD_T(BUILD_T)
    ) dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .adc_sample       (adc_sample),
        .dac_code         (dac_code),
        .dec_sym          (dec_sym),
        .eq_err           (eq_err),
        .agc_mu           (agc_mu),
        .blw_mu           (blw_mu),
        .agc_clear        (agc_clear),
        .agc_meas_echo    (1'b0),
        .agc_meas_far     (1'b0),
        .agc_set          (1'b0),
        .blw_run          (blw_run),
        .ffe_negative     (ffe_negative),
        .dc_hold          (dc_hold),
        .gain_hold        (gain_hold),
        .held_load        (held_load),
        .held_pga         (held_pga),
        .held_fine        (held_fine),
        .cfg_loopback     (cfg_loopback),
        .cfg_mode_100tx   (cfg_mode_100tx),
        .cfg_agc_target   (16'd4000),
        .cfg_fine_init    (fine_init),
        .cfg_pga_manual_en(1'b0),
        .cfg_pga_manual   (5'd0),
        .rx_dc            (rx_dc),
        .ffe_x            (ffe_x),
        .pga_code         (pga_code),
        .fine_gain        (fine_gain),
        .clip_inc         (clip_inc),
        .agc_settled      (agc_settled),
        .sat_event        (sat_event)
    );

    // Reference state, written from the unit page
    longint ref_adc        [2];
    longint ref_base       [2];
    longint ref_out        [2];
    longint ref_dc;
    longint ref_blw;
    longint ref_mult;
    int     ref_pga;
    bit     ref_in_valid;
    bit     ref_base_valid;
    bit     ref_sat;
    int     known;

    int     errors;
    int     checked;
    int     clips_seen;
    int     sat_seen;
    int     hold_clocks;
    int     first_out;
    real    dc_start;
    real    dc_at_tau;
    real    dc_used;
    real    dc_expected;
    real    dc_tolerance;

    // Divide by a power of two, rounding towards minus infinity
    function automatic longint floor_div(longint value, int shift);
        longint divisor;
        divisor = longint'(1) << shift;
        if (value >= 0) return value / divisor;
        return -((-value + divisor - 1) / divisor);
    endfunction

    function automatic longint clamp(longint value, int width, ref bit hit);
        longint top;
        longint bottom;
        top    = (longint'(1) << (width - 1)) - 1;
        bottom = -(longint'(1) << (width - 1));
        if (value > top) begin
            hit = 1'b1;
            return top;
        end
        if (value < bottom) begin
            hit = 1'b1;
            return bottom;
        end
        return value;
    endfunction

    function automatic longint field(logic [63:0] bus, int index, int width);
        longint value;
        value = longint'((bus >> (index * width)) & ((64'd1 << width) - 1));
        if (value >= (longint'(1) << (width - 1))) value = value - (longint'(1) << width);
        return value;
    endfunction

    // Short fine gain from a 12-bit gain: eighths of the 1/1024 unit, at most 1.0
    function automatic longint short_gain(longint gain);
        if (gain > 1024) return 128;
        return gain / 8;
    endfunction

    // Advance the reference by one clock edge with the inputs now applied
    task automatic reference_step();
        longint x_dc       [2];
        longint next_adc   [2];
        longint error_sum;
        longint gain_shift;
        bit     hit;
        bit     sat_now;

        sat_now = 1'b0;
        for (int i = 0; i < 2; i++) begin
            x_dc[i] = 4 * ref_adc[i] - floor_div(ref_dc, 17);
        end

        // Datapath registers take no reset
        for (int i = 0; i < 2; i++) begin
            hit = 1'b0;
            ref_out[i] = clamp(floor_div(ref_base[i] * ref_mult + 256, 9), 10, hit);
            if (hit && ref_base_valid) sat_now = 1'b1;
            hit = 1'b0;
            ref_base[i] = clamp(floor_div(2 * x_dc[i] - floor_div(ref_blw, 12), 1), 13, hit);
            if (hit && ref_in_valid) sat_now = 1'b1;
            next_adc[i] = cfg_loopback ? 2 * field(dac_code, i, 8) : field(adc_sample, i, 10);
        end

        if (!rst_n) begin
            ref_dc         = 0;
            ref_blw        = 0;
            ref_mult       = 128;
            ref_pga        = 16;
            ref_in_valid   = 1'b0;
            ref_base_valid = 1'b0;
            sat_now        = 1'b0;
        end else begin
            if (ref_in_valid && !dc_hold) begin
                hit = 1'b0;
                ref_dc = clamp(ref_dc + x_dc[0] + x_dc[1], 29, hit);
                if (hit) sat_now = 1'b1;
            end
            if (blw_run) begin
                error_sum = 0;
                for (int i = 0; i < 2; i++) begin
                    if (field(dec_sym, i, 3) == 0) error_sum += field(eq_err, i, 12);
                end
                if (ffe_negative) error_sum = -error_sum;
                gain_shift = (BUILD_T != 0 && cfg_mode_100tx) ? 10 : 8;
                hit = 1'b0;
                ref_blw = clamp(ref_blw + floor_div(error_sum * (longint'(1) << gain_shift), blw_mu), 24, hit);
                if (hit) sat_now = 1'b1;
            end
            if (held_load) begin
                ref_mult = short_gain(held_fine);
                ref_pga  = held_pga;
            end else if (agc_clear && !gain_hold) begin
                ref_mult = short_gain(fine_init);
            end
            ref_base_valid = ref_in_valid;
            ref_in_valid   = 1'b1;
        end
        ref_sat = sat_now;
        ref_adc = next_adc;
        known++;
    endtask

    // Compare every output that the reference defines
    task automatic check_outputs(int cycle);
        longint clipped;
        bit     hit;
        if (known < 4) return;
        clipped = 0;
        for (int i = 0; i < 2; i++) begin
            longint want_rx;
            hit = 1'b0;
            want_rx = clamp(floor_div(4 * ref_adc[i] - floor_div(ref_dc, 17), 2), 10, hit);
            if (field(rx_dc, i, 10) != want_rx) begin
                errors++;
                if (errors < 10)
                    $display("cycle %0d: rx_dc[%0d] %0d, expected %0d", cycle, i, field(rx_dc, i, 10), want_rx);
            end
            if (field(ffe_x, i, 10) != ref_out[i]) begin
                errors++;
                if (errors < 10)
                    $display("cycle %0d: ffe_x[%0d] %0d, expected %0d", cycle, i, field(ffe_x, i, 10), ref_out[i]);
            end
            if (ref_adc[i] == -512 || ref_adc[i] == 511) clipped++;
        end
        if (clip_inc != clipped) begin
            errors++;
            if (errors < 10) $display("cycle %0d: clip_inc %0d, expected %0d", cycle, clip_inc, clipped);
        end
        if (sat_event != ref_sat) begin
            errors++;
            if (errors < 10) $display("cycle %0d: sat_event %0b, expected %0b", cycle, sat_event, ref_sat);
        end
        if (fine_gain != 12'(ref_mult * 8) || pga_code != ref_pga[4:0]) begin
            errors++;
            if (errors < 10)
                $display(
                    "cycle %0d: gain %0d code %0d, expected %0d and %0d",
                    cycle,
                    fine_gain,
                    pga_code,
                    ref_mult * 8,
                    ref_pga
                );
        end
        clips_seen += int'(clipped);
        sat_seen += int'(sat_event);
        checked++;
    endtask

    function automatic logic [9:0] random_adc(int mode);
        int pick;
        pick = $urandom_range(0, 99);
        if (pick < 3) return 10'h200;
        if (pick < 6) return 10'h1ff;
        if (mode == 0) return 10'($urandom_range(0, 200)) - 10'd100;
        return 10'($urandom);
    endfunction

    function automatic logic [2:0] random_symbol();
        return 3'($urandom_range(0, 4)) - 3'd2;
    endfunction

    function automatic logic [11:0] random_gain();
        int pick;
        pick = $urandom_range(0, 9);
        if (pick == 0) return 12'($urandom);
        if (pick == 1) return 12'd1024;
        return 12'($urandom_range(256, 1024));
    endfunction

    // Drive one clock of random stimulus
    task automatic drive(int cycle);
        int mode;
        mode = (cycle / 5000) % 3;
        adc_sample = {random_adc(mode), random_adc(mode)};
        dac_code = 16'($urandom);
        dec_sym = {random_symbol(), random_symbol()};
        eq_err = (mode == 2) ?
            24'($urandom) : {12'($urandom_range(0, 120)) - 12'd60, 12'($urandom_range(0, 120)) - 12'd60};
        if (cycle % 200 == 0) blw_mu = 4'($urandom_range(2, 15));
        if (cycle % 300 == 0) blw_run = $urandom_range(0, 3) != 0;
        if (cycle % 400 == 0) ffe_negative = $urandom_range(0, 1) != 0;
        if (cycle % 500 == 0) dc_hold = $urandom_range(0, 3) == 0;
        if (cycle % 700 == 0) gain_hold = $urandom_range(0, 2) == 0;
        if (cycle % 7000 == 0) cfg_loopback = $urandom_range(0, 3) == 0;
        if (cycle % 9000 == 0) cfg_mode_100tx = $urandom_range(0, 1) != 0;
        held_load = (cycle % 4096) == 100;
        held_fine = random_gain();
        held_pga  = 5'($urandom);
        agc_clear = (cycle % 1500) == 700 || (cycle % 4096) == 100;
        fine_init = random_gain();

        // Start with a single impulse to show the latency
        if (cycle < IMPULSE_END) begin
            adc_sample   = (cycle == ADC_IMPULSE) ? 20'd64 : 20'd0;
            eq_err       = 24'd0;
            held_load    = 1'b0;
            agc_clear    = 1'b0;
            dc_hold      = 1'b0;
            cfg_loopback = 1'b0;
        end
        hold_clocks += int'(dc_hold);
    endtask

    // Drive a DC offset of 37.5 LSB under zero-mean noise
    task automatic drive_dc();
        int noise;
        noise        = $urandom_range(0, 120) - 60;
        adc_sample   = {10'(37 - noise), 10'(38 + noise)};
        eq_err       = 24'd0;
        dec_sym      = 6'd0;
        blw_run      = 1'b0;
        ffe_negative = 1'b0;
        dc_hold      = 1'b0;
        gain_hold    = 1'b0;
        held_load    = 1'b0;
        agc_clear    = 1'b0;
        cfg_loopback = 1'b0;
    endtask

    function automatic real magnitude(real value);
        return (value < 0.0) ? -value : value;
    endfunction

    // Read the DC estimate of the design in ADC LSB
    function automatic real dc_state();
        return real'(longint'($signed(dut.dc_acc_reg))) / DC_SCALE;
    endfunction

    // Record where the impulse comes out; a check after edge k sees clock k + 1
    task automatic note_impulse(int cycle);
        if (cycle < ADC_IMPULSE || cycle >= IMPULSE_END) return;
        if (ffe_x[9:0] != 10'd0 && first_out < 0) first_out = cycle;
    endtask

    initial begin
        errors         = 0;
        checked        = 0;
        clips_seen     = 0;
        sat_seen       = 0;
        known          = 0;
        hold_clocks    = 0;
        first_out      = -1;
        ref_in_valid   = 1'b0;
        ref_base_valid = 1'b0;
        agc_mu         = 4'd8;
        blw_mu         = 4'd10;
        blw_run        = 1'b0;
        ffe_negative   = 1'b0;
        dc_hold        = 1'b0;
        gain_hold      = 1'b0;
        cfg_loopback   = 1'b0;
        cfg_mode_100tx = 1'b0;
        $display("tb_afe_datapath: BUILD_T=%0d, %0d cycles against the reference", BUILD_T, CYCLES);

        drive(0);
        for (int cycle = 0; cycle < CYCLES; cycle++) begin
            if (cycle == 4) rst_n = 1'b1;
            reference_step();
            @(posedge clk);
            #1;
            check_outputs(cycle);
            note_impulse(cycle);
            if (cycle % 50000 == 0) $display("cycle %0d: %0d checks, %0d errors", cycle, checked, errors);
            drive(cycle + 1);
        end

        // Step the DC offset and follow the estimate for eight time constants
        $display("DC step to %0.1f LSB from %0.3f LSB", DC_TARGET, dc_state());
        drive_dc();
        dc_start = dc_state();
        for (int cycle = 0; cycle < DC_CYCLES; cycle++) begin
            reference_step();
            @(posedge clk);
            #1;
            check_outputs(CYCLES + cycle);
            if (cycle + 1 == DC_TAU) dc_at_tau = dc_state();
            if (cycle % DC_TAU == 0)
                $display("DC step clock %0d: estimate %0.3f LSB, %0d errors", cycle, dc_state(), errors);
            drive_dc();
        end
        dc_used      = real'(floor_div(longint'($signed(dut.dc_acc_reg)), 17)) / 4.0;
        dc_expected  = DC_TARGET + (dc_start - DC_TARGET) * $exp(-1.0);
        dc_tolerance = 0.5 + 0.02 * magnitude(dc_start - DC_TARGET);
        $display("DC estimate %0.3f LSB after %0d clocks (expected %0.3f), subtracted %0.2f LSB after %0d clocks",
                 dc_at_tau, DC_TAU, dc_expected, dc_used, DC_CYCLES);
        if (magnitude(dc_at_tau - dc_expected) > dc_tolerance) begin
            errors++;
            $display("DC loop time constant differs from %0d clocks", DC_TAU);
        end
        if (magnitude(dc_used - DC_TARGET) > 0.25) begin
            errors++;
            $display("DC estimate not within a quarter LSB of the offset");
        end

        $display("checked %0d clocks, %0d clipped samples, %0d saturation events, DC held in %0d clocks", checked,
                 clips_seen, sat_seen, hold_clocks);
        $display("ADC sample to ffe_x %0d clocks", first_out + 1 - ADC_IMPULSE);
        if (first_out + 1 - ADC_IMPULSE != 3) begin
            errors++;
            $display("latency differs from the unit page");
        end
        if (errors == 0 && clips_seen > 0 && sat_seen > 0 && hold_clocks > 0) begin
            $display("PASS: tb_afe_datapath");
            $finish;
        end else begin
            $fatal(1, "FAIL: tb_afe_datapath with %0d mismatches", errors);
        end
    end

    initial begin
        #(WATCHDOG * 16);
        $fatal(1, "FAIL: tb_afe_datapath watchdog");
    end

endmodule
