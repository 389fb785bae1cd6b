// Canceller update lane

`include "alp_defines.vh"

module alp_canc_lane #(
    parameter integer STATE_W = 16,
    parameter integer HIGH_W  = 12
) (
    input  wire                           clk,
    input  wire [        `ALP_GROUPS-1:0] read_select,
    input  wire                           preload_on,
    input  wire                           half,
    input  wire [`ALP_GROUPS*STATE_W-1:0] coef_group,
    input  wire [                    1:0] sym_one,
    input  wire [                    1:0] sym_two,
    input  wire [                    1:0] sym_neg,
    input  wire [             HIGH_W-1:0] high_one,
    input  wire [             HIGH_W-1:0] high_two,
    input  wire                           round_one,
    input  wire                           round_two,
    input  wire [            STATE_W-1:0] pre_word,
    output wire [            STATE_W-1:0] write_value,
    output wire                           saturated
);

    localparam integer SUM_W = ((HIGH_W > STATE_W) ? HIGH_W : STATE_W) + 1;

    reg  [STATE_W-1:0] write_reg;

    wire [STATE_W-1:0] base;
    wire               one;
    wire               two;
    wire               neg;
    wire [ HIGH_W-1:0] term_high;
    wire               carry;
    wire [  SUM_W-1:0] total;
    wire               over;
    wire [STATE_W-1:0] adapted;

    // Read the group, or take the preload word; no select gives zero for a clear
    assign base = ({STATE_W{read_select[0]}} & coef_group[0*STATE_W+:STATE_W]) |
                  ({STATE_W{read_select[1]}} & coef_group[1*STATE_W+:STATE_W]) |
                  ({STATE_W{read_select[2]}} & coef_group[2*STATE_W+:STATE_W]) |
                  ({STATE_W{read_select[3]}} & coef_group[3*STATE_W+:STATE_W]) |
                  ({STATE_W{preload_on}} & pre_word);

    // Pick the aligned symbol: groups 2 and 3 sit two line positions further out
    assign one = half ? sym_one[1] : sym_one[0];
    assign two = half ? sym_two[1] : sym_two[0];
    assign neg = half ? sym_neg[1] : sym_neg[0];

    // Select the whole part of 0, the step or twice the step, inverted for a negative symbol
    assign term_high = (({HIGH_W{one}} & high_one) | ({HIGH_W{two}} & high_two)) ^ {HIGH_W{neg}};

    // Round the fraction up when it exceeds the dither, as the shared compare of this symbol
    // magnitude says. For a negative symbol the inverted whole part needs the +1 of the
    // negation less that carry.
    assign carry = ((one && round_one) || (two && round_two)) ^ neg;

    // Add the whole part and saturate to the state range
    assign total = {{(SUM_W - STATE_W) {base[STATE_W-1]}}, base} +
                   {{(SUM_W - HIGH_W) {term_high[HIGH_W-1]}}, term_high} +
                   {{(SUM_W - 1) {1'b0}}, carry};
    assign over = (total[SUM_W-1:STATE_W-1] != {(SUM_W - STATE_W + 1) {total[SUM_W-1]}});
    assign adapted = over ? {total[SUM_W-1], {(STATE_W - 1) {!total[SUM_W-1]}}} : total[STATE_W-1:0];

    // Load the write register in every clock; the group gate decides whether the bank takes it
    always @(posedge clk) begin
        write_reg <= adapted;
    end

    assign write_value = write_reg;
    assign saturated   = over;

endmodule
