// DFE serial equivalence test

`timescale 1ns / 1ps
`include "alp_defines.vh"

module tb_dfe_serial;

    localparam int TAPS = `ALP_DFE_TAPS;
    localparam int C_W = `ALP_DFE_C_W;
    localparam int Y_W = `ALP_FFE_Y_W;
    localparam int E_W = `ALP_CANC_W;
    localparam int WORD_W = `ALP_COEF_W;
    localparam int CLOCKS_PER_PHASE = 4000;
    localparam int WATCHDOG = 200000;

    logic clk = 1'b0;
    logic rst_n = 1'b0;
    logic [2*Y_W-1:0] y = '0;
    logic [2*E_W-1:0] ec_est = '0;
    logic [2*E_W-1:0] next_est = '0;
    logic [`ALP_MU_W-1:0] mu = '0;
    logic adapt = 1'b0;
    logic clear = 1'b0;
    logic far_silent = 1'b0;
    logic [1:0] five_level = 2'b11;
    logic [3:0] err_shift = 4'd0;
    logic mode_100tx = 1'b0;
    logic [`ALP_GROUP_W-1:0] grp_phase = '0;
    logic op_sel = 1'b0;
    logic op_snapshot = 1'b0;
    logic op_preload = 1'b0;
    logic [`ALP_XFER_W-1:0] pre_data = '0;

    wire [1:0] cap_valid;
    wire [2*`ALP_GROUP_W-1:0] cap_group;
    wire [2*`ALP_XFER_W-1:0] cap_data;
    wire [4*`ALP_SYM_W-1:0] dec_sym;
    wire [4*`ALP_SOFT_W-1:0] dec_soft;
    wire [4*`ALP_EQERR_W-1:0] eq_err;
    wire [4*`ALP_CERR_W-1:0] canc_err;
    wire [1:0] sat_event;

    int cycles = 0;
    int checks_t = 0;
    int checks_g = 0;
    int three_level_checks = 0;
    int silent_checks = 0;
    int saturations = 0;
    int canc_limits = 0;
    int early_saturations = 0;
    int levels_seen[5];

    // Build T instance, three-level mode available
    alp_dfe #(
        .BUILD_T(1)
    ) dut_t (
        .clk           (clk),
        .rst_n         (rst_n),
        .y             (y),
        .ec_est        (ec_est),
        .next_est      (next_est),
        .mu            (mu),
        .adapt         (adapt),
        .clear         (clear),
        .far_silent    (far_silent),
        .five_level    (five_level),
        .err_shift     (err_shift),
        .cfg_mode_100tx(mode_100tx),
        .grp_phase     (grp_phase),
        .op_sel        (op_sel),
        .op_snapshot   (op_snapshot),
        .op_preload    (op_preload),
        .pre_data      (pre_data),
        .cap_valid     (cap_valid[0]),
        .cap_group     (cap_group[0+:`ALP_GROUP_W]),
        .cap_data      (cap_data[0+:`ALP_XFER_W]),
        .dec_sym       (dec_sym[0+:2*`ALP_SYM_W]),
        .dec_soft      (dec_soft[0+:2*`ALP_SOFT_W]),
        .eq_err        (eq_err[0+:2*`ALP_EQERR_W]),
        .canc_err      (canc_err[0+:2*`ALP_CERR_W]),
        .sat_event     (sat_event[0])
    );

    // Build G instance, five levels whatever the mode input says
    alp_dfe #(
        .BUILD_T(0)
    ) dut_g (
        .clk           (clk),
        .rst_n         (rst_n),
        .y             (y),
        .ec_est        (ec_est),
        .next_est      (next_est),
        .mu            (mu),
        .adapt         (adapt),
        .clear         (clear),
        .far_silent    (far_silent),
        .five_level    (five_level),
        .err_shift     (err_shift),
        .cfg_mode_100tx(mode_100tx),
        .grp_phase     (grp_phase),
        .op_sel        (op_sel),
        .op_snapshot   (op_snapshot),
        .op_preload    (op_preload),
        .pre_data      (pre_data),
        .cap_valid     (cap_valid[1]),
        .cap_group     (cap_group[`ALP_GROUP_W+:`ALP_GROUP_W]),
        .cap_data      (cap_data[`ALP_XFER_W+:`ALP_XFER_W]),
        .dec_sym       (dec_sym[2*`ALP_SYM_W+:2*`ALP_SYM_W]),
        .dec_soft      (dec_soft[2*`ALP_SOFT_W+:2*`ALP_SOFT_W]),
        .eq_err        (eq_err[2*`ALP_EQERR_W+:2*`ALP_EQERR_W]),
        .canc_err      (canc_err[2*`ALP_CERR_W+:2*`ALP_CERR_W]),
        .sat_event     (sat_event[1])
    );

    always #8 clk = ~clk;

    // Stop a hung run
    always @(posedge clk) begin
        cycles <= cycles + 1;
        if (cycles > WATCHDOG) begin
            $display("tb_dfe_serial: watchdog expired");
            $display("tb_dfe_serial: FAIL");
            $fatal(1);
        end
    end

    // Count the update slots
    always @(posedge clk) begin
        grp_phase <= rst_n ? grp_phase + 1'b1 : '0;
    end

    // Count the clocks the bound checkers compared
    always @(posedge clk) begin
        if (rst_n && dut_t.u_serial_check.check_reg) begin
            checks_t <= checks_t + 1;
            if (dut_t.three_level != 2'b00) three_level_checks <= three_level_checks + 1;
        end
        if (rst_n && dut_g.u_serial_check.check_reg) begin
            checks_g <= checks_g + 1;
            if (dut_g.u_serial_check.stage_b_reg[0].silent) silent_checks <= silent_checks + 1;
        end
        if (rst_n && dut_g.u_serial_check.check_canc_reg) begin
            for (int s = 0; s < 2; s++) begin
                int value;
                value = int'($signed(canc_err[2*`ALP_CERR_W+s*`ALP_CERR_W+:`ALP_CERR_W]));
                if ((value == 31) || (value == -32)) canc_limits <= canc_limits + 1;
            end
        end
        if (rst_n && sat_event[1]) saturations <= saturations + 1;
        if (rst_n) begin
            for (int s = 0; s < 2; s++) begin
                levels_seen[int'($signed(dec_sym[2*`ALP_SYM_W+s*`ALP_SYM_W+:`ALP_SYM_W]))+2]++;
            end
        end
    end

    function automatic int random_range(input int low, input int high);
        return low + int'($urandom_range(high - low));
    endfunction

    // Preload one 16-bit word per tap through the lanes
    task automatic preload(input int words[TAPS]);
        while (grp_phase != 2'd3) @(posedge clk);
        for (int slot = 0; slot < `ALP_GROUPS; slot++) begin
            op_sel <= 1'b1;
            op_preload <= 1'b1;
            pre_data <= '0;
            for (int l = 0; l < `ALP_DFE_LANES; l++) begin
                pre_data[l*WORD_W+:WORD_W] <= WORD_W'(words[4*l+slot]);
            end
            @(posedge clk);
        end
        op_sel <= 1'b0;
        op_preload <= 1'b0;
        pre_data <= '0;
    endtask

    // Split a residual in quarter slicer units over the FFE output and both estimates
    task automatic set_symbol(input int s, input int residual, input bit spread);
        int ec;
        int next;
        int target;
        int value;
        ec = spread ? random_range(-12000, 12000) : 0;
        next = spread ? random_range(-4000, 4000) : 0;
        target = 4 * residual + ec + next + random_range(0, 3);
        value = target >>> 2;
        if (value > 8191) value = 8191;
        if (value < -8192) value = -8192;
        y[s*Y_W+:Y_W] <= Y_W'(value);
        ec_est[s*E_W+:E_W] <= E_W'(ec);
        next_est[s*E_W+:E_W] <= E_W'(next);
    endtask

    // Drive the subtraction point for one phase. Kind 0 is full-range noise on every input, 1 is
    // symbols near the levels, 2 is full-scale inputs of random sign.
    task automatic drive(input int clocks, input int kind, input bit toggle_mode, input bit adapting,
                         input int silent_rate = 0, input int level_rate = 0);
        for (int t = 0; t < clocks; t++) begin
            for (int s = 0; s < 2; s++) begin
                case (kind)
                    0: begin
                        y[s*Y_W+:Y_W] <= Y_W'($urandom);
                        ec_est[s*E_W+:E_W] <= E_W'($urandom);
                        next_est[s*E_W+:E_W] <= E_W'($urandom);
                    end
                    1: set_symbol(s, 512 * random_range(-2, 2) + random_range(-280, 280), 1'b1);
                    default: begin
                        y[s*Y_W+:Y_W] <= ($urandom_range(1) != 0) ? Y_W'(8191) : Y_W'(-8192);
                        ec_est[s*E_W+:E_W] <= ($urandom_range(1) != 0) ? E_W'(32767) : E_W'(-32768);
                        next_est[s*E_W+:E_W] <= ($urandom_range(1) != 0) ? E_W'(32767) : E_W'(-32768);
                    end
                endcase
            end
            err_shift <= 4'($urandom_range(15));
            if (toggle_mode && ($urandom_range(63) == 0)) mode_100tx <= ~mode_100tx;
            if ((silent_rate != 0) && ($urandom_range(silent_rate - 1) == 0)) far_silent <= ~far_silent;
            if ((level_rate != 0) && ($urandom_range(level_rate - 1) == 0)) five_level <= 2'($urandom);
            if (adapting) begin
                adapt <= 1'b1;
                if ($urandom_range(15) == 0) mu <= `ALP_MU_W'($urandom_range(15));
            end else begin
                adapt <= 1'b0;
            end
            @(posedge clk);
        end
        adapt <= 1'b0;
        far_silent <= 1'b0;
    endtask

    initial begin
        int words[TAPS];

        $display("tb_dfe_serial: reset");
        repeat (8) @(posedge clk);
        rst_n <= 1'b1;

        // The banks and datapath registers start from random values here
        $display("tb_dfe_serial: full-scale inputs before the first preload, no saturation may show");
        fork
            drive(200, 2, 1'b0, 1'b0);
            repeat (200) begin
                @(posedge clk);
                if (sat_event != 2'b00) early_saturations++;
            end
        join

        $display("tb_dfe_serial: random coefficients, five levels, random inputs");
        for (int k = 0; k < TAPS; k++) words[k] = random_range(-32768, 32767);
        preload(words);
        drive(CLOCKS_PER_PHASE, 0, 1'b0, 1'b0);
        drive(CLOCKS_PER_PHASE, 1, 1'b0, 1'b0);

        $display("tb_dfe_serial: three levels, then the level bits changing per clock");
        five_level <= 2'b00;
        drive(CLOCKS_PER_PHASE, 0, 1'b0, 1'b0);
        drive(CLOCKS_PER_PHASE, 1, 1'b0, 1'b0);
        drive(CLOCKS_PER_PHASE, 1, 1'b0, 1'b0, 0, 2);

        $display("tb_dfe_serial: 100BASE-TX mode in build T");
        five_level <= 2'b11;
        mode_100tx <= 1'b1;
        drive(CLOCKS_PER_PHASE, 1, 1'b0, 1'b0);

        $display("tb_dfe_serial: far end silent in runs");
        mode_100tx <= 1'b0;
        drive(CLOCKS_PER_PHASE, 1, 1'b0, 1'b0, 16);
        drive(CLOCKS_PER_PHASE, 0, 1'b0, 1'b0, 3);

        $display("tb_dfe_serial: mode, levels and silence toggling, adapting with random steps");
        mu <= 4'd3;
        drive(2 * CLOCKS_PER_PHASE, 0, 1'b1, 1'b1, 64, 16);
        drive(2 * CLOCKS_PER_PHASE, 1, 1'b1, 1'b1, 64, 16);
        mode_100tx <= 1'b0;
        five_level <= 2'b11;

        $display("tb_dfe_serial: extreme coefficients and inputs");
        for (int k = 0; k < TAPS; k++) words[k] = ($urandom_range(1) != 0) ? 32767 : -32768;
        preload(words);
        drive(CLOCKS_PER_PHASE, 2, 1'b0, 1'b0);
        drive(CLOCKS_PER_PHASE, 0, 1'b1, 1'b0, 32, 8);
        for (int k = 0; k < TAPS; k++) words[k] = -32768;
        preload(words);
        drive(CLOCKS_PER_PHASE, 2, 1'b1, 1'b0, 32, 8);
        for (int k = 0; k < TAPS; k++) words[k] = 32767;
        preload(words);
        drive(CLOCKS_PER_PHASE, 2, 1'b1, 1'b0, 32, 8);

        $display("tb_dfe_serial: small coefficients, adapting at full step");
        for (int k = 0; k < TAPS; k++) words[k] = random_range(-1024, 1024);
        preload(words);
        mu <= 4'd0;
        drive(CLOCKS_PER_PHASE, 1, 1'b1, 1'b1);

        repeat (4) @(posedge clk);
        $display(
            "tb_dfe_serial: build T checker compared %0d clocks (%0d three-level), build G %0d clocks (%0d silent)",
            checks_t, three_level_checks, checks_g, silent_checks);
        $display("tb_dfe_serial: build G decisions -2..+2 seen %0d %0d %0d %0d %0d, %0d saturation events",
                 levels_seen[0], levels_seen[1], levels_seen[2], levels_seen[3], levels_seen[4], saturations);
        $display("tb_dfe_serial: %0d canceller errors at their limits, %0d saturation events before the first preload",
                 canc_limits, early_saturations);
        if ((early_saturations == 0) && (checks_t > 60000) && (checks_g > 60000) && (three_level_checks > 10000) && (silent_checks > 4000) &&
            (saturations > 0) && (canc_limits > 1000) && (levels_seen[0] > 0) && (levels_seen[1] > 0) &&
            (levels_seen[3] > 0) && (levels_seen[4] > 0)) begin
            $display("tb_dfe_serial: PASS");
            $finish;
        end else begin
            $display("tb_dfe_serial: FAIL");
            $fatal(1);
        end
    end

endmodule
