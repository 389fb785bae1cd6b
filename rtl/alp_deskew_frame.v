// Deskew frame checker of one pair

`include "alp_defines.vh"

module alp_deskew_frame (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire                                       start,
    input  wire [(`ALP_MARKER_SYMS+1)*`ALP_SYM_W-1:0] symbols,
    output wire                                       frame_end,
    output wire [2:0]                                 frame_flags,
    output wire [7:0]                                 position,
    output wire                                       pattern_ok,
    output wire                                       inverted,
    output wire [1:0]                                 five_level
);

    localparam integer SW = `ALP_SYM_W;
    localparam integer RECENT_SYMS = `ALP_MARKER_SYMS + 1;
    localparam integer POS_W = 8;
    localparam integer FLAGS_W = 3;
    localparam integer STATE_W = 4 + FLAGS_W + POS_W;

    // Frame positions of the symbols, counted from frame symbol 0
    localparam [POS_W-1:0] POS_MARKER_LAST = `ALP_MARKER_SYMS - 1;
    localparam [POS_W-1:0] POS_READY = `ALP_FLAG_READY_POS + 1;
    localparam [POS_W-1:0] POS_SHORT = `ALP_FLAG_SHORT_POS + 1;
    localparam [POS_W-1:0] POS_EOT = `ALP_FLAG_EOT_POS + 1;
    localparam [POS_W-1:0] POS_PATTERN_FIRST = `ALP_FRAME_HDR_SYMS;
    localparam integer FRAME_LAST = `ALP_FRAME_SYMS - 1;
    localparam [POS_W-1:0] POS_FRAME_LAST = FRAME_LAST[POS_W-1:0];
    // A marker ending here overlaps the header of the frame being checked
    localparam [POS_W-1:0] POS_OVERLAP_LAST = `ALP_FRAME_HDR_SYMS + `ALP_MARKER_SYMS - 2;

    // Last positions of the frame whose successor reaches the DFE input in the next clock
    localparam integer ARM_ODD = `ALP_FRAME_SYMS - 2 - 2 * `ALP_DFE_LAT;
    localparam integer ARM_EVEN = `ALP_FRAME_SYMS - 1 - 2 * `ALP_DFE_LAT;
    localparam [POS_W-1:0] POS_ARM_ODD = ARM_ODD[POS_W-1:0];
    localparam [POS_W-1:0] POS_ARM_EVEN = ARM_EVEN[POS_W-1:0];

    localparam [SW-1:0] SYM_PLUS2 = 3'b010;
    localparam [SW-1:0] SYM_MINUS2 = 3'b110;
    localparam [SW-1:0] SYM_ZERO = 3'b000;

    localparam integer FLAG_READY = 0;
    localparam integer FLAG_SHORT = 1;
    localparam integer FLAG_EOT = 2;

    // State fields: tracking a frame, its marker came where the last frame predicted it,
    // every symbol so far was legal, the flags, the position of the last symbol, and the
    // frame was received inverted
    localparam integer F_POS = 0;
    localparam integer F_FLAGS = POS_W;
    localparam integer F_GOOD = POS_W + FLAGS_W;
    localparam integer F_SYNC = F_GOOD + 1;
    localparam integer F_TRACK = F_SYNC + 1;
    localparam integer F_INVERT = F_TRACK + 1;

    // Step the checker by one symbol
    function automatic [STATE_W+1:0] step(input [STATE_W-1:0] state, input marker_plus, input marker_minus,
                                          input [SW-1:0] symbol, input [SW-1:0] previous);
        reg             invert;
        reg             track;
        reg             sync;
        reg             good;
        reg [FLAGS_W-1:0] flags;
        reg [POS_W-1:0] index;
        reg             flag_pair;
        reg             legal;
        reg             frame_done;
        reg             marker;
        reg             expected;
        reg [SW-1:0]    flag_set;
        begin
            invert = state[F_INVERT];
            track = state[F_TRACK];
            sync = state[F_SYNC];
            good = state[F_GOOD];
            flags = state[F_FLAGS+:FLAGS_W];
            index = state[F_POS+:POS_W] + 1'b1;
            frame_done = 1'b0;
            marker = marker_plus || marker_minus;
            expected = invert ? marker_minus : marker_plus;
            flag_set = invert ? SYM_MINUS2 : SYM_PLUS2;

            flag_pair = ((previous == SYM_PLUS2) && (symbol == SYM_MINUS2)) ||
                        ((previous == SYM_MINUS2) && (symbol == SYM_PLUS2));
            legal = (index >= POS_PATTERN_FIRST) ?
                    ((symbol == SYM_PLUS2) || (symbol == SYM_MINUS2) || (symbol == SYM_ZERO)) :
                    (index == POS_READY || index == POS_SHORT || index == POS_EOT) ? flag_pair : 1'b1;

            if (track && index == POS_MARKER_LAST && expected) begin
                // Confirm the frame with the marker where it was predicted
                sync = 1'b1;
                good = 1'b1;
                flags = {FLAGS_W{1'b0}};
            end else if (marker && (!track || index == POS_MARKER_LAST ||
                                    (!sync && (index < POS_MARKER_LAST || index > POS_OVERLAP_LAST)))) begin
                // Start an unconfirmed frame at a marker of either sign. A frame whose marker is
                // missing at its predicted place hunts again from this symbol on.
                track = 1'b1;
                sync = 1'b0;
                good = 1'b1;
                flags = {FLAGS_W{1'b0}};
                index = POS_MARKER_LAST;
                invert = marker_minus;
            end else if (!track || index == POS_MARKER_LAST) begin
                // Hunt for a marker
                track = 1'b0;
                sync = 1'b0;
            end else begin
                good = good && legal;
                if (index == POS_READY) begin
                    flags[FLAG_READY] = (previous == flag_set);
                end
                if (index == POS_SHORT) begin
                    flags[FLAG_SHORT] = (previous == flag_set);
                end
                if (index == POS_EOT) begin
                    flags[FLAG_EOT] = (previous == flag_set);
                end
                frame_done = sync && (index == POS_FRAME_LAST);
            end

            step = {frame_done, frame_done && good, invert, track, sync, good, flags, index};
        end
    endfunction

    reg  [STATE_W-1:0] state_reg;
    reg                pattern_ok_reg;
    reg  [1:0]         five_level_reg;

    wire [SW-1:0]      sym [0:RECENT_SYMS-1];
    wire               plus_even;
    wire               plus_odd;
    wire               minus_even;
    wire               minus_odd;
    wire [STATE_W+1:0] even_step;
    wire [STATE_W+1:0] odd_step;
    wire [STATE_W-1:0] state_next;
    wire               done_even;
    wire               done_odd;
    wire               valid_even;
    wire               valid_odd;

    genvar k;
    generate
        for (k = 0; k < RECENT_SYMS; k = k + 1) begin : g_sym
            assign sym[k] = symbols[k*SW+:SW];
        end
    endgenerate

    // Find a marker +2 -2 +2 -2 -2 +2, or its negation, ending on the even or the odd symbol
    assign plus_even = (sym[6] == SYM_PLUS2) && (sym[5] == SYM_MINUS2) && (sym[4] == SYM_PLUS2) &&
                       (sym[3] == SYM_MINUS2) && (sym[2] == SYM_MINUS2) && (sym[1] == SYM_PLUS2);
    assign plus_odd = (sym[5] == SYM_PLUS2) && (sym[4] == SYM_MINUS2) && (sym[3] == SYM_PLUS2) &&
                      (sym[2] == SYM_MINUS2) && (sym[1] == SYM_MINUS2) && (sym[0] == SYM_PLUS2);
    assign minus_even = (sym[6] == SYM_MINUS2) && (sym[5] == SYM_PLUS2) && (sym[4] == SYM_MINUS2) &&
                        (sym[3] == SYM_PLUS2) && (sym[2] == SYM_PLUS2) && (sym[1] == SYM_MINUS2);
    assign minus_odd = (sym[5] == SYM_MINUS2) && (sym[4] == SYM_PLUS2) && (sym[3] == SYM_MINUS2) &&
                       (sym[2] == SYM_PLUS2) && (sym[1] == SYM_PLUS2) && (sym[0] == SYM_MINUS2);

    // Step the even symbol, then the odd one
    assign even_step = step(state_reg, plus_even, minus_even, sym[1], sym[2]);
    assign odd_step = step(even_step[STATE_W-1:0], plus_odd, minus_odd, sym[0], sym[1]);
    assign state_next = odd_step[STATE_W-1:0];

    assign done_even = even_step[STATE_W+1];
    assign valid_even = even_step[STATE_W];
    assign done_odd = odd_step[STATE_W+1];
    assign valid_odd = odd_step[STATE_W];

    always @(posedge clk) begin
        if (!rst_n || start) begin
            state_reg <= {STATE_W{1'b0}};
        end else begin
            state_reg <= state_next;
        end
    end

    // Keep the result of the last frame until the next one or a loss of the marker
    always @(posedge clk) begin
        if (!rst_n || start) begin
            pattern_ok_reg <= 1'b0;
        end else if (!state_next[F_SYNC]) begin
            pattern_ok_reg <= 1'b0;
        end else if (done_odd) begin
            pattern_ok_reg <= valid_odd;
        end else if (done_even) begin
            pattern_ok_reg <= valid_even;
        end
    end

    // Raise five-level slicing from the first symbol after an end-of-training frame. The
    // decisions on the input left the DFE input ALP_DFE_LAT clocks ago, so the bits are set
    // that much ahead of the frame end as seen here.
    wire armed;

    assign armed = state_next[F_SYNC] && state_next[F_GOOD] && state_next[F_FLAGS+FLAG_EOT];

    always @(posedge clk) begin
        if (!rst_n || start) begin
            five_level_reg <= 2'b00;
        end else begin
            if (armed && state_next[F_POS+:POS_W] >= POS_ARM_ODD) begin
                five_level_reg[1] <= 1'b1;
            end
            if (armed && state_next[F_POS+:POS_W] >= POS_ARM_EVEN) begin
                five_level_reg[0] <= 1'b1;
            end
        end
    end

    assign frame_end = valid_even || valid_odd;
    assign frame_flags = done_even ? even_step[F_FLAGS+:FLAGS_W] : odd_step[F_FLAGS+:FLAGS_W];
    assign position = state_reg[F_POS+:POS_W];
    assign pattern_ok = pattern_ok_reg;
    assign inverted = state_reg[F_INVERT];
    assign five_level = five_level_reg;

endmodule
