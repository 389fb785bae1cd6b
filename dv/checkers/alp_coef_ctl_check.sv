// Coefficient operation checker

`include "alp_defines.vh"

module alp_coef_ctl_check (
    input wire                      clk,
    input wire                      core_rst_n,
    input wire                      apb_rst_n,
    input wire                      op_start,
    input wire                      op_busy,
    input wire                      op_done,
    input wire                      op_error,
    input wire                      op_aborted,
    input wire [`ALP_FILTERS-1:0]   op_sel,
    input wire                      op_snapshot,
    input wire                      op_preload,
    input wire                      shadow_wr_en,
    input wire [`ALP_GROUP_W-1:0]   grp_next,
    input wire [`ALP_FILTERS-1:0]   bank_valid,
    input wire [1:0]                state_reg,
    input wire                      done_reg,
    input wire                      abort_pending_reg,
    input wire                      target_gated
);

    wire both_up = core_rst_n && apb_rst_n;
    wire transfer = op_snapshot || op_preload;

    // Accept a command only while the machine is free
    property start_when_free;
        @(posedge clk) disable iff (!both_up) op_start |-> state_reg == 2'd0 && !done_reg && !abort_pending_reg;
    endproperty

    // Select at most one bank, and only during a transfer
    property one_bank;
        @(posedge clk) disable iff (!both_up) $onehot0(op_sel) && (transfer || op_sel == '0);
    endproperty

    property one_kind;
        @(posedge clk) disable iff (!both_up) !(op_snapshot && op_preload);
    endproperty

    // Hold a snapshot for exactly four clocks and a preload for at most four, unless a reset stops them
    property four_clocks;
        @(posedge clk) disable iff (!both_up || target_gated) $rose(op_snapshot) |-> op_snapshot [* 4] ##1 !op_snapshot;
    endproperty

    reg [2:0] preload_run = 3'd0;

    always @(posedge clk) begin
        preload_run <= op_preload ? preload_run + 3'd1 : 3'd0;
    end

    property preload_at_most_four;
        @(posedge clk) disable iff (!both_up) op_preload |-> preload_run < 3'd4;
    endproperty

    // End every accepted command with one completion
    property command_completes;
        @(posedge clk) disable iff (!both_up) op_start |-> ##[1:6] op_done;
    endproperty

    property error_flags_nest;
        @(posedge clk) disable iff (!both_up) (op_aborted |-> op_error) and (op_error |-> op_done);
    endproperty

    property busy_at_done;
        @(posedge clk) disable iff (!both_up) op_done |-> op_busy;
    endproperty

    // Write the shadow only from a snapshot capture
    property capture_in_snapshot;
        @(posedge clk) disable iff (!both_up) shadow_wr_en |-> state_reg == 2'd1;
    endproperty

    // Step the update slot every clock out of core reset
    property slots_step;
        @(posedge clk) core_rst_n && $past(core_rst_n) |-> grp_next == $past(grp_next) + 2'd1;
    endproperty

    // Send slot 1 as the next slot after reset, so that the filters' copies start at slot 0
    property slot_one_after_reset;
        @(posedge clk) core_rst_n && $past(!core_rst_n) |-> grp_next == 2'd1;
    endproperty

    // Clear every bank valid bit on either reset
    property valid_cleared;
        @(posedge clk) !core_rst_n || !apb_rst_n |=> bank_valid == '0;
    endproperty

    assert property (start_when_free)
    else $error("coef_ctl_check: command accepted while busy");
    assert property (one_bank)
    else $error("coef_ctl_check: op_sel not one-hot or outside a transfer");
    assert property (one_kind)
    else $error("coef_ctl_check: snapshot and preload together");
    assert property (four_clocks)
    else $error("coef_ctl_check: transfer not four clocks long");
    assert property (preload_at_most_four)
    else $error("coef_ctl_check: preload longer than four clocks");
    assert property (command_completes)
    else $error("coef_ctl_check: command without completion");
    assert property (error_flags_nest)
    else $error("coef_ctl_check: error or abort without completion");
    assert property (busy_at_done)
    else $error("coef_ctl_check: completion while not busy");
    assert property (capture_in_snapshot)
    else $error("coef_ctl_check: shadow write outside a snapshot");
    assert property (slots_step)
    else $error("coef_ctl_check: update slot did not step");
    assert property (slot_one_after_reset)
    else $error("coef_ctl_check: next update slot not 1 after core reset");
    assert property (valid_cleared)
    else $error("coef_ctl_check: bank valid bits survived a reset");

endmodule

bind alp_coef_ctl alp_coef_ctl_check u_coef_ctl_check (
    .clk              (clk),
    .core_rst_n       (core_rst_n),
    .apb_rst_n        (apb_rst_n),
    .op_start         (op_start),
    .op_busy          (op_busy),
    .op_done          (op_done),
    .op_error         (op_error),
    .op_aborted       (op_aborted),
    .op_sel           (op_sel),
    .op_snapshot      (op_snapshot),
    .op_preload       (op_preload),
    .shadow_wr_en     (shadow_wr_en),
    .grp_next         (grp_next),
    .bank_valid       (bank_valid),
    .state_reg        (state_reg),
    .done_reg         (done_reg),
    .abort_pending_reg(abort_pending_reg),
    .target_gated     (target_gated)
);
