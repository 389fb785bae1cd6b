// Canceller update lane

`include "alp_defines.vh"

module alp_canc_lane #(
    parameter integer STATE_W = 16,
    parameter integer STEP_W  = 21,
    parameter integer FRAC_W  = 10
) (
    input  wire                           clk,
    input  wire [       `ALP_GROUP_W-1:0] grp_phase,
    input  wire [`ALP_GROUPS*STATE_W-1:0] coef_group,
    input  wire [                    1:0] sym_one,
    input  wire [                    1:0] sym_two,
    input  wire [                    1:0] sym_neg,
    input  wire [             STEP_W-1:0] step,
    input  wire [             FRAC_W-1:0] dither,
    input  wire                           hold,
    input  wire                           load_preload,
    input  wire                           load_clear,
    input  wire [        `ALP_COEF_W-1:0] pre_word,
    output wire [            STATE_W-1:0] read_value,
    output wire [            STATE_W-1:0] write_value,
    output wire                           saturated
);

    localparam integer TERM_W = STEP_W + 2;
    localparam integer BASE_W = STATE_W + FRAC_W;
    localparam integer TOTAL_W = ((BASE_W > TERM_W) ? BASE_W : TERM_W) + 1;
    localparam integer WHOLE_W = TOTAL_W - FRAC_W;

    localparam [WHOLE_W-1:0] STATE_MAX = {{(WHOLE_W - STATE_W + 1) {1'b0}}, {(STATE_W - 1) {1'b1}}};
    localparam [WHOLE_W-1:0] STATE_MIN = {{(WHOLE_W - STATE_W + 1) {1'b1}}, {(STATE_W - 1) {1'b0}}};

    reg  [STATE_W-1:0] write_reg;
    reg  [STATE_W-1:0] write_next;
    reg  [STATE_W-1:0] read_mux;

    wire               half;
    wire               one;
    wire               two;
    wire               neg;
    wire [ TERM_W-1:0] magnitude;
    wire [ TERM_W-1:0] term;
    wire [TOTAL_W-1:0] base;
    wire [TOTAL_W-1:0] total;
    wire [WHOLE_W-1:0] whole;
    wire               adapt_over;
    wire               adapt_under;
    wire [STATE_W-1:0] adapted;
    wire [STATE_W-1:0] preload_value;
    wire               preload_saturated;
    wire               preload_on;
    wire               clear_on;

    // Read the group from the bank
    always @(*) begin
        case (grp_phase)
            2'd0: read_mux = coef_group[0*STATE_W+:STATE_W];
            2'd1: read_mux = coef_group[1*STATE_W+:STATE_W];
            2'd2: read_mux = coef_group[2*STATE_W+:STATE_W];
            default: read_mux = coef_group[3*STATE_W+:STATE_W];
        endcase
    end

    // Pick the aligned symbol: groups 2 and 3 sit two line positions further out
    assign half = grp_phase[1];
    assign one = half ? sym_one[1] : sym_one[0];
    assign two = half ? sym_two[1] : sym_two[0];
    assign neg = half ? sym_neg[1] : sym_neg[0];

    // Select 0, step or twice the step
    assign magnitude = one ? {{2{step[STEP_W-1]}}, step} : two ? {step[STEP_W-1], step, 1'b0} : {TERM_W{1'b0}};

    // Invert for a negative symbol; the +1 enters as the carry below
    assign term = magnitude ^ {TERM_W{neg}};

    // Add with the dither below the state LSB
    assign base = {{(TOTAL_W - BASE_W) {read_mux[STATE_W-1]}}, read_mux, dither};
    assign total = base + {{(TOTAL_W - TERM_W) {term[TERM_W-1]}}, term} + {{(TOTAL_W - 1) {1'b0}}, neg};
    assign whole = total[TOTAL_W-1:FRAC_W];

    // Saturate to the state range
    assign adapt_over = !whole[WHOLE_W-1] && (whole > STATE_MAX);
    assign adapt_under = whole[WHOLE_W-1] && (whole < STATE_MIN);
    assign adapted = adapt_over ? STATE_MAX[STATE_W-1:0] : adapt_under ? STATE_MIN[STATE_W-1:0] : whole[STATE_W-1:0];

    // Saturate the preload word to the state width
    generate
        if (STATE_W < `ALP_COEF_W) begin : g_narrow
            wire pre_over;
            wire pre_under;

            assign pre_over = !pre_word[`ALP_COEF_W-1] && (|pre_word[`ALP_COEF_W-2:STATE_W-1]);
            assign pre_under = pre_word[`ALP_COEF_W-1] && !(&pre_word[`ALP_COEF_W-2:STATE_W-1]);
            assign preload_value = pre_over ? STATE_MAX[STATE_W-1:0] :
                                   pre_under ? STATE_MIN[STATE_W-1:0] :
                                               pre_word[STATE_W-1:0];
            assign preload_saturated = pre_over | pre_under;
        end else begin : g_full
            assign preload_value = pre_word;
            assign preload_saturated = 1'b0;
        end
    endgenerate

    // Keep the value read while the bank is held, so that a snapshot matches the bank. The gate
    // sits in each lane because one gate in the core would drive every select and miss timing.
    assign preload_on = load_preload && !hold;
    assign clear_on   = load_clear && !hold;

    // Choose the slot value by priority
    always @(*) begin
        if (preload_on) begin
            write_next = preload_value;
        end else if (clear_on) begin
            write_next = {STATE_W{1'b0}};
        end else begin
            write_next = adapted;
        end
    end

    // Load the write register every clock, with the read value when the step is zero. The
    // group gate decides whether the bank takes it.
    always @(posedge clk) begin
        write_reg <= write_next;
    end

    assign read_value  = read_mux;
    assign write_value = write_reg;
    assign saturated   = preload_on ? preload_saturated : (!clear_on && (adapt_over || adapt_under));

endmodule
