// Clock gate wrapper

module alp_clock_gate (
    input  wire clk,
    input  wire enable,
    input  wire test_enable,
    output wire gated_clk
);

`ifdef ALP_SYNTH
    // Integrated clock gate of the IHP SG13G2 library
    sg13g2_lgcp_1 u_icg (
        .GCLK(gated_clk),
        .CLK (clk),
        .GATE(enable | test_enable)
    );
`else
    reg enable_latch;

    // Hold the enable through the high phase
    always @(*) begin
        if (!clk) begin
            enable_latch = enable | test_enable;
        end
    end

    reg gated_reg;

    // Change the gated clock in the update region of the edge, so that flops on clk sample the
    // latches behind this gate before they open, as the cell delay ensures in silicon
    always @(posedge clk or negedge clk) begin
        gated_reg <= clk & enable_latch;
    end

    assign gated_clk = gated_reg;
`endif

endmodule
