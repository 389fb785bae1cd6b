// Coefficient latch bank

`include "alp_defines.vh"

module alp_coef_bank #(
    parameter integer TAPS  = 96,
    parameter integer WIDTH = 16
) (
    input  wire                        clk,
    input  wire                        test_enable,
    input  wire [`ALP_GROUPS-1:0]      group_write,
    input  wire [(TAPS/`ALP_GROUPS)*WIDTH-1:0] write_data,
    output wire [TAPS*WIDTH-1:0]       coef
);

    localparam integer LANES = TAPS / `ALP_GROUPS;

    genvar g;
    genvar l;
`ifdef ALP_SYNTH
    genvar b;
`endif
    generate
        for (g = 0; g < `ALP_GROUPS; g = g + 1) begin : g_group
            wire group_clk;

            // Gate one group. Its enable is raised in the clock before the write registers hold the data.
            alp_clock_gate u_gate (
                .clk        (clk),
                .enable     (group_write[g]),
                .test_enable(test_enable),
                .gated_clk  (group_clk)
            );

            for (l = 0; l < LANES; l = l + 1) begin : g_lane
`ifdef ALP_SYNTH
                // Use the reset latch with its reset tied off, the smallest latch of the library
                for (b = 0; b < WIDTH; b = b + 1) begin : g_bit
                    sg13g2_dlhrq_1 u_latch (
                        .Q      (coef[(l*`ALP_GROUPS+g)*WIDTH+b]),
                        .D      (write_data[l*WIDTH+b]),
                        .GATE   (group_clk),
                        .RESET_B(1'b1)
                    );
                end
`else
                reg [WIDTH-1:0] state;

                // Transparent in the high phase of the gated clock
                always @(*) begin
                    if (group_clk) begin
                        state = write_data[l*WIDTH +: WIDTH];
                    end
                end

                assign coef[(l*`ALP_GROUPS + g)*WIDTH +: WIDTH] = state;
`endif
            end
        end
    endgenerate

endmodule
