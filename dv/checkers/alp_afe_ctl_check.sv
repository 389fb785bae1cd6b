// Converter control checker

module alp_afe_ctl_check #(
    parameter integer PGA_W   = 5,
    parameter integer ACC_W   = 20,
    parameter integer STATE_W = 3
) (
    input wire               clk,
    input wire               rst_n,
    input wire [        1:0] clip_inc,
    input wire               agc_set,
    input wire               held_load,
    input wire               agc_settled,
    input wire [STATE_W-1:0] state,
    input wire               applying,
    input wire [  PGA_W-1:0] pga_reg,
    input wire [  ACC_W-1:0] fine_acc
);

    localparam [STATE_W-1:0] IDLE = {STATE_W{1'b0}};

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

    // The fine gain does not adapt while a step is in progress
    assert property (@(posedge clk) disable iff (!rst_n) ($past(
        state
    ) != IDLE && $past(
        rst_n
    ) && !$past(
        held_load
    ) && !$past(
        applying
    )) |-> (fine_acc == $past(
        fine_acc
    )))
    else $error("afe check: fine gain moved during a PGA step");

    // Only a step or a load clears agc_settled
    assert property (@(posedge clk) disable iff (!rst_n) $fell(agc_settled) |-> $past(agc_set || held_load))
    else $error("afe check: agc_settled fell without agc_set or held_load");

endmodule

bind alp_afe_ctl alp_afe_ctl_check u_afe_ctl_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .clip_inc   (clip_inc),
    .agc_set    (agc_set),
    .held_load  (held_load),
    .agc_settled(agc_settled),
    .state      (u_agc.state_reg),
    .applying   (u_agc.state_reg == 3'd3 && u_agc.scale_last),
    .pga_reg    (u_agc.pga_reg),
    .fine_acc   (u_agc.fine_acc_reg)
);
