// Sequencer tests added for mutants

`timescale 1ns / 1ps

`include "alp_defines.vh"

module tb_seq_mutants;

    localparam [4:0] S_W1 = 5'd3;
    localparam [4:0] S_W2 = 5'd4;
    localparam integer WATCHDOG = 200000;

    reg clk = 1'b0;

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
        .line_on       (1'b1),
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
        .line_on       (1'b1),
        .tx_mode       (s_tx_mode),
        .tx_ready_flag (s_ready_flag),
        .tx_short_flag (s_short_flag),
        .tx_eot_flag   (s_eot_flag)
    );

    integer errors = 0;
    string  test_name;

    // Stop a test that hangs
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

    // Count the slave's deskew starts and W2 entries
    integer s_dsk_starts = 0;
    integer s_w2_entries = 0;
    reg [4:0] s_state_last = 5'd0;

    always @(posedge clk) begin
        s_state_last <= u_s.state;
        if (u_s.rst_n && u_s.dsk_start) begin
            s_dsk_starts <= s_dsk_starts + 1;
        end
        if (u_s.rst_n && u_s.state == S_W2 && s_state_last != S_W2) begin
            s_w2_entries <= s_w2_entries + 1;
        end
    end

    // Slave hears the master's markers but never a valid frame with flags
    task automatic test_slave_no_frame;
        integer count;
        begin
            u_s.block_flags = 1'b1;
            start_both();
            count = 0;
            while (u_s.restarts == 0 && count < 60000) begin
                @(posedge clk);
                count = count + 1;
            end
            $display("[%0d] slave restarts %0d after %0d clocks", u_m.cycle, u_s.restarts, count);
            expect_equal("slave restarted", u_s.restarts > 0, 1);
            expect_equal("slave reason", u_s.last_reason, `ALP_RSN_W1_TIMEOUT);
            expect_equal("slave W2 entries", s_w2_entries, 0);
        end
    endtask

    // Slave forced into W1 with preloaded coefficients starts the deskew
    task automatic test_slave_force_loaded;
        integer count;
        begin
            u_s.cfg_use_loaded = 1'b1;
            u_s.cfg_held_valid = 1'b1;
            u_s.cfg_force_en = 1'b1;
            u_s.cfg_force_window = 3'd1;
            start_both();
            count = 0;
            while (u_s.state != S_W1 && count < 20000) begin
                @(posedge clk);
                count = count + 1;
            end
            expect_equal("slave in forced W1", u_s.state, S_W1);
            repeat (2000) @(posedge clk);
            $display("[%0d] slave deskew starts %0d", u_m.cycle, s_dsk_starts);
            expect_equal("slave still in W1", u_s.state, S_W1);
            expect_equal("slave deskew started", s_dsk_starts > 0, 1);
        end
    endtask

    // Give the slave's next MSE window a bad or a good value
    task automatic slave_window(input bit bad);
        begin
            u_s.mse_force_bad = bad;
            @(posedge clk);
            while (!u_s.mse_valid) @(posedge clk);
            repeat (2) @(posedge clk);
            $display("[%0d] slave MSE window %s", u_m.cycle, bad ? "bad" : "good");
        end
    endtask

    // Slave in link keeps it when a good MSE window separates two bad ones
    task automatic test_slave_mse_recover;
        integer count;
        integer s_downs;
        integer s_restarts;
        begin
            u_s.cfg_mse_windows = 4'd2;
            start_both();
            count = 0;
            while (!(u_m.link_up && u_s.link_up) && count < 60000) begin
                @(posedge clk);
                count = count + 1;
            end
            expect_equal("both ends in link", u_m.link_up && u_s.link_up, 1);
            repeat (8000) @(posedge clk);
            s_downs = u_s.link_downs;
            s_restarts = u_s.restarts;
            slave_window(1'b1);
            slave_window(1'b0);
            slave_window(1'b1);
            slave_window(1'b0);
            slave_window(1'b0);
            expect_equal("slave link drops", u_s.link_downs - s_downs, 0);
            expect_equal("slave restarts", u_s.restarts - s_restarts, 0);
            expect_equal("slave in link", u_s.link_up, 1);
        end
    endtask

    initial begin
        if (!$value$plusargs("test=%s", test_name)) begin
            test_name = "slave_no_frame";
        end
        $display("tb_seq_mutants: running %s", test_name);
        repeat (2) @(posedge clk);
        case (test_name)
            "slave_no_frame":     test_slave_no_frame();
            "slave_force_loaded": test_slave_force_loaded();
            "slave_mse_recover":  test_slave_mse_recover();
            default:              fail($sformatf("unknown test %s", test_name));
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
