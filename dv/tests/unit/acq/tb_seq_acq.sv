// Equalizer acquisition and check test

`timescale 1ns / 1ps
`include "alp_defines.vh"

module tb_seq_acq;

    localparam int NP = `ALP_PAIRS;
    localparam int SYM_W = `ALP_SYM_W;
    localparam int ERR_W = `ALP_EQERR_W;
    localparam int LOG2 = 4;
    localparam int WINDOW = 1 << LOG2;
    localparam int WATCHDOG = 20000;

    // Pair behaviour of one attempt
    typedef enum int {
        GOOD,
        COLLAPSE,
        NOISY,
        FIXED
    } behaviour_t;

    logic clk = 1'b0;
    logic rst_n = 1'b0;
    logic [3:0] cfg_retries = 4'd2;
    logic [3:0] cfg_blind_windows = 4'd4;
    logic [3:0] cfg_dd_windows = 4'd2;
    logic [3:0] cfg_lock_windows = 4'd0;
    logic [NP-1:0] used_pairs = 4'b1111;
    logic [NP-1:0] lead_pair = 4'b0001;
    logic run = 1'b0;
    logic all_pairs = 1'b0;
    logic freeze = 1'b0;
    logic search_done = 1'b1;
    logic [NP*2*SYM_W-1:0] dec_sym = '0;
    logic [NP*2*ERR_W-1:0] eq_err = '0;

    wire [NP-1:0] pair_adapt;
    wire [NP-1:0] pair_blind;
    wire [NP-1:0] pair_clear;
    wire [NP-1:0] det_mask;
    wire loop_hold;
    wire [NP-1:0] passed;
    wire search_start;
    wire done;
    wire failed;
    wire [3:0] retries;

    alp_seq_acq dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .cfg_check_log2   (4'(LOG2)),
        .cfg_zero_band    (4'd3),
        .cfg_retries      (cfg_retries),
        .cfg_blind_windows(cfg_blind_windows),
        .cfg_dd_windows   (cfg_dd_windows),
        .cfg_lock_windows (cfg_lock_windows),
        .cfg_switch_thresh(10'd16),
        .cfg_check_thresh (10'd16),
        .used_pairs       (used_pairs),
        .lead_pair        (lead_pair),
        .run              (run),
        .all_pairs        (all_pairs),
        .freeze           (freeze),
        .search_done      (search_done),
        .dec_sym          (dec_sym),
        .eq_err           (eq_err),
        .pair_adapt       (pair_adapt),
        .pair_blind       (pair_blind),
        .pair_clear       (pair_clear),
        .det_mask         (det_mask),
        .loop_hold        (loop_hold),
        .passed           (passed),
        .search_start     (search_start),
        .done             (done),
        .failed           (failed),
        .retries          (retries)
    );

    always #8 clk = ~clk;

    // Scenario state
    behaviour_t plan[NP][$];
    behaviour_t now_behaviour[NP];
    int attempts[NP];
    int blind_clocks[NP];
    int fixed_magnitude[NP];
    int fixed_zeros[NP];
    int clears_after_pass[NP];
    int search_starts;
    int errors;
    int cycle;
    int search_delay;
    int lock_clocks;
    int search_count;
    bit adapt_before_search;
    bit was_passed[NP];
    logic [NP-1:0] clear_prev;

    // Count attempts at each clear and pick the behaviour of the attempt
    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (cycle > WATCHDOG) $fatal(1, "FAIL: tb_seq_acq watchdog");
        clear_prev <= pair_clear;
        for (int p = 0; p < NP; p++) begin
            if (pair_clear[p] && !clear_prev[p]) begin
                if (was_passed[p]) clears_after_pass[p]++;
                attempts[p]++;
                now_behaviour[p] = plan[p].size() > 0 ? plan[p].pop_front() : GOOD;
                blind_clocks[p] = 0;
            end
            if (pair_blind[p]) blind_clocks[p]++;
            if (passed[p]) was_passed[p] = 1'b1;
        end
        if (search_start) begin
            search_starts++;
            search_count <= search_delay;
        end
        if (search_count > 0) search_count <= search_count - 1;
    end

    // Finish the search a while after its start, with the done level low meanwhile
    always @(posedge clk) begin
        if (search_start) search_done <= 1'b0;
        else if (search_count == 1) search_done <= 1'b1;
    end

    // Drive each pair's decisions and errors from its state and behaviour
    always @(negedge clk) begin
        for (int p = 0; p < NP; p++) begin
            for (int s = 0; s < 2; s++) begin
                int d;
                int e;
                d = s == 0 ? 0 : (($urandom_range(1) == 1) ? 2 : -2);
                e = int'($urandom_range(32)) - 16;
                if (!pair_adapt[p]) begin
                    d = int'($urandom_range(4)) - 2;
                    e = int'($urandom_range(2000)) - 1000;
                end else begin
                    case (now_behaviour[p])
                        GOOD: begin
                            if (pair_blind[p] && blind_clocks[p] < 2 * WINDOW) e = 900;
                        end
                        COLLAPSE: begin
                            d = 0;
                        end
                        NOISY: begin
                            e = int'($urandom_range(2000)) - 1000;
                        end
                        default: begin
                            e = 8 * fixed_magnitude[p];
                            d = (2 * (cycle % WINDOW) + s < fixed_zeros[p]) ? 0 : 2;
                        end
                    endcase
                end
                dec_sym[(2*p+s)*SYM_W+:SYM_W] = SYM_W'(d);
                eq_err[(2*p+s)*ERR_W+:ERR_W] = ERR_W'(e);
            end
        end
    end

    // Search of codes B to D before the lead pair passed would be an order error
    always @(posedge clk) begin
        if (rst_n && !all_pairs && !search_done && ((pair_adapt | pair_clear) & ~lead_pair) != '0) begin
            adapt_before_search <= 1'b1;
        end
    end

    task automatic start_scenario(string name, bit master);
        $display("tb_seq_acq: %s", name);
        for (int p = 0; p < NP; p++) begin
            attempts[p] = 0;
            clears_after_pass[p] = 0;
            was_passed[p] = 1'b0;
            now_behaviour[p] = GOOD;
        end
        search_starts = 0;
        adapt_before_search = 1'b0;
        @(negedge clk);
        all_pairs = master;
        run = 1'b1;
    endtask

    task automatic end_scenario();
        @(negedge clk);
        run = 1'b0;
        @(posedge clk);
        @(posedge clk);
        for (int p = 0; p < NP; p++) plan[p].delete();
    endtask

    task automatic wait_outcome(int limit);
        int waited;
        waited = 0;
        while (!done && !failed && waited < limit) begin
            @(posedge clk);
            waited++;
        end
        $display("tb_seq_acq: after %0d clocks done %0b failed %0b passed %b retries %0d attempts %0d %0d %0d %0d",
                 waited, done, failed, passed, retries, attempts[0], attempts[1], attempts[2], attempts[3]);
    endtask

    task automatic expect_true(bit condition, string what);
        if (!condition) begin
            $display("tb_seq_acq: FAIL: %s", what);
            errors++;
        end
    endtask

    initial begin
        errors = 0;
        cycle = 0;
        search_delay = 5 * WINDOW + 3;
        search_count = 0;
        repeat (4) @(negedge clk);
        rst_n = 1'b1;
        repeat (3) @(posedge clk);

        // Slave order: lead pair, search, then the others
        start_scenario("slave, every pair good", 1'b0);
        wait_outcome(3000);
        expect_true(done && retries == 0, "the slave's start did not end with every pair passed");
        expect_true(search_starts == 1, "not exactly one search");
        expect_true(!adapt_before_search, "pairs B to D ran before the search ended");
        expect_true(det_mask == 4'b1111, "the loop does not include every pair at the end");
        expect_true(attempts[0] == 1 && attempts[1] == 1, "a good pair was started twice");
        end_scenario();

        // A pair C that collapses once is retried alone, with the loop kept on the others
        plan[2].push_back(COLLAPSE);
        start_scenario("slave, pair C collapses once", 1'b0);
        while (!(passed[1] && passed[3]) && cycle < WATCHDOG) @(posedge clk);
        expect_true(!det_mask[2], "pair C is in the loop before it passed");
        wait_outcome(3000);
        expect_true(done && retries == 1, "pair C's retry did not end with every pair passed");
        expect_true(attempts[2] == 2 && attempts[0] == 1 && attempts[1] == 1 && attempts[3] == 1,
                    "the retry of pair C restarted other pairs");
        expect_true(clears_after_pass[0] == 0 && clears_after_pass[1] == 0, "a passed pair was cleared");
        end_scenario();

        // A lead pair that fails restarts every pair
        plan[0].push_back(NOISY);
        start_scenario("slave, pair A fails once", 1'b0);
        wait_outcome(4000);
        expect_true(done && retries == 1, "pair A's retry did not end with every pair passed");
        expect_true(attempts[0] == 2 && search_starts == 1, "pair A was not restarted before the search");
        expect_true(!adapt_before_search, "pairs B to D ran before the search ended");
        end_scenario();

        // A pair that fails every attempt uses up the retries
        for (int k = 0; k < 8; k++) plan[2].push_back(COLLAPSE);
        start_scenario("slave, pair C never passes", 1'b0);
        wait_outcome(6000);
        expect_true(failed && !done, "the retries did not run out");
        expect_true(attempts[2] == int'(cfg_retries) + 1, "pair C did not get exactly the retries");
        @(posedge clk);
        expect_true(pair_adapt == '0 && passed == '0, "pairs still active after the failure");
        end_scenario();

        // The master starts every pair at once, without a search
        plan[1].push_back(COLLAPSE);
        start_scenario("master, pair B collapses once", 1'b1);
        wait_outcome(3000);
        expect_true(done && retries == 1 && search_starts == 0, "the master's start did not end as expected");
        expect_true(attempts[0] == 1 && attempts[1] == 2 && attempts[2] == 1 && attempts[3] == 1,
                    "the master's retry restarted other pairs");
        end_scenario();

        // Check arithmetic at its limits: power m^2 against 16, zeros within 16 +- 4 of 32
        @(negedge clk);
        cfg_retries = 4'd15;
        for (int p = 0; p < NP; p++) plan[p].push_back(FIXED);
        for (int k = 0; k < 4; k++) plan[1].push_back(FIXED);
        for (int k = 0; k < 4; k++) plan[2].push_back(FIXED);
        fixed_magnitude = '{3, 4, 0, 0};
        fixed_zeros = '{20, 16, 21, 12};
        start_scenario("master, check limits", 1'b1);
        repeat (20 * WINDOW) @(posedge clk);
        $display("tb_seq_acq: passed %b, retries %0d", passed, retries);
        expect_true(passed == 4'b1001, "pairs A and D must pass and B and C fail");
        expect_true(retries >= 2, "pairs B and C were not retried");
        end_scenario();

        // Freeze stops adaptation and holds the states
        @(negedge clk);
        cfg_retries = 4'd2;
        start_scenario("slave, freeze in the blind start", 1'b0);
        while (!pair_blind[0] && cycle < WATCHDOG) @(posedge clk);
        @(negedge clk);
        freeze = 1'b1;
        repeat (6 * WINDOW) @(posedge clk);
        expect_true(pair_adapt == '0 && pair_blind == 4'b0001 && retries == 0, "freeze did not hold the states");
        @(negedge clk);
        freeze = 1'b0;
        wait_outcome(3000);
        expect_true(done, "no done after the freeze ended");
        end_scenario();

        // The lead pair first lets the loop lock on its preset, and the loop holds while it trains
        @(negedge clk);
        cfg_lock_windows = 4'd3;
        start_scenario("slave, lock step of three windows", 1'b0);
        while (!pair_clear[0] && cycle < WATCHDOG) @(posedge clk);
        while (pair_clear[0] && cycle < WATCHDOG) @(posedge clk);
        lock_clocks = 0;
        while (!pair_adapt[0] && cycle < WATCHDOG) begin
            @(posedge clk);
            if (loop_hold && !pair_adapt[0]) begin
                $display("tb_seq_acq: FAIL: loop held in the lock step");
                errors++;
            end
            lock_clocks++;
        end
        $display("tb_seq_acq: pair A adapts %0d clocks after its clear, loop_hold %0b", lock_clocks, loop_hold);
        expect_true(lock_clocks >= 3 * WINDOW - 1 && lock_clocks <= 3 * WINDOW + 1, "the lock step is not three windows");
        expect_true(loop_hold && pair_blind[0], "the loop does not hold while pair A trains");
        while (!passed[0] && cycle < WATCHDOG) begin
            @(posedge clk);
            if (!loop_hold && !passed[0]) begin
                $display("tb_seq_acq: FAIL: loop not held while pair A trains, state %0d", dut.pair_state_reg[2:0]);
                errors++;
            end
        end
        @(posedge clk);
        expect_true(!loop_hold, "the loop still holds after pair A passed");
        wait_outcome(3000);
        expect_true(done, "no done after the lock step");
        end_scenario();
        @(negedge clk);
        cfg_lock_windows = 4'd0;

        // 100BASE-TX: the receive pair alone
        @(negedge clk);
        used_pairs = 4'b0010;
        lead_pair = 4'b0010;
        start_scenario("receive pair B alone", 1'b0);
        wait_outcome(3000);
        expect_true(done && search_starts == 0 && det_mask == 4'b0010, "the receive pair's start failed");
        end_scenario();

        if (errors == 0) begin
            $display("tb_seq_acq: PASS");
            $finish;
        end else begin
            $fatal(1, "tb_seq_acq: FAIL with %0d errors", errors);
        end
    end

endmodule
