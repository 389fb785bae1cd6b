// Baseline-wander loop closed through an FFE of either sign

`timescale 1ns / 1ps
`include "alp_defines.vh"

module tb_afe_blw;

    localparam integer SETTLE = 30000;
    localparam integer MEASURE = 10000;
    localparam integer LOOP_DELAY = 6;
    localparam integer SENT_NEWEST = LOOP_DELAY + 2;
    // The sample sent two iterations ago is on ffe_x after this iteration's clock edge
    localparam integer ON_FFE_X = SENT_NEWEST - 2;
    localparam integer OFFSET = 20;
    localparam integer NOISE = 30;
    localparam real BLW_SCALE = 32768.0;

    logic        clk = 1'b0;
    logic        rst_n = 1'b0;

    logic [19:0] adc_sample;
    logic [ 5:0] dec_sym;
    logic [23:0] eq_err;
    logic        blw_run;
    logic        ffe_negative;

    wire  [19:0] rx_dc;
    wire  [19:0] ffe_x;
    wire  [ 4:0] pga_code;
    wire  [11:0] fine_gain;
    wire  [ 1:0] clip_inc;
    wire         agc_settled;
    wire         sat_event;

    always #8 clk = ~clk;

    alp_afe_ctl dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .adc_sample       (adc_sample),
        .dac_code         (16'd0),
        .dec_sym          (dec_sym),
        .eq_err           (eq_err),
        .agc_mu           (4'd8),
        .blw_mu           (4'd6),
        .agc_clear        (1'b0),
        .agc_meas_echo    (1'b0),
        .agc_meas_far     (1'b0),
        .agc_set          (1'b0),
        .blw_run          (blw_run),
        .ffe_negative     (ffe_negative),
        .dc_hold          (1'b1),
        .gain_hold        (1'b1),
        .held_load        (1'b0),
        .held_pga         (5'd16),
        .held_fine        (12'd1024),
        .cfg_loopback     (1'b0),
        .cfg_mode_100tx   (1'b0),
        .cfg_agc_target   (16'd4000),
        .cfg_fine_init    (12'd1024),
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

    int  errors;
    int  slicer_gain;
    int  symbols_even [LOOP_DELAY];
    int  symbols_odd  [LOOP_DELAY];
    int  errors_even  [LOOP_DELAY];
    int  errors_odd   [LOOP_DELAY];
    real sum;
    real mean;
    real estimate;
    int  saturations;

    function automatic int signed_field(logic [19:0] bus, int index);
        return int'($signed(bus[index*10+:10]));
    endfunction

    function automatic logic [11:0] clamp_error(int value);
        if (value > 2047) return 12'h7ff;
        if (value < -2048) return 12'h800;
        return 12'(value);
    endfunction

    // Slice ffe_x through a one-tap FFE of gain slicer_gain. A symbol of +-1 LSB on the line stands for a
    // nonzero decision, whose error the loop must ignore, so its error is made large on purpose.
    task automatic slice_step(int even_symbol, int odd_symbol);
        int even_error;
        int odd_error;
        even_error = slicer_gain * (signed_field(ffe_x, 0) - even_symbol);
        odd_error  = slicer_gain * (signed_field(ffe_x, 1) - odd_symbol);
        for (int k = 0; k < LOOP_DELAY - 1; k++) begin
            symbols_even[k] = symbols_even[k+1];
            symbols_odd[k]  = symbols_odd[k+1];
            errors_even[k]  = errors_even[k+1];
            errors_odd[k]   = errors_odd[k+1];
        end
        symbols_even[LOOP_DELAY-1] = even_symbol;
        symbols_odd[LOOP_DELAY-1]  = odd_symbol;
        errors_even[LOOP_DELAY-1]  = (even_symbol == 0) ? even_error : 1000;
        errors_odd[LOOP_DELAY-1]   = (odd_symbol == 0) ? odd_error : 1000;
    endtask

    // Run the loop with a 20 LSB offset at the ADC and return the mean ffe_x and the estimate
    task automatic run_loop(int gain, bit negative, output real mean_x, output real estimate_lsb,
                            output int saturated);
        int even_symbol [SENT_NEWEST+1];
        int odd_symbol  [SENT_NEWEST+1];
        slicer_gain  = gain;
        ffe_negative = negative;
        saturated    = 0;
        sum          = 0.0;
        rst_n        = 1'b0;
        blw_run      = 1'b0;
        for (int k = 0; k < LOOP_DELAY; k++) begin
            symbols_even[k] = 0;
            symbols_odd[k]  = 0;
            errors_even[k]  = 0;
            errors_odd[k]   = 0;
        end
        for (int k = 0; k <= SENT_NEWEST; k++) begin
            even_symbol[k] = 0;
            odd_symbol[k]  = 0;
        end
        repeat (4) @(posedge clk);
        #1;
        rst_n = 1'b1;
        for (int cycle = 0; cycle < SETTLE + MEASURE; cycle++) begin
            int noise;
            int even_new;
            int odd_new;

            // Send a symbol of 0 or +-1 LSB with noise, which reaches ffe_x three clocks later
            even_new = $urandom_range(0, 3) == 0 ? ($urandom_range(0, 1) ? 1 : -1) : 0;
            odd_new  = $urandom_range(0, 3) == 0 ? ($urandom_range(0, 1) ? 1 : -1) : 0;
            noise    = $urandom_range(0, 2 * NOISE) - NOISE;
            adc_sample = {10'(OFFSET + odd_new - noise / 8), 10'(OFFSET + even_new + noise / 8)};
            for (int k = 0; k < SENT_NEWEST; k++) begin
                even_symbol[k] = even_symbol[k+1];
                odd_symbol[k]  = odd_symbol[k+1];
            end
            even_symbol[SENT_NEWEST] = even_new;
            odd_symbol[SENT_NEWEST]  = odd_new;

            // Return the slicer result of the sample now on ffe_x after the FFE and DFE latency
            dec_sym = {3'(symbols_odd[0] == 0 ? 0 : 2), 3'(symbols_even[0] == 0 ? 0 : 2)};
            eq_err  = {clamp_error(errors_odd[0]), clamp_error(errors_even[0])};
            blw_run = 1'b1;
            @(posedge clk);
            #1;
            saturated += int'(sat_event);
            slice_step(even_symbol[ON_FFE_X], odd_symbol[ON_FFE_X]);
            if (cycle >= SETTLE) begin
                sum += real'(signed_field(ffe_x, 0) - even_symbol[ON_FFE_X]);
                sum += real'(signed_field(ffe_x, 1) - odd_symbol[ON_FFE_X]);
            end
        end
        mean_x       = sum / real'(2 * MEASURE);
        estimate_lsb = real'(longint'($signed(dut.blw_acc_reg))) / BLW_SCALE;
    endtask

    function automatic real magnitude(real value);
        return (value < 0.0) ? -value : value;
    endfunction

    initial begin
        errors = 0;
        $display("tb_afe_blw: %0d LSB offset, FFE gains of both signs, %0d clocks each", OFFSET, SETTLE + MEASURE);

        // Expect the offset removed behind a positive and a negative FFE
        for (int polarity = 0; polarity < 2; polarity++) begin
            int gain;
            gain = polarity == 0 ? 3 : -3;
            run_loop(gain, gain < 0, mean, estimate, saturations);
            $display("FFE gain %0d, ffe_negative %0d: mean ffe_x %0.3f LSB, estimate %0.3f LSB, %0d saturations",
                     gain, gain < 0, mean, estimate, saturations);
            if (magnitude(mean) > 0.5 || magnitude(estimate - real'(OFFSET)) > 0.5 || saturations != 0) begin
                errors++;
                $display("the loop does not remove the offset behind an FFE gain of %0d", gain);
            end
        end

        // Expect a runaway to the integrator limit when the sign disagrees with the FFE
        run_loop(-3, 1'b0, mean, estimate, saturations);
        $display("FFE gain -3, ffe_negative 0: mean ffe_x %0.3f LSB, estimate %0.3f LSB, %0d saturations", mean,
                 estimate, saturations);
        if (magnitude(estimate) < 255.0 || saturations == 0) begin
            errors++;
            $display("the loop with the wrong sign stays bounded, so the test cannot see the sign");
        end

        if (errors == 0) begin
            $display("PASS: tb_afe_blw");
            $finish;
        end else begin
            $fatal(1, "FAIL: tb_afe_blw with %0d errors", errors);
        end
    end

    initial begin
        #(4 * (SETTLE + MEASURE + 100) * 16);
        $fatal(1, "FAIL: tb_afe_blw watchdog");
    end

endmodule
