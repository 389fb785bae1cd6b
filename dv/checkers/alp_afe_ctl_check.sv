// Converter control checker

module alp_afe_ctl_check #(
    parameter integer PGA_W  = 5,
    parameter integer MULT_W = 8,
    parameter integer DC_W   = 29
) (
    input wire              clk,
    input wire              rst_n,
    input wire [       1:0] clip_inc,
    input wire              agc_set,
    input wire              agc_clear,
    input wire              gain_hold,
    input wire              held_load,
    input wire              agc_settled,
    input wire              sat_event,
    input wire              applying,
    input wire [ PGA_W-1:0] pga_reg,
    input wire [MULT_W-1:0] mult_reg,
    input wire              dc_hold,
    input wire [  DC_W-1:0] dc_acc_reg
);

    localparam [MULT_W-1:0] MULT_ONE = {1'b1, {(MULT_W - 1) {1'b0}}};

    // At most two clipped samples per clock
    assert property (@(posedge clk) disable iff (!rst_n) clip_inc != 2'd3)
    else $error("afe check: clip_inc is 3");

    // The PGA code moves only when a step applies or held state loads
    assert property (@(posedge clk) disable iff (!rst_n) (pga_reg != $past(
        pga_reg
    )) |-> $past(
        held_load || applying || !rst_n
    ))
    else $error("afe check: PGA code moved from %0d to %0d outside a step", $past(pga_reg), pga_reg);

    // The fine gain moves only when a step applies, held state loads or a clear restarts it
    assert property (@(posedge clk) disable iff (!rst_n) (mult_reg != $past(
        mult_reg
    )) |-> $past(
        held_load || applying || agc_clear || !rst_n
    ))
    else $error("afe check: fine gain moved from %0d to %0d outside a step", $past(mult_reg), mult_reg);

    // Nothing but a held-state load moves the gain while it is held
    assert property (@(posedge clk) disable iff (!rst_n) ($past(
        gain_hold && rst_n && !held_load
    )) |-> (pga_reg == $past(
        pga_reg
    ) && mult_reg == $past(
        mult_reg
    )))
    else $error("afe check: gain moved while gain_hold was high");

    // The fine gain never exceeds 1.0
    assert property (@(posedge clk) disable iff (!rst_n) mult_reg <= MULT_ONE)
    else $error("afe check: fine gain %0d above 1.0", mult_reg);

    // Only a step, a load or a core reset clears agc_settled
    assert property (@(posedge clk) disable iff (!rst_n) $fell(agc_settled) |-> $past(agc_set || held_load || !rst_n))
    else $error("afe check: agc_settled fell without agc_set or held_load");

    // The DC estimate holds while dc_hold is high
    assert property (@(posedge clk) disable iff (!rst_n) $past(dc_hold && rst_n) |-> dc_acc_reg == $past(dc_acc_reg))
    else $error("afe check: DC estimate moved while dc_hold was high");

    // The saturation status is known once reset has been applied
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sat_event))
    else $error("afe check: sat_event unknown after reset");

endmodule

bind alp_afe_ctl alp_afe_ctl_check #(
    .DC_W(DC_W)
) u_afe_ctl_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .clip_inc   (clip_inc),
    .agc_set    (agc_set),
    .agc_clear  (agc_clear),
    .gain_hold  (gain_hold),
    .held_load  (held_load),
    .agc_settled(agc_settled),
    .sat_event  (sat_event),
    .applying   (u_agc.state_reg == 3'd7),
    .pga_reg    (u_agc.pga_reg),
    .mult_reg   (u_agc.mult_reg),
    .dc_hold    (dc_hold),
    .dc_acc_reg (dc_acc_reg)
);
