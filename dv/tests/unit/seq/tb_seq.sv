// Sequencer unit testbench

`timescale 1ns / 1ps

`include "alp_defines.vh"

module tb_seq;

    localparam [4:0] S_IDLE = 5'd0;
    localparam [4:0] S_QUIET = 5'd1;
    localparam [4:0] S_LISTEN = 5'd2;
    localparam [4:0] S_W1 = 5'd3;
    localparam [4:0] S_W2 = 5'd4;
    localparam [4:0] S_W3 = 5'd5;
    localparam [4:0] S_W4 = 5'd6;
    localparam [4:0] S_READY = 5'd7;
    localparam [4:0] S_LINK = 5'd8;
    localparam [4:0] S_DIAG = 5'd9;
    localparam integer WATCHDOG = 400000;

    reg clk = 1'b0;
    reg m_to_s = 1'b1;
    reg s_to_m = 1'b1;

    always #8 clk = ~clk;

    wire [1:0] m_tx_mode;
    wire       m_ready_flag;
    wire       m_short_flag;
    wire       m_eot_flag;
    wire [1:0] s_tx_mode;
    wire       s_ready_flag;
    wire       s_short_flag;
    wire       s_eot_flag;

    seq_end #(
        .NAME("master")
    ) u_m (
        .clk           (clk),
        .far_tx_mode   (s_tx_mode),
        .far_ready_flag(s_ready_flag),
        .far_short_flag(s_short_flag),
        .far_eot_flag  (s_eot_flag),
        .line_on       (s_to_m),
        .tx_mode       (m_tx_mode),
        .tx_ready_flag (m_ready_flag),
        .tx_short_flag (m_short_flag),
        .tx_eot_flag   (m_eot_flag)
    );

    seq_end #(
        .NAME("slave")
    ) u_s (
        .clk           (clk),
        .far_tx_mode   (m_tx_mode),
        .far_ready_flag(m_ready_flag),
        .far_short_flag(m_short_flag),
        .far_eot_flag  (m_eot_flag),
        .line_on       (m_to_s),
        .tx_mode       (s_tx_mode),
        .tx_ready_flag (s_ready_flag),
        .tx_short_flag (s_short_flag),
        .tx_eot_flag   (s_eot_flag)
    );

    integer errors = 0;
    string  test_name;

    // Watchdog
    initial begin
        repeat (WATCHDOG) @(posedge clk);
        $display("FAIL %s: watchdog after %0d clocks", test_name, WATCHDOG);
        $finish;
    end

    task automatic fail(input string message);
        begin
            errors = errors + 1;
            $display("[%0d] ERROR %s", u_m.cycle, message);
        end
    endtask

    task automatic expect_equal(input string what, input integer seen, input integer expected);
        begin
            if (seen != expected) begin
                fail($sformatf("%s: %0d, expected %0d", what, seen, expected));
            end else begin
                $display("[%0d] check %s = %0d", u_m.cycle, what, seen);
            end
        end
    endtask

    // Reset both ends and enable them
    task automatic start_both;
        begin
            u_m.cfg_role_master = 1'b1;
            u_s.cfg_role_master = 1'b0;
            u_m.rst_n = 1'b0;
            u_s.rst_n = 1'b0;
            repeat (4) @(posedge clk);
            u_m.rst_n = 1'b1;
            u_s.rst_n = 1'b1;
            repeat (3) @(posedge clk);
            u_m.cfg_link_en = 1'b1;
            u_s.cfg_link_en = 1'b1;
        end
    endtask

    task automatic wait_state_m(input [4:0] target, input integer limit);
        integer count;
        begin
            count = 0;
            while (u_m.state != target && count < limit) begin
                @(posedge clk);
                count = count + 1;
            end
            if (u_m.state != target) fail($sformatf("master did not reach state %0d", target));
            repeat (2) @(posedge clk);
        end
    endtask

    task automatic wait_state_s(input [4:0] target, input integer limit);
        integer count;
        begin
            count = 0;
            while (u_s.state != target && count < limit) begin
                @(posedge clk);
                count = count + 1;
            end
            if (u_s.state != target) fail($sformatf("slave did not reach state %0d", target));
            repeat (2) @(posedge clk);
        end
    endtask

    task automatic wait_both_link(input integer limit);
        integer count;
        begin
            count = 0;
            while (!(u_m.link_up && u_s.link_up) && count < limit) begin
                @(posedge clk);
                count = count + 1;
            end
            if (!(u_m.link_up && u_s.link_up)) begin
                fail("both ends did not reach the link");
            end else begin
                $display("[%0d] both ends in link", u_m.cycle);
            end
            repeat (2) @(posedge clk);
        end
    endtask

    task automatic wait_restart_m(input integer limit);
        integer count;
        integer start_count;
        begin
            count  = 0;
            start_count = u_m.restarts;
            while (u_m.restarts == start_count && count < limit) begin
                @(posedge clk);
                count = count + 1;
            end
            if (u_m.restarts == start_count) fail("master did not restart");
        end
    endtask

    task automatic wait_restart_s(input integer limit);
        integer count;
        integer start_count;
        begin
            count  = 0;
            start_count = u_s.restarts;
            while (u_s.restarts == start_count && count < limit) begin
                @(posedge clk);
                count = count + 1;
            end
            if (u_s.restarts == start_count) fail("slave did not restart");
        end
    endtask

    task automatic hold_link(input integer clocks);
        integer m_downs;
        integer s_downs;
        begin
            m_downs = u_m.link_downs;
            s_downs = u_s.link_downs;
            repeat (clocks) @(posedge clk);
            if (u_m.link_downs != m_downs || u_s.link_downs != s_downs || !u_m.link_up || !u_s.link_up) begin
                fail("link dropped while it should hold");
            end
        end
    endtask

    // Pulse one end's core reset for four clocks
    task automatic reset_m;
        begin
            u_m.rst_n = 1'b0;
            repeat (4) @(posedge clk);
            u_m.rst_n = 1'b1;
        end
    endtask

    task automatic reset_s;
        begin
            u_s.rst_n = 1'b0;
            repeat (4) @(posedge clk);
            u_s.rst_n = 1'b1;
        end
    endtask

    // Pulse the master's APB reset for two clocks, which returns its registers to their reset values
    task automatic apb_reset_m;
        begin
            u_m.apb_rst_n = 1'b0;
            @(posedge clk);
            u_m.cfg_link_en      = 1'b0;
            u_m.cfg_role_master  = 1'b0;
            u_m.cfg_retrain_held = 1'b0;
            u_m.cfg_use_loaded   = 1'b0;
            u_m.cfg_held_valid   = 1'b0;
            @(posedge clk);
            u_m.apb_rst_n = 1'b1;
        end
    endtask

    task automatic software_restart_both;
        begin
            u_m.cfg_restart = 1'b1;
            u_s.cfg_restart = 1'b1;
            @(posedge clk);
            u_m.cfg_restart = 1'b0;
            u_s.cfg_restart = 1'b0;
        end
    endtask

    // Master and slave through W1 to W4 to the link
    task automatic test_link;
        begin
            start_both();
            wait_both_link(60000);
            hold_link(20000);
            expect_equal("master restarts", u_m.restarts, 0);
            expect_equal("slave restarts", u_s.restarts, 0);
            if (u_m.path != " 1 3 4 5 6 7 8") fail($sformatf("master path%s", u_m.path));
            if (u_s.path != " 1 2 3 4 5 6 7 8") fail($sformatf("slave path%s", u_s.path));
            expect_equal("master pair starts", u_m.acq_starts, 4);
            expect_equal("slave pair starts", u_s.acq_starts, 4);
            expect_equal("master retries", u_m.acq_retries, 0);
            expect_equal("slave retries", u_s.acq_retries, 0);
            if (u_m.acq_offset_clks == 0 || u_s.acq_offset_clks == 0) fail("an end ran no offset loop");
            expect_equal("master PGA settings", u_m.agc_set_count, 4);
            expect_equal("slave PGA settings", u_s.agc_set_count, 5);
            expect_equal("master banks cleared", u_m.clear_banks, `ALP_FILTERS);
            expect_equal("slave banks cleared", u_s.clear_banks, `ALP_FILTERS);
            expect_equal("master W1 length in units", (u_m.state_length[S_W1] + 15) / 16, u_m.cfg_t_w1);
            expect_equal("master W3 length in units", (u_m.state_length[S_W3] + 15) / 16, u_m.cfg_t_w3);
            expect_equal("slave W3 length in units", (u_s.state_length[S_W3] + 15) / 16, u_s.cfg_t_w3 + 64);
            expect_equal("W4 length in units", (u_m.state_length[S_W4] + 15) / 16, u_m.cfg_t_w4);
            expect_equal("master end-of-training frames sent", u_m.eot_sent, 1);
            expect_equal("slave end-of-training frames sent", u_s.eot_sent, 1);
            expect_equal("master end-of-training frames seen", u_m.eot_frames, 1);
            expect_equal("slave end-of-training frames seen", u_s.eot_frames, 1);
            if (u_m.rx_adapt_clks[S_W2] == 0) fail("master equalizers did not train in W2");
            if (u_m.rx_adapt_clks[S_W3] != 0) fail("master equalizers adapted in W3");
            if (u_s.rx_adapt_clks[S_W2] != 0) fail("slave equalizers adapted in W2");
            if (u_m.canc_adapt_clks[S_W2] != 0 || u_s.canc_adapt_clks[S_W3] != 0) fail("cancellers adapted with the far end on");
            if (u_m.gear3_w4_clks == 0 || u_s.gear3_w4_clks == 0) fail("W4 did not reach the tracking gear");
            expect_equal("master far-end measurement parts", u_m.far_runs, 4);
            expect_equal("slave far-end measurement parts", u_s.far_runs, 4);
            expect_equal("far-end measurement part length errors", u_m.far_run_errors + u_s.far_run_errors, 0);
            expect_equal("slave echo measurement in units", (u_s.echo_last_len + 15) / 16, u_s.cfg_t_w2sub);
            expect_equal("master W3 first gear", u_m.first_gear[S_W3], 0);
            expect_equal("master W4 first gear", u_m.first_gear[S_W4], 2);
            expect_equal("slave W3 first gear", u_s.first_gear[S_W3], 2);
            expect_equal("slave W4 first gear", u_s.first_gear[S_W4], 2);
        end
    endtask

    // Both ends converge apart, and each enters the link around the far end's end-of-training frame
    task automatic test_eot(input bit master_last);
        begin
            // Report a later pair's last frame four clocks after the end-of-training frame, or
            // just after the next grid tick, which must not arm the training-frame check yet
            u_m.late_marker_clks = 4;
            u_s.late_marker_clks = 4;
            u_m.late_marker_tick = master_last;
            u_s.late_marker_tick = !master_last;
            u_m.cfg_marker_quiet = 4'd0;
            u_s.cfg_marker_quiet = 4'd0;
            test_ready(master_last);
            $display("[%0d] link entries: master %0d, slave %0d; far end-of-training: master %0d, slave %0d",
                     u_m.cycle, u_m.link_cycle, u_s.link_cycle, u_m.eot_cycle, u_s.eot_cycle);
            expect_equal("master end-of-training frames sent", u_m.eot_sent, 1);
            expect_equal("slave end-of-training frames sent", u_s.eot_sent, 1);
            expect_equal("master end-of-training frames seen", u_m.eot_frames, 1);
            expect_equal("slave end-of-training frames seen", u_s.eot_frames, 1);

            // The end that converged last has long seen the other's flag, so it switches first and
            // hears the other's remaining training frames and its end-of-training frame in link
            if (master_last) begin
                expect_equal("master saw the frame in link", u_m.eot_after_link, 1);
                expect_equal("slave saw the frame before its link", u_s.eot_before_link, 1);
                if (!(u_m.link_cycle < u_s.link_cycle)) fail("master did not switch first");
            end else begin
                expect_equal("slave saw the frame in link", u_s.eot_after_link, 1);
                expect_equal("master saw the frame before its link", u_m.eot_before_link, 1);
                if (!(u_s.link_cycle < u_m.link_cycle)) fail("slave did not switch first");
            end
            if (u_m.markers_in_link + u_s.markers_in_link == 0) fail("no end saw a training frame in link");
        end
    endtask

    // Without the far end's end-of-training frame the end never counts as in link
    task automatic test_eot_missing;
        integer count;
        begin
            u_m.block_eot = 1'b1;
            start_both();
            wait_state_m(S_LINK, 80000);
            expect_equal("slave in link", u_s.state, S_LINK);

            // Neither a bad MSE nor a training frame drops a link that is not counted yet
            u_m.mse_force_bad = 1'b1;
            repeat (4000) @(posedge clk);
            u_m.inject_marker = 1'b1;
            @(posedge clk);
            u_m.inject_marker = 1'b0;
            count = 4002;
            while (u_m.restarts == 0 && count < 20000) begin
                @(posedge clk);
                count = count + 1;
            end
            expect_equal("master reason", u_m.last_reason, `ALP_RSN_MARKER_STUCK);
            if (count < u_m.cfg_t_ready * 16 - 16) fail("master left the link before its frame timeout");
            u_m.mse_force_bad = 1'b0;
            u_m.block_eot = 1'b0;

            // Lose the far energy within the master's quiet time
            wait_restart_s(u_m.cfg_t_quiet * 16);
            expect_equal("slave reason", u_s.last_reason, `ALP_RSN_ENERGY);
            wait_both_link(80000);
            hold_link(8000);
        end
    endtask

    // ADC clipping over the threshold in link drops it
    task automatic test_monitor_clip;
        begin
            u_m.inject_clip = 1'b1;
            start_both();
            wait_both_link(60000);
            expect_equal("clip before the link ignored", u_m.restarts, 0);
            wait_restart_m(5000);
            expect_equal("master reason", u_m.last_reason, `ALP_RSN_CLIP);
            u_m.inject_clip = 1'b0;

            // Lose the far energy within the master's quiet time
            wait_restart_s(u_m.cfg_t_quiet * 16);
            expect_equal("slave reason", u_s.last_reason, `ALP_RSN_ENERGY);
            wait_both_link(80000);
            hold_link(8000);
        end
    endtask

    // Hold windows of both roles: DC estimate, gain and forced decisions
    task automatic test_holds(input bit far_silent);
        integer m_w3;
        integer s_w2;
        begin
            start_both();
            wait_both_link(60000);
            hold_link(4000);
            m_w3 = u_m.state_length[S_W3];
            s_w2 = u_s.state_length[S_W2];
            for (int st = 0; st < 16; st++) begin
                if (far_silent) begin
                    if (u_m.far_silent_clks[st] != ((st == S_W3) ? m_w3 : 0)) begin
                        fail($sformatf("master rx_far_silent for %0d clocks in state %0d", u_m.far_silent_clks[st], st));
                    end
                    if (u_s.far_silent_clks[st] != ((st == S_W2) ? s_w2 : 0)) begin
                        fail($sformatf("slave rx_far_silent for %0d clocks in state %0d", u_s.far_silent_clks[st], st));
                    end
                end else begin
                    if ((u_m.dc_hold_clks[st] != 0) != (st == S_W3)) fail($sformatf("master dc_hold in state %0d", st));
                    if ((u_s.dc_hold_clks[st] != 0) != (st == S_W2)) fail($sformatf("slave dc_hold in state %0d", st));
                    if (st == S_W4 || st == S_READY) begin
                        if (u_m.gain_hold_clks[st] != u_m.state_length[st]) fail($sformatf("master gain_hold low in state %0d", st));
                        if (u_s.gain_hold_clks[st] != u_s.state_length[st]) fail($sformatf("slave gain_hold low in state %0d", st));
                    end
                end
            end
            if (far_silent) begin
                $display("[%0d] rx_far_silent: master W3 %0d clocks, slave W2 %0d clocks", u_m.cycle, m_w3, s_w2);
            end else begin
                expect_equal("master dc_hold over W3", u_m.dc_hold_clks[S_W3], m_w3);
                if (u_s.dc_hold_clks[S_W2] == 0 || u_s.dc_hold_clks[S_W2] >= s_w2) fail("slave dc_hold not in the W2 training only");
                expect_equal("master gain_hold before W3", u_m.gain_hold_clks[S_W1] + u_m.gain_hold_clks[S_W2], 0);
                expect_equal("slave gain_hold before W2", u_s.gain_hold_clks[S_LISTEN] + u_s.gain_hold_clks[S_W1], 0);
                expect_equal("master gain_hold over W3", u_m.gain_hold_clks[S_W3], m_w3);
                expect_equal("slave gain_hold over W3", u_s.gain_hold_clks[S_W3], u_s.state_length[S_W3]);
                expect_equal("slave gain_hold in W2 training", u_s.gain_hold_clks[S_W2], u_s.dc_hold_clks[S_W2]);
                if (!u_m.gain_hold || !u_s.gain_hold) fail("gain_hold low in link");

                // A restart ends the hold
                software_restart_both();
                repeat (4) @(posedge clk);
                if (u_m.gain_hold || u_s.gain_hold) fail("gain_hold high after a restart");
            end
        end
    endtask

    // Ready handshake with one end converging late
    task automatic test_ready(input bit master_last);
        begin
            if (master_last) begin
                u_m.mse_good_delay = 2500;
            end else begin
                u_s.mse_good_delay = 2500;
            end
            start_both();
            wait_both_link(80000);
            hold_link(20000);
            expect_equal("master restarts", u_m.restarts, 0);
            expect_equal("slave restarts", u_s.restarts, 0);
            $display("[%0d] ready flags raised: master %0d, slave %0d", u_m.cycle, u_m.ready_raised, u_s.ready_raised);
            if (master_last && !(u_m.ready_raised > u_s.ready_raised + 1000)) fail("master did not converge last");
            if (!master_last && !(u_s.ready_raised > u_m.ready_raised + 1000)) fail("slave did not converge last");
        end
    endtask

    // Slave hears no master
    task automatic test_timeout_energy;
        begin
            u_s.cfg_role_master = 1'b0;
            u_s.rst_n = 1'b0;
            repeat (4) @(posedge clk);
            u_s.rst_n = 1'b1;
            u_s.cfg_link_en = 1'b1;
            wait_restart_s(20000);
            expect_equal("slave reason", u_s.last_reason, `ALP_RSN_ENERGY);
            wait_state_s(S_LISTEN, 5000);
        end
    endtask

    // Master never goes silent after W1
    task automatic test_timeout_w1;
        begin
            u_m.cfg_force_en = 1'b1;
            u_m.cfg_force_window = 3'd1;
            start_both();
            wait_restart_s(30000);
            expect_equal("slave reason", u_s.last_reason, `ALP_RSN_W1_TIMEOUT);
            expect_equal("slave W1 length in units", (u_s.state_length[S_W1] + 15) / 16, u_s.cfg_t_w1 + 64);
            expect_equal("master restarts", u_m.restarts, 0);
        end
    endtask

    // Slave pair C never passes its check: the retries run out and the slave restarts with its reason,
    // then both ends restart in step and link once the pair acquires
    task automatic test_acq_fail_slave;
        begin
            u_s.acq_collapse = 4'b0100;
            start_both();
            wait_restart_s(30000);
            expect_equal("slave reason", u_s.last_reason, `ALP_RSN_ACQ);
            expect_equal("slave retries", u_s.acq_retries, 2);
            expect_equal("slave pair C starts", u_s.acq_starts, 6);
            u_s.acq_collapse = 4'b0000;
            wait_restart_m(40000);
            expect_equal("master reason", u_m.last_reason, `ALP_RSN_W2_TIMEOUT);
            wait_both_link(120000);
            expect_equal("master quiet errors", u_m.quiet_errors, 0);
            expect_equal("slave quiet errors", u_s.quiet_errors, 0);
            check_in_step();
        end
    endtask

    // Both ends entered W1 equally often, the slave last within three guards after the master
    task automatic check_in_step;
        integer lag;
        begin
            lag = u_s.state_cycle[S_W1] - u_m.state_cycle[S_W1];
            $display("[%0d] W1 entries: master %0d, slave %0d, last slave entry %0d clocks after the master's",
                     u_m.cycle, u_m.w1_entries, u_s.w1_entries, lag);
            expect_equal("slave W1 entries", u_s.w1_entries, u_m.w1_entries);
            if (lag < 0 || lag > 3 * 64 * 16) fail("the slave's last W1 entry is not within three guards after the master's");
        end
    endtask

    // Master pair B never passes in W2: the master stays silent until the slave's W2 transmission ends,
    // then restarts, and the slave, hearing no master in its W3, restarts on lost energy
    task automatic test_acq_fail_master(input bit dead);
        integer slave_w2_end;
        integer master_restart;
        integer slave_restart;
        begin
            u_m.acq_collapse = 4'b0010;
            // Pair B of the master may also hear no energy, so that the slave's W2 shows on three pairs only
            if (dead) u_m.dead_pairs = 4'b0010;
            start_both();
            wait_state_s(S_W2, 40000);
            while (u_s.state == S_W2) @(posedge clk);
            slave_w2_end = u_m.cycle;
            if (u_m.restarts != 0) fail("master restarted before the slave's W2 transmission ended");
            if (u_m.tx_mode != 2'd0) fail("master not silent after its failed start");
            wait_restart_m(5000);
            master_restart = u_m.cycle;
            expect_equal("master reason", u_m.last_reason, `ALP_RSN_ACQ);
            expect_equal("master retries", u_m.acq_retries, 2);
            wait_restart_s(5000);
            slave_restart = u_s.cycle;
            expect_equal("slave reason", u_s.last_reason, `ALP_RSN_ENERGY);
            $display("[%0d] slave W2 ended at %0d, master restarted at %0d, slave at %0d", u_m.cycle, slave_w2_end,
                     master_restart, slave_restart);
            if (master_restart - slave_w2_end > 64 * 16) fail("master restart later than a guard after the slave's W2");
            if (slave_restart - slave_w2_end > 3 * 64 * 16) fail("slave restart later than three guards after its W2");
            u_m.acq_collapse = 4'b0000;
            u_m.dead_pairs = 4'b0000;
            wait_both_link(120000);
            expect_equal("master quiet errors", u_m.quiet_errors, 0);
            expect_equal("slave quiet errors", u_s.quiet_errors, 0);
            expect_equal("master restarts", u_m.restarts, 1);
            expect_equal("slave restarts", u_s.restarts, 1);
            check_in_step();
        end
    endtask

    // A failed master start reads ALP_RSN_ACQ, and a failed slave in the attempt after it then ends the
    // master's next W2 wait with ALP_RSN_W2_TIMEOUT, the reason that the following W1 shows
    task automatic test_acq_fail_master_then_slave;
        begin
            u_m.acq_collapse = 4'b0010;
            start_both();
            wait_restart_m(60000);
            expect_equal("master reason after its failed start", u_m.last_reason, `ALP_RSN_ACQ);
            u_m.acq_collapse = 4'b0000;
            u_s.acq_collapse = 4'b0100;
            wait_restart_s(60000);
            expect_equal("slave reason in its next W1", u_s.last_reason, `ALP_RSN_ENERGY);
            wait_restart_s(60000);
            expect_equal("slave reason after its failed start", u_s.last_reason, `ALP_RSN_ACQ);
            u_s.acq_collapse = 4'b0000;
            wait_restart_m(60000);
            expect_equal("master reason after the failed slave", u_m.last_reason, `ALP_RSN_W2_TIMEOUT);
            wait_both_link(120000);
            expect_equal("master restarts", u_m.restarts, 2);
            check_in_step();
        end
    endtask

    // A master whose start failed and whose energy detect stays up after the slave's W2 restarts on its
    // W2 timer, with the reason of the failed start
    task automatic test_acq_fail_master_stuck;
        begin
            u_m.acq_collapse = 4'b0010;
            start_both();
            wait_state_s(S_W2, 40000);
            u_m.stuck_pairs = 4'b1000;
            wait_restart_m(60000);
            expect_equal("master W2 length in units", (u_m.state_length[S_W2] + 15) / 16,
                         u_m.cfg_t_w2sub + u_m.cfg_t_w2 + 3 * 64);
            expect_equal("master reason", u_m.last_reason, `ALP_RSN_ACQ);
            u_m.stuck_pairs = 4'b0000;
            u_m.acq_collapse = 4'b0000;
            wait_both_link(120000);
            check_in_step();
        end
    endtask

    // Slave absent: master waits in W2 for the slave's transmission
    task automatic test_timeout_w2;
        begin
            u_m.cfg_role_master = 1'b1;
            u_m.rst_n = 1'b0;
            repeat (4) @(posedge clk);
            u_m.rst_n = 1'b1;
            u_m.cfg_link_en = 1'b1;
            wait_restart_m(40000);
            expect_equal("master reason", u_m.last_reason, `ALP_RSN_W2_TIMEOUT);
            expect_equal("master W2 length in units", (u_m.state_length[S_W2] + 15) / 16, u_m.cfg_t_w2wait);
            wait_state_m(S_W1, 5000);
        end
    endtask

    // Master never sees the slave's flags
    task automatic test_timeout_ready;
        begin
            u_m.block_flags = 1'b1;
            start_both();
            wait_restart_m(60000);
            expect_equal("master reason", u_m.last_reason, `ALP_RSN_READY_TIMEOUT);
            expect_equal("master ready length in units", (u_m.state_length[S_READY] + 15) / 16, u_m.cfg_t_ready);
        end
    endtask

    task automatic test_timeout_deskew(input bit skew);
        begin
            if (skew) begin
                u_m.inject_skew = 1'b1;
            end else begin
                u_m.inject_dsk_timeout = 1'b1;
            end
            start_both();
            wait_restart_m(60000);
            expect_equal("master reason", u_m.last_reason, skew ? `ALP_RSN_SKEW : `ALP_RSN_MARKER);
        end
    endtask

    // A far end that restarts from the ready state is followed within its quiet time
    task automatic test_ready_energy;
        integer restart_cycle;
        begin
            u_m.inject_dsk_timeout = 1'b1;
            start_both();
            wait_restart_m(60000);
            expect_equal("master reason", u_m.last_reason, `ALP_RSN_MARKER);
            u_m.inject_dsk_timeout = 1'b0;
            restart_cycle = u_m.cycle;
            wait_restart_s(u_m.cfg_t_quiet * 16);
            $display("[%0d] slave restarted %0d clocks after the master, reason %0d", u_s.cycle,
                     u_s.cycle - restart_cycle, u_s.last_reason);
            expect_equal("slave reason", u_s.last_reason, `ALP_RSN_ENERGY);
            wait_both_link(100000);
        end
    endtask

    // Link monitor
    task automatic test_monitor_mse;
        begin
            start_both();
            wait_both_link(60000);
            hold_link(8000);
            u_s.mse_force_bad = 1'b1;
            wait_restart_s(20000);
            expect_equal("slave reason", u_s.last_reason, `ALP_RSN_MSE);
            u_s.mse_force_bad = 1'b0;

            // Lose the far energy within the slave's quiet time
            wait_restart_m(u_s.cfg_t_quiet * 16);
            expect_equal("master reason", u_m.last_reason, `ALP_RSN_ENERGY);
            wait_both_link(80000);
            hold_link(8000);
        end
    endtask

    task automatic test_monitor_marker;
        begin
            start_both();
            wait_both_link(60000);
            hold_link(8000);
            u_m.inject_marker = 1'b1;
            @(posedge clk);
            u_m.inject_marker = 1'b0;
            wait_restart_m(100);
            expect_equal("master reason", u_m.last_reason, `ALP_RSN_LINK_MARKER);

            // Lose the far energy within the master's quiet time
            wait_restart_s(u_m.cfg_t_quiet * 16);
            expect_equal("slave reason", u_s.last_reason, `ALP_RSN_ENERGY);
            wait_both_link(80000);
            hold_link(8000);
        end
    endtask

    task automatic test_monitor_stuck;
        integer count;
        begin
            start_both();
            wait_state_m(S_LINK, 60000);
            count = 0;
            while (u_m.restarts == 0 && count < 20000) begin
                u_m.inject_marker = (u_m.cycle % 128 == 5);
                @(posedge clk);
                count = count + 1;
            end
            u_m.inject_marker = 1'b0;
            expect_equal("master reason", u_m.last_reason, `ALP_RSN_MARKER_STUCK);
            if (count < u_m.cfg_t_ready * 16 - 16) fail("stuck timeout too early");
        end
    endtask

    task automatic test_software;
        begin
            start_both();
            wait_state_m(S_W3, 40000);
            u_m.cfg_restart = 1'b1;
            repeat (3) @(posedge clk);
            u_m.cfg_restart = 1'b0;
            repeat (3) @(posedge clk);
            expect_equal("master restarts", u_m.restarts, 1);
            expect_equal("master reason", u_m.last_reason, `ALP_RSN_SOFTWARE);
            repeat (2000) @(posedge clk);
            expect_equal("master restarts after a held restart input", u_m.restarts, 1);
        end
    endtask

    task automatic test_w3_energy;
        begin
            start_both();
            wait_state_s(S_W3, 40000);
            repeat (3000) @(posedge clk);
            m_to_s = 1'b0;
            wait_restart_s(4000);
            expect_equal("slave reason", u_s.last_reason, `ALP_RSN_ENERGY);
        end
    endtask

    // Quiet time at each W1 entry: reset, link enable and restart
    task automatic test_quiet;
        begin
            start_both();
            wait_state_m(S_W2, 20000);
            u_m.cfg_link_en = 1'b0;
            u_s.cfg_link_en = 1'b0;
            repeat (100) @(posedge clk);
            u_m.cfg_link_en = 1'b1;
            u_s.cfg_link_en = 1'b1;
            wait_state_m(S_W3, 40000);
            software_restart_both();
            wait_both_link(80000);
            reset_m();
            wait_both_link(80000);
            expect_equal("master quiet errors", u_m.quiet_errors, 0);
            expect_equal("slave quiet errors", u_s.quiet_errors, 0);
            if (u_m.w1_entries < 4 || u_s.w1_entries < 4) fail("too few W1 entries");
        end
    endtask

    // Disable the link a few clocks into a quiet-state bank clear, and expect the clear to end first
    task automatic link_off_in_clear(input string label);
        integer clears;
        integer clear_clks;
        integer count;
        begin
            clears = u_m.clear_banks;
            repeat (3) @(posedge clk);
            u_m.cfg_link_en = 1'b0;
            clear_clks = 3;
            count = 0;
            while (u_m.state != S_IDLE && count < 100) begin
                @(posedge clk);
                count = count + 1;
                if (u_m.coef_clear != 0) clear_clks = clear_clks + 1;
            end
            if (u_m.state != S_IDLE) fail($sformatf("%s: master not idle 100 clocks after LINK_EN fell", label));
            $display("[%0d] %s: idle %0d clocks after LINK_EN fell, clear held %0d clocks", u_m.cycle, label, count,
                     clear_clks);
            if (clear_clks < 8) fail($sformatf("%s: clear held %0d clocks, fewer than 8", label, clear_clks));
            expect_equal({label, ": banks reported cleared"}, u_m.clear_banks, clears + `ALP_FILTERS);
            repeat (2) @(posedge clk);
            expect_equal({label, ": idle for a preload"}, u_m.seq_idle, 1);
            expect_equal({label, ": clocks from the quiet entry to idle"},
                         u_m.state_cycle[S_IDLE] - u_m.state_cycle[S_QUIET], 9);
        end
    endtask

    task automatic test_link_off_in_clear;
        begin
            u_m.cfg_role_master = 1'b1;
            u_m.rst_n = 1'b0;
            repeat (4) @(posedge clk);
            u_m.rst_n = 1'b1;
            repeat (3) @(posedge clk);

            // At link enable
            u_m.cfg_link_en = 1'b1;
            wait (u_m.state == S_QUIET);
            link_off_in_clear("link enable");

            // After a link lost on a cut line, as before a preload
            start_both();
            wait_both_link(60000);
            s_to_m = 1'b0;
            wait (u_m.state == S_QUIET);
            link_off_in_clear("link lost");
            s_to_m = 1'b1;
            u_m.cfg_link_en = 1'b1;
            wait_both_link(120000);
        end
    endtask

    // Wait at negative edges for the first clock of the master's equalizer clear in W2
    task automatic wait_master_acq_clear;
        integer count;
        begin
            count = 0;
            @(negedge clk);
            while (!(u_m.state == S_W2 && u_m.coef_clear[`ALP_FILT_FFE]) && count < 60000) begin
                @(negedge clk);
                count = count + 1;
            end
            if (!u_m.coef_clear[`ALP_FILT_FFE]) fail("no equalizer clear in the master's W2");
        end
    endtask

    // Count the clocks of the master's pair A clear and check that idle brings no clear or adaptation
    task automatic follow_master_clear(input string label, input integer seen, input integer limit,
                                       output integer clear_clks, output integer idle_clks);
        integer count;
        begin
            clear_clks = seen;
            idle_clks  = -1;
            count = 0;
            while (count < limit) begin
                @(negedge clk);
                count = count + 1;
                if (u_m.coef_clear[`ALP_FILT_FFE]) clear_clks = clear_clks + 1;
                if (u_m.state == S_IDLE && idle_clks < 0) idle_clks = count;
                if (u_m.seq_idle && (u_m.coef_clear != 0 || u_m.ffe_adapt != 0 || u_m.acq_status[7:0] != 0)) begin
                    fail($sformatf("%s: clear 0x%06h, adapt %b, ACQ_STATUS 0x%04h while idle", label,
                                   u_m.coef_clear, u_m.ffe_adapt, u_m.acq_status));
                end
            end
        end
    endtask

    // LINK_EN cleared in the master's acquisition clear: the clear runs at least four clocks before idle, and
    // idle follows at once after that
    task automatic acq_off_in_clear(input integer at_clock);
        string  label;
        integer clear_clks;
        integer idle_clks;
        integer expected_idle;
        begin
            label = $sformatf("LINK_EN off in clear clock %0d", at_clock);
            start_both();
            wait_master_acq_clear();
            repeat (at_clock - 1) @(negedge clk);
            u_m.cfg_link_en = 1'b0;
            follow_master_clear(label, at_clock, 40, clear_clks, idle_clks);
            expected_idle = (at_clock < 4) ? 5 - at_clock : 1;
            $display("[%0d] %s: clear of %0d clocks, idle %0d clocks later", u_m.cycle, label, clear_clks, idle_clks);
            if (clear_clks < 4) fail($sformatf("%s: clear of %0d clocks", label, clear_clks));
            if (at_clock >= 4 && clear_clks != at_clock) fail($sformatf("%s: clear went on after LINK_EN", label));
            expect_equal({label, ": clocks to idle"}, idle_clks, expected_idle);
            expect_equal({label, ": restarts"}, u_m.restarts, 0);
        end
    endtask

    task automatic test_acq_link_off;
        begin
            acq_off_in_clear(1);
            acq_off_in_clear(2);
            acq_off_in_clear(3);
            acq_off_in_clear(6);
        end
    endtask

    // A restart in the master's acquisition clear into a loaded attempt: the held quiet state clears only the
    // banks of a clear that had not yet run four clocks, continuing it, and no bank else
    task automatic acq_restart_held(input integer at_clock);
        string  label;
        integer count;
        integer reports;
        integer clear_clks;
        integer loads;
        reg [`ALP_FILTERS-1:0] quiet_clear;
        reg [`ALP_FILTERS-1:0] expected;
        begin
            label = $sformatf("held restart in clear clock %0d", at_clock);
            u_m.cfg_held_valid = 1'b1;
            u_m.cfg_use_loaded = 1'b0;
            start_both();
            wait_master_acq_clear();
            loads = u_m.held_loads;
            repeat (at_clock - 1) @(negedge clk);
            u_m.cfg_use_loaded = 1'b1;
            u_m.cfg_restart = 1'b1;
            @(negedge clk);
            u_m.cfg_restart = 1'b0;
            clear_clks = at_clock;
            if (u_m.state != S_QUIET) fail({label, ": no quiet state after the restart"});
            reports = u_m.clear_banks;
            quiet_clear = '0;
            count = 0;
            while (u_m.state == S_QUIET && count < 20) begin
                quiet_clear = quiet_clear | u_m.coef_clear;
                if (u_m.coef_clear[`ALP_FILT_FFE]) clear_clks = clear_clks + 1;
                @(negedge clk);
                count = count + 1;
            end
            expected = (at_clock < 4) ? {{(2 * `ALP_PAIRS) {1'b1}}, {(4 * `ALP_PAIRS) {1'b0}}} : '0;
            $display("[%0d] %s: quiet clears 0x%06h, pair A clear of %0d clocks", u_m.cycle, label, quiet_clear,
                     clear_clks);
            if (quiet_clear != expected) fail($sformatf("%s: quiet clears 0x%06h, expected 0x%06h", label,
                                                        quiet_clear, expected));
            expect_equal({label, ": banks reported"}, u_m.clear_banks - reports, $countones(expected));
            if (clear_clks < 4) fail($sformatf("%s: clear of %0d clocks", label, clear_clks));
            expect_equal({label, ": held loads"}, u_m.held_loads - loads, 1);
            u_m.cfg_use_loaded = 1'b0;
            u_m.cfg_held_valid = 1'b0;
        end
    endtask

    task automatic test_acq_restart_held;
        begin
            acq_restart_held(2);
            acq_restart_held(3);
            acq_restart_held(8);
        end
    endtask

    // Clears of each master bank from the present clock to W1
    integer bank_reports [0:`ALP_FILTERS-1];
    integer bank_report_clks [0:`ALP_FILTERS-1];
    integer bank_cuts [0:`ALP_FILTERS-1];

    // Follow the master's bank clears at negative edges from the present clock to its W1, and write CTRL with
    // RESTART in clock restart_at of them, counted from 1, with USE_LOADED set to loaded_next
    task automatic watch_quiet_clears(input string label, input integer restart_at, input reg loaded_next);
        integer count;
        integer run [0:`ALP_FILTERS-1];
        begin
            for (int i = 0; i < `ALP_FILTERS; i++) begin
                bank_reports[i]     = 0;
                bank_report_clks[i] = 0;
                bank_cuts[i]        = 0;
                run[i]              = 0;
            end
            count = 0;
            while (u_m.state != S_W1 && count < 10000) begin
                count = count + 1;
                for (int i = 0; i < `ALP_FILTERS; i++) begin
                    if (u_m.bank_cleared[i]) begin
                        bank_reports[i]     = bank_reports[i] + 1;
                        bank_report_clks[i] = run[i];
                    end else if (!u_m.coef_clear[i] && run[i] > 0) begin
                        bank_cuts[i] = bank_cuts[i] + 1;
                    end
                    run[i] = u_m.coef_clear[i] ? run[i] + 1 : 0;
                end
                if (count == restart_at) begin
                    u_m.cfg_use_loaded = loaded_next;
                    u_m.cfg_restart    = 1'b1;
                end else begin
                    u_m.cfg_restart = 1'b0;
                end
                @(negedge clk);
            end
            u_m.cfg_restart = 1'b0;
            if (u_m.state != S_W1) fail({label, ": master did not reach W1"});
        end
    endtask

    // Check that every bank was cleared once with a report, for exactly 8 clocks or for at least 8
    task automatic check_quiet_clears(input string label, input bit exact);
        integer reports;
        integer cuts;
        integer shortest;
        integer longest;
        integer bad;
        integer first_bad;
        begin
            reports   = 0;
            cuts      = 0;
            shortest  = 1000;
            longest   = 0;
            bad       = 0;
            first_bad = -1;
            for (int i = 0; i < `ALP_FILTERS; i++) begin
                if (bank_reports[i] != 1 || bank_cuts[i] != 0 || bank_report_clks[i] < 8 ||
                    (exact && bank_report_clks[i] != 8)) begin
                    bad = bad + 1;
                    if (first_bad < 0) first_bad = i;
                end
                reports  = reports + bank_reports[i];
                cuts     = cuts + bank_cuts[i];
                shortest = (bank_report_clks[i] < shortest) ? bank_report_clks[i] : shortest;
                longest  = (bank_report_clks[i] > longest) ? bank_report_clks[i] : longest;
            end
            $display("[%0d] %s: %0d bank reports, %0d cut clears, %0d to %0d clear clocks before a report", u_m.cycle,
                     label, reports, cuts, shortest, longest);
            if (bad != 0) begin
                fail($sformatf("%s: %0d banks without one whole clear and its report, first bank %0d with %0d %s",
                               label, bad, first_bad, bank_reports[first_bad],
                               $sformatf("reports, %0d cut clears", bank_cuts[first_bad])));
            end
        end
    endtask

    // Reset the master alone and enable it with held state marked valid
    task automatic start_master_held_valid(input reg loaded);
        begin
            u_m.cfg_link_en     = 1'b0;
            u_m.cfg_role_master = 1'b1;
            u_m.cfg_held_valid  = 1'b1;
            u_m.cfg_use_loaded  = loaded;
            u_m.rst_n = 1'b0;
            repeat (4) @(posedge clk);
            u_m.rst_n = 1'b1;
            repeat (3) @(posedge clk);
            u_m.cfg_link_en = 1'b1;
        end
    endtask

    // A restart into a loaded attempt in clock 2 to 10 of a full attempt's quiet-state clear, whose report comes
    // in clock 9. Clock 2 is the first that a second edge of RESTART can reach. The begun clear must run its
    // 8 clocks on every bank and report each, and the loaded attempt must clear nothing else.
    task automatic quiet_restart_held(input integer at_clock);
        string  label;
        integer loads;
        integer count;
        begin
            label = $sformatf("loaded restart in quiet clear clock %0d", at_clock);
            start_master_held_valid(1'b0);
            wait_state_m(S_W1, 5000);
            expect_equal({label, ": banks valid after the first quiet state"}, u_m.bank_valid,
                         {`ALP_FILTERS{1'b1}});

            // Restart into a full attempt, then into a loaded one
            @(negedge clk);
            u_m.cfg_restart = 1'b1;
            @(negedge clk);
            u_m.cfg_restart = 1'b0;
            count = 0;
            while (!(u_m.state == S_QUIET && u_m.coef_clear != 0) && count < 20) begin
                @(negedge clk);
                count = count + 1;
            end
            expect_equal({label, ": full attempt clears every bank"}, u_m.coef_clear, {`ALP_FILTERS{1'b1}});
            loads = u_m.held_loads;
            watch_quiet_clears(label, at_clock, 1'b1);
            check_quiet_clears(label, 1'b1);
            expect_equal({label, ": held loads"}, u_m.held_loads - loads, 1);
            expect_equal({label, ": attempt held in W1"}, u_m.u_seq.held_attempt, 1);
            expect_equal({label, ": banks valid in W1"}, u_m.bank_valid, {`ALP_FILTERS{1'b1}});
        end
    endtask

    task automatic test_quiet_restart_held;
        begin
            for (int at_clock = 2; at_clock <= 10; at_clock++) begin
                quiet_restart_held(at_clock);
            end
            u_m.cfg_use_loaded = 1'b0;
            u_m.cfg_held_valid = 1'b0;
        end
    endtask

    // A restart into a full attempt in the quiet state of a loaded attempt, at_clock clocks after its entry:
    // every bank is cleared and reported before W1. With bank 16 invalid the loaded attempt clears that bank
    // first, and a restart in that clear continues it.
    task automatic quiet_restart_full(input integer at_clock, input [`ALP_FILTERS-1:0] valid);
        string  label;
        integer loads;
        reg [`ALP_FILTERS-1:0] invalid;
        begin
            label = $sformatf("full restart %0d clocks into a loaded quiet state, banks valid 0x%06h", at_clock,
                              valid);
            invalid = ~valid;
            loads = u_m.held_loads;
            start_master_held_valid(1'b1);
            force u_m.bank_valid = valid;
            @(negedge clk);
            while (u_m.state != S_QUIET) @(negedge clk);
            expect_equal({label, ": loaded attempt clears the invalid banks"}, u_m.coef_clear, invalid);
            watch_quiet_clears(label, at_clock, 1'b0);
            release u_m.bank_valid;
            check_quiet_clears(label, 1'b0);
            expect_equal({label, ": held loads"}, u_m.held_loads - loads, 1);
            expect_equal({label, ": attempt held in W1"}, u_m.u_seq.held_attempt, 0);
        end
    endtask

    task automatic test_quiet_restart_full;
        begin
            quiet_restart_full(100, {`ALP_FILTERS{1'b1}});
            quiet_restart_full(300, {`ALP_FILTERS{1'b1}});
            quiet_restart_full(500, {`ALP_FILTERS{1'b1}});
            quiet_restart_full(3, 24'hfeffff);
            u_m.cfg_use_loaded = 1'b0;
            u_m.cfg_held_valid = 1'b0;
        end
    endtask

    // Kinds of change in the quiet state
    localparam integer CHANGE_MODE_SET = 0;
    localparam integer CHANGE_MODE_CLEAR = 1;
    localparam integer CHANGE_APB_RESET = 2;
    localparam integer CHANGE_APB_RESET_LINK = 3;

    // Clears of each master bank from its quiet entry until it leaves the quiet state
    integer clear_reports [0:`ALP_FILTERS-1];
    integer clear_shortest [0:`ALP_FILTERS-1];
    integer clear_cuts [0:`ALP_FILTERS-1];
    integer canc_gated_clks;
    integer quiet_clks;
    int     mode_clear_clocks [5] = '{6, 7, 8, 9, 100};
    int     relink_clocks [2] = '{3, 6};

    // Reset the master alone in the given mode, with every bank valid when preloaded is set
    task automatic reset_master_alone(input reg mode, input reg loaded, input reg preloaded);
        begin
            u_m.cfg_link_en     = 1'b0;
            u_m.cfg_role_master = 1'b1;
            u_m.cfg_mode_100tx  = mode;
            u_m.cfg_held_valid  = loaded;
            u_m.cfg_use_loaded  = loaded;
            u_m.rst_n = 1'b0;
            repeat (4) @(posedge clk);
            u_m.rst_n = 1'b1;
            if (preloaded) begin
                force u_m.bank_valid = {`ALP_FILTERS{1'b1}};
                @(posedge clk);
                release u_m.bank_valid;
            end
            repeat (3) @(posedge clk);
        end
    endtask

    // Enable the master and follow its bank clears from the quiet entry until it leaves the quiet state. The
    // change holds from clock change_at of the quiet state on, counted from 1: MODE_100TX set or cleared, or an
    // APB reset sampled at the end of that clock, after which CTRL returns to its reset value, and with
    // CHANGE_APB_RESET_LINK holds LINK_EN, ROLE_MASTER and USE_LOADED again from two clocks later.
    task automatic watch_quiet_change(input string label, input integer kind, input integer change_at);
        integer count;
        integer limit;
        integer run [0:`ALP_FILTERS-1];
        begin
            for (int i = 0; i < `ALP_FILTERS; i++) begin
                clear_reports[i]  = 0;
                clear_shortest[i] = 1000;
                clear_cuts[i]     = 0;
                run[i]            = 0;
            end
            canc_gated_clks = 0;
            count = 0;
            limit = 0;
            @(negedge clk);
            u_m.cfg_link_en = 1'b1;
            while (limit < 5000 && (count == 0 || u_m.state == S_QUIET)) begin
                @(posedge clk);
                #1;
                limit = limit + 1;
                if (count > 0 || u_m.state == S_QUIET) count = count + 1;

                // Apply the change in the clocks that first hold it
                if (count == change_at) begin
                    case (kind)
                        CHANGE_MODE_SET:   u_m.cfg_mode_100tx = 1'b1;
                        CHANGE_MODE_CLEAR: u_m.cfg_mode_100tx = 1'b0;
                        default:           u_m.apb_rst_n = 1'b0;
                    endcase
                end
                if ((kind == CHANGE_APB_RESET || kind == CHANGE_APB_RESET_LINK) && count == change_at + 1) begin
                    u_m.apb_rst_n        = 1'b1;
                    u_m.cfg_link_en      = 1'b0;
                    u_m.cfg_role_master  = 1'b0;
                    u_m.cfg_retrain_held = 1'b0;
                    u_m.cfg_use_loaded   = 1'b0;
                    u_m.cfg_held_valid   = 1'b0;
                    u_m.cfg_mode_100tx   = 1'b0;
                end
                if (kind == CHANGE_APB_RESET_LINK && count == change_at + 3) begin
                    u_m.cfg_link_en     = 1'b1;
                    u_m.cfg_role_master = 1'b1;
                    u_m.cfg_use_loaded  = 1'b1;
                end

                // Count the clocks of each clear, its reports and its cuts
                @(negedge clk);
                for (int i = 0; i < `ALP_FILTERS; i++) begin
                    if (u_m.bank_cleared[i]) begin
                        clear_reports[i]  = clear_reports[i] + 1;
                        clear_shortest[i] = (run[i] < clear_shortest[i]) ? run[i] : clear_shortest[i];
                    end else if (!u_m.coef_clear[i] && run[i] > 0) begin
                        clear_cuts[i] = clear_cuts[i] + 1;
                    end
                    run[i] = u_m.coef_clear[i] ? run[i] + 1 : 0;
                end
                if (u_m.canc_off && u_m.coef_clear[`ALP_FILT_FFE-1:0] != 0) canc_gated_clks = canc_gated_clks + 1;
            end
            quiet_clks = count;
            $display("[%0d] %s: left the quiet state for state %0d after %0d clocks, banks valid 0x%06h", u_m.cycle,
                     label, u_m.state, quiet_clks, u_m.bank_valid);
            if (u_m.state == S_QUIET) fail({label, ": master still in the quiet state"});
        end
    endtask

    // Check the banks first to last: reports within the given bounds, every report after 8 clocks of clear,
    // no cut clear, and no canceller clear under canc_off
    task automatic check_quiet_change(input string label, input integer first, input integer last,
                                      input integer fewest, input integer most);
        integer bad;
        integer first_bad;
        integer reports;
        begin
            bad       = 0;
            first_bad = -1;
            reports   = 0;
            for (int i = first; i <= last; i++) begin
                reports = reports + clear_reports[i];
                if (clear_reports[i] < fewest || clear_reports[i] > most || clear_cuts[i] != 0 ||
                    (clear_reports[i] > 0 && clear_shortest[i] < 8)) begin
                    bad = bad + 1;
                    if (first_bad < 0) first_bad = i;
                end
            end
            $display("[%0d] %s: banks %0d to %0d, %0d reports", u_m.cycle, label, first, last, reports);
            if (bad != 0) begin
                fail($sformatf("%s: %0d banks amiss, first bank %0d with %0d reports, shortest %0d, %0d cut clears",
                               label, bad, first_bad, clear_reports[first_bad], clear_shortest[first_bad],
                               clear_cuts[first_bad]));
            end
            expect_equal({label, ": canceller clear clocks under canc_off"}, canc_gated_clks, 0);
        end
    endtask

    // MODE_100TX set in clock 2 to 6 of a gigabit full clear: every bank is cleared 8 clocks and reported once.
    // MODE_100TX cleared in the last three clocks of a 100BASE-TX full clear of the equalizer banks, in the
    // clock of its report or long after it: every bank is cleared 8 clocks and reported before W1, the
    // canceller banks once.
    task automatic test_quiet_mode_change;
        string label;
        begin
            for (int at_clock = 2; at_clock <= 6; at_clock++) begin
                label = $sformatf("MODE_100TX set in quiet clock %0d", at_clock);
                reset_master_alone(1'b0, 1'b0, 1'b0);
                watch_quiet_change(label, CHANGE_MODE_SET, at_clock);
                check_quiet_change(label, 0, `ALP_FILTERS - 1, 1, 1);
                expect_equal({label, ": banks valid"}, u_m.bank_valid, {`ALP_FILTERS{1'b1}});
            end
            foreach (mode_clear_clocks[k]) begin
                label = $sformatf("MODE_100TX cleared in quiet clock %0d", mode_clear_clocks[k]);
                reset_master_alone(1'b1, 1'b0, 1'b1);
                watch_quiet_change(label, CHANGE_MODE_CLEAR, mode_clear_clocks[k]);
                check_quiet_change(label, 0, `ALP_FILT_FFE - 1, 1, 1);
                check_quiet_change(label, `ALP_FILT_FFE, `ALP_FILTERS - 1, 1, 2);
                expect_equal({label, ": master in W1"}, u_m.state, S_W1);
                expect_equal({label, ": banks valid"}, u_m.bank_valid, {`ALP_FILTERS{1'b1}});
            end
        end
    endtask

    // An APB reset sampled at the end of clock 2 to 9 of a loaded attempt's quiet state, which clears no bank:
    // no bank is cleared or reported, and the master is idle with every valid bit low. With LINK_EN,
    // ROLE_MASTER and USE_LOADED written again after the reset in clock 3 or 6, the attempt goes on, clears
    // every bank 8 clocks and reports each once before W1.
    task automatic test_quiet_valid_change;
        string label;
        begin
            for (int at_clock = 2; at_clock <= 9; at_clock++) begin
                label = $sformatf("APB reset in loaded quiet clock %0d", at_clock);
                reset_master_alone(1'b0, 1'b1, 1'b1);
                watch_quiet_change(label, CHANGE_APB_RESET, at_clock);
                check_quiet_change(label, 0, `ALP_FILTERS - 1, 0, 0);
                expect_equal({label, ": master idle"}, u_m.state, S_IDLE);
                // Idle 9 clocks after the quiet entry, or in the clock after LINK_EN falls when that is later
                if (quiet_clks > 10 && quiet_clks > at_clock + 2) begin
                    fail($sformatf("%s: idle in quiet clock %0d", label, quiet_clks));
                end
                repeat (2) @(posedge clk);
                expect_equal({label, ": banks valid"}, u_m.bank_valid, 0);
            end
            foreach (relink_clocks[k]) begin
                label = $sformatf("APB reset in loaded quiet clock %0d and LINK_EN again", relink_clocks[k]);
                reset_master_alone(1'b0, 1'b1, 1'b1);
                watch_quiet_change(label, CHANGE_APB_RESET_LINK, relink_clocks[k]);
                check_quiet_change(label, 0, `ALP_FILTERS - 1, 1, 1);
                expect_equal({label, ": master in W1"}, u_m.state, S_W1);
                expect_equal({label, ": attempt held in W1"}, u_m.u_seq.held_attempt, 1);
                expect_equal({label, ": banks valid"}, u_m.bank_valid, {`ALP_FILTERS{1'b1}});
            end
        end
    endtask

    // LINK_EN cleared in the master's acquisition after every pair started, and ROLE_MASTER, MODE_100TX or
    // RX_PAIR changed in the clear of a 100BASE-TX slave's receive pair: the pairs keep the values of their
    // start and stop with the run
    task automatic acq_master_write(input string label);
        integer count;
        integer idle_clks;
        integer clear_clks;
        begin
            start_both();
            count = 0;
            @(negedge clk);
            while (!(u_m.state == S_W2 && u_m.acq_status[7:4] == 4'hf && u_m.ffe_adapt != 0) && count < 60000) begin
                @(negedge clk);
                count = count + 1;
            end
            if (u_m.ffe_adapt == 0) fail({label, ": the master's pairs did not train"});
            repeat (5) @(negedge clk);
            u_m.cfg_link_en = 1'b0;
            follow_master_clear(label, 0, 20, clear_clks, idle_clks);
            expect_equal({label, ": clocks to idle"}, idle_clks, 1);
            expect_equal({label, ": clear clocks"}, clear_clks, 0);
        end
    endtask

    task automatic fx_slave_write(input string label, input reg mode, input [1:0] rx_pair, input reg role);
        integer count;
        begin
            u_m.cfg_role_master = 1'b1;
            u_m.cfg_force_en = 1'b1;
            u_m.cfg_force_window = 3'd5;
            u_s.cfg_mode_100tx = 1'b1;
            u_s.cfg_rx_pair = 2'd1;
            u_s.cfg_role_master = 1'b0;
            u_s.cfg_link_en = 1'b0;
            u_m.rst_n = 1'b0;
            u_s.rst_n = 1'b0;
            repeat (4) @(posedge clk);
            u_m.rst_n = 1'b1;
            u_s.rst_n = 1'b1;
            u_m.cfg_link_en = 1'b1;
            repeat (3000) @(posedge clk);
            u_s.cfg_link_en = 1'b1;
            count = 0;
            @(negedge clk);
            while (!(u_s.state == S_W1 && u_s.coef_clear[`ALP_FILT_FFE+1]) && count < 30000) begin
                @(negedge clk);
                count = count + 1;
            end
            if (!u_s.coef_clear[`ALP_FILT_FFE+1]) fail({label, ": no clear of the receive pair"});
            repeat (5) @(negedge clk);
            u_s.cfg_mode_100tx = mode;
            u_s.cfg_rx_pair = rx_pair;
            u_s.cfg_role_master = role;
            repeat (6) @(negedge clk);
            expect_equal({label, ": pairs active"}, u_s.acq_status[7:4], 4'b0010);
            expect_equal({label, ": pair B clear"}, u_s.coef_clear[`ALP_FILT_FFE+:4], 4'b0010);
            u_s.cfg_link_en = 1'b0;
            repeat (2) @(negedge clk);
            expect_equal({label, ": slave idle"}, u_s.seq_idle, 1);
            expect_equal({label, ": pairs active in idle"}, u_s.acq_status[7:4], 4'b0000);
            u_m.cfg_force_en = 1'b0;
            u_s.cfg_mode_100tx = 1'b0;
            u_s.cfg_rx_pair = 2'd1;
        end
    endtask

    task automatic test_acq_role_change;
        begin
            acq_master_write("master CTRL = ROLE_MASTER in training");
            fx_slave_write("100BASE-TX slave, MODE_100TX cleared", 1'b0, 2'd1, 1'b0);
            fx_slave_write("100BASE-TX slave, RX_PAIR 2", 1'b1, 2'd2, 1'b0);
            fx_slave_write("100BASE-TX slave, ROLE_MASTER set", 1'b1, 2'd1, 1'b1);
        end
    endtask

    // Case 2: a failed held attempt invalidates held state
    task automatic test_case_held_fail;
        integer clears;
        integer meas;
        integer offsets;
        begin
            u_m.cfg_retrain_held = 1'b1;
            u_s.cfg_retrain_held = 1'b1;
            start_both();
            wait_both_link(60000);
            hold_link(4000);
            clears  = u_m.clear_banks;
            meas    = u_m.meas_clks;
            offsets = u_m.acq_offset_clks;

            // Held attempt fails with the slave gone
            u_s.cfg_link_en = 1'b0;
            wait_restart_m(20000);
            wait_state_m(S_W1, 5000);
            expect_equal("held retrain clears no valid bank", u_m.clear_banks, clears);
            wait_restart_m(40000);
            expect_equal("failed held reason", u_m.last_reason, `ALP_RSN_W2_TIMEOUT);
            expect_equal("held attempt measures nothing", u_m.meas_clks, meas);
            expect_equal("held attempt runs no offset loop", u_m.acq_offset_clks, offsets);

            // Next attempt runs in full
            u_s.cfg_link_en = 1'b1;
            wait_state_m(S_W1, 5000);
            expect_equal("full attempt clears every bank", u_m.clear_banks, clears + `ALP_FILTERS);
            wait_both_link(80000);
            if (u_m.meas_clks <= meas) fail("full attempt did not measure");
            if (u_m.acq_offset_clks <= offsets) fail("full attempt ran no offset loop");
            expect_equal("full timers W3", (u_m.state_length[S_W3] + 15) / 16, u_m.cfg_t_w3);
        end
    endtask

    // Case 3: the first end in link sees the other's frames and keeps the link
    task automatic test_case_marker_quiet;
        begin
            u_s.mse_good_delay = 2500;
            start_both();
            wait_both_link(80000);
            hold_link(10000);
            if (u_m.markers_in_link + u_s.markers_in_link == 0) fail("no end saw a training frame in link");
            $display("[%0d] training frames seen in link: master %0d, slave %0d", u_m.cycle,
                     u_m.markers_in_link, u_s.markers_in_link);
            expect_equal("master restarts", u_m.restarts, 0);
            expect_equal("slave restarts", u_s.restarts, 0);
        end
    endtask

    // Case 4: slave W1 runs pair A on the common loop, then B to D on their offset loops, and retries a
    // pair B that fails once from 32 codes on
    task automatic test_case_slave_acq;
        integer count;
        reg     lead_alone;
        reg     offset_early;
        reg     offset_lead;
        reg     collapse_done;
        reg     start_before;
        begin
            u_s.acq_collapse = 4'b0010;
            start_both();
            wait_state_s(S_W1, 20000);
            count = 0;
            lead_alone = 1'b0;
            offset_early = 1'b0;
            offset_lead = 1'b0;
            collapse_done = 1'b0;
            start_before = 1'b0;
            while (u_s.state == S_W1 && count < 20000) begin
                if (u_s.tim_loop_run && start_before) lead_alone = (u_s.tim_common_mask == 4'b0001);
                start_before = u_s.tim_pair_start[0];
                if (u_s.tim_offset_run != 0 && u_s.acq_status[0] == 1'b0) offset_early = 1'b1;
                if (u_s.tim_offset_run[0]) offset_lead = 1'b1;
                if (u_s.tim_pair_retry[1] && !collapse_done) begin
                    collapse_done = 1'b1;
                    u_s.acq_collapse = 4'b0000;
                end
                @(posedge clk);
                count = count + 1;
            end
            if (!lead_alone) fail("slave pair A did not start alone on the common loop in the clock after its start");
            if (u_s.lead_loop_clks == 0) fail("the slave's common loop never ran in W1");
            if (offset_early) fail("an offset loop ran before pair A passed");
            if (offset_lead) fail("pair A ran an offset loop");
            expect_equal("slave retries", u_s.acq_retries, 1);
            expect_equal("slave pair starts", u_s.acq_starts, 5);
            expect_equal("slave common mask after W1", u_s.tim_common_mask, 4'b1111);
            wait_both_link(60000);
        end
    endtask

    // Case 5: after a reset, held state is used only when software loaded it
    task automatic test_case_preload_reset;
        integer meas;
        integer offsets;
        integer retries;
        integer clears;
        begin
            u_m.cfg_retrain_held = 1'b1;
            u_s.cfg_retrain_held = 1'b1;
            start_both();
            wait_both_link(60000);

            // Reset without loaded state: full attempt
            meas = u_m.meas_clks;
            offsets = u_m.acq_offset_clks;
            clears = u_m.clear_banks;
            reset_m();
            wait_both_link(80000);
            if (u_m.meas_clks <= meas) fail("attempt after reset did not measure");
            if (u_m.acq_offset_clks <= offsets) fail("attempt after reset ran no offset loop");
            expect_equal("banks cleared after reset", u_m.clear_banks, clears + `ALP_FILTERS);

            // Reset with software-loaded state and preloaded banks
            u_m.cfg_use_loaded = 1'b1;
            u_m.cfg_held_valid = 1'b1;
            meas = u_m.meas_clks;
            offsets = u_m.acq_offset_clks;
            retries = u_m.acq_retries;
            clears = u_m.clear_banks;
            u_m.rst_n = 1'b0;
            repeat (4) @(posedge clk);
            u_m.rst_n = 1'b1;
            force u_m.bank_valid = {`ALP_FILTERS{1'b1}};
            wait_both_link(80000);
            release u_m.bank_valid;
            expect_equal("held loads", u_m.held_loads, 1);
            expect_equal("loaded attempt measures nothing", u_m.meas_clks, meas);
            expect_equal("loaded attempt runs no offset loop", u_m.acq_offset_clks, offsets);
            expect_equal("loaded attempt retries no code", u_m.acq_retries, retries);
            expect_equal("loaded attempt clears nothing", u_m.clear_banks, clears);
        end
    endtask

    // Case 2 with loaded state: a failed loaded attempt is not repeated
    task automatic test_case_loaded_fail;
        integer clears;
        integer meas;
        begin
            u_m.cfg_role_master = 1'b1;
            u_m.cfg_use_loaded = 1'b1;
            u_m.cfg_held_valid = 1'b1;
            u_m.rst_n = 1'b0;
            repeat (4) @(posedge clk);
            u_m.rst_n = 1'b1;
            force u_m.bank_valid = {`ALP_FILTERS{1'b1}};
            u_m.cfg_link_en = 1'b1;
            wait_state_m(S_W1, 5000);
            expect_equal("held loads", u_m.held_loads, 1);
            expect_equal("loaded attempt clears nothing", u_m.clear_banks, 0);
            clears = u_m.clear_banks;
            meas = u_m.meas_clks;
            wait_restart_m(40000);
            expect_equal("failed loaded reason", u_m.last_reason, `ALP_RSN_W2_TIMEOUT);
            wait_state_m(S_W1, 5000);
            release u_m.bank_valid;
            expect_equal("no second load", u_m.held_loads, 1);
            expect_equal("next attempt clears every bank", u_m.clear_banks, clears + `ALP_FILTERS);
            repeat (100) @(posedge clk);
            if (u_m.meas_clks <= meas) fail("next attempt did not measure its echo");

            // Software marks the loaded state valid again
            u_m.cfg_held_valid = 1'b0;
            repeat (2) @(posedge clk);
            u_m.cfg_held_valid = 1'b1;
            wait_restart_m(40000);
            wait_state_m(S_W1, 5000);
            expect_equal("load after held valid is set again", u_m.held_loads, 2);
        end
    endtask

    // Case 6: short retrain after the master's acknowledgement
    task automatic test_case_short(input bit master_held);
        begin
            u_m.cfg_retrain_held = master_held;
            u_s.cfg_retrain_held = 1'b1;
            start_both();
            wait_both_link(60000);
            hold_link(4000);
            software_restart_both();
            wait_state_m(S_W1, 5000);
            wait_both_link(80000);
            expect_equal("master W1 length", (u_m.state_length[S_W1] + 15) / 16, u_m.cfg_t_w1);
            if (master_held) begin
                if (u_s.short_flag_clks == 0) fail("slave sent no short flag");
                if (u_m.short_flag_clks == 0) fail("master sent no acknowledgement");
                expect_equal("master W3 length", (u_m.state_length[S_W3] + 15) / 16, u_m.cfg_t_w3 >> 1);
                expect_equal("master W4 length", (u_m.state_length[S_W4] + 15) / 16, u_m.cfg_t_w4 >> 1);
                expect_equal("slave W4 length", (u_s.state_length[S_W4] + 15) / 16, u_s.cfg_t_w4 >> 1);
            end else begin
                expect_equal("master acknowledgement clocks", u_m.short_flag_clks, 0);
                expect_equal("master W3 length", (u_m.state_length[S_W3] + 15) / 16, u_m.cfg_t_w3);
                expect_equal("slave W4 length", (u_s.state_length[S_W4] + 15) / 16, u_s.cfg_t_w4);
            end
            hold_link(8000);
        end
    endtask

    // Short reset of one end in link: both retrain
    task automatic test_reset_in_link(input bit master_end);
        integer m_links;
        integer s_links;
        begin
            start_both();
            wait_both_link(60000);
            hold_link(8000);
            m_links = u_m.links;
            s_links = u_s.links;
            if (master_end) reset_m(); else reset_s();
            // Lose the far energy within the quiet time of the reset end
            if (master_end) wait_restart_s(u_m.cfg_t_quiet * 16); else wait_restart_m(u_s.cfg_t_quiet * 16);
            $display("[%0d] other end restarted with reason %0d", u_m.cycle,
                     master_end ? u_s.last_reason : u_m.last_reason);
            expect_equal("other end reason", master_end ? u_s.last_reason : u_m.last_reason, `ALP_RSN_ENERGY);
            wait_both_link(100000);
            if (u_m.links != m_links + 1 || u_s.links != s_links + 1) begin
                fail($sformatf("both ends did not retrain once: master %0d to %0d, slave %0d to %0d",
                               m_links, u_m.links, s_links, u_s.links));
            end
            hold_link(8000);
        end
    endtask

    // Link drop with stale coefficients: held retrain clears only invalid banks
    task automatic test_stale_retrain;
        integer clears;
        begin
            u_m.cfg_retrain_held = 1'b1;
            u_s.cfg_retrain_held = 1'b1;
            start_both();
            wait_both_link(60000);
            hold_link(4000);
            clears = u_m.clear_banks;
            force u_m.bank_valid = 24'hfeffff;
            u_m.inject_marker = 1'b1;
            @(posedge clk);
            u_m.inject_marker = 1'b0;
            wait_state_m(S_W1, 20000);
            release u_m.bank_valid;
            expect_equal("invalid banks cleared", u_m.clear_banks, clears + 1);
            wait_both_link(80000);
            hold_link(8000);
        end
    endtask

    // An APB reset of the master in a held link ends its held state, so its next attempt runs in full
    task automatic test_apb_reset_held;
        integer clears;
        integer meas;
        integer offsets;
        begin
            u_m.cfg_retrain_held = 1'b1;
            u_s.cfg_retrain_held = 1'b1;
            start_both();
            wait_both_link(60000);
            hold_link(4000);
            clears  = u_m.clear_banks;
            meas    = u_m.meas_clks;
            offsets = u_m.acq_offset_clks;

            apb_reset_m();
            repeat (20) @(posedge clk);
            expect_equal("master idle after its APB reset", u_m.state, S_IDLE);
            expect_equal("master banks valid after its APB reset", u_m.bank_valid, 0);

            // Software enables the master again with RETRAIN_HELD
            u_m.cfg_role_master  = 1'b1;
            u_m.cfg_retrain_held = 1'b1;
            u_m.cfg_link_en      = 1'b1;
            wait_state_m(S_W1, 5000);
            expect_equal("attempt after the APB reset held", u_m.u_seq.held_attempt, 0);
            expect_equal("attempt after the APB reset clears every bank", u_m.clear_banks, clears + `ALP_FILTERS);
            wait_both_link(100000);
            if (u_m.meas_clks <= meas) fail("attempt after the APB reset did not measure");
            if (u_m.acq_offset_clks <= offsets) fail("attempt after the APB reset ran no offset loop");
            expect_equal("master acknowledgement clocks", u_m.short_flag_clks, 0);
            expect_equal("master W3 length", (u_m.state_length[S_W3] + 15) / 16, u_m.cfg_t_w3);
            hold_link(8000);
        end
    endtask

    // Leave the link at both ends and wait in idle, as CTRL writes that clear LINK_EN do
    task automatic idle_both;
        begin
            u_m.cfg_link_en = 1'b0;
            u_s.cfg_link_en = 1'b0;
            wait_state_m(S_IDLE, 100);
            wait_state_s(S_IDLE, 100);
        end
    endtask

    // Check that an end's attempt after a change runs in full, from its W1 entry on
    task automatic expect_full_attempt(input string label, input bit held, input integer expected_clears,
                                       input integer clears);
        begin
            expect_equal({label, " attempt held"}, held, 0);
            expect_equal({label, " banks cleared"}, clears, expected_clears);
        end
    endtask

    // A 100BASE-TX link with RETRAIN_HELD, then a gigabit attempt with RETRAIN_HELD, which must run in full
    task automatic test_held_mode_change;
        integer m_clears;
        integer s_clears;
        integer m_meas;
        integer s_meas;
        integer m_offsets;
        integer s_offsets;
        begin
            u_m.cfg_mode_100tx   = 1'b1;
            u_s.cfg_mode_100tx   = 1'b1;
            u_m.cfg_rx_pair      = 2'd1;
            u_s.cfg_rx_pair      = 2'd1;
            u_m.cfg_retrain_held = 1'b1;
            u_s.cfg_retrain_held = 1'b1;
            start_both();
            wait_both_link(60000);
            hold_link(2000);

            // CTRL = ROLE_MASTER at the master and 0 at the slave
            u_m.cfg_mode_100tx   = 1'b0;
            u_s.cfg_mode_100tx   = 1'b0;
            u_m.cfg_retrain_held = 1'b0;
            u_s.cfg_retrain_held = 1'b0;
            idle_both();
            expect_equal("master banks valid after the 100BASE-TX link", u_m.bank_valid, 24'hff0000);
            expect_equal("slave banks valid after the 100BASE-TX link", u_s.bank_valid, 24'hff0000);
            repeat (1024) @(posedge clk);
            m_clears  = u_m.clear_banks;
            s_clears  = u_s.clear_banks;
            m_meas    = u_m.meas_clks;
            s_meas    = u_s.meas_clks;
            m_offsets = u_m.acq_offset_clks;
            s_offsets = u_s.acq_offset_clks;

            // CTRL = LINK_EN | RETRAIN_HELD, with ROLE_MASTER at the master
            u_m.cfg_retrain_held = 1'b1;
            u_s.cfg_retrain_held = 1'b1;
            u_m.cfg_link_en      = 1'b1;
            u_s.cfg_link_en      = 1'b1;
            wait_state_m(S_W1, 5000);
            expect_full_attempt("master gigabit", u_m.u_seq.held_attempt, m_clears + `ALP_FILTERS, u_m.clear_banks);
            wait_state_s(S_W1, 20000);
            expect_full_attempt("slave gigabit", u_s.u_seq.held_attempt, s_clears + `ALP_FILTERS, u_s.clear_banks);
            wait_both_link(100000);
            if (u_m.meas_clks <= m_meas || u_s.meas_clks <= s_meas) fail("gigabit attempt did not measure");
            if (u_m.acq_offset_clks <= m_offsets || u_s.acq_offset_clks <= s_offsets) begin
                fail("gigabit attempt ran no offset loop");
            end
            expect_equal("short flag clocks", u_m.short_flag_clks + u_s.short_flag_clks, 0);
            expect_equal("master W3 length in units", (u_m.state_length[S_W3] + 15) / 16, u_m.cfg_t_w3);
            hold_link(8000);
        end
    endtask

    // A gigabit link with RETRAIN_HELD, then an attempt with the roles swapped in the write that enables the
    // link, which must run in full
    task automatic test_held_role_change;
        integer m_clears;
        integer s_clears;
        integer m_meas;
        integer s_meas;
        begin
            u_m.cfg_retrain_held = 1'b1;
            u_s.cfg_retrain_held = 1'b1;
            start_both();
            wait_both_link(60000);
            hold_link(4000);
            idle_both();
            repeat (1024) @(posedge clk);
            m_clears = u_m.clear_banks;
            s_clears = u_s.clear_banks;
            m_meas   = u_m.meas_clks;
            s_meas   = u_s.meas_clks;

            // The former slave leads as master from here on
            u_m.cfg_role_master = 1'b0;
            u_s.cfg_role_master = 1'b1;
            u_m.cfg_link_en     = 1'b1;
            u_s.cfg_link_en     = 1'b1;
            wait_state_s(S_W1, 5000);
            expect_full_attempt("new master", u_s.u_seq.held_attempt, s_clears + `ALP_FILTERS, u_s.clear_banks);
            wait_state_m(S_W1, 20000);
            expect_full_attempt("new slave", u_m.u_seq.held_attempt, m_clears + `ALP_FILTERS, u_m.clear_banks);
            wait_both_link(100000);
            if (u_m.meas_clks <= m_meas || u_s.meas_clks <= s_meas) fail("attempt in the new roles did not measure");
            expect_equal("short flag clocks", u_m.short_flag_clks + u_s.short_flag_clks, 0);
            expect_equal("new master W3 length in units", (u_s.state_length[S_W3] + 15) / 16, u_s.cfg_t_w3);
            hold_link(8000);
        end
    endtask

    // A 100BASE-TX held retrain on the same receive pair keeps its state, and one after a change of RX_PAIR
    // in link runs in full
    task automatic test_held_rx_pair_change;
        integer m_clears;
        integer s_clears;
        integer m_meas;
        integer s_meas;
        begin
            u_m.cfg_mode_100tx   = 1'b1;
            u_s.cfg_mode_100tx   = 1'b1;
            u_m.cfg_rx_pair      = 2'd1;
            u_s.cfg_rx_pair      = 2'd1;
            u_m.cfg_retrain_held = 1'b1;
            u_s.cfg_retrain_held = 1'b1;
            start_both();
            wait_both_link(60000);
            hold_link(2000);

            // Retrain on the same pair, held
            m_clears = u_m.clear_banks;
            s_clears = u_s.clear_banks;
            m_meas   = u_m.meas_clks;
            s_meas   = u_s.meas_clks;
            software_restart_both();
            wait_state_m(S_W1, 20000);
            wait_state_s(S_W1, 20000);
            expect_equal("master retrain on pair B held", u_m.u_seq.held_attempt, 1);
            expect_equal("slave retrain on pair B held", u_s.u_seq.held_attempt, 1);
            wait_both_link(60000);
            expect_equal("held retrain banks cleared", u_m.clear_banks + u_s.clear_banks, m_clears + s_clears);
            expect_equal("held retrain measurement clocks", u_m.meas_clks + u_s.meas_clks, m_meas + s_meas);
            hold_link(2000);

            // Move both ends to pair C in link, then retrain
            u_m.cfg_rx_pair = 2'd2;
            u_s.cfg_rx_pair = 2'd2;
            repeat (100) @(posedge clk);
            m_clears = u_m.clear_banks;
            s_clears = u_s.clear_banks;
            software_restart_both();
            wait_state_m(S_W1, 20000);
            expect_full_attempt("master on pair C", u_m.u_seq.held_attempt, m_clears + 8, u_m.clear_banks);
            wait_state_s(S_W1, 20000);
            expect_full_attempt("slave on pair C", u_s.u_seq.held_attempt, s_clears + 8, u_s.clear_banks);
            wait_both_link(60000);
            hold_link(8000);
        end
    endtask

    // Force mode holds a window
    task automatic test_force;
        begin
            u_m.cfg_role_master = 1'b1;
            u_m.cfg_force_en = 1'b1;
            u_m.cfg_force_window = 3'd3;
            u_m.rst_n = 1'b0;
            repeat (4) @(posedge clk);
            u_m.rst_n = 1'b1;
            u_m.cfg_link_en = 1'b1;
            wait_state_m(S_W3, 5000);
            repeat (u_m.cfg_t_w3 * 16 * 3) @(posedge clk);
            expect_equal("forced state", u_m.state, S_W3);
            expect_equal("forced restarts", u_m.restarts, 0);
            expect_equal("forced gear", u_m.gear, 3);
            if (u_m.ec_adapt != 4'hf || u_m.tx_mode != `ALP_TXM_TRAIN) fail("forced W3 outputs");
            if (u_m.rx_far_silent != 4'hf || !u_m.dc_hold || !u_m.gain_hold || u_m.ffe_adapt != 0) begin
                fail("forced W3 holds");
            end
            u_m.cfg_force_window = 3'd5;
            u_m.cfg_force_en = 1'b0;
            wait_restart_m(10);
            expect_equal("leave force reason", u_m.last_reason, `ALP_RSN_SOFTWARE);
            u_m.cfg_force_en = 1'b1;
            wait_restart_m(10);
            wait_state_m(S_LINK, 5000);
            repeat (20000) @(posedge clk);
            expect_equal("forced link state", u_m.state, S_LINK);
            expect_equal("forced link restarts", u_m.restarts, 2);
        end
    endtask

    // Cable diagnostic
    task automatic diag_pass(input integer pass);
        integer count;
        string  label;
        begin
            label = $sformatf("diag pass %0d", pass);
            @(posedge clk);
            expect_equal({label, " clears"}, u_m.coef_clear, 24'hffffff);
            expect_equal({label, " extension"}, {u_m.diag_ext, u_m.tx_ext_en, u_m.tx_ext_pair},
                         {pass == 2, pass == 2, 2'd2});
            expect_equal({label, " PGA"}, {u_m.pga_manual_en, u_m.pga_manual}, {1'b1, 5'd3});
            expect_equal({label, " tx silent while the lines fill"}, u_m.tx_mode, `ALP_TXM_SILENT);

            // Train once the extension and the line hold the history of the pass
            count = 1;
            while (u_m.ec_adapt == 0 && count < 1000) begin
                @(posedge clk);
                count = count + 1;
            end
            if (count < 80) fail($sformatf("%s trains %0d clocks after its start", label, count));
            $display("[%0d] %s: training after %0d clocks", u_m.cycle, label, count);
            repeat (2) @(posedge clk);
            expect_equal({label, " tx silence"}, u_m.tx_silence, 4'b1011);
            expect_equal({label, " ec adapt"}, u_m.ec_adapt, 4'b0100);
            expect_equal({label, " next adapt"}, u_m.next_adapt, (pass == 2) ? 4'b0100 : 4'b0000);
            expect_equal({label, " tx mode"}, u_m.tx_mode, `ALP_TXM_TRAIN);
            expect_equal({label, " far silent"}, u_m.rx_far_silent, 4'hf);
            expect_equal({label, " dc hold"}, u_m.dc_hold, 1);
            expect_equal({label, " gain hold"}, u_m.gain_hold, 1);

            // One snapshot request per pass, and a completion only for the last
            count = 0;
            while (!u_m.diag_snap_req && count < 10000) begin
                @(posedge clk);
                count = count + 1;
            end
            if (!u_m.diag_snap_req) fail($sformatf("%s asked for no snapshot", label));
            count = 0;
            while (!u_m.diag_done && count < 1000) begin
                @(posedge clk);
                count = count + 1;
            end
            expect_equal({label, " result"}, u_m.diag_result, pass == 2);
        end
    endtask

    task automatic test_diag;
        integer count;
        integer clears;
        begin
            u_m.cfg_role_master = 1'b1;
            u_m.rst_n = 1'b0;
            repeat (4) @(posedge clk);
            u_m.rst_n = 1'b1;

            // Let the slave's output from before its reset leave the line
            repeat (24) @(posedge clk);
            expect_equal("extension and PGA from the registers", {u_m.tx_ext_en, u_m.tx_ext_pair,
                         u_m.pga_manual_en, u_m.pga_manual}, {1'b1, 2'd1, 1'b0, 5'd20});
            clears = u_m.agc_clear_count;
            u_m.cfg_diag_start = 1'b1;
            @(posedge clk);
            u_m.cfg_diag_start = 1'b0;
            @(posedge clk);
            if (!u_m.diag_busy) fail("diagnostic did not start");
            diag_pass(1);
            expect_equal("AGC cleared once at the start", u_m.agc_clear_count - clears, 1);
            @(posedge clk);
            if (u_m.state != S_DIAG) fail("diagnostic left after its first pass");
            diag_pass(2);
            wait_state_m(S_IDLE, 10000);
            expect_equal("seq idle after diag", u_m.seq_idle, 1);
            expect_equal("gain hold after diag", u_m.gain_hold, 0);
            u_m.cfg_diag_pga = 5'd9;
            repeat (2) @(posedge clk);
            expect_equal("extension back and PGA held after diag", {u_m.tx_ext_en, u_m.tx_ext_pair,
                         u_m.pga_manual_en, u_m.pga_manual}, {1'b1, 2'd1, 1'b1, 5'd3});

            // A completion without the end of its scan, as after a reset, ends the diagnostic
            u_m.diag_abort = 1'b1;
            u_m.cfg_diag_start = 1'b1;
            @(posedge clk);
            u_m.cfg_diag_start = 1'b0;
            count = 0;
            while (!u_m.diag_done && count < 20000) begin
                @(posedge clk);
                count = count + 1;
            end
            expect_equal("aborted first pass completes", u_m.diag_result, 1);
            repeat (2) @(posedge clk);
            expect_equal("aborted first pass returns to idle", u_m.state, S_IDLE);
            u_m.diag_abort = 1'b0;

            // No completion: the timeout returns to idle
            u_m.diag_never = 1'b1;
            u_m.cfg_diag_start = 1'b1;
            @(posedge clk);
            u_m.cfg_diag_start = 1'b0;
            repeat (3) @(posedge clk);
            count = 0;
            while (u_m.state != S_IDLE && count < 20000) begin
                @(posedge clk);
                count = count + 1;
            end
            expect_equal("diag timeout returns to idle", u_m.state, S_IDLE);
            if (count < (u_m.cfg_t_w3 + u_m.cfg_t_ready - 2) * 16) fail("diag timeout too early");

            // The next attempt clears the AGC and gives the PGA back
            expect_equal("PGA of the last diagnostic held", u_m.pga_manual, 5'd9);
            u_m.cfg_link_en = 1'b1;
            count = 0;
            while (!u_m.agc_clear && count < 100) begin
                @(posedge clk);
                count = count + 1;
            end
            repeat (2) @(posedge clk);
            expect_equal("PGA back at the next attempt", {u_m.pga_manual_en, u_m.pga_manual}, {1'b0, 5'd20});
            u_m.cfg_link_en = 1'b0;
        end
    endtask

    // A diagnostic start in 100BASE-TX mode is refused with a completion in its own clock and no scan,
    // in idle and in a running attempt
    task automatic diag_refused(input string label);
        integer results;
        integer count;
        begin
            @(negedge clk);
            u_m.cfg_diag_start = 1'b1;
            results = 0;
            count = 0;
            #1;
            if (u_m.diag_result) results = results + 1;
            @(negedge clk);
            u_m.cfg_diag_start = 1'b0;
            expect_equal({label, ": completion in the clock of the start"}, results, 1);
            repeat (400) begin
                if (u_m.diag_result) results = results + 1;
                if (u_m.diag_busy || u_m.diag_snap_req || u_m.state == S_DIAG) count = count + 1;
                @(negedge clk);
            end
            expect_equal({label, ": completions"}, results, 1);
            expect_equal({label, ": clocks of diagnostic activity"}, count, 0);
        end
    endtask

    task automatic test_diag_100tx;
        integer clears;
        begin
            u_m.cfg_mode_100tx = 1'b1;
            u_m.rst_n = 1'b0;
            repeat (4) @(posedge clk);
            u_m.rst_n = 1'b1;

            // Let the scan model's completion from before the reset pass
            repeat (400) @(posedge clk);
            clears = u_m.clear_banks;
            diag_refused("idle");
            expect_equal("idle: banks cleared", u_m.clear_banks, clears);
            expect_equal("idle: state", u_m.state, S_IDLE);
            expect_equal("idle: transmitter", u_m.tx_mode, `ALP_TXM_SILENT);

            u_m.cfg_link_en = 1'b1;
            wait_state_m(S_LISTEN, 5000);
            diag_refused("listening");
            expect_equal("listening: state", u_m.state, S_LISTEN);
        end
    endtask

    // An APB reset in a cable diagnostic returns the sequencer to idle, silent, once a clear that has begun
    // has been reported
    task automatic test_apb_reset_diag;
        integer count;
        integer clears;
        integer clear_clks;
        integer snaps;
        begin
            u_m.cfg_role_master = 1'b1;
            u_m.rst_n = 1'b0;
            repeat (4) @(posedge clk);
            u_m.rst_n = 1'b1;
            repeat (24) @(posedge clk);

            // Reset while the first pass trains
            @(negedge clk);
            u_m.cfg_diag_start = 1'b1;
            @(negedge clk);
            u_m.cfg_diag_start = 1'b0;
            count = 0;
            while (u_m.ec_adapt == 0 && count < 1000) begin
                @(negedge clk);
                count = count + 1;
            end
            if (u_m.ec_adapt == 0) fail("diagnostic did not train");
            repeat (300) @(negedge clk);
            apb_reset_m();
            count = 2;
            while (u_m.state != S_IDLE && count < 100) begin
                @(negedge clk);
                count = count + 1;
            end
            $display("[%0d] idle %0d clocks after the APB reset began, in training", u_m.cycle, count);
            if (count > 4) fail($sformatf("idle %0d clocks after the APB reset in training", count));
            snaps = 0;
            repeat (3000) begin
                if (u_m.diag_snap_req) snaps = snaps + 1;
                if (u_m.state != S_IDLE || u_m.tx_mode != `ALP_TXM_SILENT || u_m.ec_adapt != 0) count = -1000000;
                @(negedge clk);
            end
            if (count < 0) fail("sequencer left idle or transmitted after the APB reset");
            expect_equal("snapshot requests after the APB reset", snaps, 0);
            expect_equal("seq idle after the APB reset", u_m.seq_idle, 1);

            // Reset in the first clock of a pass's bank clear
            clears = u_m.clear_banks;
            u_m.cfg_diag_start = 1'b1;
            @(negedge clk);
            u_m.cfg_diag_start = 1'b0;
            while (u_m.coef_clear == 0) @(negedge clk);
            clear_clks = 0;
            count = 0;
            fork
                apb_reset_m();
            join_none
            while (u_m.state != S_IDLE && count < 100) begin
                if (u_m.coef_clear != 0) clear_clks = clear_clks + 1;
                @(negedge clk);
                count = count + 1;
            end
            $display("[%0d] idle %0d clocks after the clear began, clear held %0d clocks", u_m.cycle, count,
                     clear_clks);
            expect_equal("clear held through the APB reset", clear_clks, 8);
            expect_equal("clocks from the clear to idle", count, 9);
            expect_equal("banks reported cleared", u_m.clear_banks, clears + `ALP_FILTERS);
            repeat (3000) begin
                if (u_m.state != S_IDLE || u_m.tx_mode != `ALP_TXM_SILENT) count = -1000000;
                @(negedge clk);
            end
            if (count < 0) fail("sequencer left idle or transmitted after the APB reset in the clear");
        end
    endtask

    // 100BASE-TX mode on one pair
    task automatic test_mode100;
        begin
            u_m.cfg_role_master = 1'b1;
            u_m.cfg_force_en = 1'b1;
            u_m.cfg_force_window = 3'd5;
            u_s.cfg_mode_100tx = 1'b1;
            u_s.cfg_rx_pair = 2'd1;
            u_s.cfg_role_master = 1'b0;
            u_m.rst_n = 1'b0;
            u_s.rst_n = 1'b0;
            repeat (4) @(posedge clk);
            u_m.rst_n = 1'b1;
            u_s.rst_n = 1'b1;
            u_m.cfg_link_en = 1'b1;
            repeat (3000) @(posedge clk);
            u_s.cfg_link_en = 1'b1;
            wait_state_s(S_LINK, 30000);
            if (u_s.path != " 1 2 3 8") fail($sformatf("100TX path%s", u_s.path));
            expect_equal("100TX canc_off", u_s.canc_off, 1);
            expect_equal("100TX ffe adapt", u_s.ffe_adapt, 4'b0010);
            expect_equal("100TX ec adapt", u_s.ec_adapt, 4'b0000);
            expect_equal("100TX banks cleared", u_s.clear_banks, 8);
            repeat (10000) @(posedge clk);
            expect_equal("100TX restarts", u_s.restarts, 0);
        end
    endtask

    // Two build T ends in 100BASE-TX: the master sends PCS data from its listening state on, and the
    // slave once its receive pair has passed
    task automatic test_mode100_b2b;
        integer count;
        integer early_data;
        integer slave_early;
        integer loop_clks;
        begin
            u_m.cfg_mode_100tx = 1'b1;
            u_m.cfg_rx_pair = 2'd1;
            u_s.cfg_mode_100tx = 1'b1;
            u_s.cfg_rx_pair = 2'd1;
            start_both();
            count = 0;
            early_data = 0;
            slave_early = 0;
            loop_clks = 0;
            while (!(u_m.state == S_LINK && u_s.state == S_LINK) && count < 60000) begin
                @(posedge clk);
                count = count + 1;
                if ((u_m.state == S_LISTEN || u_m.state == S_W1) && m_tx_mode != `ALP_TXM_DATA) begin
                    early_data = early_data + 1;
                end
                if (u_m.state == S_QUIET && m_tx_mode != `ALP_TXM_SILENT) fail("100TX master sends in its quiet state");
                if (u_s.state == S_W1 && u_s.acq_status[12] && s_tx_mode == `ALP_TXM_DATA) begin
                    slave_early = slave_early + 1;
                end
                if (u_s.state != S_LINK && !(u_s.state == S_W1 && u_s.acq_status[12]) &&
                    s_tx_mode != `ALP_TXM_SILENT) begin
                    fail("100TX slave sends before its receive pair passed");
                end
                if (u_m.tim_loop_run) loop_clks = loop_clks + 1;
            end
            if (u_m.state != S_LINK || u_s.state != S_LINK) fail("100TX ends did not both reach the link");
            repeat (2) @(posedge clk);
            expect_equal("100TX master clocks without data while listening and acquiring", early_data, 0);
            if (slave_early == 0) fail("100TX slave sent nothing in W1 after its pair passed");
            $display("tb_seq: 100TX slave sent %0d clocks of data in W1", slave_early);
            expect_equal("100TX master common loop clocks", loop_clks, 0);
            if (u_m.path != " 1 2 3 8") fail($sformatf("100TX master path%s", u_m.path));
            if (u_s.path != " 1 2 3 8") fail($sformatf("100TX slave path%s", u_s.path));
            expect_equal("100TX master ffe adapt", u_m.ffe_adapt, 4'b0010);
            expect_equal("100TX master data in link", m_tx_mode, `ALP_TXM_DATA);
            expect_equal("100TX slave data in link", s_tx_mode, `ALP_TXM_DATA);
            repeat (10000) @(posedge clk);
            expect_equal("100TX master restarts", u_m.restarts, 0);
            expect_equal("100TX slave restarts", u_s.restarts, 0);
        end
    endtask

    initial begin
        if (!$value$plusargs("test=%s", test_name)) begin
            test_name = "link";
        end
        $display("tb_seq: running %s", test_name);
        repeat (2) @(posedge clk);
        case (test_name)
            "link":            test_link();
            "ready_master_last": test_ready(1'b1);
            "ready_slave_last": test_ready(1'b0);
            "timeout_energy":  test_timeout_energy();
            "timeout_w1":      test_timeout_w1();
            "acq_fail_slave":  test_acq_fail_slave();
            "acq_fail_master": test_acq_fail_master(1'b0);
            "acq_dead_master": test_acq_fail_master(1'b1);
            "acq_fail_master_then_slave": test_acq_fail_master_then_slave();
            "acq_fail_master_stuck": test_acq_fail_master_stuck();
            "timeout_w2":      test_timeout_w2();
            "timeout_ready":   test_timeout_ready();
            "timeout_skew":    test_timeout_deskew(1'b1);
            "timeout_marker":  test_timeout_deskew(1'b0);
            "ready_energy":    test_ready_energy();
            "monitor_mse":     test_monitor_mse();
            "monitor_marker":  test_monitor_marker();
            "monitor_stuck":   test_monitor_stuck();
            "software":        test_software();
            "w3_energy":       test_w3_energy();
            "quiet":           test_quiet();
            "link_off_in_clear": test_link_off_in_clear();
            "acq_link_off":    test_acq_link_off();
            "acq_restart_held": test_acq_restart_held();
            "acq_role_change": test_acq_role_change();
            "quiet_restart_held": test_quiet_restart_held();
            "quiet_restart_full": test_quiet_restart_full();
            "quiet_mode_change": test_quiet_mode_change();
            "quiet_valid_change": test_quiet_valid_change();
            "case_held_fail":  test_case_held_fail();
            "case_marker_quiet": test_case_marker_quiet();
            "case_slave_acq": test_case_slave_acq();
            "case_preload_reset": test_case_preload_reset();
            "case_loaded_fail": test_case_loaded_fail();
            "case_short":      test_case_short(1'b1);
            "case_short_one_side": test_case_short(1'b0);
            "reset_master_in_link": test_reset_in_link(1'b1);
            "reset_slave_in_link": test_reset_in_link(1'b0);
            "stale_retrain":   test_stale_retrain();
            "force":           test_force();
            "diag":            test_diag();
            "apb_reset_held":  test_apb_reset_held();
            "held_mode_change": test_held_mode_change();
            "held_role_change": test_held_role_change();
            "held_rx_pair_change": test_held_rx_pair_change();
            "diag_100tx":      test_diag_100tx();
            "apb_reset_diag":  test_apb_reset_diag();
            "mode100":         test_mode100();
            "mode100_b2b":     test_mode100_b2b();
            "eot_master_last": test_eot(1'b1);
            "eot_slave_last":  test_eot(1'b0);
            "eot_missing":     test_eot_missing();
            "monitor_clip":    test_monitor_clip();
            "holds":           test_holds(1'b0);
            "far_silent":      test_holds(1'b1);
            default:           fail($sformatf("unknown test %s", test_name));
        endcase
        errors = errors + u_m.control_errors + u_s.control_errors + u_m.quiet_errors + u_s.quiet_errors +
                 u_m.eot_errors + u_s.eot_errors;
        if (errors == 0) begin
            $display("PASS %s", test_name);
        end else begin
            $display("FAIL %s: %0d errors", test_name, errors);
        end
        $finish;
    end

endmodule
