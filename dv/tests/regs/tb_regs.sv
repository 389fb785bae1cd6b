// Register file and coefficient window tests

`timescale 1ns / 1ps

`include "alp_defines.vh"

module tb_regs;

    localparam integer BUILD_T = `ALP_BUILD_T_DEFAULT;
    localparam integer MAX_WAIT = 16;

    // Register offsets used by the directed tests
    localparam [11:0] CTRL = 12'h010;
    localparam [11:0] T_QUIET = 12'h040;
    localparam [11:0] T_W1 = 12'h044;
    localparam [11:0] GEAR0 = 12'h080;
    localparam [11:0] HELD_FINE_AB = 12'h0E8;
    localparam [11:0] CLIP_A = 12'h120;
    localparam [11:0] SAT_STATUS = 12'h134;
    localparam [11:0] IRQ_STATUS = 12'h140;
    localparam [11:0] IRQ_ENABLE = 12'h144;
    localparam [11:0] COEF_CMD = 12'h180;
    localparam [11:0] COEF_STATUS = 12'h184;
    localparam [11:0] COEF_ADDR = 12'h188;
    localparam [11:0] COEF_DATA = 12'h18C;
    localparam [11:0] BANK_VALID = 12'h190;
    localparam [11:0] DIAG_CTRL = 12'h1C0;

    localparam [31:0] START = 32'h8000_0000;
    localparam [31:0] OP_SNAPSHOT = 32'h0000_0100;
    localparam [31:0] OP_PRELOAD = 32'h0000_0200;
    localparam [31:0] BUSY = 32'h1;
    localparam [31:0] DONE = 32'h2;
    localparam [31:0] ERROR = 32'h4;
    localparam [31:0] ABORTED = 32'h8;
    localparam [31:0] IRQ_COEF_DONE = 32'h08;
    localparam [31:0] IRQ_COEF_ERROR = 32'h10;
    localparam [31:0] IRQ_DIAG_DONE = 32'h20;
    localparam [31:0] IRQ_CLIP = 32'h80;
    localparam [11:0] T_W3 = 12'h050;
    localparam [11:0] STATUS = 12'h100;
    localparam integer FILTER_EC_A = 0;
    localparam integer FILTER_NEXT_A0 = 4;
    localparam integer FILTER_FFE_A = 16;
    localparam integer WORDS = 96;

    reg                                     clk = 1'b0;
    reg                                     core_rst_n = 1'b0;
    reg                                     apb_rst_n = 1'b0;
    reg  [`ALP_PAIRS*2*`ALP_ADC_W-1:0]      afe_adc_sample = '0;
    wire [`ALP_PAIRS*2*`ALP_DAC_W-1:0]      afe_dac_code;
    wire [`ALP_PAIRS*`ALP_PGA_W-1:0]        afe_pga_code;
    wire [`ALP_PAIRS*`ALP_PHASE_W-1:0]      afe_phase_code;
    reg  [`ALP_PAIRS*2*`ALP_SYM_W-1:0]      s_pcs_tx_symbol = '0;
    reg                                     s_pcs_tx_valid = 1'b0;
    wire                                    s_pcs_tx_ready;
    wire [`ALP_PAIRS*2*`ALP_SYM_W-1:0]      m_pcs_rx_symbol;
    wire [`ALP_PAIRS*2*`ALP_SOFT_W-1:0]     m_pcs_rx_soft;
    wire                                    m_pcs_rx_valid;
    wire                                    link_up;
    reg  [11:0]                             paddr = '0;
    reg                                     psel = 1'b0;
    reg                                     penable = 1'b0;
    reg                                     pwrite = 1'b0;
    reg  [31:0]                             pwdata = '0;
    wire [31:0]                             prdata;
    wire                                    pready;
    wire                                    pslverr;
    wire                                    irq;

    string                                  test_name;
    integer                                 errors = 0;
    integer                                 checks = 0;
    integer                                 last_waits = 0;
    longint                                 cycle = 0;
    longint                                 cycle_limit = 200000;

    alp_top #(
        .BUILD_T(BUILD_T)
    ) dut (
        .clk            (clk),
        .core_rst_n     (core_rst_n),
        .apb_rst_n      (apb_rst_n),
        .afe_adc_sample (afe_adc_sample),
        .afe_dac_code   (afe_dac_code),
        .afe_pga_code   (afe_pga_code),
        .afe_phase_code (afe_phase_code),
        .s_pcs_tx_symbol(s_pcs_tx_symbol),
        .s_pcs_tx_valid (s_pcs_tx_valid),
        .s_pcs_tx_ready (s_pcs_tx_ready),
        .m_pcs_rx_symbol(m_pcs_rx_symbol),
        .m_pcs_rx_soft  (m_pcs_rx_soft),
        .m_pcs_rx_valid (m_pcs_rx_valid),
        .link_up        (link_up),
        .s_apb_paddr    (paddr),
        .s_apb_psel     (psel),
        .s_apb_penable  (penable),
        .s_apb_pwrite   (pwrite),
        .s_apb_pwdata   (pwdata),
        .s_apb_prdata   (prdata),
        .s_apb_pready   (pready),
        .s_apb_pslverr  (pslverr),
        .irq            (irq)
    );

    alp_apb_check #(
        .MAX_WAIT(MAX_WAIT)
    ) u_apb_check (
        .clk      (clk),
        .apb_rst_n(apb_rst_n),
        .paddr    (paddr),
        .psel     (psel),
        .penable  (penable),
        .pwrite   (pwrite),
        .pwdata   (pwdata),
        .pready   (pready),
        .pslverr  (pslverr)
    );

    // Clock and watchdog
    always #8 clk = ~clk;

    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (cycle > cycle_limit) begin
            $display("FAIL: %s: watchdog after %0d clocks", test_name, cycle);
            $finish;
        end
    end

    // Check helpers
    task automatic check(input bit condition, input string message);
        checks++;
        if (!condition) begin
            errors++;
            $display("FAIL: cycle %0d: %s", cycle, message);
        end
    endtask

    task automatic clocks(input integer count);
        repeat (count) @(negedge clk);
    endtask

    // Drive a setup phase now; the caller stands at a falling edge
    task automatic apb_begin(input bit write, input [11:0] address, input [31:0] data);
        paddr   = address;
        pwrite  = write;
        pwdata  = write ? data : $urandom;
        psel    = 1'b1;
        penable = 1'b0;
    endtask

    // Run the access phase to completion and release the bus after the completing edge
    task automatic apb_end(output [31:0] read_data, output bit error);
        integer waits;
        @(negedge clk);
        penable = 1'b1;
        waits   = 0;
        while (!pready && waits < MAX_WAIT) begin
            @(negedge clk);
            waits++;
        end
        if (!pready) begin
            errors++;
            $display("FAIL: cycle %0d: no PREADY for 0x%03x", cycle, paddr);
        end
        read_data  = prdata;
        error      = pslverr;
        last_waits = waits;
        @(posedge clk);
        #1;
        psel    = 1'b0;
        penable = 1'b0;
    endtask

    task automatic apb(input bit write, input [11:0] address, input [31:0] data, output [31:0] read_data,
                       output bit error);
        @(negedge clk);
        apb_begin(write, address, data);
        apb_end(read_data, error);
    endtask

    task automatic write_ok(input [11:0] address, input [31:0] data);
        logic [31:0] unused;
        bit          error;
        apb(1'b1, address, data, unused, error);
        check(!error, $sformatf("write 0x%03x = 0x%08x answered PSLVERR", address, data));
    endtask

    task automatic write_error(input [11:0] address, input [31:0] data);
        logic [31:0] unused;
        bit          error;
        apb(1'b1, address, data, unused, error);
        check(error, $sformatf("write 0x%03x = 0x%08x did not answer PSLVERR", address, data));
    endtask

    task automatic read_value(input [11:0] address, output [31:0] value);
        bit error;
        apb(1'b0, address, 32'd0, value, error);
        check(!error, $sformatf("read 0x%03x answered PSLVERR", address));
    endtask

    task automatic read_expect(input [11:0] address, input [31:0] expected, input [31:0] mask);
        logic [31:0] value;
        read_value(address, value);
        check((value & mask) == (expected & mask),
              $sformatf("read 0x%03x = 0x%08x, expected 0x%08x under mask 0x%08x", address, value, expected, mask));
    endtask

    task automatic read_error(input [11:0] address);
        logic [31:0] value;
        bit          error;
        apb(1'b0, address, 32'd0, value, error);
        check(error && value == 32'd0, $sformatf("read 0x%03x gave 0x%08x without PSLVERR", address, value));
    endtask

    task automatic wait_idle(input integer limit);
        logic [31:0] status;
        integer      polls;
        polls = 0;
        do begin
            read_value(COEF_STATUS, status);
            polls++;
        end while ((status & BUSY) != 0 && polls < limit);
        check((status & BUSY) == 0, "coefficient operation still busy");
    endtask

    // Resets
    task automatic reset_both();
        @(negedge clk);
        core_rst_n = 1'b0;
        apb_rst_n  = 1'b0;
        clocks(4);
        apb_rst_n  = 1'b1;
        clocks(2);
        core_rst_n = 1'b1;
        clocks(4);
    endtask

    // Shadow buffer access
    function automatic [15:0] pattern_word(input integer index, input integer seed);
        pattern_word = 16'(index * 16'h1357 + seed * 16'h2B3 + 16'h8421);
    endfunction

    task automatic shadow_fill(input integer seed);
        write_ok(COEF_ADDR, 32'd0);
        for (int k = 0; k < WORDS; k++) begin
            write_ok(COEF_DATA, {16'd0, pattern_word(k, seed)});
        end
    endtask

    task automatic shadow_compare(input integer seed, input integer words, input string what);
        logic [31:0] value;
        integer      wrong;
        wrong = 0;
        write_ok(COEF_ADDR, 32'd0);
        for (int k = 0; k < WORDS; k++) begin
            read_value(COEF_DATA, value);
            if (k < words && value != {16'd0, pattern_word(k, seed)}) begin
                if (wrong < 4) begin
                    $display("FAIL: %s word %0d = 0x%04x, expected 0x%04x", what, k, value[15:0], pattern_word(k, seed));
                end
                wrong++;
            end
        end
        check(wrong == 0, $sformatf("%s: %0d words differ", what, wrong));
    endtask

    task automatic run_command(input [31:0] command, input [31:0] expected_status);
        write_ok(COEF_CMD, command);
        wait_idle(20);
        read_expect(COEF_STATUS, expected_status, 32'hF);
    endtask

    // Generated header sequence and its helpers
    task automatic hdr_reset(input string name, input [11:0] address, input [31:0] expected, input bit core);
        if (core) begin
            read_error(address);
        end else begin
            read_expect(address, expected, 32'hFFFF_FFFF);
        end
    endtask

    task automatic hdr_rw(input string name, input [11:0] address, input [31:0] rw_mask, input [31:0] w1p_mask,
                          input [31:0] reset);
        logic [31:0] old_value;
        logic [31:0] value;
        read_value(address, old_value);
        for (int i = 0; i < 2; i++) begin
            value = (i == 0 ? 32'hA5A5_A5A5 : 32'h5A5A_5A5A) & ~w1p_mask;
            if (name == "COEF_ADDR") begin
                value = value & 32'h3F;
            end
            write_ok(address, value);
            read_expect(address, (value & rw_mask) | (old_value & ~rw_mask & ~w1p_mask), 32'hFFFF_FFFF);
        end
        write_ok(address, reset & ~w1p_mask);
        $display("header: %s read/write bits 0x%08x", name, rw_mask);
    endtask

    task automatic hdr_ro(input string name, input [11:0] address);
        logic [31:0] old_value;
        logic [31:0] new_value;
        read_value(address, old_value);
        write_ok(address, ~old_value);
        read_value(address, new_value);
        check(new_value == old_value, $sformatf("%s changed by a write to a read-only register", name));
    endtask

    // Hold the core in reset so that no new event sets a bit between the write and the read
    task automatic hdr_w1c(input string name, input [11:0] address, input [31:0] w1c_mask);
        @(negedge clk);
        core_rst_n = 1'b0;
        clocks(2);
        write_ok(address, w1c_mask);
        read_expect(address, 32'd0, 32'hFFFF_FFFF);
        core_rst_n = 1'b1;
        clocks(4);
        $display("header: %s write-one-to-clear bits 0x%08x", name, w1c_mask);
    endtask

    task automatic hdr_wc(input string name, input [11:0] address, input [31:0] wc_mask);
        write_ok(address, 32'hFFFF_FFFF);
        read_expect(address, 32'd0, wc_mask);
    endtask

    task automatic hdr_data(input string name, input [11:0] address);
        $display("header: %s is checked by the coefficient tests", name);
    endtask

    task automatic hdr_w1c_event(input [11:0] command_address, input [31:0] command, input [11:0] status_address,
                                 input [31:0] done_mask, input [11:0] irq_address, input [31:0] irq_mask);
        write_ok(command_address, command);
        clocks(12);
        read_expect(status_address, done_mask, done_mask);
        read_expect(irq_address, irq_mask, irq_mask);
        write_ok(irq_address, ~irq_mask);
        read_expect(irq_address, irq_mask, irq_mask);
        write_ok(irq_address, irq_mask);
        read_expect(irq_address, 32'd0, irq_mask);
        $display("header: write-one-to-clear checked on a completion event");
    endtask

    task automatic hdr_unmapped(input [11:0] address);
        read_error(address);
        write_error(address, 32'hFFFF_FFFF);
    endtask

`include "regs_header_seq.svh"

    // Tests
    task automatic test_header();
        @(negedge clk);
        core_rst_n = 1'b0;
        apb_rst_n  = 1'b0;
        clocks(4);
        apb_rst_n = 1'b1;
        clocks(1);
        $display("header: reset values with the core in reset");
        header_reset_values();
        core_rst_n = 1'b1;
        clocks(8);
        $display("header: access types with the core running");
        header_access_types();
        header_w1c_event();
        header_unmapped();
    endtask

    task automatic test_unmapped();
        logic [31:0] value;
        bit          error;
        reset_both();
        write_ok(T_W1, 32'h0000_1234);
        for (int address = 464; address < 4096; address += 76) begin
            hdr_unmapped(12'(address));
        end
        $display("unmapped: unaligned addresses");
        for (int offset = 1; offset < 4; offset++) begin
            read_error(T_W1 + 12'(offset));
            write_error(T_W1 + 12'(offset), 32'h0000_4321);
        end
        read_expect(T_W1, 32'h0000_1234, 32'hFFFF_FFFF);
        apb(1'b0, 12'hFFC, 32'd0, value, error);
        check(error && value == 0, "top address did not answer PSLVERR");
    endtask

    task automatic test_core_reset_access();
        reset_both();
        write_ok(COEF_ADDR, 32'd9);
        @(negedge clk);
        core_rst_n = 1'b0;
        $display("core_reset: accesses that need the core");
        write_error(COEF_ADDR, 32'd5);
        read_error(COEF_ADDR);
        read_error(COEF_DATA);
        write_error(COEF_DATA, 32'h1234);
        write_error(COEF_CMD, START | OP_SNAPSHOT | FILTER_FFE_A);
        write_error(COEF_CMD, OP_PRELOAD | FILTER_EC_A);
        write_error(DIAG_CTRL, 32'h1);
        $display("core_reset: other registers work");
        write_ok(DIAG_CTRL, 32'h0000_0920);
        read_expect(DIAG_CTRL, 32'h0000_0920, 32'hFFFF_FFFF);
        write_ok(T_W1, 32'h0000_0777);
        read_expect(T_W1, 32'h0000_0777, 32'hFFFF_FFFF);
        read_expect(COEF_CMD, 32'd0, 32'hFFFF_FFFF);
        read_expect(COEF_STATUS, 32'd0, 32'hFFFF_FFFF);
        read_expect(IRQ_STATUS, 32'd0, IRQ_COEF_DONE | IRQ_COEF_ERROR);
        read_expect(BANK_VALID, 32'd0, 32'hFFFF_FFFF);

        // Release the core reset together with a setup phase
        $display("core_reset: access in the first clock new_value the reset");
        @(negedge clk);
        core_rst_n = 1'b1;
        begin
            logic [31:0] value;
            bit          error;
            apb_begin(1'b0, COEF_ADDR, 32'd0);
            apb_end(value, error);
            check(!error && value == 32'd9, $sformatf("first read new_value core reset: error %0d value %0d", error,
                                                      value));
            check(last_waits == 0, "first access new_value core reset had wait states");
        end
        write_ok(COEF_ADDR, 32'd3);
        read_expect(COEF_ADDR, 32'd3, 32'hFFFF_FFFF);
    endtask

    task automatic test_apb_reset();
        logic [31:0] value;
        bit          error;
        reset_both();
        write_ok(CTRL, 32'h0000_0003);
        write_ok(T_QUIET, 32'h0000_0100);
        write_ok(GEAR0, 32'h1234_5678);
        write_ok(HELD_FINE_AB, 32'h0123_0456);
        write_ok(IRQ_ENABLE, 32'h0000_00FF);
        clocks(2);
        check(dut.cfg_link_en === 1'b1, "link enable not set");

        // Put the reset under the setup phase of a write
        $display("apb_reset: reset during an access");
        @(negedge clk);
        apb_begin(1'b1, T_W1, 32'h0000_0ABC);
        apb_rst_n = 1'b0;
        @(negedge clk);
        penable = 1'b1;
        clocks(2);
        check(!pready, "PREADY high during the APB reset");
        apb_rst_n = 1'b1;
        begin
            integer waits;
            waits = 0;
            @(negedge clk);
            while (!pready && waits < MAX_WAIT) begin
                @(negedge clk);
                waits++;
            end
            check(pready && !pslverr, "access held over the reset did not complete");
            @(posedge clk);
            #1;
            psel    = 1'b0;
            penable = 1'b0;
        end
        check(dut.cfg_link_en === 1'b0, "link enable survived the APB reset");
        read_expect(T_W1, 32'h0000_0ABC, 32'hFFFF_FFFF);
        read_expect(CTRL, 32'h0000_0040, 32'hFFFF_FFFF);
        read_expect(T_QUIET, 32'h0000_0400, 32'hFFFF_FFFF);
        read_expect(GEAR0, 32'h1567_41DD, 32'hFFFF_FFFF);
        read_expect(HELD_FINE_AB, 32'h0400_0400, 32'hFFFF_FFFF);
        read_expect(IRQ_ENABLE, 32'd0, 32'hFFFF_FFFF);

        // Start an access in the first clock new_value a second reset
        $display("apb_reset: access in the first clock new_value the reset");
        write_ok(CTRL, 32'h0000_0001);
        @(negedge clk);
        apb_rst_n = 1'b0;
        clocks(3);
        apb_rst_n = 1'b1;
        apb_begin(1'b0, CTRL, 32'd0);
        apb_end(value, error);
        check(!error && value == 32'h0000_0040, $sformatf("first read new_value APB reset gave 0x%08x", value));
        check(last_waits == 0, "first access new_value APB reset had wait states");
    endtask

    task automatic test_snapshot_preload();
        reset_both();
        $display("snapshot_preload: fill the shadow and preload the echo canceller of pair A");
        shadow_fill(1);
        shadow_compare(1, WORDS, "shadow write and read");
        run_command(START | OP_PRELOAD | FILTER_EC_A, DONE);
        read_expect(BANK_VALID, 32'h1, 32'h1);
        $display("snapshot_preload: overwrite the shadow and take a snapshot");
        shadow_fill(2);
        run_command(START | OP_SNAPSHOT | FILTER_EC_A, DONE);
        shadow_compare(1, WORDS, "snapshot of the preloaded echo canceller");
        read_expect(IRQ_STATUS, IRQ_COEF_DONE, IRQ_COEF_DONE | IRQ_COEF_ERROR);
    endtask

    // Preload and snapshot one bank of each other class with words inside its coefficient range
    task automatic bank_round_trip(input integer filter, input integer taps, input integer width, input string what);
        logic [31:0] value;
        logic [15:0] word;
        integer      wrong;
        write_ok(COEF_ADDR, 32'd0);
        for (int k = 0; k < WORDS; k++) begin
            word = pattern_word(k, filter);
            word = 16'($signed(word) >>> (16 - width));
            write_ok(COEF_DATA, {16'd0, word});
        end
        run_command(START | OP_PRELOAD | filter, DONE);
        shadow_fill(7);
        run_command(START | OP_SNAPSHOT | filter, DONE);
        wrong = 0;
        write_ok(COEF_ADDR, 32'd0);
        for (int k = 0; k < WORDS; k++) begin
            word = pattern_word(k, filter);
            word = 16'($signed(word) >>> (16 - width));
            read_value(COEF_DATA, value);
            if (k >= taps) begin
                word = 16'd0;
            end
            if (value != {16'd0, word}) begin
                if (wrong < 4) begin
                    $display("FAIL: %s word %0d = 0x%04x, expected 0x%04x", what, k, value[15:0], word);
                end
                wrong++;
            end
        end
        check(wrong == 0, $sformatf("%s: %0d words differ", what, wrong));
        read_expect(BANK_VALID, 32'h1 << filter, 32'h1 << filter);
    endtask

    task automatic test_bank_classes();
        reset_both();
        $display("bank_classes: NEXT canceller 0 of pair A");
        bank_round_trip(FILTER_NEXT_A0, 40, 13, "NEXT A0");
        $display("bank_classes: FFE of pair A");
        bank_round_trip(FILTER_FFE_A, 12, 14, "FFE A");
        $display("bank_classes: DFE of pair A");
        bank_round_trip(20, 16, 12, "DFE A");
    endtask

    task automatic test_busy();
        logic [31:0] value;
        bit          error;
        reset_both();
        $display("busy: commands and window accesses during a snapshot");
        write_ok(COEF_CMD, START | OP_SNAPSHOT | FILTER_FFE_A);
        write_error(COEF_CMD, START | OP_PRELOAD | FILTER_EC_A);
        read_error(COEF_DATA);
        read_expect(COEF_STATUS, BUSY, 32'hF);
        wait_idle(20);
        read_expect(COEF_STATUS, DONE, 32'hF);
        write_ok(COEF_CMD, START | OP_SNAPSHOT | FILTER_FFE_A);
        write_error(COEF_ADDR, 32'd4);
        write_error(DIAG_CTRL, 32'h1);
        write_error(COEF_DATA, 32'h55);
        wait_idle(20);
        read_expect(COEF_STATUS, DONE, 32'hF);
        $display("busy: bad commands");
        write_error(COEF_CMD, START | FILTER_FFE_A);
        write_error(COEF_CMD, START | 32'h300 | FILTER_FFE_A);
        write_error(COEF_CMD, START | OP_SNAPSHOT | 32'd24);
        write_error(COEF_ADDR, 32'd96);
        read_expect(COEF_CMD, OP_SNAPSHOT | FILTER_FFE_A, 32'hFFFF_FFFF);
        write_ok(COEF_ADDR, 32'd95);
        read_value(COEF_DATA, value);
        read_expect(COEF_ADDR, 32'd0, 32'hFFFF_FFFF);
        apb(1'b0, COEF_STATUS, 32'd0, value, error);
        check(!error && value[3:0] == DONE[3:0], "status changed by rejected commands");
    endtask

    task automatic abort_case(input bit core_reset, input bit preload);
        logic [31:0] value;
        bit          error;
        string       what;
        what = $sformatf("%s reset during a %s", core_reset ? "core" : "APB", preload ? "preload" : "snapshot");
        reset_both();
        write_ok(IRQ_ENABLE, IRQ_COEF_DONE | IRQ_COEF_ERROR);
        shadow_fill(3);
        run_command(START | OP_PRELOAD | FILTER_EC_A, DONE);
        read_expect(BANK_VALID, 32'h1, 32'h1);
        write_ok(IRQ_STATUS, 32'hFF);
        $display("abort: %s", what);
        write_ok(COEF_CMD, START | (preload ? OP_PRELOAD : OP_SNAPSHOT) | FILTER_EC_A);
        clocks(1);
        check(dut.op_snapshot || dut.op_preload, "operation not in its transfer clocks");
        if (core_reset) begin
            core_rst_n = 1'b0;
        end else begin
            apb_rst_n = 1'b0;
        end
        clocks(3);
        core_rst_n = 1'b1;
        apb_rst_n  = 1'b1;

        // Access in the first clock new_value the reset
        apb_begin(1'b0, COEF_STATUS, 32'd0);
        apb_end(value, error);
        check(!error && last_waits == 0, $sformatf("%s: first access new_value the reset failed", what));
        if (core_reset) begin
            check(value[3:0] == (DONE | ERROR | ABORTED), $sformatf("%s: status 0x%x", what, value[3:0]));
        end else begin
            check(value[3:0] == BUSY, $sformatf("%s: status right new_value the reset 0x%x", what, value[3:0]));
            wait_idle(10);
            read_expect(COEF_STATUS, DONE | ERROR | ABORTED, 32'hF);
        end
        read_expect(IRQ_STATUS, IRQ_COEF_DONE | IRQ_COEF_ERROR, IRQ_COEF_DONE | IRQ_COEF_ERROR);
        read_expect(BANK_VALID, 32'd0, 32'hFF_FFFF);
        clocks(2);
        check(irq === core_reset, $sformatf("%s: irq %b", what, irq));
        $display("abort: next command new_value the abort");
        run_command(START | OP_SNAPSHOT | FILTER_FFE_A, DONE);
    endtask

    // Start a cable diagnostic and wait until alp_diag scans the shadow buffer
    task automatic start_scan(output bit seen);
        integer waited;
        write_ok(T_W3, 32'd4);
        write_ok(DIAG_CTRL, 32'h0000_0801);
        waited = 0;
        while (!dut.scan_busy && waited < 20000) begin
            @(negedge clk);
            waited++;
        end
        seen = dut.scan_busy;
        check(seen, "no scan within 20000 clocks of the diagnostic start");
    endtask

    task automatic test_diag_scan();
        logic [31:0] value;
        bit          error;
        bit          seen;
        integer      waited;
        reset_both();
        $display("diag_scan: cable diagnostic on pair A");
        start_scan(seen);
        apb(1'b0, COEF_DATA, 32'd0, value, error);
        check(error, "shadow read during the scan did not answer PSLVERR");
        read_expect(COEF_STATUS, BUSY, BUSY);
        write_error(COEF_CMD, START | OP_SNAPSHOT | FILTER_FFE_A);
        wait_idle(200);
        $display("diag_scan: no completion after the first pass");
        read_expect(IRQ_STATUS, 32'd0, IRQ_DIAG_DONE | IRQ_COEF_DONE);
        read_expect(STATUS, 32'h0002_0009, 32'h0002_001F);
        $display("diag_scan: second pass on the extended line");
        waited = 0;
        while (!dut.scan_busy && waited < 20000) begin
            @(negedge clk);
            waited++;
        end
        check(dut.scan_busy, "no second scan within 20000 clocks");
        wait_idle(200);
        read_expect(IRQ_STATUS, IRQ_DIAG_DONE, IRQ_DIAG_DONE | IRQ_COEF_DONE);
        read_expect(COEF_STATUS, 32'd0, 32'hF);
        write_ok(COEF_ADDR, 32'd0);
    endtask

    task automatic abort_scan(input bit core_reset);
        logic [31:0] value;
        bit          error;
        bit          seen;
        string       what;
        what = core_reset ? "core reset during a scan" : "APB reset during a scan";
        reset_both();
        write_ok(IRQ_ENABLE, IRQ_COEF_DONE | IRQ_COEF_ERROR);
        $display("abort: %s", what);
        start_scan(seen);
        @(negedge clk);
        if (core_reset) begin
            core_rst_n = 1'b0;
        end else begin
            apb_rst_n = 1'b0;
        end
        clocks(3);
        core_rst_n = 1'b1;
        apb_rst_n  = 1'b1;
        apb_begin(1'b0, COEF_STATUS, 32'd0);
        apb_end(value, error);
        check(!error && last_waits == 0, $sformatf("%s: first access after the reset failed", what));
        if (core_reset) begin
            check(value[3:0] == (DONE | ERROR | ABORTED), $sformatf("%s: status 0x%x", what, value[3:0]));
        end else begin
            check(value[0], $sformatf("%s: status right after the reset 0x%x", what, value[3:0]));
            wait_idle(100);
            read_expect(COEF_STATUS, DONE | ERROR | ABORTED, 32'hF);
        end
        read_expect(IRQ_STATUS, IRQ_COEF_DONE | IRQ_COEF_ERROR, IRQ_COEF_DONE | IRQ_COEF_ERROR);
        read_expect(BANK_VALID, 32'd0, 32'hFF_FFFF);
        clocks(2);
        check(irq === core_reset, $sformatf("%s: irq %b", what, irq));
        run_command(START | OP_SNAPSHOT | FILTER_FFE_A, DONE);
    endtask

    task automatic test_preload_not_idle();
        reset_both();
        shadow_fill(4);
        write_ok(CTRL, 32'h0000_0041);
        clocks(40);
        $display("preload_not_idle: banks cleared by the sequencer are valid");
        read_expect(BANK_VALID, 32'h00FF_FFFF, 32'hFFFF_FFFF);
        $display("preload_not_idle: preload with the link enabled");
        run_command(START | OP_PRELOAD | FILTER_EC_A, DONE | ERROR);
        read_expect(IRQ_STATUS, IRQ_COEF_DONE | IRQ_COEF_ERROR, IRQ_COEF_DONE | IRQ_COEF_ERROR);
        write_ok(CTRL, 32'h0000_0040);
        clocks(40);
        $display("preload_not_idle: snapshot with the link enabled is accepted");
        write_ok(CTRL, 32'h0000_0041);
        run_command(START | OP_SNAPSHOT | FILTER_FFE_A, DONE);

        // Enable the link right behind a preload command
        $display("preload_not_idle: link enabled while a preload runs");
        write_ok(CTRL, 32'h0000_0040);
        clocks(40);
        overlap = 1'b0;
        write_ok(COEF_CMD, START | OP_PRELOAD | FILTER_EC_A);
        write_ok(CTRL, 32'h0000_0041);
        wait_idle(20);
        $display("preload_not_idle: sequencer left idle during the preload: %0d", overlap);
        read_expect(COEF_STATUS, overlap ? (DONE | ERROR) : DONE, 32'hF);
    endtask

    // Note a preload that overlaps the sequencer leaving idle
    bit overlap = 1'b0;

    always @(posedge clk) begin
        if (dut.op_preload && !dut.seq_idle) begin
            overlap <= 1'b1;
        end
    end

    task automatic test_gated();
        reset_both();
        write_ok(CTRL, 32'h0000_0060);
        read_expect(CTRL, 32'h0000_0060, 32'hFFFF_FFFF);
        $display("gated: canceller operations in 100BASE-TX mode");
        run_command(START | OP_SNAPSHOT | FILTER_EC_A, DONE | ERROR);
        run_command(START | OP_PRELOAD | FILTER_NEXT_A0, DONE | ERROR);
        read_expect(BANK_VALID, 32'd0, 32'h0000_FFFF);
        run_command(START | OP_SNAPSHOT | FILTER_FFE_A, DONE);
    endtask

    task automatic test_irq();
        reset_both();
        $display("irq: enable, event, clear");
        write_ok(IRQ_ENABLE, IRQ_COEF_DONE);
        run_command(START | OP_SNAPSHOT | FILTER_FFE_A, DONE);
        clocks(2);
        check(irq === 1'b1, "irq low with an enabled status bit");
        write_ok(IRQ_ENABLE, 32'd0);
        clocks(2);
        check(irq === 1'b0, "irq high with the status bit disabled");
        write_ok(IRQ_ENABLE, IRQ_COEF_DONE);
        clocks(2);
        check(irq === 1'b1, "irq low new_value enabling again");
        write_ok(IRQ_STATUS, IRQ_COEF_DONE);
        clocks(2);
        check(irq === 1'b0, "irq high new_value the status bit was cleared");
    endtask

    // Run the core from power-up on unclipped random samples with every bank unloaded
    task automatic test_power_up();
        logic [31:0] value;
        @(negedge clk);
        core_rst_n = 1'b0;
        apb_rst_n  = 1'b0;
        clocks(1);
        core_rst_n = 1'b1;
        apb_rst_n  = 1'b1;
        $display("power_up: 2000 clocks of random samples below full scale");
        for (int t = 0; t < 2000; t++) begin
            for (int s = 0; s < 2 * `ALP_PAIRS; s++) begin
                afe_adc_sample[s*`ALP_ADC_W+:`ALP_ADC_W] = `ALP_ADC_W'($urandom_range(1000) - 500);
            end
            clocks(1);
        end
        afe_adc_sample = '0;
        read_value(SAT_STATUS, value);
        check(value == 32'd0, $sformatf("saturation classes 0x%02x set after power-up", value));
        read_expect(IRQ_STATUS, 32'd0, 32'hFFFF_FFFF);
        read_expect(BANK_VALID, 32'd0, 32'hFFFF_FFFF);
    endtask

    task automatic test_counters();
        logic [31:0] value;
        reset_both();
        write_ok(CLIP_A, 32'd0);
        $display("counters: 100 clocks of clipped samples on pair A");
        @(negedge clk);
        afe_adc_sample[0+:2*`ALP_ADC_W] = {10'h200, 10'h1FF};
        clocks(100);
        afe_adc_sample = '0;
        clocks(10);
        read_expect(CLIP_A, 32'd200, 32'hFFFF_FFFF);
        read_expect(CLIP_A + 12'h4, 32'd0, 32'hFFFF_FFFF);
        read_expect(IRQ_STATUS, IRQ_CLIP, IRQ_CLIP);
        $display("counters: saturation");
        afe_adc_sample[0+:2*`ALP_ADC_W] = {10'h200, 10'h200};
        clocks(33000);
        read_expect(CLIP_A, 32'h0000_FFFF, 32'hFFFF_FFFF);
        afe_adc_sample = '0;
        clocks(10);
        write_ok(CLIP_A, 32'd1);
        read_value(CLIP_A, value);
        check(value == 32'd0, $sformatf("clip counter not cleared: %0d", value));
    endtask

    // Test selection
    initial begin
        if (!$value$plusargs("test=%s", test_name)) begin
            test_name = "header";
        end
        void'($value$plusargs("cycles=%d", cycle_limit));
        $display("tb_regs: test %s, build %s", test_name, BUILD_T != 0 ? "T" : "G");
        case (test_name)
            "header":              test_header();
            "unmapped":            test_unmapped();
            "core_reset_access":   test_core_reset_access();
            "apb_reset":           test_apb_reset();
            "snapshot_preload":    test_snapshot_preload();
            "busy":                test_busy();
            "bank_classes":        test_bank_classes();
            "abort_core_snapshot": abort_case(1'b1, 1'b0);
            "abort_core_preload":  abort_case(1'b1, 1'b1);
            "abort_apb_snapshot":  abort_case(1'b0, 1'b0);
            "abort_apb_preload":   abort_case(1'b0, 1'b1);
            "preload_not_idle":    test_preload_not_idle();
            "diag_scan":           test_diag_scan();
            "abort_core_scan":     abort_scan(1'b1);
            "abort_apb_scan":      abort_scan(1'b0);
            "gated":               test_gated();
            "irq":                 test_irq();
            "counters":            test_counters();
            "power_up":            test_power_up();
            default: begin
                errors++;
                $display("FAIL: unknown test %s", test_name);
            end
        endcase
        clocks(4);
        $display("tb_regs: %s: %0d checks, %0d failed, %0d clocks", test_name, checks, errors, cycle);
        if (errors == 0 && checks > 0) begin
            $display("PASS: %s", test_name);
        end else begin
            $display("FAIL: %s", test_name);
        end
        $finish;
    end

endmodule
