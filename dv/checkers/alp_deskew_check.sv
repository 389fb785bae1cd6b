// Deskew checker

`include "alp_defines.vh"

module alp_deskew_check (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire [`ALP_PAIRS*2*`ALP_SYM_W-1:0]   dec_sym,
    input wire [`ALP_PAIRS*2*`ALP_SOFT_W-1:0]  dec_soft,
    input wire                                 rx_enable,
    input wire                                 mode_100tx,
    input wire                                 cfg_loopback,
    input wire [`ALP_PAIRS*2*`ALP_SYM_W-1:0]   m_pcs_rx_symbol,
    input wire [`ALP_PAIRS*2*`ALP_SOFT_W-1:0]  m_pcs_rx_soft,
    input wire                                 m_pcs_rx_valid,
    input wire                                 done,
    input wire                                 fail_skew,
    input wire                                 fail_timeout,
    input wire [`ALP_PAIRS*4-1:0]              offset,
    input wire [`ALP_PAIRS-1:0]                pattern_ok,
    input wire [`ALP_PAIRS-1:0]                inverted,
    input wire                                 marker_seen,
    input wire                                 far_flags_valid,
    input wire                                 far_eot,
    input wire                                 start,
    input wire [2*`ALP_PAIRS-1:0]              rx_five_level
);

    localparam integer NP = `ALP_PAIRS;
    localparam integer SW = `ALP_SYM_W;
    localparam integer FW = `ALP_SOFT_W;
    localparam integer XW = SW + FW;
    localparam integer KEEP = 11;

    // Keep an own copy of the inputs, newest at index 0
    reg  [XW-1:0] kept_reg [0:NP-1][0:KEEP-1];
    wire [XW-1:0] now_even [0:NP-1];
    wire [XW-1:0] now_odd [0:NP-1];
    reg  [2*XW-1:0] expected_reg [0:NP-1];
    integer p;
    integer i;

    // Negate a decision, and a soft value with -128 saturating to +127
    function automatic [XW-1:0] negate(input [XW-1:0] value);
        logic signed [FW:0] soft_value;
        begin
            soft_value = -$signed({value[XW-1], value[XW-1:SW]});
            if (soft_value > 127) begin
                soft_value = 127;
            end
            negate = {soft_value[FW-1:0], 3'(-value[SW-1:0])};
        end
    endfunction

    genvar g;
    generate
        for (g = 0; g < NP; g = g + 1) begin : g_now
            assign now_even[g] = {dec_soft[g*2*FW+:FW], dec_sym[g*2*SW+:SW]};
            assign now_odd[g] = {dec_soft[g*2*FW+FW+:FW], dec_sym[g*2*SW+SW+:SW]};
        end
    endgenerate

    // Predict the output from the inputs and the delay in force
    always @(posedge clk) begin
        for (p = 0; p < NP; p = p + 1) begin : l_pair
            reg [XW-1:0] column [0:KEEP-1];
            integer delay;

            column[0] = now_odd[p];
            column[1] = now_even[p];
            for (i = 2; i < KEEP; i = i + 1) begin
                column[i] = kept_reg[p][i-2];
            end
            delay = offset[p*4+:4];
            if (delay + 1 < KEEP && inverted[p]) begin
                expected_reg[p] <= {negate(column[delay]), negate(column[delay+1])};
            end else if (delay + 1 < KEEP) begin
                expected_reg[p] <= {column[delay], column[delay+1]};
            end else begin
                expected_reg[p] <= {(2 * XW) {1'bx}};
            end
            for (i = KEEP - 1; i >= 0; i = i - 1) begin
                kept_reg[p][i] <= column[i];
            end
        end
    end

    // Delays stay in range and do not move while done is held
    wire offsets_in_range;
    wire latest_at_zero;

    assign offsets_in_range = (offset[3:0] <= 4'd8) && (offset[7:4] <= 4'd8) &&
                              (offset[11:8] <= 4'd8) && (offset[15:12] <= 4'd8);
    assign latest_at_zero = (offset[3:0] == 4'd0) || (offset[7:4] == 4'd0) ||
                            (offset[11:8] == 4'd0) || (offset[15:12] == 4'd0);

    assert property (@(posedge clk) disable iff (!rst_n) done && !mode_100tx |-> offsets_in_range && latest_at_zero)
    else $error("alp_deskew_check: offsets out of range while done");

    assert property (@(posedge clk) disable iff (!rst_n) done && $past(done && !cfg_loopback) |-> $stable(offset))
    else $error("alp_deskew_check: offsets moved while done");

    assert property (@(posedge clk) !rst_n || cfg_loopback |=> offset == {(NP * 4) {1'b0}})
    else $error("alp_deskew_check: offsets not held at 0 by reset or loopback");

    // Pair signs are cleared by a restart and in loopback, and hold while done
    assert property (@(posedge clk) disable iff (!rst_n) done && $past(done && !cfg_loopback) |-> $stable(inverted))
    else $error("alp_deskew_check: pair signs moved while done");

    assert property (@(posedge clk) !rst_n || start || cfg_loopback |=> (inverted == {NP{1'b0}}))
    else $error("alp_deskew_check: pair signs not cleared by reset, start or loopback");

    // Every input symbol leaves once, in order, at the fixed delay
    generate
        for (g = 0; g < NP; g = g + 1) begin : g_fifo
            wire [2*XW-1:0] leaving;
            wire            aligned;

            assign leaving = {m_pcs_rx_soft[g*2*FW+FW+:FW], m_pcs_rx_symbol[g*2*SW+SW+:SW],
                              m_pcs_rx_soft[g*2*FW+:FW], m_pcs_rx_symbol[g*2*SW+:SW]};
            assign aligned = (leaving == expected_reg[g]);

            // The output of a clock is loaded in the clock before, so a 100BASE-TX pass-through shows once more
            assert property (@(posedge clk) disable iff (!rst_n) done && !mode_100tx && !$past(mode_100tx) |-> aligned)
            else $error("alp_deskew_check: pair %0d output is not its input at the set delay", g);
        end
    endgenerate

    // Results and events are consistent
    assert property (@(posedge clk) m_pcs_rx_valid |-> rst_n && rx_enable && (done || mode_100tx || cfg_loopback))
    else $error("alp_deskew_check: m_pcs_rx_valid without rx_enable and done");

    assert property (@(posedge clk) disable iff (!rst_n) !(done && (fail_skew || fail_timeout)) && !(fail_skew && fail_timeout))
    else $error("alp_deskew_check: done and a failure together");

    assert property (@(posedge clk) disable iff (!rst_n) far_flags_valid |-> marker_seen)
    else $error("alp_deskew_check: far flags without a valid frame");

    assert property (@(posedge clk) disable iff (!rst_n) far_eot |-> far_flags_valid)
    else $error("alp_deskew_check: far_eot without a frame on pair A");

    // Five-level bits drop only on a restart and never lead their odd partner
    assert property (@(posedge clk) !rst_n || start |=> (rx_five_level == {(2 * NP) {1'b0}}))
    else $error("alp_deskew_check: rx_five_level not cleared by reset or start");

    generate
        for (g = 0; g < NP; g = g + 1) begin : g_frame
            assert property (@(posedge clk) disable iff (!rst_n) $rose(pattern_ok[g]) |-> marker_seen)
            else $error("alp_deskew_check: pattern_ok of pair %0d rose without a valid frame", g);

            assert property (@(posedge clk) disable iff (!rst_n) rx_five_level[2*g] |-> rx_five_level[2*g+1])
            else $error("alp_deskew_check: pair %0d even five-level bit without the odd bit", g);

            assert property (@(posedge clk) rst_n && !start && rx_five_level[2*g+1] |=> rx_five_level[2*g+1])
            else $error("alp_deskew_check: pair %0d five-level bit fell without a restart", g);

            assert property (@(posedge clk) rst_n && !start && rx_five_level[2*g] |=> rx_five_level[2*g])
            else $error("alp_deskew_check: pair %0d five-level bit fell without a restart", g);
        end
    endgenerate

endmodule

bind alp_deskew alp_deskew_check u_deskew_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .dec_sym        (dec_sym),
    .dec_soft       (dec_soft),
    .rx_enable      (rx_enable),
    .mode_100tx     (mode_100tx),
    .cfg_loopback   (cfg_loopback),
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
    .far_eot        (far_eot),
    .start          (start),
    .rx_five_level  (rx_five_level)
);
