// Canceller lane slot select

`include "alp_defines.vh"

module alp_canc_select (
    input  wire [`ALP_GROUP_W-1:0] grp_phase,
    input  wire                    preload,
    input  wire                    clear,
    input  wire                    lane_hold,
    output wire [ `ALP_GROUPS-1:0] read_select,
    output wire                    preload_on
);

    wire clear_on;

    // Take the preload word or zero in place of the group read. While the lanes are held every
    // lane loads the value it read, so that a snapshot matches the bank.
    assign preload_on = preload && !lane_hold;
    assign clear_on = clear && !lane_hold && !preload;
    assign read_select = {
        (grp_phase == 2'd3), (grp_phase == 2'd2), (grp_phase == 2'd1), (grp_phase == 2'd0)
    } & {`ALP_GROUPS{!preload_on && !clear_on}};

endmodule
