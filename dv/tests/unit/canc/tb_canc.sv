// Canceller unit testbench

`include "alp_defines.vh"

module tb_canc;

`ifdef CANC_NEXT
    localparam int NCANC = 3;
    localparam int TAPS = 40;
    localparam int STATE_W = 14;
    localparam int HEAD_TAPS = 0;
    localparam string UNIT = "alp_next";
`else
    localparam int NCANC = 1;
    localparam int TAPS = 96;
    localparam int STATE_W = 16;
    localparam int HEAD_TAPS = 8;
    localparam string UNIT = "alp_ec";
`endif
    localparam int LANES = TAPS / 4;
    localparam int LINE = `ALP_LINE_SYMS;
    localparam int STATE_MAX = (1 << (STATE_W - 1)) - 1;
    localparam int STATE_MIN = -(1 << (STATE_W - 1));
    localparam int FRAC_W = 10;
    localparam int HEAD_FRAC_W = 14;
    localparam int USED_SHIFT = 6;
    localparam int HEAD_USED_SHIFT = 2;
    localparam int LFSR_W = 17;
    localparam int HIST = 8;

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
        .grp_phase  (grp_phase),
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
        .grp_phase  (grp_phase),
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
    bit            track_on;

    initial clk = 1'b0;
    always #5 clk = ~clk;

    function automatic int decode(logic [2:0] c);
        case (c)
            3'b001:  return 1;
            3'b010:  return 2;
            3'b111:  return -1;
            3'b110:  return -2;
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

    // Head taps round further down, at the same step in ADC LSB
    function automatic int lane_frac(int k);
        return (k < HEAD_TAPS) ? HEAD_FRAC_W : FRAC_W;
    endfunction

    function automatic real step_scale(logic [3:0] exponent, int k);
        int power;
        power = exponent;
        return 2.0 ** (power - lane_frac(k));
    endfunction

    function automatic int used(int c, int k);
        return (k < HEAD_TAPS) ? (c >>> HEAD_USED_SHIFT) : (c >>> USED_SHIFT);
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

        // Run the slot of this clock
        e = (g % 2 == 0) ? err_prev[0] : err_prev[1];
        coef_sat = 0;
        write_any = 0;
        pending_group = g;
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
                    pending_value[c][l] = sat_state(word);
                    if (pending_canc[c] && pending_value[c][l] != word) coef_sat = 1;
                end else if (clr) begin
                    pending_value[c][l] = 0;
                end else begin
                    a = (g % 2 == 0) ? sym[c][k+11] : sym[c][k+10];
                    dither = 0;
                    for (int j = 0; j < FRAC_W; j++) dither |= int'(lfsr[(7*(c*LANES+l)+j)%LFSR_W]) << j;
                    dither = dither << (lane_frac(k) - FRAC_W);
                    big = (longint'(state[c][k]) <<< lane_frac(k)) + ((longint'(e) <<< mu) * a) + dither;
                    big = big >>> lane_frac(k);
                    pending_value[c][l] = sat_state(big);
                    if (pending_canc[c] && adapt && pending_value[c][l] != big) coef_sat = 1;
                    if (track_on && pending_canc[c] && adapt) track_sum[c][k] += real'(e) * real'(a) * step_scale(mu, k);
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
                sum_e += longint'(used(state[c][k2], k2)) * sym[c][k2+1];
                sum_o += longint'(used(state[c][k2], k2)) * sym[c][k2];
            end
        end
        exp_est[(cycle+2)%HIST][0]  = (sum_e > 32767) ? 32767 : (sum_e < -32768) ? -32768 : int'(sum_e);
        exp_est[(cycle+2)%HIST][1]  = (sum_o > 32767) ? 32767 : (sum_o < -32768) ? -32768 : int'(sum_o);
        exp_est_sat[(cycle+2)%HIST] = (sum_e > 32767) || (sum_e < -32768) || (sum_o > 32767) || (sum_o < -32768);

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
            want = rst_n && (coef_sat || exp_est_sat[next]);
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
        real bias;
        real spread;
        real moved;
        real trunc;
        real limit;
        int  count;
        $display("%s track: updates below one state LSB", UNIT);
        for (int c = 0; c < NCANC; c++) preload(c, 5);

        // Let the last preload slot land before the double-precision sums start
        tick();
        end_clock();
        for (int sign = 0; sign < 2; sign++) begin
            for (int c = 0; c < NCANC; c++) for (int k = 0; k < TAPS; k++) track_sum[c][k] = real'(state[c][k]);
            track_on = 1;
            for (int n = 0; n < 32768; n++) begin
                shift_lines(5);
                apply_lines();
                canc_err = (sign == 0) ? {6'd1, 6'd1} : {6'h3f, 6'h3f};
                mu = 4'd1;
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
            bias   = 0.0;
            spread = 0.0;
            moved  = 0.0;
            count  = 0;
            for (int c = 0; c < NCANC; c++) begin
                snapshot(c);
                for (int k = 0; k < TAPS; k++) begin
                    bias += real'(snap_got[k]) - track_sum[c][k];
                    spread += (real'(snap_got[k]) - track_sum[c][k]) ** 2;
                    count++;
                end
            end
            bias   = bias / count;
            spread = $sqrt(spread / count);
            moved  = 8192.0 * (2.0 ** (1 - FRAC_W));
            trunc  = (sign == 0) ? -moved : moved - 8192.0;
            $display("%s track: error sign %s, double-precision move %.2f LSB, mean deviation %.3f LSB, rms %.3f LSB",
                     UNIT, (sign == 0) ? "+" : "-", (sign == 0) ? moved : -moved, bias, spread);
            $display("%s track: truncation without dither would deviate by %.1f LSB per tap", UNIT, trunc);
            // Allow four standard deviations of the mean of independent dithered roundings
            limit = 4.0 * $sqrt(8192.0 * (2.0 ** (1 - FRAC_W)) / count);
            $display("%s track: bias limit %.3f LSB", UNIT, limit);
            if (bias > limit || bias < -limit) fail($sformatf("tracking bias %.3f LSB", bias));
            if (spread > 8.0) fail($sformatf("tracking spread %.3f LSB", spread));
        end
    endtask

    // Closed-loop echo: a synthetic echo path, the residual quantized back as the error
    task automatic run_echo();
        real h[TAPS];
        real d_hist[HIST][2];
        int r_hist[HIST][2];
        real echo_power;
        real resid_power;
        int x;
        int shift;
        int total;
        int measure_from;
        real db;
        $display("%s echo: closed loop with the far end silent", UNIT);

        // Shape a 100 m-class echo in ADC LSB per symbol unit: hybrid leakage, cable tail,
        // a connector reflection near tap 46 and a small return-loss ripple
        for (int k = 0; k < TAPS; k++) begin
            h[k] = 14.0 * $exp(-real'(k) / 9.0) * ((k % 3 == 0) ? 1.0 : 0.7);
            h[k] += 1.5 * $cos(real'(k) * 0.7) * $exp(-real'(k) / 40.0);
        end
        // Keep tap 0 at 124, inside the head taps' range of 128 ADC LSB per symbol unit
        h[0] += 110.0;
        h[1] += 62.0;
        h[2] -= 28.0;
        h[3] -= 11.0;
        h[46] += 6.0;
        h[47] -= 3.5;
        h[48] += 1.5;

        for (int c = 0; c < NCANC; c++) preload(c, 6);
        for (int i = 0; i < HIST; i++) begin
            d_hist[i][0] = 0.0;
            d_hist[i][1] = 0.0;
            r_hist[i][0] = 0;
            r_hist[i][1] = 0;
        end
        echo_power = 0.0;
        resid_power = 0.0;
        total = 131072;
        measure_from = total - 8192;
        for (int n = 0; n < total; n++) begin
            int  now;
            real de;
            real dodd;

            // Choose the gear: effective steps 2^-8, 2^-8, 2^-10 and 2^-12 with an error LSB
            // of 1 ADC LSB, then 1/8 ADC LSB
            if (n < 16384) begin
                shift = 6;
                mu = 4'd14;
            end else if (n < 40960) begin
                shift = 3;
                mu = 4'd11;
            end else if (n < 65536) begin
                shift = 3;
                mu = 4'd9;
            end else begin
                shift = 3;
                mu = 4'd7;
            end
            adapt = 1'b1;

            shift_lines(4);
            apply_lines();
            now  = int'((cycle + 1) % HIST);

            // Echo of this clock's line arrives with the estimate two clocks later
            de   = 0.0;
            dodd = 0.0;
            for (int k = 0; k < TAPS; k++) begin
                de += h[k] * sym[0][k+1];
                dodd += h[k] * sym[0][k];
            end
            d_hist[(cycle+2)%HIST][0] = de;
            d_hist[(cycle+2)%HIST][1] = dodd;

            // Error of the estimate two clocks back
            canc_err = {6'(r_hist[(cycle+HIST-2)%HIST][1]), 6'(r_hist[(cycle+HIST-2)%HIST][0])};
            tick();

            // Quantize the echo, subtract the estimate of the next clock and form the 6-bit error
            for (int s = 0; s < 2; s++) begin
                int r;
                int q;
                x = int'($floor(d_hist[now][s] + 0.5));
                if (x > 511) x = 511;
                if (x < -512) x = -512;
                r = 64 * x - $signed(est[16*s+:16]);
                q = r >>> shift;
                if (q > 31) q = 31;
                if (q < -32) q = -32;
                r_hist[now][s] = q;
                if (n >= measure_from) begin
                    echo_power += d_hist[now][s] ** 2;
                    resid_power += (real'(r) / 64.0) ** 2;
                end
            end
            end_clock();
            if (n % 16384 == 16383) begin
                $display("%s echo: %0d symbols, gear mu %0d shift %0d, %0d errors", UNIT, 2 * (n + 1), mu, shift,
                         errors);
            end
        end
        db = 10.0 * $log10(echo_power / resid_power);
        $display("%s echo: echo power %.1f LSB^2, residual power %.4f LSB^2", UNIT, echo_power / 16384.0,
                 resid_power / 16384.0);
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
