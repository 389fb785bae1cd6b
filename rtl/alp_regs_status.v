// APB status counters and interrupts

`include "alp_defines.vh"
`include "alp_regs_map.vh"

module alp_regs_status (
    input  wire                                          clk,
    input  wire                                          apb_rst_n,
    input  wire                                          write_en,
    input  wire [11:0]                                   addr,
    input  wire [`ALP_IRQ_W-1:0]                         wdata,
    input  wire [`ALP_PAIRS*2-1:0]                       clip_inc,
    input  wire [3:0]                                    tx_illegal_inc,
    input  wire [`ALP_SAT_W-1:0]                         sat_event,
    input  wire                                          ev_link_up,
    input  wire                                          ev_link_down,
    input  wire                                          ev_restart,
    input  wire                                          op_done,
    input  wire                                          op_error,
    input  wire                                          diag_done,
    output wire [`ALP_PAIRS*16-1:0]                      clip_count,
    output wire [15:0]                                   illegal_count,
    output wire [`ALP_SAT_W-1:0]                         sat_status,
    output wire [`ALP_IRQ_W-1:0]                         irq_status,
    output wire [`ALP_IRQ_W-1:0]                         irq_enable,
    output wire                                          irq
);

    localparam integer NP = `ALP_PAIRS;
    localparam integer CW = 16;

    reg  [NP*CW-1:0]                    clip_count_reg;
    reg  [CW-1:0]                       illegal_count_reg;
    reg  [`ALP_SAT_W-1:0]               sat_status_reg;
    reg  [`ALP_IRQ_W-1:0]               irq_status_reg;
    reg  [`ALP_IRQ_W-1:0]               irq_enable_reg;
    reg                                 irq_reg;
    wire [`ALP_IRQ_W-1:0]               irq_event;

    // Count clipped samples and illegal symbols
    genvar c;
    generate
        for (c = 0; c < NP; c = c + 1) begin : g_clip
            localparam [11:0] CLIP_ADDR = `ALP_A_CLIP_A + 12'd4 * c[11:0];

            wire [CW:0] clip_sum;

            assign clip_sum = {1'b0, clip_count_reg[c*CW+:CW]} + {{(CW - 1) {1'b0}}, clip_inc[c*2+:2]};

            always @(posedge clk) begin
                if (!apb_rst_n) begin
                    clip_count_reg[c*CW+:CW] <= {CW{1'b0}};
                end else if (write_en && addr == CLIP_ADDR) begin
                    clip_count_reg[c*CW+:CW] <= {{(CW - 2) {1'b0}}, clip_inc[c*2+:2]};
                end else begin
                    clip_count_reg[c*CW+:CW] <= clip_sum[CW] ? {CW{1'b1}} : clip_sum[CW-1:0];
                end
            end
        end
    endgenerate

    wire [CW:0] illegal_sum;

    assign illegal_sum = {1'b0, illegal_count_reg} + {{(CW - 3) {1'b0}}, tx_illegal_inc};

    always @(posedge clk) begin
        if (!apb_rst_n) begin
            illegal_count_reg <= {CW{1'b0}};
        end else if (write_en && addr == `ALP_A_ILLEGAL) begin
            illegal_count_reg <= {{(CW - 4) {1'b0}}, tx_illegal_inc};
        end else begin
            illegal_count_reg <= illegal_sum[CW] ? {CW{1'b1}} : illegal_sum[CW-1:0];
        end
    end

    // Collect sticky saturation and interrupt events
    assign irq_event[`ALP_IRQ_LINK_UP]    = ev_link_up;
    assign irq_event[`ALP_IRQ_LINK_DOWN]  = ev_link_down;
    assign irq_event[`ALP_IRQ_RESTART]    = ev_restart;
    assign irq_event[`ALP_IRQ_COEF_DONE]  = op_done;
    assign irq_event[`ALP_IRQ_COEF_ERROR] = op_error;
    assign irq_event[`ALP_IRQ_DIAG_DONE]  = diag_done;
    assign irq_event[`ALP_IRQ_SATURATION] = |sat_event;
    assign irq_event[`ALP_IRQ_CLIP]       = |clip_inc;

    always @(posedge clk) begin
        if (!apb_rst_n) begin
            sat_status_reg <= {`ALP_SAT_W{1'b0}};
            irq_status_reg <= {`ALP_IRQ_W{1'b0}};
            irq_enable_reg <= {`ALP_IRQ_W{1'b0}};
            irq_reg        <= 1'b0;
        end else begin
            if (write_en && addr == `ALP_A_SAT_STATUS) begin
                sat_status_reg <= (sat_status_reg & ~wdata[`ALP_SAT_W-1:0]) | sat_event;
            end else begin
                sat_status_reg <= sat_status_reg | sat_event;
            end
            if (write_en && addr == `ALP_A_IRQ_STATUS) begin
                irq_status_reg <= (irq_status_reg & ~wdata[`ALP_IRQ_W-1:0]) | irq_event;
            end else begin
                irq_status_reg <= irq_status_reg | irq_event;
            end
            if (write_en && addr == `ALP_A_IRQ_ENABLE) begin
                irq_enable_reg <= wdata[`ALP_IRQ_W-1:0];
            end
            irq_reg <= |(irq_status_reg & irq_enable_reg);
        end
    end

    assign irq = irq_reg;

    assign clip_count    = clip_count_reg;
    assign illegal_count = illegal_count_reg;
    assign sat_status    = sat_status_reg;
    assign irq_status    = irq_status_reg;
    assign irq_enable    = irq_enable_reg;

endmodule
