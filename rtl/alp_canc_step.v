// Canceller step and dither

`include "alp_defines.vh"

module alp_canc_step #(
    parameter integer STEP_W = 21,
    parameter integer LFSR_W = 17
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [2*`ALP_CERR_W-1:0] canc_err,
    input  wire [    `ALP_MU_W-1:0] mu,
    input  wire                     adapt,
    input  wire                     slot_odd,
    output wire [       STEP_W-1:0] step,
    output wire [       LFSR_W-1:0] lfsr
);

    localparam integer LFSR_STEPS = 4;
    localparam [LFSR_W-1:0] LFSR_SEED = {{(LFSR_W - 1) {1'b0}}, 1'b1};

    reg     [2*`ALP_CERR_W-1:0] err_reg;
    reg     [       LFSR_W-1:0] lfsr_reg;
    reg     [       LFSR_W-1:0] lfsr_next;

    wire    [  `ALP_CERR_W-1:0] slot_err;
    wire    [  `ALP_CERR_W-1:0] slot_term;

    integer                     i;

    // Retime the error; lanes use it one clock after it arrives
    always @(posedge clk) begin
        err_reg <= canc_err;
    end

    // Take the even slot for even groups, the odd slot for odd groups
    assign slot_err = slot_odd ? err_reg[`ALP_CERR_W+:`ALP_CERR_W] : err_reg[0+:`ALP_CERR_W];

    // Zero the step outside adaptation, so that every lane writes back the value it read
    assign slot_term = slot_err & {`ALP_CERR_W{adapt}};

    // Scale by the step exponent
    assign step = {{(STEP_W - `ALP_CERR_W) {slot_term[`ALP_CERR_W-1]}}, slot_term} << mu;

    // Advance the dither register x^17 + x^14 + 1 by four steps per clock
    always @(*) begin
        lfsr_next = lfsr_reg;
        for (i = 0; i < LFSR_STEPS; i = i + 1) begin
            lfsr_next = {lfsr_next[LFSR_W-2:0], lfsr_next[16] ^ lfsr_next[13]};
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            lfsr_reg <= LFSR_SEED;
        end else begin
            lfsr_reg <= lfsr_next;
        end
    end

    assign lfsr = lfsr_reg;

endmodule
