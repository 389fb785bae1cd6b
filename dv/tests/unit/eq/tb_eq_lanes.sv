// Equalizer lanes test

`timescale 1ns / 1ps
`include "alp_defines.vh"
`include "alp_dfe_taper.vh"

module tb_eq_lanes;

    localparam int FFE_TAPS = `ALP_FFE_TAPS;
    localparam int DFE_TAPS = `ALP_DFE_TAPS;
    localparam int FFE_C_W = `ALP_FFE_C_W;
    localparam int DFE_C_FRAC = `ALP_DFE_C_FRAC;
    localparam bit [8*`ALP_DFE_LANES-1:0] DFE_LANE_WIDTHS = `ALP_DFE_SEG_WIDTHS;
    localparam int X_W = `ALP_FFE_X_W;
    localparam int FFE_Y_W = `ALP_FFE_Y_W;
    localparam int FFE_ERR_LAT = `ALP_FFE_LAT + `ALP_DFE_LAT;
    localparam int ERR_W = `ALP_EQERR_W;
    localparam int SYM_W = `ALP_SYM_W;
    localparam int WORD_W = `ALP_COEF_W;
    localparam int FFE_SEED = 16'hACE1;
    localparam int DFE_SEED = 16'h1D0F;
    localparam int CLOCKS = 12000;
    localparam int WATCHDOG = 100000;

    logic clk = 1'b0;
    logic rst_n = 1'b0;
    logic [2*X_W-1:0] x = '0;
    logic [2*ERR_W-1:0] ffe_err = '0;
    logic [2*FFE_Y_W-1:0] dfe_y = '0;
    logic [2*`ALP_CANC_W-1:0] ec_est = '0;
    logic [2*`ALP_CANC_W-1:0] next_est = '0;
    logic far_silent = 1'b0;
    logic [1:0] five_level = 2'b11;
    logic [`ALP_MU_W-1:0] ffe_mu = '0;
    logic [`ALP_MU_W-1:0] dfe_mu = '0;
    logic ffe_adapt = 1'b0;
    logic dfe_adapt = 1'b0;
    logic ffe_clear = 1'b0;
    logic dfe_clear = 1'b0;
    logic [3:0] cfg_cursor = '0;
    logic [FFE_C_W-1:0] cfg_init = '0;
    logic [`ALP_GROUP_W-1:0] grp_phase = '0;
    logic ffe_sel = 1'b0;
    logic dfe_sel = 1'b0;
    logic op_snapshot = 1'b0;
    logic op_preload = 1'b0;
    logic [`ALP_XFER_W-1:0] pre_data = '0;

    wire ffe_cap_valid;
    wire [`ALP_GROUP_W-1:0] ffe_cap_group;
    wire [`ALP_XFER_W-1:0] ffe_cap_data;
    wire [2*FFE_Y_W-1:0] ffe_y;
    wire ffe_sat;
    wire dfe_cap_valid;
    wire [`ALP_GROUP_W-1:0] dfe_cap_group;
    wire [`ALP_XFER_W-1:0] dfe_cap_data;
    wire [2*SYM_W-1:0] dec_sym;
    wire [2*`ALP_SOFT_W-1:0] dec_soft;
    wire [2*ERR_W-1:0] dfe_err;
    wire [2*`ALP_CERR_W-1:0] canc_err;
    wire dfe_sat;

    // Reference state
    int ffe_coef[FFE_TAPS];
    int dfe_coef[DFE_TAPS];
    int even_x[int];
    int decision[int];
    int ffe_lfsr;
    int dfe_lfsr;
    bit reset_before;
    int ffe_expect[3];
    int dfe_expect[4];
    int expect_group;
    bit ffe_expect_valid;
    bit dfe_expect_valid;

    int cycles = 0;
    int clock_index = 0;
    int snapshots = 0;
    int compared_words = 0;
    int updates = 0;
    int errors = 0;

    alp_ffe u_ffe (
        .clk        (clk),
        .rst_n      (rst_n),
        .x          (x),
        .eq_err     (ffe_err),
        .mu         (ffe_mu),
        .adapt      (ffe_adapt),
        .clear      (ffe_clear),
        .hold_cursor(1'b0),
        .cfg_cursor (cfg_cursor),
        .cfg_init   (cfg_init),
        .grp_phase  (grp_phase),
        .op_sel     (ffe_sel),
        .op_snapshot(op_snapshot),
        .op_preload (op_preload),
        .pre_data   (pre_data),
        .cap_valid  (ffe_cap_valid),
        .cap_group  (ffe_cap_group),
        .cap_data   (ffe_cap_data),
        .y          (ffe_y),
        .sat_event  (ffe_sat)
    );

    alp_dfe #(
        .BUILD_T(0)
    ) u_dfe (
        .clk           (clk),
        .rst_n         (rst_n),
        .y             (dfe_y),
        .ec_est        (ec_est),
        .next_est      (next_est),
        .mu            (dfe_mu),
        .adapt         (dfe_adapt),
        .clear         (dfe_clear),
        .far_silent    (far_silent),
        .five_level    (five_level),
        .err_shift     (4'd4),
        .cfg_mode_100tx(1'b0),
        .grp_phase     (grp_phase),
        .op_sel        (dfe_sel),
        .op_snapshot   (op_snapshot),
        .op_preload    (op_preload),
        .pre_data      (pre_data),
        .cap_valid     (dfe_cap_valid),
        .cap_group     (dfe_cap_group),
        .cap_data      (dfe_cap_data),
        .dec_sym       (dec_sym),
        .dec_soft      (dec_soft),
        .eq_err        (dfe_err),
        .canc_err      (canc_err),
        .sat_event     (dfe_sat)
    );

    always #8 clk = ~clk;

    // Stop a hung run
    always @(posedge clk) begin
        cycles <= cycles + 1;
        if (cycles > WATCHDOG) begin
            $display("tb_eq_lanes: watchdog expired");
            $display("tb_eq_lanes: FAIL");
            $fatal(1);
        end
    end

    function automatic int saturate(input longint value, input int width);
        longint top = (longint'(1) << (width - 1)) - 1;
        if (value > top) return int'(top);
        if (value < -top - 1) return int'(-top - 1);
        return int'(value);
    endfunction

    function automatic int random_range(input int low, input int high);
        return low + int'($urandom_range(high - low));
    endfunction

    function automatic int lfsr_step(input int value);
        int feedback = ((value >> 15) ^ (value >> 13) ^ (value >> 12) ^ (value >> 10)) & 1;
        return ((value << 1) | feedback) & 16'hffff;
    endfunction

    // Scale an error as the specification gives it
    function automatic int scaled_error(input int error, input int lfsr, input int mu);
        int dither = lfsr & ((1 << mu) - 1) & 16'h7fff;
        return (error + dither) >>> mu;
    endfunction

    task automatic report(input string what);
        errors++;
        if (errors <= 10) $display("tb_eq_lanes: clock %0d: %s", clock_index, what);
    endtask

    // Compare the capture buses with the words read one clock earlier
    task automatic check_capture();
        if (ffe_cap_valid != ffe_expect_valid) report("FFE cap_valid wrong");
        if (dfe_cap_valid != dfe_expect_valid) report("DFE cap_valid wrong");
        if (!ffe_expect_valid && ((ffe_cap_group != 0) || (ffe_cap_data != 0))) report("FFE capture bus not zero");
        if (!dfe_expect_valid && ((dfe_cap_group != 0) || (dfe_cap_data != 0))) report("DFE capture bus not zero");
        if (ffe_expect_valid) begin
            if (ffe_cap_group != expect_group[1:0]) report("FFE cap_group wrong");
            for (int l = 0; l < `ALP_XFER_LANES; l++) begin
                int want = (l < 3) ? ffe_expect[l] : 0;
                int got = int'($signed(ffe_cap_data[l*WORD_W+:WORD_W]));
                compared_words++;
                if (got != want) report($sformatf("FFE lane %0d captured %0d, expected %0d", l, got, want));
            end
        end
        if (dfe_expect_valid) begin
            if (dfe_cap_group != expect_group[1:0]) report("DFE cap_group wrong");
            for (int l = 0; l < `ALP_XFER_LANES; l++) begin
                int want = (l < 4) ? dfe_expect[l] : 0;
                int got = int'($signed(dfe_cap_data[l*WORD_W+:WORD_W]));
                compared_words++;
                if (got != want) report($sformatf("DFE lane %0d captured %0d, expected %0d", l, got, want));
            end
        end
    endtask

    // FFE tap value after a clear: the initial value at the cursor and minus half of it, rounded
    // toward minus infinity, on the tap after the cursor
    function automatic int clear_value(input int k);
        int init = int'($signed(cfg_init));
        if (k == int'(cfg_cursor)) return init;
        if (k == int'(cfg_cursor) + 1) return -int'($floor(real'(init) / 2.0));
        return 0;
    endfunction

    // Apply one clock of the reference, in the middle of the clock
    task automatic reference_clock();
        int g = int'(grp_phase);
        int error_ffe;
        int error_dfe;
        int q_ffe;
        int q_dfe;

        check_capture();

        // Record this clock's inputs and outputs
        even_x[clock_index] = int'($signed(x[X_W-1:0]));
        decision[2*clock_index-2] = int'($signed(dec_sym[SYM_W-1:0]));
        decision[2*clock_index-1] = int'($signed(dec_sym[2*SYM_W-1:SYM_W]));

        // Capture what the lanes read
        expect_group = g;
        ffe_expect_valid = rst_n && ffe_sel && op_snapshot;
        dfe_expect_valid = rst_n && dfe_sel && op_snapshot;
        for (int l = 0; l < 3; l++) ffe_expect[l] = ffe_coef[4*l+g];
        for (int l = 0; l < 4; l++) dfe_expect[l] = dfe_coef[4*l+g];

        // Update the FFE group
        error_ffe = (g % 2 != 0) ? int'($signed(ffe_err[2*ERR_W-1:ERR_W])) : int'($signed(ffe_err[ERR_W-1:0]));
        q_ffe = scaled_error(error_ffe, ffe_lfsr, int'(ffe_mu));
        for (int l = 0; l < 3; l++) begin
            int k = 4 * l + g;
            if (!rst_n) begin
                continue;
            end else if (ffe_sel && op_preload) begin
                ffe_coef[k] = saturate(longint'($signed(pre_data[l*WORD_W+:WORD_W])), FFE_C_W);
            end else if (ffe_clear) begin
                ffe_coef[k] = clear_value(k);
            end else if (ffe_adapt) begin
                int sample = even_x.exists(clock_index - FFE_ERR_LAT - k / 2) ? even_x[clock_index-FFE_ERR_LAT-k/2] : 0;
                ffe_coef[k] = saturate(ffe_coef[k] + ((sample < 0) ? q_ffe : -q_ffe), FFE_C_W);
                updates++;
            end
        end

        // Update the DFE group
        error_dfe = (g % 2 != 0) ? int'($signed(dfe_err[2*ERR_W-1:ERR_W])) : int'($signed(dfe_err[ERR_W-1:0]));
        q_dfe = scaled_error(error_dfe <<< DFE_C_FRAC, dfe_lfsr, int'(dfe_mu));
        for (int l = 0; l < 4; l++) begin
            int k = 4 * l + g;
            int width = int'(DFE_LANE_WIDTHS[8*l+:8]);
            int m = (g % 2 != 0) ? 2 * clock_index - 1 : 2 * clock_index - 2;
            if (!rst_n) begin
                continue;
            end else if (dfe_sel && op_preload) begin
                dfe_coef[k] = saturate(longint'($signed(pre_data[l*WORD_W+:WORD_W])), width);
            end else if (dfe_clear) begin
                dfe_coef[k] = 0;
            end else if (dfe_adapt) begin
                dfe_coef[k] = saturate(dfe_coef[k] + decision[m-1-k] * q_dfe, width);
                updates++;
            end
        end

        // Advance the dither registers as the DUT does at the coming edge
        ffe_lfsr = rst_n ? lfsr_step(ffe_lfsr) : FFE_SEED;
        dfe_lfsr = rst_n ? lfsr_step(dfe_lfsr) : DFE_SEED;
    endtask

    // Count slots and run the reference in every clock
    always @(posedge clk) begin
        grp_phase <= rst_n ? grp_phase + 1'b1 : '0;
    end

    always @(negedge clk) begin
        if (reset_before) begin
            reference_clock();
        end
        clock_index <= clock_index + 1;
        if (!rst_n) begin
            reset_before <= 1'b1;
        end
    end

    // Drive random data every clock
    always @(posedge clk) begin
        x <= {X_W'(random_range(-512, 511)), X_W'(random_range(-512, 511))};
        ffe_err <= {ERR_W'(random_range(-2048, 2047)), ERR_W'(random_range(-2048, 2047))};
        dfe_y <= {FFE_Y_W'(random_range(-1600, 1600)), FFE_Y_W'(random_range(-1600, 1600))};
        ec_est <= {`ALP_CANC_W'(random_range(-2000, 2000)), `ALP_CANC_W'(random_range(-2000, 2000))};
        next_est <= {`ALP_CANC_W'(random_range(-500, 500)), `ALP_CANC_W'(random_range(-500, 500))};
        if ($urandom_range(99) == 0) far_silent <= ~far_silent;
        if ($urandom_range(31) == 0) five_level <= 2'($urandom);
    end

    // Hold one operation for four slots from group 0
    task automatic operation(input bit snapshot, input bit preload, input bit on_ffe, input bit on_dfe,
                             input bit align = 1'b1);
        if (align) begin
            while (grp_phase != 2'd3) @(posedge clk);
        end
        for (int slot = 0; slot < `ALP_GROUPS; slot++) begin
            ffe_sel <= on_ffe;
            dfe_sel <= on_dfe;
            op_snapshot <= snapshot;
            op_preload <= preload;
            pre_data <= '0;
            if (preload) begin
                for (int l = 0; l < 4; l++) begin
                    pre_data[l*WORD_W+:WORD_W] <= ($urandom_range(3) == 0) ? WORD_W'($urandom) :
                        WORD_W'(random_range(-900, 900));
                end
            end
            @(posedge clk);
        end
        ffe_sel <= 1'b0;
        dfe_sel <= 1'b0;
        op_snapshot <= 1'b0;
        op_preload <= 1'b0;
        pre_data <= '0;
        if (snapshot) snapshots++;
    endtask

    task automatic hold_clear(input int clocks);
        ffe_clear <= 1'b1;
        dfe_clear <= 1'b1;
        repeat (clocks) @(posedge clk);
        ffe_clear <= 1'b0;
        dfe_clear <= 1'b0;
    endtask

    // Clear both banks with one cursor and initial value, check the reference against the hand
    // value of the tap after the cursor, then read the FFE back
    task automatic clear_case(input logic [3:0] cursor, input int init, input int post);
        cfg_cursor <= cursor;
        cfg_init   <= FFE_C_W'(init);
        hold_clear(4);
        operation(1'b1, 1'b0, 1'b1, 1'b0);
        repeat (2) @(posedge clk);
        for (int k = 0; k < FFE_TAPS; k++) begin
            int want = (k == int'(cursor)) ? init : (k == int'(cursor) + 1) ? post : 0;
            if (ffe_coef[k] != want)
                report($sformatf("FFE tap %0d after a clear is %0d, expected %0d", k, ffe_coef[k], want));
        end
    endtask

    initial begin
        ffe_lfsr = FFE_SEED;
        dfe_lfsr = DFE_SEED;
        reset_before = 1'b0;
        ffe_expect_valid = 1'b0;
        dfe_expect_valid = 1'b0;
        for (int k = 0; k < FFE_TAPS; k++) ffe_coef[k] = 0;
        for (int k = 0; k < DFE_TAPS; k++) dfe_coef[k] = 0;

        $display("tb_eq_lanes: reset");
        repeat (8) @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);

        $display("tb_eq_lanes: clear with the FFE cursor at tap 5");
        cfg_cursor <= 4'd5;
        cfg_init   <= FFE_C_W'(1234);
        hold_clear(4);
        operation(1'b1, 1'b0, 1'b1, 1'b1);
        repeat (2) @(posedge clk);

        $display("tb_eq_lanes: clears with odd and extreme initial values and the cursor at the end");
        clear_case(4'd2, 4608, -2304);
        clear_case(4'd0, -1235, 618);
        clear_case(4'd10, -8192, 4096);
        clear_case(4'd10, 8191, -4095);
        clear_case(4'(FFE_TAPS - 1), -8191, 0);
        clear_case(4'd15, -3, 0);
        clear_case(4'd6, -1, 1);
        clear_case(4'd7, 1, 0);

        $display("tb_eq_lanes: preload with out-of-range words, then snapshot");
        operation(1'b0, 1'b1, 1'b1, 1'b1);
        operation(1'b1, 1'b0, 1'b1, 1'b0);
        operation(1'b1, 1'b0, 1'b0, 1'b1);
        operation(1'b1, 1'b0, 1'b0, 1'b0);

        $display("tb_eq_lanes: adapting with random steps, snapshots and preloads in between");
        ffe_adapt <= 1'b1;
        dfe_adapt <= 1'b1;
        for (int round = 0; round < CLOCKS / 20; round++) begin
            ffe_mu <= `ALP_MU_W'($urandom_range(15));
            dfe_mu <= `ALP_MU_W'($urandom_range(15));
            if ($urandom_range(3) == 0) begin
                ffe_mu <= `ALP_MU_W'($urandom_range(3));
                dfe_mu <= `ALP_MU_W'($urandom_range(3));
            end
            case ($urandom_range(
                7
            ))
                0: operation(1'b0, 1'b1, $urandom_range(1) != 0, $urandom_range(1) != 0);
                1: begin
                    cfg_cursor <= 4'($urandom_range(15));
                    cfg_init   <= FFE_C_W'($urandom);
                    hold_clear(int'($urandom_range(1, 6)));
                end
                2: begin
                    ffe_clear <= 1'b1;
                    operation(1'b0, 1'b1, 1'b1, 1'b1);
                    ffe_clear <= 1'b0;
                end
                default: operation(1'b1, 1'b0, $urandom_range(1) != 0, $urandom_range(1) != 0);
            endcase
            repeat ($urandom_range(12)) @(posedge clk);
        end
        ffe_adapt <= 1'b0;
        dfe_adapt <= 1'b0;
        operation(1'b1, 1'b0, 1'b1, 1'b1);
        repeat (3) @(posedge clk);

        $display("tb_eq_lanes: reset in mid-traffic with clear, preload and adaptation held");
        ffe_adapt <= 1'b1;
        dfe_adapt <= 1'b1;
        ffe_clear <= 1'b1;
        dfe_clear <= 1'b1;
        ffe_sel <= 1'b1;
        dfe_sel <= 1'b1;
        op_preload <= 1'b1;
        pre_data <= {`ALP_XFER_LANES{16'h1234}};
        rst_n <= 1'b0;
        repeat (6) @(posedge clk);
        ffe_adapt <= 1'b0;
        dfe_adapt <= 1'b0;
        ffe_clear <= 1'b0;
        dfe_clear <= 1'b0;
        op_preload <= 1'b0;
        pre_data <= '0;
        rst_n <= 1'b1;

        $display("tb_eq_lanes: snapshot from the first clock after reset");
        operation(1'b1, 1'b0, 1'b1, 1'b1, 1'b0);
        repeat (3) @(posedge clk);

        $display("tb_eq_lanes: %0d snapshots, %0d words compared, %0d lane updates modelled, %0d mismatches",
                 snapshots, compared_words, updates, errors);
        if ((errors == 0) && (snapshots > 100) && (updates > 10000)) begin
            $display("tb_eq_lanes: PASS");
            $finish;
        end else begin
            $display("tb_eq_lanes: FAIL");
            $fatal(1);
        end
    end

endmodule
