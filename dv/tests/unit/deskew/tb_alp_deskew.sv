// Deskew unit testbench

`timescale 1ns / 1ps

`include "alp_defines.vh"

module tb_alp_deskew;

    localparam integer NP = `ALP_PAIRS;
    localparam integer SW = `ALP_SYM_W;
    localparam integer FW = `ALP_SOFT_W;
    localparam integer DEPTH = 4096;
    localparam integer FRAME_SYMS = `ALP_FRAME_SYMS;
    localparam integer TIMEOUT_CLKS = 2048;
    localparam integer MARKER_SYMS = `ALP_MARKER_SYMS;
    localparam integer HEADER_SYMS = `ALP_FRAME_HDR_SYMS;
    localparam integer DFE_LAT = `ALP_DFE_LAT;
    localparam [MARKER_SYMS*SW-1:0] MARKER = {3'b010, 3'b110, 3'b110, 3'b010, 3'b110, 3'b010};

    // Stream kinds
    localparam integer KIND_IDLE = 0;
    localparam integer KIND_TRAIN = 1;
    localparam integer KIND_DATA = 2;
    localparam integer KIND_THREE = 3;

    reg clk = 1'b0;

    always #8 clk = ~clk;

    reg                          rst_n;
    reg  [NP*2*SW-1:0]           dec_sym;
    reg  [NP*2*FW-1:0]           dec_soft;
    reg                          start;
    reg                          rx_enable;
    reg                          cfg_mode_100tx;
    reg  [1:0]                   cfg_rx_pair;
    wire [NP*2*SW-1:0]           m_pcs_rx_symbol;
    wire [NP*2*FW-1:0]           m_pcs_rx_soft;
    wire                         m_pcs_rx_valid;
    wire                         done;
    wire                         fail_skew;
    wire                         fail_timeout;
    wire [NP*4-1:0]              offset;
    wire [NP-1:0]                pattern_ok;
    wire [NP-1:0]                inverted;
    wire                         marker_seen;
    wire                         far_flags_valid;
    wire                         far_ready;
    wire                         far_short;
    wire                         far_eot;
    wire [2*NP-1:0]              rx_five_level;

    alp_deskew u_dut (
        .clk            (clk),
        .rst_n          (rst_n),
        .dec_sym        (dec_sym),
        .dec_soft       (dec_soft),
        .start          (start),
        .rx_enable      (rx_enable),
        .cfg_mode_100tx (cfg_mode_100tx),
        .cfg_rx_pair    (cfg_rx_pair),
        .cfg_loopback   (1'b0),
        .m_pcs_rx_symbol(m_pcs_rx_symbol),
        .m_pcs_rx_soft  (m_pcs_rx_soft),
        .m_pcs_rx_valid (m_pcs_rx_valid),
        .done           (done),
        .fail_skew      (fail_skew),
        .fail_timeout   (fail_timeout),
        .offset         (offset),
        .pattern_ok     (pattern_ok),
        .inverted       (inverted),
        .marker_seen    (marker_seen),
        .far_flags_valid(far_flags_valid),
        .far_ready      (far_ready),
        .far_short      (far_short),
        .far_eot        (far_eot),
        .rx_five_level  (rx_five_level)
    );

    // Transmitted streams, indexed by transmit symbol modulo DEPTH
    reg [SW-1:0] tx_sym [0:NP-1][0:DEPTH-1];
    reg [FW-1:0] tx_soft [0:NP-1][0:DEPTH-1];
    reg [2:0]    frame_flags [0:63];

    integer kind [0:NP-1];
    integer invert [0:NP-1];
    integer saturated_checks;
    integer origin;
    integer delay [0:NP-1];
    integer corrupt_pair;
    integer corrupt_at;
    integer eot_frame;
    integer data_from;
    integer five_check;
    integer five_enabled;
    integer five_rises;
    integer inject_percent;
    integer inject_left;
    integer clock_index;
    integer next_tx;
    integer expect_delay;
    integer checking;
    integer checked_symbols;
    integer errors;
    integer flag_checks;
    integer seen_in_data;
    integer data_only;
    integer data_grace;
    integer cycle;
    integer limit;
    string  scenario;
    integer seed;

    // Stop a run that does not finish
    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (cycle > limit) begin
            $display("tb_alp_deskew: watchdog expired after %0d clocks", cycle);
            $display("FAIL");
            $fatal(1);
        end
    end

    task automatic fail(input string message);
        begin
            errors = errors + 1;
            if (errors <= 10) begin
                $display("tb_alp_deskew: clock %0d: %0s", clock_index, message);
            end
        end
    endtask

    function automatic [SW-1:0] random_pam5();
        case ($urandom % 5)
            0: random_pam5 = 3'b110;
            1: random_pam5 = 3'b111;
            2: random_pam5 = 3'b000;
            3: random_pam5 = 3'b001;
            default: random_pam5 = 3'b010;
        endcase
    endfunction

    function automatic [SW-1:0] random_three();
        case ($urandom % 4)
            0: random_three = 3'b110;
            1: random_three = 3'b010;
            default: random_three = 3'b000;
        endcase
    endfunction

    // A flag as a balanced pair: +2 -2 set, -2 +2 clear
    function automatic [SW-1:0] flag_symbol(input flag, input second);
        flag_symbol = (flag ^ second) ? 3'b010 : 3'b110;
    endfunction

    // Produce the transmit symbol n of every pair
    task automatic produce(input integer n);
        integer p;
        integer position;
        integer frame;
        reg [SW-1:0] symbol;
        begin
            position = (n - origin) % FRAME_SYMS;
            frame = (n - origin) / FRAME_SYMS;
            if (n >= origin && position == 0) begin
                frame_flags[frame%64] = $urandom % 8;
                if (eot_frame >= 0) begin
                    frame_flags[frame%64][2] = (frame == eot_frame);
                end
            end
            for (p = 0; p < NP; p = p + 1) begin
                case (kind[p])
                    KIND_TRAIN: begin
                        if (n < origin) begin
                            symbol = random_three();
                        end else if (data_from >= 0 && n >= data_from) begin
                            symbol = random_pam5();
                        end else if (position < MARKER_SYMS) begin
                            symbol = MARKER[position*SW+:SW];
                        end else if (position < HEADER_SYMS) begin
                            symbol = flag_symbol(frame_flags[frame%64][(position-MARKER_SYMS)/2], position[0]);
                        end else begin
                            symbol = random_three();
                        end
                    end
                    KIND_DATA: begin
                        symbol = random_pam5();
                    end
                    KIND_THREE: begin
                        symbol = random_three();
                    end
                    default: begin
                        symbol = 3'b000;
                    end
                endcase
                tx_sym[p][n%DEPTH] = symbol;
                tx_soft[p][n%DEPTH] = $urandom;
            end
            // Put the marker into data now and then
            if (inject_left == 0 && inject_percent > 0 && ($urandom % 1000) < inject_percent) begin
                inject_left = MARKER_SYMS;
            end
            if (inject_left > 0) begin
                for (p = 0; p < NP; p = p + 1) begin
                    if (kind[p] == KIND_DATA) begin
                        tx_sym[p][n%DEPTH] = MARKER[(MARKER_SYMS-inject_left)*SW+:SW];
                    end
                end
                inject_left = inject_left - 1;
            end
        end
    endtask

    // Soft value of an inverted pair as it leaves: negated, with -128 saturating to +127
    function automatic [FW-1:0] negate_soft(input [FW-1:0] value);
        negate_soft = (value == 8'h80) ? 8'h7F : -value;
    endfunction

    // Compare the outputs of the last clock with the transmitted symbols
    task automatic check_outputs();
        integer p;
        integer s;
        integer n;
        reg [FW-1:0] want_soft;
        begin
            if (checking != 0 && done) begin
                for (p = 0; p < NP; p = p + 1) begin
                    for (s = 0; s < 2; s = s + 1) begin
                        n = 2 * clock_index + s - expect_delay;
                        want_soft = (invert[p] != 0) ? negate_soft(tx_soft[p][n%DEPTH]) : tx_soft[p][n%DEPTH];
                        if (m_pcs_rx_symbol[(2*p+s)*SW+:SW] !== tx_sym[p][n%DEPTH] ||
                            m_pcs_rx_soft[(2*p+s)*FW+:FW] !== want_soft) begin
                            fail($sformatf("pair %0d slot %0d differs from transmit symbol %0d", p, s, n));
                        end
                        if (invert[p] != 0 && tx_soft[p][n%DEPTH] == 8'h80) begin
                            saturated_checks = saturated_checks + 1;
                        end
                        checked_symbols = checked_symbols + 1;
                    end
                end
            end
            if (m_pcs_rx_valid !== (rx_enable && (done || cfg_mode_100tx))) begin
                fail("m_pcs_rx_valid is not rx_enable and done");
            end
            // A frame that was in flight when data began may still end valid
            if (marker_seen && data_only != 0 && clock_index >= data_grace) begin
                seen_in_data = seen_in_data + 1;
            end
        end
    endtask

    // Check the far flags against the frame that just ended on pair A
    task automatic check_flags();
        integer n;
        integer s;
        integer frame;
        begin
            if (far_eot && !far_flags_valid) begin
                fail("far_eot without far_flags_valid");
            end
            // A frame that began before the origin of the current frames was cut by the change
            // of the streams and is not checked
            if (far_flags_valid && kind[0] == KIND_TRAIN && 2 * clock_index + 1 - delay[0] >= origin + FRAME_SYMS - 1) begin
                // The last symbol of the frame was on the input in the last clock
                frame = -1;
                for (s = 0; s < 2; s = s + 1) begin
                    n = 2 * clock_index + s - delay[0];
                    if (n >= origin && (n - origin) % FRAME_SYMS == FRAME_SYMS - 1) begin
                        frame = (n - origin) / FRAME_SYMS;
                    end
                end
                if (frame < 0) begin
                    fail("far flags outside the clock of a frame end");
                end else if ({far_eot, far_short, far_ready} !== frame_flags[frame%64]) begin
                    fail($sformatf("far flags %0d%0d%0d differ from those of frame %0d (%03b)", far_eot, far_short,
                                   far_ready, frame, frame_flags[frame%64]));
                end
                flag_checks = flag_checks + 1;
            end
        end
    endtask

    // Check the five-level bits: a bit is set from the first symbol after the end-of-training
    // frame that is on the DFE input, ALP_DFE_LAT clocks before it reaches the deskew input
    task automatic check_five();
        integer p;
        integer s;
        integer n;
        reg     want;
        begin
            for (p = 0; p < NP; p = p + 1) begin
                for (s = 0; s < 2; s = s + 1) begin
                    n = 2 * (clock_index + 1 + DFE_LAT) + s - delay[p];
                    want = (five_enabled != 0) && (data_from >= 0) && (n >= data_from);
                    if (five_check != 0 && rx_five_level[2*p+s] !== want) begin
                        fail($sformatf("pair %0d rx_five_level[%0d] is %0d, expected %0d for symbol %0d (data from %0d)",
                                       p, s, rx_five_level[2*p+s], want, n, data_from));
                    end
                    if (five_check != 0 && want && n == data_from) begin
                        five_rises = five_rises + 1;
                    end
                end
            end
        end
    endtask

    // Step until symbol n of a pair has been on the input and the outputs show it
    task automatic step_past(input integer pair, input integer n);
        begin
            while (2 * clock_index + 1 - delay[pair] < n) begin
                step();
            end
            step();
        end
    endtask

    // Advance one clock: check, then drive the next received symbols
    task automatic step();
        integer p;
        integer s;
        integer n;
        reg [SW-1:0] symbol;
        begin
            @(posedge clk);
            #1;
            check_outputs();
            check_flags();
            check_five();
            start = 1'b0;
            clock_index = clock_index + 1;
            while (next_tx <= 2 * clock_index + 1) begin
                produce(next_tx);
                next_tx = next_tx + 1;
            end
            for (p = 0; p < NP; p = p + 1) begin
                for (s = 0; s < 2; s = s + 1) begin
                    n = 2 * clock_index + s - delay[p];
                    n = (n < 0) ? 0 : n;
                    symbol = tx_sym[p][n%DEPTH];
                    if (p == corrupt_pair && n == corrupt_at) begin
                        symbol = 3'b001;
                    end
                    // A pair received inverted delivers negated decisions, and its soft values
                    // are the random ones of the stream
                    if (invert[p] != 0) begin
                        symbol = -symbol;
                    end
                    dec_sym[(2*p+s)*SW+:SW] = symbol;
                    dec_soft[(2*p+s)*FW+:FW] = tx_soft[p][n%DEPTH];
                end
            end
        end
    endtask

    task automatic steps(input integer count);
        integer i;
        begin
            for (i = 0; i < count; i = i + 1) begin
                step();
            end
        end
    endtask

    // Start training streams with a frame origin on an even symbol
    task automatic train_all();
        integer p;
        begin
            origin = 2 * clock_index + 64;
            for (p = 0; p < NP; p = p + 1) begin
                kind[p] = KIND_TRAIN;
            end
            data_only = 0;
        end
    endtask

    task automatic data_all();
        integer p;
        begin
            for (p = 0; p < NP; p = p + 1) begin
                kind[p] = KIND_DATA;
            end
            data_grace = clock_index + FRAME_SYMS / 2 + 8;
        end
    endtask

    // Pulse start and wait for a result
    task automatic search(output integer result);
        integer waited;
        begin
            start = 1'b1;
            #1;
            if (done || fail_skew || fail_timeout) begin
                fail("a result of the previous search is still high in the clock of start");
            end
            step();
            waited = 0;
            while (!done && !fail_skew && !fail_timeout && waited < TIMEOUT_CLKS + 64) begin
                step();
                waited = waited + 1;
            end
            result = done ? 0 : fail_skew ? 1 : fail_timeout ? 2 : 3;
        end
    endtask

    // Expected offsets and total delay for the delays in force
    task automatic expect_result(output integer spread);
        integer p;
        integer latest;
        integer earliest;
        begin
            latest = delay[0];
            earliest = delay[0];
            for (p = 1; p < NP; p = p + 1) begin
                latest = (delay[p] > latest) ? delay[p] : latest;
                earliest = (delay[p] < earliest) ? delay[p] : earliest;
            end
            spread = latest - earliest;
            expect_delay = latest;
            for (p = 0; p < NP; p = p + 1) begin
                if (done && offset[p*4+:4] != latest - delay[p]) begin
                    fail($sformatf("pair %0d offset %0d, expected %0d", p, offset[p*4+:4], latest - delay[p]));
                end
            end
        end
    endtask

    // One measurement with the given delays, then checked data
    task automatic measure(input integer d0, input integer d1, input integer d2, input integer d3,
                           input integer data_clocks);
        integer result;
        integer spread;
        begin
            delay[0] = d0;
            delay[1] = d1;
            delay[2] = d2;
            delay[3] = d3;
            checking = 0;
            train_all();
            steps($urandom % 300);
            search(result);
            expect_result(spread);
            if (spread <= 8 && result != 0) begin
                fail($sformatf("delays %0d %0d %0d %0d: result %0d instead of done", d0, d1, d2, d3, result));
            end else if (spread > 8 && result != 1) begin
                fail($sformatf("delays %0d %0d %0d %0d: result %0d instead of fail_skew", d0, d1, d2, d3, result));
            end
            if (result == 0) begin
                checking = 1;
                steps(40);
                data_all();
                data_only = 1;
                steps(data_clocks);
                data_only = 0;
            end
        end
    endtask

    // Every arrival order of the four pairs at the largest skew
    task automatic scenario_order();
        integer perm;
        integer order [0:NP-1];
        integer level [0:NP-1];
        integer avail [0:NP-1];
        integer used;
        integer i;
        integer k;
        integer pick;
        integer base;
        begin
            for (perm = 0; perm < 24; perm = perm + 1) begin
                // Decode the permutation number into an arrival order
                for (i = 0; i < NP; i = i + 1) begin
                    avail[i] = i;
                end
                pick = perm;
                for (i = 0; i < NP; i = i + 1) begin
                    k = pick % (NP - i);
                    pick = pick / (NP - i);
                    order[i] = avail[k];
                    for (used = k; used < NP - 1 - i; used = used + 1) begin
                        avail[used] = avail[used+1];
                    end
                end
                base = $urandom % 4;
                level[0] = 0;
                level[1] = (perm % 3 == 0) ? 0 : 1 + $urandom % 3;
                level[2] = (perm % 4 == 1) ? 8 : 4 + $urandom % 4;
                level[3] = 8;
                for (i = 0; i < NP; i = i + 1) begin
                    delay[order[i]] = base + level[i];
                end
                $display("tb_alp_deskew: order %0d: pairs %0d %0d %0d %0d arrive at %0d %0d %0d %0d", perm, order[0],
                         order[1], order[2], order[3], delay[order[0]], delay[order[1]], delay[order[2]],
                         delay[order[3]]);
                measure(delay[0], delay[1], delay[2], delay[3], 200);
            end
        end
    endtask

    // Skew of 9 symbols fails, 8 passes
    task automatic scenario_skew();
        integer round;
        integer late;
        integer base;
        integer d [0:NP-1];
        integer p;
        begin
            for (round = 0; round < 16; round = round + 1) begin
                late = $urandom % NP;
                base = $urandom % 4;
                for (p = 0; p < NP; p = p + 1) begin
                    d[p] = base + $urandom % 8;
                end
                d[late] = base + ((round % 2 == 0) ? 9 : 8);
                d[(late + 1 + $urandom % 3) % NP] = base;
                $display("tb_alp_deskew: skew round %0d: delays %0d %0d %0d %0d", round, d[0], d[1], d[2], d[3]);
                measure(d[0], d[1], d[2], d[3], 50);
            end
        end
    endtask

    // No marker on every pair within the timeout
    task automatic scenario_timeout();
        integer round;
        integer result;
        integer waited;
        integer p;
        begin
            for (round = 0; round < 4; round = round + 1) begin
                for (p = 0; p < NP; p = p + 1) begin
                    delay[p] = $urandom % 9;
                end
                train_all();
                case (round)
                    0: begin
                        for (p = 0; p < NP; p = p + 1) begin
                            kind[p] = KIND_THREE;
                        end
                    end
                    1: kind[$urandom % NP] = KIND_THREE;
                    2: begin
                        data_all();
                        inject_percent = 20;
                        data_only = 1;
                    end
                    default: kind[$urandom % NP] = KIND_IDLE;
                endcase
                $display("tb_alp_deskew: timeout round %0d", round);
                steps(10);
                start = 1'b1;
                step();
                waited = 0;
                while (!done && !fail_skew && !fail_timeout && waited < TIMEOUT_CLKS + 64) begin
                    step();
                    waited = waited + 1;
                end
                result = done ? 0 : fail_skew ? 1 : fail_timeout ? 2 : 3;
                if (result != 2) begin
                    fail($sformatf("timeout round %0d: result %0d instead of fail_timeout", round, result));
                end else if (waited != TIMEOUT_CLKS) begin
                    fail($sformatf("fail_timeout after %0d clocks, specified %0d", waited + 1, TIMEOUT_CLKS + 1));
                end
                inject_percent = 0;
                data_only = 0;
            end
            if (seen_in_data != 0) begin
                fail($sformatf("marker_seen pulsed %0d times in data with injected markers", seen_in_data));
            end
        end
    endtask

    // Frame events, flags and a corrupted frame
    task automatic scenario_frames();
        integer p;
        integer reports;
        begin
            for (p = 0; p < NP; p = p + 1) begin
                delay[p] = $urandom % 9;
            end
            train_all();
            steps(128 * 12);
            if (pattern_ok !== {NP{1'b1}}) begin
                fail("pattern_ok not high on every pair after twelve frames");
            end
            reports = flag_checks;
            $display("tb_alp_deskew: %0d far flag reports checked", reports);
            if (reports < 9) begin
                fail("too few far flag reports");
            end
            // Break one symbol of the PRBS part of frame 13 on pair A
            corrupt_pair = 0;
            corrupt_at = origin + FRAME_SYMS * 13 + 100;
            step_past(0, origin + FRAME_SYMS * 14 - 1);
            if (pattern_ok[0] !== 1'b0) begin
                fail("pattern_ok of pair A stays high after a corrupted frame");
            end
            step_past(0, origin + FRAME_SYMS * 15 - 1);
            if (pattern_ok !== {NP{1'b1}}) begin
                fail("pattern_ok does not recover after the corrupted frame");
            end
            corrupt_pair = -1;
            data_all();
            inject_percent = 20;
            data_only = 1;
            steps(128 * 4);
            if (pattern_ok !== {NP{1'b0}}) begin
                fail("pattern_ok stays high in data");
            end
            steps(20000);
            inject_percent = 0;
            data_only = 0;
            if (seen_in_data != 0) begin
                fail($sformatf("marker_seen pulsed %0d times in data with injected markers", seen_in_data));
            end
        end
    endtask

    // A long data run with every symbol checked, and a reset in mid-traffic
    task automatic scenario_long();
        integer round;
        integer i;
        integer p;
        begin
            limit = 1000000;
            for (round = 0; round < 2; round = round + 1) begin
                for (p = 0; p < NP; p = p + 1) begin
                    delay[p] = $urandom % 9;
                end
                $display("tb_alp_deskew: long round %0d, delays %0d %0d %0d %0d", round, delay[0], delay[1], delay[2],
                         delay[3]);
                measure(delay[0], delay[1], delay[2], delay[3], 0);
                for (i = 0; i < 200; i = i + 1) begin
                    rx_enable = ($urandom % 4) != 0;
                    steps(1000 + $urandom % 1000);
                    if (i % 40 == 39) begin
                        $display("tb_alp_deskew: long round %0d, %0d symbols checked", round, checked_symbols);
                    end
                end
                rx_enable = 1'b1;
                // Reset in mid-traffic, then check the first clock after it
                rst_n = 1'b0;
                steps(3);
                rst_n = 1'b1;
                step();
                if (done || m_pcs_rx_valid || fail_skew || fail_timeout || pattern_ok != {NP{1'b0}}) begin
                    fail("state not cleared by the reset");
                end
            end
        end
    endtask

    // Decision of the 100BASE-TX output, -2, 0 and +2 halved to -1 to +1
    function automatic [SW-1:0] half_symbol(input [SW-1:0] symbol);
        half_symbol = {symbol[SW-1], symbol[SW-1:1]};
    endfunction

    // 100BASE-TX pass-through of one pair
    task automatic scenario_mode100();
        integer round;
        integer s;
        integer n;
        begin
            data_all();
            for (round = 0; round < 8; round = round + 1) begin
                cfg_mode_100tx = 1'b1;
                cfg_rx_pair = $urandom % 4;
                $display("tb_alp_deskew: 100BASE-TX round %0d, pair %0d", round, cfg_rx_pair);
                if (round == 4) begin
                    start = 1'b1;
                    steps(3);
                    if (done) begin
                        fail("done raised earlier than four clocks after start in 100BASE-TX mode");
                    end
                    step();
                    if (!done) begin
                        fail("done not raised four clocks after start in 100BASE-TX mode");
                    end
                end
                repeat (300) begin
                    step();
                    for (s = 0; s < 2; s = s + 1) begin
                        n = 2 * (clock_index - 1) + s - delay[cfg_rx_pair];
                        if (m_pcs_rx_symbol[s*SW+:SW] !== half_symbol(tx_sym[cfg_rx_pair][n%DEPTH]) ||
                            m_pcs_rx_soft[s*FW+:FW] !== tx_soft[cfg_rx_pair][n%DEPTH]) begin
                            fail($sformatf("100BASE-TX slot %0d differs from pair %0d", s, cfg_rx_pair));
                        end
                        checked_symbols = checked_symbols + 1;
                    end
                    if (m_pcs_rx_symbol[NP*2*SW-1:2*SW] !== {((NP - 1) * 2 * SW) {1'b0}}) begin
                        fail("100BASE-TX output outside the pair A slot");
                    end
                end
                if (round >= 4 && !done) begin
                    fail("done not raised by start in 100BASE-TX mode");
                end
            end
        end
    endtask

    // One training at the given skew with the pairs out of order, then the end-of-training
    // frame and data, then a restart by start or by reset
    task automatic eot_round(input integer round, input integer skew, input integer extra_clocks);
        integer order [0:NP-1];
        integer level [0:NP-1];
        integer i;
        integer k;
        integer swap;
        integer base;
        integer result;
        integer spread;
        integer latest;
        reg [NP-1:0] want_inverted;
        begin
            // Draw an arrival order and levels from 0 to the skew
            for (i = 0; i < NP; i = i + 1) begin
                order[i] = i;
            end
            for (i = NP - 1; i > 0; i = i - 1) begin
                k = $urandom % (i + 1);
                swap = order[i];
                order[i] = order[k];
                order[k] = swap;
            end
            level[0] = 0;
            level[1] = $urandom % (skew + 1);
            level[2] = $urandom % (skew + 1);
            level[3] = skew;
            base = $urandom % 4;
            for (i = 0; i < NP; i = i + 1) begin
                delay[order[i]] = base + level[i];
                want_inverted[i] = (invert[i] != 0);
            end
            $display("tb_alp_deskew: round %0d, skew %0d: delays %0d %0d %0d %0d, inverted pairs %04b", round, skew,
                     delay[0], delay[1], delay[2], delay[3], want_inverted);

            // Train, measure, then send the end-of-training frame and data
            five_enabled = 0;
            data_from = -1;
            eot_frame = 1000;
            checking = 0;
            train_all();
            steps($urandom % 300);
            search(result);
            expect_result(spread);
            if (result != 0) begin
                fail($sformatf("round %0d: result %0d instead of done", round, result));
            end
            if (inverted !== want_inverted) begin
                fail($sformatf("round %0d: inverted %04b, expected %04b", round, inverted, want_inverted));
            end
            checking = 1;
            eot_frame = (next_tx - origin) / FRAME_SYMS + 1 + $urandom % 2;
            data_from = origin + FRAME_SYMS * (eot_frame + 1);
            five_enabled = 1;
            latest = 0;
            for (i = 0; i < NP; i = i + 1) begin
                latest = (delay[i] > latest) ? delay[i] : latest;
            end
            while (2 * clock_index - latest < data_from + 64) begin
                step();
            end
            if (far_ready === 1'bx) begin
                fail("far_ready unknown");
            end
            steps(extra_clocks);

            // Drop the bits and the signs by a restart or by a reset
            if (round % 3 == 2) begin
                rst_n = 1'b0;
                five_enabled = 0;
                steps(3);
                rst_n = 1'b1;
                step();
            end else begin
                start = 1'b1;
                five_enabled = 0;
                step();
                steps(20);
            end
            if (inverted !== {NP{1'b0}}) begin
                fail($sformatf("round %0d: inverted %04b after the restart", round, inverted));
            end
            data_from = -1;
            eot_frame = -1;
        end
    endtask

    // Five-level timing at every skew with the pairs out of order
    task automatic scenario_five();
        integer skew;
        integer repeat_index;
        integer round;
        begin
            five_check = 1;
            round = 0;
            for (skew = 0; skew <= 8; skew = skew + 1) begin
                for (repeat_index = 0; repeat_index < 3; repeat_index = repeat_index + 1) begin
                    eot_round(round, skew, 0);
                    round = round + 1;
                end
            end
            $display("tb_alp_deskew: %0d five-level rises checked", five_rises);
            if (five_rises != NP * round) begin
                fail($sformatf("%0d five-level rises seen, expected %0d", five_rises, NP * round));
            end
        end
    endtask

    // Pairs received inverted: none, each alone, all, then random signs, so that pairs change
    // sign between trainings
    task automatic scenario_polarity();
        integer round;
        integer p;
        integer rounds;
        begin
            five_check = 1;
            rounds = 24;
            for (round = 0; round < rounds; round = round + 1) begin
                for (p = 0; p < NP; p = p + 1) begin
                    if (round == 0) begin
                        invert[p] = 0;
                    end else if (round <= NP) begin
                        invert[p] = (p == round - 1);
                    end else if (round == NP + 1) begin
                        invert[p] = 1;
                    end else if (round == NP + 2) begin
                        invert[p] = (p % 2 == 0);
                    end else begin
                        invert[p] = $urandom % 2;
                    end
                end
                eot_round(round, $urandom % 9, 2000);
            end
            $display("tb_alp_deskew: %0d five-level rises checked, %0d soft values of -128 negated", five_rises,
                     saturated_checks);
            if (five_rises != NP * rounds) begin
                fail($sformatf("%0d five-level rises seen, expected %0d", five_rises, NP * rounds));
            end
            if (saturated_checks == 0) begin
                fail("no soft value of -128 on an inverted pair");
            end
        end
    endtask

    initial begin
        integer p;

        if (!$value$plusargs("scenario=%s", scenario)) begin
            scenario = "order";
        end
        if (!$value$plusargs("seed=%d", seed)) begin
            seed = 1;
        end
        void'($urandom(seed));
        cycle = 0;
        limit = 400000;
        errors = 0;
        checked_symbols = 0;
        flag_checks = 0;
        seen_in_data = 0;
        data_only = 0;
        data_grace = 0;
        checking = 0;
        clock_index = 0;
        next_tx = 0;
        origin = 0;
        corrupt_pair = -1;
        corrupt_at = -1;
        eot_frame = -1;
        data_from = -1;
        five_check = 0;
        five_enabled = 0;
        five_rises = 0;
        saturated_checks = 0;
        inject_percent = 0;
        inject_left = 0;
        expect_delay = 0;
        for (p = 0; p < NP; p = p + 1) begin
            kind[p] = KIND_IDLE;
            invert[p] = 0;
            delay[p] = 0;
        end
        dec_sym = {(NP*2*SW){1'b0}};
        dec_soft = {(NP*2*FW){1'b0}};
        start = 1'b0;
        rx_enable = 1'b1;
        cfg_mode_100tx = 1'b0;
        cfg_rx_pair = 2'd1;
        rst_n = 1'b0;
        $display("tb_alp_deskew: scenario %0s, seed %0d", scenario, seed);
        steps(20);
        rst_n = 1'b1;
        steps(2);
        case (scenario)
            "order": scenario_order();
            "skew": scenario_skew();
            "timeout": scenario_timeout();
            "frames": scenario_frames();
            "long": scenario_long();
            "mode100": scenario_mode100();
            "five": scenario_five();
            "polarity": scenario_polarity();
            default: fail($sformatf("unknown scenario %0s", scenario));
        endcase
        $display("tb_alp_deskew: %0d clocks, %0d output symbols checked, %0d far flag reports checked", clock_index,
                 checked_symbols, flag_checks);
        if (errors == 0 && (checked_symbols > 0 || scenario == "timeout" || scenario == "frames")) begin
            $display("PASS");
        end else begin
            $display("tb_alp_deskew: %0d errors", errors);
            $display("FAIL");
        end
        $finish;
    end

endmodule
