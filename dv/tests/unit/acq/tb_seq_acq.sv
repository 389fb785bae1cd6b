// Equalizer acquisition and check test

`timescale 1ns / 1ps
`include "alp_defines.vh"

module tb_seq_acq;

    localparam int NP = `ALP_PAIRS;
    localparam int SYM_W = `ALP_SYM_W;
    localparam int ERR_W = `ALP_EQERR_W;
    localparam int LOG2 = 4;
    localparam int WINDOW = 1 << LOG2;
    localparam int WALK = 32;
    localparam int WATCHDOG = 40000;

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
    logic zero_upper = 1'b0;
    logic [3:0] cfg_dd_windows = 4'd2;
    logic [NP-1:0] used_pairs = 4'b1111;
    logic [NP-1:0] lead_pair = 4'b0001;
    logic run = 1'b0;
    logic all_pairs = 1'b0;
    logic held = 1'b0;
    logic freeze = 1'b0;
    logic [NP-1:0] code_walking = '0;
    logic [NP-1:0] level_far = 4'b0101;
    logic [NP*2*SYM_W-1:0] dec_sym = '0;
    logic [NP*2*ERR_W-1:0] eq_err = '0;

    wire [NP-1:0] pair_adapt;
    wire [NP-1:0] pair_clear;
    wire [NP-1:0] canc_clear;
    wire [NP-1:0] cursor_hold;
    wire [NP-1:0] pair_start;
    wire [NP-1:0] pair_retry;
    wire [NP-1:0] offset_run;
    wire [NP-1:0] common_mask;
    wire lead_live;
    wire [NP-1:0] active;
    wire [NP-1:0] passed;
    wire [NP-1:0] clear_fresh;
    wire [NP-1:0] preset_far;
    wire done;
    wire failed;
    wire [3:0] retries;

    alp_seq_acq #(
        .BUILD_T(1)
    ) dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .cfg_check_log2  (4'(LOG2)),
        .cfg_zero_band   (4'd3),
        .cfg_retries     (cfg_retries),
        .cfg_dd_windows  (cfg_dd_windows),
        .cfg_check_thresh(10'd16),
        .zero_upper      (zero_upper),
        .used_pairs      (used_pairs),
        .lead_pair       (lead_pair),
        .run             (run),
        .all_pairs       (all_pairs),
        .held            (held),
        .freeze          (freeze),
        .code_walking    (code_walking),
        .level_far       (level_far),
        .dec_sym         (dec_sym),
        .eq_err          (eq_err),
        .pair_adapt      (pair_adapt),
        .pair_clear      (pair_clear),
        .canc_clear      (canc_clear),
        .cursor_hold     (cursor_hold),
        .pair_start      (pair_start),
        .pair_retry      (pair_retry),
        .offset_run      (offset_run),
        .common_mask     (common_mask),
        .lead_live       (lead_live),
        .active          (active),
        .passed          (passed),
        .clear_fresh     (clear_fresh),
        .preset_far      (preset_far),
        .done            (done),
        .failed          (failed),
        .retries         (retries)
    );

    always #8 clk = ~clk;

    // Scenario state
    behaviour_t plan[NP][$];
    behaviour_t now_behaviour[NP];
    int code[NP];
    int start_code[NP];
    int walk_target[NP];
    int first_start_code[NP];
    int attempts[NP];
    int clears[NP];
    int clear_bases[NP];
    int canc_clears[NP];
    int retry_pulses[NP];
    int offset_clocks[NP];
    int fixed_magnitude[NP];
    int fixed_zeros[NP];
    int clears_after_pass[NP];
    int errors;
    int cycle;
    bit was_passed[NP];
    bit others_before_lead;
    bit start_while_walking;
    bit mask_early;
    bit lead_loop_wrong;
    int lead_loop_clocks;
    bit hold_missing;
    bit fresh_wrong;
    int clear_clocks[NP];
    logic [NP-1:0] clear_prev;

    task automatic note(bit condition, string what);
        if (!condition) begin
            $display("tb_seq_acq: FAIL: [%0d] %s", cycle, what);
            errors++;
        end
    endtask

    // Model the codes of alp_timing: a start takes the present code, a retry walks one step per clock to
    // the start code plus 32, and an offset loop moves the code now and then
    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (cycle > WATCHDOG) $fatal(1, "FAIL: tb_seq_acq watchdog");
        clear_prev <= pair_clear;
        for (int p = 0; p < NP; p++) begin
            if (pair_retry[p]) begin
                retry_pulses[p]++;
                walk_target[p] = (start_code[p] + WALK) % 128;
                code_walking[p] <= 1'b1;
            end else if (code_walking[p]) begin
                if (code[p] == walk_target[p]) begin
                    code_walking[p] <= 1'b0;
                    start_code[p] = code[p];
                end else begin
                    code[p] = (code[p] + 1) % 128;
                end
            end else if (offset_run[p] && cycle % 7 == 0) begin
                code[p] = (code[p] + 1) % 128;
            end
            if (offset_run[p]) offset_clocks[p]++;
            if (pair_start[p]) begin
                if (code_walking[p]) start_while_walking = 1'b1;
                if (attempts[p] == 0) first_start_code[p] = code[p];
                start_code[p] = code[p];
                attempts[p]++;
                now_behaviour[p] = plan[p].size() > 0 ? plan[p].pop_front() : GOOD;
            end
            if (pair_clear[p] && !clear_prev[p]) begin
                if (was_passed[p]) clears_after_pass[p]++;
                clears[p]++;
                clear_bases[p] = 2 * clear_bases[p] + int'(preset_far[p]);
            end
            if (canc_clear[p] && !clear_prev[p]) canc_clears[p]++;
            if (passed[p]) was_passed[p] = 1'b1;
            clear_clocks[p] = (pair_clear[p] && clear_prev[p]) ? clear_clocks[p] + 1 : 0;
            if (run && clear_fresh[p] != (pair_clear[p] && clear_clocks[p] < 3)) fresh_wrong = 1'b1;
            if ((pair_clear[p] || (active[p] && !passed[p])) && !cursor_hold[p]) hold_missing = 1'b1;
        end
        if (!all_pairs && ((active | passed) & ~lead_pair) != '0 && (passed & lead_pair) == '0) begin
            others_before_lead = 1'b1;
        end
        if (!all_pairs && (common_mask & ~lead_pair & ~passed) != '0) mask_early = 1'b1;

        // Close the common loop on the lead pair only from the clock after its start until its clear
        if (!all_pairs) begin
            bit lead_on;
            bit lead_due;
            lead_on  = (common_mask & lead_pair) != '0;
            lead_due = (passed & lead_pair) != '0 ||
                       ((active & lead_pair) != '0 && (pair_clear & lead_pair) == '0 && (pair_start & lead_pair) == '0);
            if (lead_on != lead_due || lead_live != lead_on) lead_loop_wrong = 1'b1;
            if (lead_on && ((pair_start | pair_retry | pair_clear | code_walking) & lead_pair) != '0) begin
                lead_loop_wrong = 1'b1;
            end
            if (lead_on) lead_loop_clocks++;
        end else if (lead_live) begin
            lead_loop_wrong = 1'b1;
        end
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

    task automatic start_scenario(string name, bit master, bit held_attempt);
        $display("tb_seq_acq: %s", name);
        for (int p = 0; p < NP; p++) begin
            attempts[p] = 0;
            clears[p] = 0;
            clear_bases[p] = 0;
            canc_clears[p] = 0;
            retry_pulses[p] = 0;
            offset_clocks[p] = 0;
            clears_after_pass[p] = 0;
            was_passed[p] = 1'b0;
            now_behaviour[p] = GOOD;
            code[p] = 16 * p + 3;
            start_code[p] = code[p];
        end
        others_before_lead = 1'b0;
        start_while_walking = 1'b0;
        mask_early = 1'b0;
        lead_loop_wrong = 1'b0;
        lead_loop_clocks = 0;
        hold_missing = 1'b0;
        fresh_wrong = 1'b0;
        @(negedge clk);
        all_pairs = master;
        held = held_attempt;
        run = 1'b1;
    endtask

    task automatic end_scenario();
        logic [NP-1:0] bases;
        @(negedge clk);
        bases = preset_far;
        run = 1'b0;
        @(posedge clk);
        @(posedge clk);
        // Wait a whole number of windows and offset-loop steps, so the next scenario keeps its alignment
        repeat (7 * WINDOW) @(posedge clk);
        note(preset_far == bases, "the base bits changed outside the acquisition");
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

    task automatic check_order();
        note(!others_before_lead, "pairs B to D ran before pair A passed");
        note(!start_while_walking, "a pair started while its code walked");
        note(!mask_early, "a pair joined the common loop before it passed");
        note(!lead_loop_wrong, "the common loop took the lead pair outside its start, or lead_live disagreed");
        note(!hold_missing, "the cursor was not held from a pair's clear to its pass");
        note(!fresh_wrong, "clear_fresh was not high in exactly the first three clocks of each clear");
    endtask

    initial begin
        errors = 0;
        cycle = 0;
        repeat (4) @(negedge clk);
        rst_n = 1'b1;
        repeat (3) @(posedge clk);

        // Slave: pair A with the common loop, then B to D with their offset loops
        start_scenario("slave, every pair good", 1'b0, 1'b0);
        wait_outcome(3000);
        note(done && retries == 0, "the slave's start did not end with every pair passed");
        note(attempts[0] == 1 && attempts[1] == 1 && attempts[2] == 1 && attempts[3] == 1,
             "a good pair was started twice");
        note(offset_clocks[0] == 0, "pair A ran an offset loop in slave role");
        note(offset_clocks[1] > 0 && offset_clocks[2] > 0 && offset_clocks[3] > 0,
             "pairs B to D ran no offset loop");
        note(clears == '{1, 1, 1, 1} && canc_clears == '{0, 0, 0, 0}, "not one equalizer clear per pair");
        note(common_mask == 4'b1111 && offset_run == '0, "the loops are not handed over at the end");
        note(lead_loop_clocks > 0, "the common loop never took pair A");
        note(clear_bases == '{1, 0, 1, 0} && preset_far == level_far, "a first start did not take the level rule");
        check_order();
        end_scenario();

        // A pair B that fails is retried alone, 32 codes beyond its last start
        plan[1].push_back(COLLAPSE);
        start_scenario("slave, pair B fails once", 1'b0, 1'b0);
        while (!(passed[2] && passed[3]) && cycle < WATCHDOG) @(posedge clk);
        note(!common_mask[1], "pair B is in the common loop before it passed");
        wait_outcome(3000);
        note(done && retries == 1, "pair B's retry did not end with every pair passed");
        note(attempts == '{1, 2, 1, 1} && retry_pulses == '{0, 1, 0, 0}, "the retry of pair B touched other pairs");
        note(start_code[1] == (first_start_code[1] + WALK) % 128, "pair B did not restart 32 codes on");
        $display("tb_seq_acq: pair B started at codes %0d and %0d", first_start_code[1], start_code[1]);
        note(clears_after_pass == '{0, 0, 0, 0}, "a passed pair was cleared");
        note(clear_bases == '{1, 1, 1, 0}, "pair B's retry did not take the other preset");
        check_order();
        end_scenario();

        // A pair A that fails clears every pair and walks code A by 32
        plan[0].push_back(NOISY);
        start_scenario("slave, pair A fails once", 1'b0, 1'b0);
        wait_outcome(4000);
        note(done && retries == 1, "pair A's retry did not end with every pair passed");
        note(attempts == '{2, 1, 1, 1} && retry_pulses == '{1, 0, 0, 0}, "pair A's retry was not a restart of pair A");
        $display("tb_seq_acq: pair A started at codes %0d and %0d", first_start_code[0], start_code[0]);
        note(start_code[0] == (first_start_code[0] + WALK) % 128, "code A did not move by 32");
        note(clear_bases == '{2, 0, 1, 0}, "pair A's retry did not alternate, or pairs B to D left the level rule");
        check_order();
        end_scenario();

        // A pair that fails every attempt uses up the retries, and the sequencer restarts on failed
        for (int k = 0; k < 8; k++) plan[2].push_back(COLLAPSE);
        start_scenario("slave, pair C never passes", 1'b0, 1'b0);
        wait_outcome(6000);
        note(failed && !done, "the retries did not run out");
        note(attempts[2] == int'(cfg_retries) + 1 && retries == cfg_retries, "pair C did not get exactly the retries");
        @(posedge clk);
        note(pair_adapt == '0 && passed == '0 && active == '0 && offset_run == '0, "pairs still active after the failure");
        note(!lead_loop_wrong, "the common loop took pair A outside its start");
        end_scenario();

        // A held retrain keeps every code and runs only the check
        start_scenario("slave, held retrain", 1'b0, 1'b1);
        wait_outcome(3000);
        note(done && retries == 0, "the held start did not pass");
        note(clears == '{0, 0, 0, 0} && canc_clears == '{0, 0, 0, 0}, "a held pair was cleared");
        note(offset_clocks == '{0, 0, 0, 0} && retry_pulses == '{0, 0, 0, 0}, "a held code moved");
        note(attempts == '{1, 1, 1, 1}, "a held pair did not run its check once");
        for (int p = 0; p < NP; p++) note(code[p] == 16 * p + 3, "a held code changed");
        check_order();
        end_scenario();

        // A held pair that fails is retried as in a cleared start, with its cancellers cleared too
        plan[2].push_back(COLLAPSE);
        start_scenario("slave, held retrain, pair C fails once", 1'b0, 1'b1);
        wait_outcome(3000);
        note(done && retries == 1, "the held pair C did not pass on its retry");
        note(clears == '{0, 0, 1, 0} && canc_clears == '{0, 0, 1, 0}, "pair C alone must be cleared with its cancellers");
        note(retry_pulses == '{0, 0, 1, 0} && offset_clocks[2] > 0, "pair C's retry did not walk and run its offset loop");
        note(offset_clocks[1] == 0 && offset_clocks[3] == 0, "a held pair ran its offset loop");
        note(clear_bases[2] == 0 && preset_far == 4'b0001, "the held pair C's retry did not take the other preset");
        check_order();
        end_scenario();

        // The master starts every pair at once with its offset loop and retries a failed pair alone
        plan[1].push_back(COLLAPSE);
        start_scenario("master, pair B fails once", 1'b1, 1'b0);
        wait_outcome(3000);
        note(done && retries == 1, "the master's start did not end as expected");
        note(attempts == '{1, 2, 1, 1} && retry_pulses == '{0, 1, 0, 0}, "the master's retry restarted other pairs");
        note(offset_clocks[0] > 0 && offset_clocks[1] > 0 && offset_clocks[2] > 0 && offset_clocks[3] > 0,
             "a master pair ran no offset loop");
        note(start_code[1] == (first_start_code[1] + WALK) % 128, "master pair B did not restart 32 codes on");
        note(common_mask == passed, "the master's common mask is not its passed pairs");
        end_scenario();

        // Check arithmetic at its limits: power m^2 against 16, zeros within 16 +- 4 of 32
        @(negedge clk);
        cfg_retries = 4'd15;
        for (int p = 0; p < NP; p++) plan[p].push_back(FIXED);
        for (int k = 0; k < 4; k++) plan[1].push_back(FIXED);
        for (int k = 0; k < 4; k++) plan[2].push_back(FIXED);
        fixed_magnitude = '{3, 4, 0, 0};
        fixed_zeros = '{20, 16, 21, 12};
        start_scenario("master, check limits", 1'b1, 1'b0);
        repeat (20 * WINDOW) @(posedge clk);
        $display("tb_seq_acq: passed %b, retries %0d", passed, retries);
        note(passed == 4'b1001, "pairs A and D must pass and B and C fail");
        note(retries >= 2, "pairs B and C were not retried");
        end_scenario();

        // The 100BASE-TX zero band has no lower bound: zeros up to 16 + 4 of 32 pass
        @(negedge clk);
        zero_upper = 1'b1;
        for (int p = 0; p < NP; p++) plan[p].push_back(FIXED);
        for (int k = 0; k < 4; k++) plan[1].push_back(FIXED);
        fixed_magnitude = '{0, 0, 0, 0};
        fixed_zeros = '{20, 21, 4, 0};
        start_scenario("master, zero band without a lower bound", 1'b1, 1'b0);
        repeat (20 * WINDOW) @(posedge clk);
        $display("tb_seq_acq: passed %b, retries %0d", passed, retries);
        note(passed == 4'b1101, "pairs A, C and D must pass and B fail");
        note(retries >= 1, "pair B was not retried");
        end_scenario();
        zero_upper = 1'b0;

        // Freeze stops adaptation and the offset loops and holds the states
        @(negedge clk);
        cfg_retries = 4'd2;
        start_scenario("slave, freeze in the start of pairs B to D", 1'b0, 1'b0);
        while (!offset_run[1] && cycle < WATCHDOG) @(posedge clk);
        @(negedge clk);
        freeze = 1'b1;
        repeat (6 * WINDOW) @(posedge clk);
        note(pair_adapt == '0 && offset_run == '0 && active == 4'b1110 && passed == 4'b0001 && retries == 0,
             "freeze did not hold the states");
        @(negedge clk);
        freeze = 1'b0;
        wait_outcome(3000);
        note(done, "no done after the freeze ended");
        end_scenario();

        // 100BASE-TX slave: the receive pair alone, on the common loop
        @(negedge clk);
        used_pairs = 4'b0010;
        lead_pair = 4'b0010;
        start_scenario("100BASE-TX slave, receive pair B alone", 1'b0, 1'b0);
        wait_outcome(3000);
        note(done && common_mask == 4'b0010 && offset_clocks == '{0, 0, 0, 0}, "the receive pair's start failed");
        note(attempts == '{0, 1, 0, 0}, "a pair other than the receive pair started");
        note(!lead_loop_wrong && lead_loop_clocks > 0, "the common loop took the receive pair outside its start");
        end_scenario();

        // 100BASE-TX master: the receive code found once by its offset loop
        start_scenario("100BASE-TX master, receive pair B alone", 1'b1, 1'b0);
        wait_outcome(3000);
        note(done && offset_clocks[1] > 0 && offset_clocks[0] == 0 && offset_run == '0,
             "the master's receive pair did not find its code by its offset loop");
        end_scenario();

        // Every control falls with run, also when held changes in that clock for the next attempt
        @(negedge clk);
        used_pairs = 4'b1111;
        lead_pair = 4'b0001;
        start_scenario("slave, run ends in pair A's clear", 1'b0, 1'b0);
        while (!pair_clear[0] && cycle < WATCHDOG) @(posedge clk);
        repeat (2) @(negedge clk);
        run  = 1'b0;
        held = 1'b1;
        #1;
        note((pair_clear | canc_clear | pair_adapt | passed | active | cursor_hold | offset_run) == '0,
             "a pair control outlived run in a clear");
        held = 1'b0;
        end_scenario();

        start_scenario("master, run ends in training", 1'b1, 1'b0);
        while (pair_adapt != 4'b1111 && cycle < WATCHDOG) @(posedge clk);
        repeat (2) @(negedge clk);
        run = 1'b0;
        #1;
        note((pair_clear | pair_adapt | passed | active | offset_run | common_mask) == '0,
             "a pair control outlived run in training");
        end_scenario();

        if (errors == 0) begin
            $display("tb_seq_acq: PASS");
            $finish;
        end else begin
            $fatal(1, "tb_seq_acq: FAIL with %0d errors", errors);
        end
    end

endmodule
