// Converter control datapath test

`timescale 1ns / 1ps
`include "alp_defines.vh"

module tb_afe_datapath;

    parameter integer BUILD_T = 0;

    localparam integer CYCLES = 200000;
    localparam integer WATCHDOG = CYCLES + 1000;
    localparam integer ADC_IMPULSE = 8;
    localparam integer EST_IMPULSE = 16;
    localparam integer IMPULSE_END = 40;

    logic        clk = 1'b0;
    logic        rst_n = 1'b0;

    logic [19:0] adc_sample;
    logic [15:0] dac_code;
    logic [31:0] ec_est;
    logic [31:0] next_est;
    logic [ 5:0] dec_sym;
    logic [23:0] eq_err;
    logic [ 3:0] agc_mu;
    logic [ 3:0] blw_mu;
    logic        blw_run;
    logic        held_load;
    logic [ 4:0] held_pga;
    logic [11:0] held_fine;
    logic        cfg_loopback;
    logic        cfg_mode_100tx;
    logic [ 3:0] cfg_err_shift;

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
        .BUILD_T(BUILD_T)
    ) dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .adc_sample       (adc_sample),
        .dac_code         (dac_code),
        .ec_est           (ec_est),
        .next_est         (next_est),
        .dec_sym          (dec_sym),
        .eq_err           (eq_err),
        .agc_mu           (agc_mu),
        .blw_mu           (blw_mu),
        .agc_clear        (1'b0),
        .agc_meas_echo    (1'b0),
        .agc_meas_far     (1'b0),
        .agc_set          (1'b0),
        .fine_run         (1'b0),
        .blw_run          (blw_run),
        .held_load        (held_load),
        .held_pga         (held_pga),
        .held_fine        (held_fine),
        .cfg_loopback     (cfg_loopback),
        .cfg_mode_100tx   (cfg_mode_100tx),
        .cfg_err_shift    (cfg_err_shift),
        .cfg_agc_target   (16'd4000),
        .cfg_pga_manual_en(1'b0),
        .cfg_pga_manual   (5'd0),
        .canc_err         (canc_err),
        .rx_dc            (rx_dc),
        .ffe_x            (ffe_x),
        .pga_code         (pga_code),
        .fine_gain        (fine_gain),
        .clip_inc         (clip_inc),
        .agc_settled      (agc_settled),
        .sat_event        (sat_event)
    );

    // Reference state, written from the unit page
    longint ref_adc       [2];
    longint ref_res       [2];
    longint ref_base      [2];
    longint ref_out       [2];
    longint ref_err       [2];
    longint ref_dc;
    longint ref_blw;
    longint ref_gain;
    int     ref_pga;
    bit     ref_valid     [3];
    bit     ref_sat;
    int     known;

    int     errors;
    int     checked;
    int     clips_seen;
    int     sat_seen;
    int     first_err;
    int     first_est_err;
    int     first_out;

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
            x_dc[i] = ref_adc[i] - floor_div(ref_dc, 13);
        end

        // Datapath registers take no reset
        for (int i = 0; i < 2; i++) begin
            hit = 1'b0;
            ref_out[i] = clamp(floor_div(ref_base[i] * ref_gain + 1024, 11), 10, hit);
            if (hit && ref_valid[2]) sat_now = 1'b1;
            hit = 1'b0;
            ref_base[i] = clamp(floor_div(floor_div(ref_res[i], 3) - floor_div(ref_blw, 12), 2), 12, hit);
            if (hit && ref_valid[1]) sat_now = 1'b1;
            hit = 1'b0;
            ref_err[i] = clamp(floor_div(ref_res[i], cfg_err_shift), 6, hit);
            ref_res[i] = 64 * x_dc[i] - field(ec_est, i, 16) - field(next_est, i, 16);
            next_adc[i] = cfg_loopback ? 2 * field(dac_code, i, 8) : field(adc_sample, i, 10);
        end

        if (!rst_n) begin
            ref_dc    = 0;
            ref_blw   = 0;
            ref_gain  = 1024;
            ref_pga   = 16;
            ref_valid = '{1'b0, 1'b0, 1'b0};
            sat_now   = 1'b0;
        end else begin
            if (ref_valid[0]) begin
                hit = 1'b0;
                ref_dc = clamp(ref_dc + x_dc[0] + x_dc[1], 23, hit);
                if (hit) sat_now = 1'b1;
            end
            if (blw_run) begin
                error_sum = 0;
                for (int i = 0; i < 2; i++) begin
                    if (field(dec_sym, i, 3) == 0) error_sum += field(eq_err, i, 12);
                end
                gain_shift = (BUILD_T != 0 && cfg_mode_100tx) ? 10 : 8;
                hit = 1'b0;
                ref_blw = clamp(ref_blw + floor_div(error_sum * (longint'(1) << gain_shift), blw_mu), 24, hit);
                if (hit) sat_now = 1'b1;
            end
            if (held_load) begin
                ref_gain = held_fine;
                ref_pga  = held_pga;
            end
            ref_valid[2] = ref_valid[1];
            ref_valid[1] = ref_valid[0];
            ref_valid[0] = 1'b1;
        end
        ref_sat = sat_now;
        ref_adc = next_adc;
        known++;
    endtask

    // Compare every output that the reference defines
    task automatic check_outputs(int cycle);
        longint clipped;
        bit     hit;
        if (known < 5) return;
        clipped = 0;
        for (int i = 0; i < 2; i++) begin
            longint want_rx;
            hit = 1'b0;
            want_rx = clamp(ref_adc[i] - floor_div(ref_dc, 13), 10, hit);
            if (field(rx_dc, i, 10) != want_rx) begin
                errors++;
                if (errors < 10)
                    $display("cycle %0d: rx_dc[%0d] %0d, expected %0d", cycle, i, field(rx_dc, i, 10), want_rx);
            end
            if (field(canc_err, i, 6) != ref_err[i]) begin
                errors++;
                if (errors < 10)
                    $display("cycle %0d: canc_err[%0d] %0d, expected %0d", cycle, i, field(canc_err, i, 6), ref_err[i]);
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
        if (fine_gain != ref_gain[11:0] || pga_code != ref_pga[4:0]) begin
            errors++;
            if (errors < 10)
                $display(
                    "cycle %0d: gain %0d code %0d, expected %0d and %0d", cycle, fine_gain, pga_code, ref_gain, ref_pga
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

    function automatic logic [15:0] random_estimate(int mode);
        if (mode == 2) return 16'($urandom);
        return 16'($urandom_range(0, 4000)) - 16'd2000;
    endfunction

    function automatic logic [2:0] random_symbol();
        return 3'($urandom_range(0, 4)) - 3'd2;
    endfunction

    // Drive one clock of random stimulus
    task automatic drive(int cycle);
        int mode;
        mode = (cycle / 5000) % 3;
        adc_sample = {random_adc(mode), random_adc(mode)};
        dac_code = 16'($urandom);
        ec_est = {random_estimate(mode), random_estimate(mode)};
        next_est = {random_estimate(mode), random_estimate(mode)};
        dec_sym = {random_symbol(), random_symbol()};
        eq_err = (mode == 2) ?
            24'($urandom) : {12'($urandom_range(0, 120)) - 12'd60, 12'($urandom_range(0, 120)) - 12'd60};
        if (cycle % 64 == 0) cfg_err_shift = 4'($urandom);
        if (cycle % 200 == 0) blw_mu = 4'($urandom_range(2, 15));
        if (cycle % 300 == 0) blw_run = $urandom_range(0, 3) != 0;
        if (cycle % 7000 == 0) cfg_loopback = $urandom_range(0, 3) == 0;
        if (cycle % 9000 == 0) cfg_mode_100tx = $urandom_range(0, 1) != 0;
        held_load = (cycle % 4096) == 100;
        held_fine = 12'($urandom);
        held_pga  = 5'($urandom);

        // Start with single impulses to show the latencies
        if (cycle < IMPULSE_END) begin
            adc_sample   = (cycle == ADC_IMPULSE) ? 20'd64 : 20'd0;
            ec_est       = (cycle == EST_IMPULSE) ? 32'd200 : 32'd0;
            next_est     = 32'd0;
            eq_err       = 24'd0;
            held_load    = 1'b0;
            cfg_loopback = 1'b0;
        end
    endtask

    // Record where each impulse comes out; a check after edge k sees clock k + 1
    task automatic note_impulse(int cycle);
        if (cycle < ADC_IMPULSE || cycle >= IMPULSE_END) return;
        if (canc_err[5:0] != 6'd0 && first_err < 0) first_err = cycle;
        if (canc_err[5:0] != 6'd0 && cycle > EST_IMPULSE && first_est_err < 0) first_est_err = cycle;
        if (ffe_x[9:0] != 10'd0 && first_out < 0) first_out = cycle;
    endtask

    initial begin
        int watchdog;
        errors         = 0;
        checked        = 0;
        clips_seen     = 0;
        sat_seen       = 0;
        known          = 0;
        first_err      = -1;
        first_est_err  = -1;
        first_out      = -1;
        ref_valid      = '{1'b0, 1'b0, 1'b0};
        agc_mu         = 4'd8;
        blw_mu         = 4'd10;
        blw_run        = 1'b0;
        cfg_loopback   = 1'b0;
        cfg_mode_100tx = 1'b0;
        cfg_err_shift  = 4'd4;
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

        $display("checked %0d clocks, %0d clipped samples, %0d saturation events", checked, clips_seen, sat_seen);
        $display("ADC sample to canc_err %0d clocks, estimate to canc_err %0d clocks, ADC sample to ffe_x %0d clocks",
                 first_err + 1 - ADC_IMPULSE, first_est_err + 1 - EST_IMPULSE, first_out + 1 - ADC_IMPULSE);
        if (first_err + 1 - ADC_IMPULSE != 3 || first_est_err + 1 - EST_IMPULSE != 2 || first_out + 1 - ADC_IMPULSE != 4) begin
            errors++;
            $display("latency differs from the unit page");
        end
        if (errors == 0 && clips_seen > 0 && sat_seen > 0) begin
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
