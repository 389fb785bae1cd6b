// Deskew FIFO formal harness

`include "alp_defines.vh"

module alp_deskew_formal (
    input wire                                clk,
    input wire                                rst_n,
    input wire [`ALP_PAIRS*2*`ALP_SYM_W-1:0]  dec_sym,
    input wire [`ALP_PAIRS*2*`ALP_SOFT_W-1:0] dec_soft,
    input wire                                start,
    input wire                                rx_enable
);

    localparam integer NP = `ALP_PAIRS;
    localparam integer SW = `ALP_SYM_W;
    localparam integer FW = `ALP_SOFT_W;
    localparam integer XW = SW + FW;
    localparam integer KEEP = 10;
    localparam integer OFS_W = 4;

    wire [NP*2*SW-1:0] m_pcs_rx_symbol;
    wire [NP*2*FW-1:0] m_pcs_rx_soft;
    wire               m_pcs_rx_valid;
    wire               done;
    wire               fail_skew;
    wire               fail_timeout;
    wire [NP*OFS_W-1:0] offset;
    wire [NP-1:0]      pattern_ok;
    wire [NP-1:0]      inverted;
    wire               marker_seen;
    wire               far_flags_valid;
    wire               far_ready;
    wire               far_short;
    wire               far_eot;
    wire [2*NP-1:0]    rx_five_level;

    alp_deskew #(
        .BUILD_T(0)
    ) u_dut (
        .clk            (clk),
        .rst_n          (rst_n),
        .dec_sym        (dec_sym),
        .dec_soft       (dec_soft),
        .start          (start),
        .rx_enable      (rx_enable),
        .cfg_mode_100tx (1'b0),
        .cfg_rx_pair    (2'd0),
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

    // Start from reset
    reg started_reg = 1'b0;

    always @(posedge clk) begin
        started_reg <= 1'b1;
    end

    always @(*) begin
        if (!started_reg) begin
            assume (!rst_n);
        end
    end

    // Keep an own copy of the inputs, newest at index 0
    reg  [NP*KEEP*XW-1:0] kept_reg;
    reg  [NP*2*XW-1:0]    expected_reg;
    reg                   kept_valid_reg;
    reg  [NP*OFS_W-1:0]   offset_last_reg;
    reg  [NP-1:0]         inverted_last_reg;
    reg                   done_last_reg;
    reg                   restart_last_reg;
    reg  [NP*KEEP*XW-1:0] column;
    integer p;

    // Negate a decision, and a soft value with -128 saturating to +127
    function automatic [XW-1:0] negate(input [XW-1:0] value);
        reg [SW-1:0] decision;
        reg [FW-1:0] soft_value;
        begin
            decision = -value[SW-1:0];
            soft_value = (value[XW-1:SW] == 8'h80) ? 8'h7F : -value[XW-1:SW];
            negate = {soft_value, decision};
        end
    endfunction

    // Take one kept symbol of a pair at a delay, in the pair's sign
    function automatic [XW-1:0] read(input [NP*KEEP*XW-1:0] kept, input integer pair, input integer index,
                                     input sign);
        reg [XW-1:0] value;
        begin
            value = kept[(pair*KEEP+index)*XW+:XW];
            read = sign ? negate(value) : value;
        end
    endfunction

    always @(*) begin
        for (p = 0; p < NP; p = p + 1) begin
            column[p*KEEP*XW+:KEEP*XW] = {
                kept_reg[p*KEEP*XW+:(KEEP-2)*XW],
                dec_soft[p*2*FW+:FW],
                dec_sym[p*2*SW+:SW],
                dec_soft[p*2*FW+FW+:FW],
                dec_sym[p*2*SW+SW+:SW]
            };
        end
    end

    always @(posedge clk) begin
        kept_reg <= column;
        kept_valid_reg <= started_reg;
        offset_last_reg <= offset;
        inverted_last_reg <= inverted;
        done_last_reg <= done && rst_n;
        restart_last_reg <= !rst_n || start;
        for (p = 0; p < NP; p = p + 1) begin
            expected_reg[p*2*XW+:2*XW] <= {
                read(column, p, offset[p*OFS_W+:OFS_W], inverted[p]),
                read(column, p, offset[p*OFS_W+:OFS_W] + 1, inverted[p])
            };
        end
    end

    // Check the output against the inputs at the delay in force
    wire [NP*2*XW-1:0] leaving;

    genvar g;
    generate
        for (g = 0; g < NP; g = g + 1) begin : g_leaving
            assign leaving[g*2*XW+:2*XW] = {
                m_pcs_rx_soft[g*2*FW+FW+:FW],
                m_pcs_rx_symbol[g*2*SW+SW+:SW],
                m_pcs_rx_soft[g*2*FW+:FW],
                m_pcs_rx_symbol[g*2*SW+:SW]
            };
        end
    endgenerate

    always @(posedge clk) begin
        if (started_reg && rst_n && done) begin
            assert (offset[3:0] <= 4'd8 && offset[7:4] <= 4'd8 && offset[11:8] <= 4'd8 && offset[15:12] <= 4'd8);
            assert (leaving == expected_reg);
        end
        if (started_reg && rst_n && done && done_last_reg) begin
            assert (offset == offset_last_reg);
            assert (inverted == inverted_last_reg);
        end
        if (started_reg) begin
            assert (!m_pcs_rx_valid || (rst_n && rx_enable && done));
        end

        // Five-level bits drop on a restart, and an even bit never comes before its odd bit
        if (started_reg && restart_last_reg) begin
            assert (rx_five_level == {(2 * NP) {1'b0}});
            assert (inverted == {NP{1'b0}});
        end
        for (p = 0; p < NP; p = p + 1) begin
            if (started_reg && rx_five_level[2*p]) begin
                assert (rx_five_level[2*p+1]);
            end
        end
    end

endmodule
