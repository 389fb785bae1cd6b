// Canceller unit testbench

`include "alp_defines.vh"
`include "alp_canc_taper.vh"

module tb_canc;

`ifdef CANC_NEXT
    localparam int NCANC = 3;
    localparam int TAPS = 40;
    localparam logic [8*TAPS/8-1:0] SEG_WIDTHS = `ALP_NEXT_SEG_WIDTHS;
    localparam string UNIT = "alp_next";
    localparam int FINE = 0;
`else
    localparam int NCANC = 1;
    localparam int TAPS = 96;
    localparam logic [8*TAPS/8-1:0] SEG_WIDTHS = `ALP_EC_SEG_WIDTHS;
    localparam string UNIT = "alp_ec";
    localparam int FINE = `ALP_EC_FINE;
`endif
    localparam int LANES = TAPS / 4;
    localparam int LINE = `ALP_LINE_SYMS;
    localparam int STATE_W = 16;
    localparam int STATE_MAX = (1 << (STATE_W - 1)) - 1;
    localparam int STATE_MIN = -(1 << (STATE_W - 1));
    localparam int SEG_TAPS = `ALP_CANC_SEG_TAPS;
    localparam int STEP_SHIFT = `ALP_CANC_STEP_SHIFT;
    localparam int LFSR_W = 17;
    localparam int HIST = 16;
    localparam int EST_LAT = `ALP_CANC_LAT;
    localparam int ERR_LAT = `ALP_CANC_ERR_LAT;

    // An error that reaches the lanes one clock after canc_err belongs to the line that fed
    // its estimate EST_LAT + ERR_LAT + 1 clocks earlier, two symbols per clock
    localparam int ALIGN = 2 * (EST_LAT + ERR_LAT + 1);

    // Stimulus and outputs
    logic                         clk;
    logic                         rst_n;
    logic [NCANC*`ALP_LINE_W-1:0] lines;
    logic [    2*`ALP_CERR_W-1:0] canc_err;
    logic [        `ALP_MU_W-1:0] mu;
    logic                         adapt;
    logic                         canc_off;
    logic [            NCANC-1:0] clear;
    logic [     `ALP_GROUP_W-1:0] grp_phase;
    logic [            NCANC-1:0] op_sel;
    logic                         op_snapshot;
    logic                         op_preload;
    logic [      `ALP_XFER_W-1:0] pre_data;
    wire                          cap_valid;
    wire  [     `ALP_GROUP_W-1:0] cap_group;
    wire  [      `ALP_XFER_W-1:0] cap_data;
    wire  [    2*`ALP_CANC_W-1:0] est;
    wire                          sat_event;

`ifdef CANC_NEXT
    alp_next u_dut (
        .clk        (clk),
        .rst_n      (rst_n),
        .tx_lines   (lines),
        .canc_err   (canc_err),
        .mu         (mu),
        .adapt      (adapt),
        .canc_off   (canc_off),
        .clear      (clear),
        .grp_next   (grp_phase + 1'b1),
        .op_sel     (op_sel),
        .op_snapshot(op_snapshot),
        .op_preload (op_preload),
        .pre_data   (pre_data),
        .cap_valid  (cap_valid),
        .cap_group  (cap_group),
        .cap_data   (cap_data),
        .est        (est),
        .sat_event  (sat_event)
    );
`else
    alp_ec u_dut (
        .clk        (clk),
        .rst_n      (rst_n),
        .tx_line    (lines),
        .canc_err   (canc_err),
        .mu         (mu),
        .adapt      (adapt),
        .canc_off   (canc_off),
        .clear      (clear[0]),
        .grp_next   (grp_phase + 1'b1),
        .op_sel     (op_sel[0]),
        .op_snapshot(op_snapshot),
        .op_preload (op_preload),
        .pre_data   (pre_data),
        .cap_valid  (cap_valid),
        .cap_group  (cap_group),
        .cap_data   (cap_data),
        .est        (est),
        .sat_event  (sat_event)
    );
`endif

    // Reference state, written from the unit page
    int            state         [NCANC] [ TAPS];
    int            sym           [NCANC] [ LINE];
    logic   [ 2:0] code          [NCANC] [ LINE];
    int            err_prev      [    2];
    logic   [16:0] lfsr;
    int            pending_valid;
    int            pending_canc  [NCANC];
    int            pending_group;
    int            pending_value [NCANC] [LANES];
    int            exp_est       [ HIST] [    2];
    bit            exp_est_sat   [ HIST];
    bit            loaded        [NCANC] [`ALP_GROUPS];
    bit            loaded_all    [ HIST];
    longint        check_from;
    bit            exp_cap_valid;
    int            exp_cap_group;
    int            exp_cap       [LANES];
    longint        cycle;
    longint        est_checks;
    longint        cap_checks;
    longint        errors;
    longint        sat_seen;
    int            snap_clock;
    int            snap_canc;
    int            snap_ref      [ TAPS];
    int            snap_got      [ TAPS];

    // Track-mode double-precision accumulators
    real           track_sum     [NCANC] [ TAPS];
    bit            track_clip    [NCANC] [ TAPS];
    bit            track_on;

    initial clk = 1'b0;
    always #5 clk = ~clk;

    // Legal codes are -2..+2; the codes that alp_tx never sends read as the unit page says
    function automatic int decode(logic [2:0] c);
        case (c)
            3'b001:  return 1;
            3'b010:  return 2;
            3'b111:  return -1;
            3'b110:  return -2;
            3'b011:  return 1;
            3'b101:  return -1;
            default: return 0;
        endcase
    endfunction

    function automatic int sat_state(longint v);
        if (v > STATE_MAX) return STATE_MAX;
        if (v < STATE_MIN) return STATE_MIN;
        return int'(v);
    endfunction

    function automatic logic [16:0] lfsr_advance(logic [16:0] s);
        for (int i = 0; i < 4; i++) s = {s[15:0], s[16] ^ s[13]};
        return s;
    endfunction

    // Used bits of tap k: the state keeps 16 bits at the LSB of its segment
    function automatic int used_w(int k);
        return int'(SEG_WIDTHS[8*(k/SEG_TAPS)+:8]);
    endfunction

    // Fraction bits of the update of tap k, so that a step moves every used value alike
    function automatic int lane_frac(int k);
        return STEP_SHIFT + used_w(k) - STATE_W;
    endfunction

    function automatic real step_scale(logic [3:0] exponent, int k);
        int power;
        power = exponent;
        return 2.0 ** (power - lane_frac(k));
    endfunction

    // Value that the filter reads: the used value and the fine bits below it
    function automatic int read_value(int c, int k);
        return c >>> (STATE_W - used_w(k) - FINE);
    endfunction

    task automatic fail(string msg);
        errors++;
        if (errors <= 20) $display("FAIL: %s cycle %0d: %s", UNIT, cycle, msg);
    endtask

    // Drive the line as a shift register, two new symbols per clock
    task automatic shift_lines(input int kind);
        for (int c = 0; c < NCANC; c++) begin
            for (int i = LINE - 1; i >= 2; i--) code[c][i] = code[c][i-2];
            for (int i = 0; i < 2; i++) code[c][i] = pick_code(kind);
        end
    endtask

    // Fill every position afresh, illegal codes included
    task automatic scramble_lines(input int kind);
        for (int c = 0; c < NCANC; c++) for (int i = 0; i < LINE; i++) code[c][i] = pick_code(kind);
    endtask

    function automatic logic [2:0] pick_code(int kind);
        int r;
        case (kind)
            0: begin
                r = $urandom_range(0, 4);
                return 3'(r - 2);
            end
            1: return 3'($urandom_range(0, 7));
            2: return 3'b010;
            3: return 3'b110;
            4: begin
                r = $urandom_range(0, 2);
                return 3'(r - 1);
            end
            5: return 3'b001;
            default: return 3'b000;
        endcase
    endfunction

    task automatic apply_lines();
        for (int c = 0; c < NCANC; c++) begin
            for (int i = 0; i < LINE; i++) begin
                lines[(c*LINE+i)*3+:3] = code[c][i];
                sym[c][i] = decode(code[c][i]);
            end
        end
    endtask

    // Run the reference for the inputs of clock t and check the outputs of clock t + 1
    task automatic step_reference();
        int     g;
        int     e;
        longint big;
        longint magnitude;
        bit     unit_adapt;
        longint whole;
        bit     coef_sat;
        bit     write_any;
        int     next;
        int     word;
        int     dither;
        int     a;
        int     k;
        longint sum_e;
        longint sum_o;
        int     cap_canc;

        next = int'((cycle + 1) % HIST);

        // Land the writes of the previous slot
        if (pending_valid) begin
            for (int c = 0; c < NCANC; c++) begin
                if (pending_canc[c]) begin
                    for (int l = 0; l < LANES; l++) state[c][4*l+pending_group] = pending_value[c][l];
                end
            end
        end
        pending_valid = 0;

        // Remember the reference state four clocks after the first snapshot clock, once the
        // writes of the snapshot slots have landed
        if (snap_clock >= 0 && cycle == snap_clock + 4) begin
            for (int k2 = 0; k2 < TAPS; k2++) snap_ref[k2] = state[snap_canc][k2];
        end
        if (op_snapshot && op_sel != 0 && snap_clock < 0) begin
            snap_clock = int'(cycle);
            for (int c = 0; c < NCANC; c++) if (op_sel[c]) snap_canc = c;
        end

        g = int'(grp_phase);

        // Note the groups cleared or preloaded since reset, whatever canc_off does
        for (int c = 0; c < NCANC; c++) begin
            if (!rst_n) begin
                for (int g2 = 0; g2 < `ALP_GROUPS; g2++) loaded[c][g2] = 0;
            end else if (clear[c] || (op_sel[c] && op_preload)) begin
                loaded[c][g] = 1;
            end
        end
        loaded_all[cycle%HIST] = 1;
        for (int c = 0; c < NCANC; c++) for (int g2 = 0; g2 < `ALP_GROUPS; g2++) loaded_all[cycle%HIST] &= loaded[c][g2];

        // Run the slot of this clock
        e = (g % 2 == 0) ? err_prev[0] : err_prev[1];
        coef_sat = 0;
        write_any = 0;
        pending_group = g;

        // A preload or clear of any canceller of the unit holds the adaptation of all
        unit_adapt = adapt;
        for (int c = 0; c < NCANC; c++) if ((op_sel[c] && op_preload) || clear[c]) unit_adapt = 0;

        for (int c = 0; c < NCANC; c++) begin
            bit pre;
            bit clr;
            pre = op_sel[c] && op_preload;
            clr = clear[c];
            pending_canc[c] = rst_n && !canc_off && (pre || clr || adapt);
            for (int l = 0; l < LANES; l++) begin
                k = 4 * l + g;
                if (pre) begin
                    word = $signed(pre_data[l*16+:16]);
                    pending_value[c][l] = word;
                end else if (clr) begin
                    pending_value[c][l] = 0;
                end else begin
                    a = (g % 2 == 0) ? sym[c][k+1+ALIGN] : sym[c][k+ALIGN];
                    dither = int'(lfsr & ((17'd1 << lane_frac(k)) - 17'd1));
                    // Round the step times the symbol magnitude by the dither, then apply the sign
                    magnitude = unit_adapt ? (longint'(e) <<< mu) * ((a < 0) ? -a : a) : 0;
                    whole = magnitude >>> lane_frac(k);
                    if (magnitude - (whole <<< lane_frac(k)) > longint'(dither)) whole++;
                    big = longint'(state[c][k]) + ((a < 0) ? -whole : whole);
                    pending_value[c][l] = sat_state(big);
                    if (pending_canc[c] && unit_adapt && pending_value[c][l] != big) coef_sat = 1;
                    if (track_on && pending_canc[c] && unit_adapt) begin
                        track_sum[c][k] += real'(e) * real'(a) * step_scale(mu, k);
                        if (track_sum[c][k] > real'(STATE_MAX) || track_sum[c][k] < real'(STATE_MIN)) track_clip[c][k] = 1;
                    end
                end
            end
            if (pending_canc[c]) write_any = 1;
        end
        pending_valid = write_any;

        // Expect the capture of this clock's slot in the next clock: the value the slot writes,
        // or the value read when it writes nothing
        exp_cap_valid = rst_n && (op_sel != 0) && op_snapshot;
        exp_cap_group = g;
        cap_canc = 0;
        for (int c = 0; c < NCANC; c++) if (op_sel[c]) cap_canc = c;
        for (int l = 0; l < LANES; l++) begin
            exp_cap[l] = pending_canc[cap_canc] ? pending_value[cap_canc][l] : state[cap_canc][4*l+g];
        end

        // Expect the estimate of this line two clocks later
        sum_e = 0;
        sum_o = 0;
        for (int c = 0; c < NCANC; c++) begin
            for (int k2 = 0; k2 < TAPS; k2++) begin
                sum_e += longint'(read_value(state[c][k2], k2)) * sym[c][k2+1];
                sum_o += longint'(read_value(state[c][k2], k2)) * sym[c][k2];
            end
        end

        // Drop the fine bits with rounding to nearest, half up
        sum_e = (sum_e + FINE) >>> FINE;
        sum_o = (sum_o + FINE) >>> FINE;
        exp_est[(cycle+EST_LAT)%HIST][0]  = (sum_e > 32767) ? 32767 : (sum_e < -32768) ? -32768 : int'(sum_e);
        exp_est[(cycle+EST_LAT)%HIST][1]  = (sum_o > 32767) ? 32767 : (sum_o < -32768) ? -32768 : int'(sum_o);
        exp_est_sat[(cycle+EST_LAT)%HIST] = (sum_e > 32767) || (sum_e < -32768) || (sum_o > 32767) || (sum_o < -32768);

        // An estimate after canc_off is zero and is not counted as saturated
        if (canc_off) begin
            exp_est[next][0]  = 0;
            exp_est[next][1]  = 0;
            exp_est_sat[next] = 0;
        end

        // Compare the estimate, the saturation event and the capture bus
        if (cycle + 1 >= check_from) begin
            int got_e;
            int got_o;
            bit want;
            got_e = $signed(est[15:0]);
            got_o = $signed(est[31:16]);
            est_checks++;
            if (got_e != exp_est[next][0] || got_o != exp_est[next][1])
                fail($sformatf("est (%0d, %0d), expected (%0d, %0d)", got_e, got_o, exp_est[next][0], exp_est[next][1]
                     ));
            // An estimate counts once every group was loaded four clocks before the clock that clamps it
            want = rst_n && (coef_sat || (exp_est_sat[next] && loaded_all[(cycle+HIST-4)%HIST]));
            if (sat_event !== want) fail($sformatf("sat_event %0b, expected %0b", sat_event, want));
            if (sat_event) sat_seen++;
        end
        if (cap_valid !== exp_cap_valid) fail($sformatf("cap_valid %0b, expected %0b", cap_valid, exp_cap_valid));
        if (exp_cap_valid) begin
            cap_checks++;
            if (int'(cap_group) != exp_cap_group)
                fail($sformatf("cap_group %0d, expected %0d", cap_group, exp_cap_group));
            for (int l = 0; l < `ALP_XFER_LANES; l++) begin
                int want;
                want = (l < LANES) ? exp_cap[l] : 0;
                if ($signed(cap_data[l*16+:16]) != want)
                    fail($sformatf("cap_data lane %0d %0d, expected %0d", l, $signed(cap_data[l*16+:16]), want));
                if (l < LANES) snap_got[4*l+exp_cap_group] = $signed(cap_data[l*16+:16]);
            end
        end

        // Register the error and advance the dither register
        err_prev[0] = $signed(canc_err[5:0]);
        err_prev[1] = $signed(canc_err[11:6]);
        lfsr = rst_n ? lfsr_advance(lfsr) : 17'd1;
    endtask

    // One clock: outputs of the clock are checked after the edge, then the next inputs apply
    task automatic tick();
        @(posedge clk);
        #1;
    endtask

    task automatic end_clock();
        step_reference();
        cycle++;
        grp_phase = grp_phase + 1'b1;
    endtask

    task automatic idle_inputs();
        canc_err = '0;
        mu = '0;
        adapt = 1'b0;
        canc_off = 1'b0;
        clear = '0;
        op_sel = '0;
        op_snapshot = 1'b0;
        op_preload = 1'b0;
        pre_data = '0;
    endtask

    // Reset, then clear every bank for four clocks
    task automatic start();
        rst_n = 1'b0;
        idle_inputs();
        grp_phase = '0;
        for (int c = 0; c < NCANC; c++) for (int i = 0; i < LINE; i++) code[c][i] = 3'b000;
        apply_lines();
        repeat (3) tick();
        @(posedge clk);
        #1;
        rst_n = 1'b1;
        cycle = 0;
        lfsr = 17'd1;
        err_prev[0] = 0;
        err_prev[1] = 0;
        pending_valid = 0;
        exp_cap_valid = 0;
        check_from = 1 << 30;
        snap_clock = -1;
        for (int c = 0; c < NCANC; c++) for (int k = 0; k < TAPS; k++) state[c][k] = 0;
        for (int i = 0; i < HIST; i++) begin
            exp_est[i][0]  = 0;
            exp_est[i][1]  = 0;
            exp_est_sat[i] = 0;
            loaded_all[i]  = 0;
        end
    endtask

    // Preload one canceller over four slots with words from a pattern
    task automatic preload(input int c, input int kind);
        int v;
        for (int n = 0; n < 4; n++) begin
            op_sel = '0;
            op_sel[c] = 1'b1;
            op_preload = 1'b1;
            for (int l = 0; l < `ALP_XFER_LANES; l++) begin
                case (kind)
                    0: v = $urandom_range(0, 65535);
                    1: v = 32767;
                    2: v = -32768;
                    3: v = ($urandom_range(0, 1) == 1) ? 32767 : -32768;
                    4: v = $urandom_range(0, 2 * STATE_MAX + 1) + STATE_MIN;
                    5: v = $urandom_range(0, 511) - 256;
                    default: v = 0;
                endcase
                pre_data[l*16+:16] = 16'(v);
            end
            tick();
            end_clock();
        end
        op_sel = '0;
        op_preload = 1'b0;
        pre_data = '0;
    endtask

    // Pulse the reset in mid-traffic; the banks must not take the slots of the reset clocks
    task automatic reset_pulse(input int clocks);
        $display("%s adapt: reset for %0d clocks in mid-traffic", UNIT, clocks);
        rst_n = 1'b0;
        for (int n = 0; n < clocks; n++) begin
            shift_lines(0);
            apply_lines();
            canc_err = 12'($urandom());
            adapt = 1'b1;
            op_sel = '0;
            op_sel[$urandom_range(0, NCANC - 1)] = 1'b1;
            op_preload = ($urandom_range(0, 1) == 1);
            op_snapshot = !op_preload;
            pre_data = {12{32'($urandom())}};
            tick();
            end_clock();
        end
        rst_n = 1'b1;
        op_sel = '0;
        op_preload = 1'b0;
        op_snapshot = 1'b0;
        pre_data = '0;
    endtask

    // Snapshot one canceller and compare it with the reference state four clocks after its first clock
    task automatic snapshot(input int c);
        snap_clock = -1;
        for (int n = 0; n < 4; n++) begin
            op_sel = '0;
            op_sel[c] = 1'b1;
            op_snapshot = 1'b1;
            tick();
            end_clock();
        end
        op_sel = '0;
        op_snapshot = 1'b0;
        tick();
        end_clock();
        for (int k = 0; k < TAPS; k++) begin
            if (snap_got[k] != snap_ref[k]) begin
                fail($sformatf(
                     "snapshot of canceller %0d tap %0d holds %0d, reference at t0 + 4 %0d", c, k, snap_got[k], snap_ref[k]
                     ));
                break;
            end
        end
    endtask

    // Frozen filter: preloaded coefficients, every estimate checked
    task automatic run_frozen();
        int kinds[7] = '{0, 1, 2, 3, 4, 5, 0};
        $display("%s frozen: preload and convolution checks", UNIT);
        foreach (kinds[n]) begin
            for (int c = 0; c < NCANC; c++) preload(c, kinds[n]);
            for (int n2 = 0; n2 < 600; n2++) begin
                if (n2 < 200) shift_lines(0);
                else if (n2 < 300) scramble_lines(1);
                else if (n2 < 340) shift_lines(2);
                else if (n2 < 380) shift_lines(3);
                else if (n2 < 420) scramble_lines($urandom_range(2, 3));
                else shift_lines(0);
                apply_lines();
                tick();
                end_clock();
            end
            for (int c = 0; c < NCANC; c++) snapshot(c);
            $display("%s frozen: pattern %0d done, %0d estimate checks, %0d errors", UNIT, kinds[n], est_checks,
                     errors);
        end

        // Clear and canc_off
        $display("%s frozen: canc_off blocks writes and zeroes the estimate", UNIT);
        canc_off = 1'b1;
        clear = '1;
        for (int n = 0; n < 40; n++) begin
            shift_lines(0);
            apply_lines();
            tick();
            end_clock();
        end
        canc_off = 1'b0;
        clear = '0;
        for (int n = 0; n < 40; n++) begin
            shift_lines(0);
            apply_lines();
            tick();
            end_clock();
        end
        $display("%s frozen: clear", UNIT);
        clear = '1;
        for (int n = 0; n < 4; n++) begin
            shift_lines(0);
            apply_lines();
            tick();
            end_clock();
        end
        clear = '0;
        for (int n = 0; n < 40; n++) begin
            shift_lines(0);
            apply_lines();
            tick();
            end_clock();
        end
        for (int c = 0; c < NCANC; c++) snapshot(c);
    endtask

    // Adaptation: random errors, steps and slot operations against the reference update
    task automatic run_adapt();
        int phase_len;
        $display("%s adapt: random updates, preload, clear and mid-update snapshots", UNIT);
        for (int c = 0; c < NCANC; c++) preload(c, 4);
        for (int block = 0; block < 40; block++) begin
            int mu_low;
            int mu_high;
            mu_low = (block % 4 == 3) ? 12 : 0;
            mu_high = (block % 4 == 3) ? 15 : 9;
            phase_len = 300;
            for (int n = 0; n < phase_len; n++) begin
                shift_lines(0);
                apply_lines();
                canc_err = 12'($urandom());
                mu = 4'($urandom_range(mu_low, mu_high));
                adapt = ($urandom_range(0, 9) != 0);
                canc_off = (block % 10 == 7) && (n > 100) && (n < 140);
                clear = '0;
                if (block % 8 == 5 && n >= 50 && n < 56) clear[$urandom_range(0, NCANC-1)] = 1'b1;
                tick();
                end_clock();
                if (n == 150) begin
                    snapshot($urandom_range(0, NCANC - 1));
                end
                if (n == 250 && block % 10 == 4) begin
                    reset_pulse($urandom_range(1, 4));
                end
                if (n == 200 && block % 5 == 2) begin
                    preload($urandom_range(0, NCANC - 1), $urandom_range(0, 5));
                end
            end
            $display(
                "%s adapt: block %0d done, %0d estimate checks, %0d capture checks, %0d saturation events, %0d errors",
                UNIT, block, est_checks, cap_checks, sat_seen, errors);
        end
        for (int c = 0; c < NCANC; c++) snapshot(c);
    endtask

    // Tracking gear: updates far below one state LSB follow the double-precision sum
    task automatic run_track();
        real dev_sum[int];
        real sigma[int];
        real move[int];
        int  taps_of[int];
        real spread;
        real variance;
        int  included;
        $display("%s track: updates below one state LSB", UNIT);
        for (int c = 0; c < NCANC; c++) preload(c, 5);

        // Let the last preload slot land before the double-precision sums start
        tick();
        end_clock();
        for (int pass = 0; pass < 4; pass++) begin
            int sign;
            int exponent;
            sign = pass % 2;
            exponent = (pass < 2) ? 0 : 4;
            for (int c = 0; c < NCANC; c++) begin
                for (int k = 0; k < TAPS; k++) begin
                    track_sum[c][k]  = real'(state[c][k]);
                    track_clip[c][k] = 0;
                end
            end
            track_on = 1;

            // Move every tap by 2^(mu - F) state LSB per update, F the fraction bits of its segment
            for (int n = 0; n < 16384; n++) begin
                shift_lines(5);
                apply_lines();
                canc_err = (sign == 0) ? {6'd1, 6'd1} : {6'h3f, 6'h3f};
                mu = 4'(exponent);
                adapt = 1'b1;
                tick();
                end_clock();
            end
            track_on = 0;
            adapt = 1'b0;
            repeat (4) begin
                tick();
                end_clock();
            end

            // Compare with the double-precision sums per rounding fraction. Each dithered rounding
            // of an update p LSB above a whole LSB adds a variance of p(1 - p). The lanes of one
            // clock share the dither, so the taps of one fraction can deviate together.
            dev_sum.delete();
            sigma.delete();
            move.delete();
            taps_of.delete();
            spread   = 0.0;
            variance = 0.0;
            included = 0;
            for (int c = 0; c < NCANC; c++) begin
                snapshot(c);
                for (int k = 0; k < TAPS; k++) begin
                    int  f;
                    real p;
                    real dev;
                    // Leave out taps that the sum takes past the state range; they saturate
                    if (track_clip[c][k]) continue;
                    f = lane_frac(k);
                    p = 2.0 ** (exponent - f);
                    p = p - $floor(p);
                    dev = real'(snap_got[k]) - track_sum[c][k];
                    if (!dev_sum.exists(f)) begin
                        dev_sum[f] = 0.0;
                        taps_of[f] = 0;
                    end
                    dev_sum[f] += dev;
                    taps_of[f] += 1;
                    sigma[f] = $sqrt(4096.0 * p * (1.0 - p));
                    move[f] = 4096.0 * (2.0 ** (exponent - f));
                    spread += dev ** 2;
                    variance += 4096.0 * p * (1.0 - p);
                    included++;
                end
            end
            foreach (dev_sum[f]) begin
                real bias;
                real limit;
                real fraction;
                real trunc;
                bias     = dev_sum[f] / taps_of[f];
                limit    = 4.0 * sigma[f] + 0.5;
                fraction = move[f] / 4096.0 - $floor(move[f] / 4096.0);
                trunc    = (sign == 0) ? -4096.0 * fraction : (fraction > 0.0) ? -4096.0 * (1.0 - fraction) : 0.0;
                $display("%s track: mu %0d, error %s, %0d taps with %0d fraction bits: move %.2f LSB, mean deviation %.3f LSB, limit %.3f, truncation would deviate by %.1f",
                         UNIT, exponent, (sign == 0) ? "+1" : "-1", taps_of[f], f, (sign == 0) ? move[f] : -move[f],
                         bias, limit, trunc);
                if (bias > limit || bias < -limit) fail($sformatf("tracking bias %.3f LSB at %0d fraction bits", bias, f));
            end
            $display("%s track: rms deviation over %0d taps in range %.3f LSB against %.3f expected", UNIT, included,
                     $sqrt(spread / included), $sqrt(variance / included));
            if (spread > 4.0 * variance + 1.0) fail($sformatf("tracking spread %.3f LSB", $sqrt(spread / included)));

            // Return every state to the preload pattern, so that the next pass starts in range
            for (int c = 0; c < NCANC; c++) preload(c, 5);
            tick();
            end_clock();
        end
    endtask

    // Closed-loop echo: a synthetic echo path, the residual quantized back as the error
    task automatic run_echo();
        real h[TAPS];
        real d_hist[HIST][2];
        int  e_hist[HIST][2];
        real echo_power;
        real resid_power;
        int  shift;
        int  total;
        int  measure_from;
        real db;
        real misfit;
        int  last_mu;
        int  last_shift;
        int  gear_end[3];
        if (!$value$plusargs("last_mu=%d", last_mu)) last_mu = 4;
        if (!$value$plusargs("last_shift=%d", last_shift)) last_shift = 0;
        if (!$value$plusargs("gear1=%d", gear_end[0])) gear_end[0] = 16384;
        if (!$value$plusargs("gear2=%d", gear_end[1])) gear_end[1] = 40960;
        if (!$value$plusargs("gear3=%d", gear_end[2])) gear_end[2] = 65536;
        $display("%s echo: closed loop with the far end silent", UNIT);

        // Shape a 100 m-class echo at the FFE output in slicer units per symbol unit, inside
        // the taper: hybrid leakage, a connector reflection at taps 15 to 19 and a cable tail
        // with a small return-loss ripple
        for (int k = 0; k < TAPS; k++) begin
            h[k] = 0.4 * $exp(-real'(k) / 30.0) * (1.0 + 0.3 * $cos(real'(k) * 0.7));
        end
        h[0]  += 34.0;
        h[1]  += 20.0;
        h[2]  -= 6.0;
        h[3]  += 13.0;
        h[4]  -= 13.0;
        h[5]  += 3.8;
        h[15] += 5.9;
        h[16] += 7.9;
        h[17] -= 7.7;
        h[18] += 6.9;
        h[19] += 2.1;

        for (int c = 0; c < NCANC; c++) preload(c, 6);
        for (int i = 0; i < HIST; i++) begin
            d_hist[i][0] = 0.0;
            d_hist[i][1] = 0.0;
            e_hist[i][0] = 0;
            e_hist[i][1] = 0;
        end
        echo_power = 0.0;
        resid_power = 0.0;
        total = 131072;
        measure_from = total - 8192;
        for (int n = 0; n < total; n++) begin
            int  now;
            real de;
            real dodd;

            // Choose the gear: effective steps 2^-8, 2^-8, 2^-10 and 2^-12 with error LSBs of 8,
            // 1, 1 and 1/4 slicer units; mu is the step exponent plus the shift plus 16
            if (n < gear_end[0]) begin
                shift = 5;
                mu = 4'd13;
            end else if (n < gear_end[1]) begin
                shift = 2;
                mu = 4'd10;
            end else if (n < gear_end[2]) begin
                shift = 2;
                mu = 4'd8;
            end else begin
                shift = last_shift;
                mu = 4'(last_mu);
            end
            adapt = 1'b1;

            shift_lines(4);
            apply_lines();
            now  = int'((cycle + 1) % HIST);

            // Echo of this clock's line arrives with its estimate
            de   = 0.0;
            dodd = 0.0;
            for (int k = 0; k < TAPS; k++) begin
                de += h[k] * sym[0][k+1];
                dodd += h[k] * sym[0][k];
            end
            d_hist[(cycle+EST_LAT)%HIST][0] = de;
            d_hist[(cycle+EST_LAT)%HIST][1] = dodd;

            // Return the error of the estimate that was on est ERR_LAT clocks earlier
            canc_err = {6'(e_hist[(cycle+HIST-ERR_LAT)%HIST][1]), 6'(e_hist[(cycle+HIST-ERR_LAT)%HIST][0])};
            tick();

            // Round the echo to the quarter slicer unit of the FFE output, subtract the estimate
            // at 1/16 slicer unit and form the 6-bit error of the DFE with decisions forced to 0
            for (int s = 0; s < 2; s++) begin
                int y;
                int r;
                int q;
                y = int'($floor(4.0 * d_hist[now][s] + 0.5));
                if (y > 8191) y = 8191;
                if (y < -8192) y = -8192;
                r = 4 * y - $signed(est[16*s+:16]);
                q = (r >>> 2) >>> shift;
                if (q > 31) q = 31;
                if (q < -32) q = -32;
                e_hist[now][s] = q;
                if (n >= measure_from) begin
                    echo_power += d_hist[now][s] ** 2;
                    resid_power += (real'(r) / 16.0) ** 2;
                end
            end
            end_clock();
            if (n % 16384 == 16383) begin
                $display("%s echo: %0d symbols, gear mu %0d shift %0d, %0d errors", UNIT, 2 * (n + 1), mu, shift,
                         errors);
            end
        end
        // Split the residual: the used coefficients' distance from the echo path
        adapt = 1'b0;
        snapshot(0);
        misfit = 0.0;
        for (int k = 0; k < TAPS; k++) misfit += (real'(read_value(snap_got[k], k)) / real'(16 << FINE) - h[k]) ** 2;
        $display("%s echo: used coefficients off the echo path by %.5f slicer units^2 per unit symbol power", UNIT,
                 misfit);
        db = 10.0 * $log10(echo_power / resid_power);
        $display("%s echo: echo power %.1f slicer units^2, residual power %.5f slicer units^2", UNIT,
                 echo_power / 16384.0, resid_power / 16384.0);
        $display("%s echo: cancellation after 2^18 symbols %.2f dB (target 45 dB)", UNIT, db);
        if (db < 45.0) fail($sformatf("echo cancellation %.2f dB below the 45 dB target", db));
    endtask

    string mode;
    int    seed;

    initial begin
        if (!$value$plusargs("mode=%s", mode)) mode = "frozen";
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($urandom(seed));
        errors = 0;
        est_checks = 0;
        cap_checks = 0;
        sat_seen = 0;
        track_on = 0;
        start();
        for (int c = 0; c < NCANC; c++) preload(c, 6);
        check_from = cycle + 2;
        case (mode)
            "frozen": run_frozen();
            "adapt":  run_adapt();
            "track":  run_track();
            "echo":   run_echo();
            default:  fail($sformatf("unknown mode %s", mode));
        endcase
        $display("%s %s: %0d estimate checks, %0d capture checks, %0d saturation events", UNIT, mode, est_checks,
                 cap_checks, sat_seen);
        if (errors == 0 && est_checks > 0) $display("PASS: %s %s", UNIT, mode);
        else $display("FAIL: %s %s with %0d errors", UNIT, mode, errors);
        $finish;
    end

    // Watchdog
    initial begin
        #(10 * 2000000);
        $display("FAIL: %s watchdog expired", UNIT);
        $finish;
    end

endmodule
