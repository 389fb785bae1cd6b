// Balanced adder tree

module alp_sum_tree #(
    parameter integer TERMS  = 8,
    parameter integer IN_W   = 14,
    parameter integer OUT_W  = 17,
    parameter integer SIGNED = 1
) (
    input  wire [TERMS*IN_W-1:0] terms,
    output wire [     OUT_W-1:0] sum
);

    localparam integer LEVELS = (TERMS > 1) ? $clog2(TERMS) : 0;
    localparam integer SUM_W = IN_W + LEVELS;

    genvar level;
    genvar i;
    generate
        for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
            localparam integer COUNT = (TERMS + (1 << level) - 1) >> level;
            localparam integer WIDTH = IN_W + level;

            wire [COUNT*WIDTH-1:0] value;

            if (level == 0) begin : g_leaf
                assign value = terms;
            end else begin : g_node
                localparam integer PREV_COUNT = (TERMS + (1 << (level - 1)) - 1) >> (level - 1);
                localparam integer PREV_W = WIDTH - 1;

                for (i = 0; i < COUNT; i = i + 1) begin : g_term
                    wire [PREV_W-1:0] left;
                    wire              left_ext;

                    assign left = g_level[level-1].value[2*i*PREV_W+:PREV_W];
                    assign left_ext = (SIGNED != 0) && left[PREV_W-1];

                    // Add a pair, or pass the odd term on
                    if (2 * i + 1 < PREV_COUNT) begin : g_pair
                        wire [PREV_W-1:0] right;
                        wire              right_ext;

                        assign right = g_level[level-1].value[(2*i+1)*PREV_W+:PREV_W];
                        assign right_ext = (SIGNED != 0) && right[PREV_W-1];
                        assign value[i*WIDTH+:WIDTH] = {left_ext, left} + {right_ext, right};
                    end else begin : g_pass
                        assign value[i*WIDTH+:WIDTH] = {left_ext, left};
                    end
                end
            end
        end

        // Extend the root to the output width
        if (OUT_W > SUM_W) begin : g_extend
            wire root_ext;

            assign root_ext = (SIGNED != 0) && g_level[LEVELS].value[SUM_W-1];
            assign sum = {{(OUT_W - SUM_W) {root_ext}}, g_level[LEVELS].value};
        end else begin : g_fit
            assign sum = g_level[LEVELS].value[OUT_W-1:0];
        end
    endgenerate

endmodule
