// Clock-level cell models for proofs

// Open the gate for the whole clock after its enable. The flops see exactly this at every edge,
// because the bank latches take their write registers in the high phase of that clock.
module sg13g2_lgcp_1 (
    input  wire CLK,
    input  wire GATE,
    output wire GCLK
);

    reg enable_reg;

    always @(posedge CLK) begin
        enable_reg <= GATE;
    end

    assign GCLK = enable_reg;

endmodule

// Latch transparent while its gate is high
module sg13g2_dlhrq_1 (
    input  wire D,
    input  wire GATE,
    input  wire RESET_B,
    output wire Q
);

    reg state;

    always @(*) begin
        if (!RESET_B) begin
            state = 1'b0;
        end else if (GATE) begin
            state = D;
        end
    end

    assign Q = state;

endmodule
