// Balanced adder tree

module alp_sum_tree #(
    parameter integer TERMS       = 8,
    parameter integer IN_W        = 14,
    parameter integer OUT_W       = 17,
    parameter integer SIGNED      = 1,
    // Width of each term, 8 bits per term with term 0 lowest; zero gives every term IN_W bits
    parameter         TERM_WIDTHS = 0
) (
    input  wire [packed_w(TERMS)-1:0] terms,
    output wire [          OUT_W-1:0] sum
);

    localparam integer LEVELS = (TERMS > 1) ? $clog2(TERMS) : 0;
    localparam integer SUM_W = node_w(LEVELS, 0);

    // Width of term i
    function integer term_w;
        input integer index;
        begin
            if (TERM_WIDTHS == 0) begin
                term_w = IN_W;
            end else begin
                term_w = $signed({24'd0, TERM_WIDTHS[8*index+:8]});
            end
        end
    endfunction

    // Bits of the first n terms packed without gaps
    function integer packed_w;
        input integer n;
        integer j;
        begin
            packed_w = 0;
            for (j = 0; j < n; j = j + 1) begin
                packed_w = packed_w + term_w(j);
            end
        end
    endfunction

    // Width of node i of a level: the widest term below it, one bit more per level
    function integer node_w;
        input integer depth;
        input integer node;
        integer j;
        integer widest;
        begin
            widest = 0;
            for (j = node << depth; (j < ((node + 1) << depth)) && (j < TERMS); j = j + 1) begin
                if (term_w(j) > widest) begin
                    widest = term_w(j);
                end
            end
            node_w = widest + depth;
        end
    endfunction

    genvar level;
    genvar i;
    generate
        for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
            localparam integer COUNT = (TERMS + (1 << level) - 1) >> level;

            for (i = 0; i < COUNT; i = i + 1) begin : g_node
                localparam integer WIDTH = node_w(level, i);

                wire [WIDTH-1:0] value;

                if (level == 0) begin : g_leaf
                    localparam integer AT = packed_w(i);

                    assign value = terms[AT+:WIDTH];
                end else begin : g_add
                    localparam integer LEFT_W = node_w(level - 1, 2 * i);

                    wire [LEFT_W-1:0] left;
                    wire              left_ext;

                    assign left = g_level[level-1].g_node[2*i].value;
                    assign left_ext = (SIGNED != 0) && left[LEFT_W-1];

                    // Add a pair, or pass the odd node on
                    if (2 * i + 1 < ((TERMS + (1 << (level - 1)) - 1) >> (level - 1))) begin : g_pair
                        localparam integer RIGHT_W = node_w(level - 1, 2 * i + 1);

                        wire [RIGHT_W-1:0] right;
                        wire               right_ext;

                        assign right = g_level[level-1].g_node[2*i+1].value;
                        assign right_ext = (SIGNED != 0) && right[RIGHT_W-1];
                        assign value = {{(WIDTH - LEFT_W) {left_ext}}, left} + {{(WIDTH - RIGHT_W) {right_ext}}, right};
                    end else begin : g_pass
                        assign value = {{(WIDTH - LEFT_W) {left_ext}}, left};
                    end
                end
            end
        end

        // Extend the root to the output width
        if (OUT_W > SUM_W) begin : g_extend
            wire root_ext;

            assign root_ext = (SIGNED != 0) && g_level[LEVELS].g_node[0].value[SUM_W-1];
            assign sum = {{(OUT_W - SUM_W) {root_ext}}, g_level[LEVELS].g_node[0].value};
        end else begin : g_fit
            assign sum = g_level[LEVELS].g_node[0].value[OUT_W-1:0];
        end
    endgenerate

endmodule
