// Register file checker

`include "alp_defines.vh"

module alp_regs_check (
    input wire                    clk,
    input wire                    apb_rst_n,
    input wire                    core_rst_n,
    input wire                    s_apb_psel,
    input wire                    s_apb_penable,
    input wire [31:0]             s_apb_prdata,
    input wire                    s_apb_pready,
    input wire                    s_apb_pslverr,
    input wire                    irq,
    input wire [`ALP_IRQ_W-1:0]   irq_status_reg,
    input wire [`ALP_IRQ_W-1:0]   irq_enable_reg,
    input wire                    op_start,
    input wire                    op_busy,
    input wire                    shadow_wr_en,
    input wire                    shadow_write,
    input wire                    decide,
    input wire                    core_blocked,
    input wire                    window_access
);

    // Answer only in an access phase, and carry data or an error only with PREADY
    property ready_in_access;
        @(posedge clk) disable iff (!apb_rst_n) s_apb_pready |-> s_apb_psel && s_apb_penable;
    endproperty

    property response_with_ready;
        @(posedge clk) disable iff (!apb_rst_n) (s_apb_pslverr || s_apb_prdata != 32'd0) |-> s_apb_pready;
    endproperty

    // Follow the enabled status with one clock of delay
    property irq_follows_status;
        @(posedge clk) disable iff (!apb_rst_n) $past(apb_rst_n) |-> irq == $past(|(irq_status_reg & irq_enable_reg));
    endproperty

    // Pulse a command for one clock and never into a busy machine
    property start_is_pulse;
        @(posedge clk) disable iff (!apb_rst_n || !core_rst_n) op_start |-> !$past(op_busy) ##1 !op_start;
    endproperty

    // Keep software and capture writes of the shadow apart
    property one_shadow_writer;
        @(posedge clk) disable iff (!apb_rst_n || !core_rst_n) !(shadow_wr_en && shadow_write);
    endproperty

    // Refuse every window access during core reset
    property window_needs_core;
        @(posedge clk) disable iff (!apb_rst_n) decide && window_access && !core_rst_n |-> core_blocked;
    endproperty

    assert property (ready_in_access)
    else $error("regs_check: PREADY outside an access phase");
    assert property (response_with_ready)
    else $error("regs_check: PRDATA or PSLVERR without PREADY");
    assert property (irq_follows_status)
    else $error("regs_check: irq does not follow the enabled status");
    assert property (start_is_pulse)
    else $error("regs_check: op_start longer than one clock");
    assert property (one_shadow_writer)
    else $error("regs_check: shadow written by capture and software together");
    assert property (window_needs_core)
    else $error("regs_check: window access accepted in core reset");

endmodule

bind alp_regs alp_regs_check u_regs_check (
    .clk           (clk),
    .apb_rst_n     (apb_rst_n),
    .core_rst_n    (core_rst_n),
    .s_apb_psel    (s_apb_psel),
    .s_apb_penable (s_apb_penable),
    .s_apb_prdata  (s_apb_prdata),
    .s_apb_pready  (s_apb_pready),
    .s_apb_pslverr (s_apb_pslverr),
    .irq           (irq),
    .irq_status_reg(irq_status),
    .irq_enable_reg(irq_enable),
    .op_start      (op_start),
    .op_busy       (op_busy),
    .shadow_wr_en  (shadow_wr_en),
    .shadow_write  (shadow_write),
    .decide        (decide),
    .core_blocked  (core_blocked),
    .window_access (window_access)
);
