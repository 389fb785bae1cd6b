// Coefficient shadow buffer

`include "alp_defines.vh"

module alp_regs_shadow (
    input  wire                          clk,
    input  wire                          capture_en,
    input  wire [`ALP_GROUP_W-1:0]       capture_group,
    input  wire [`ALP_XFER_W-1:0]        capture_data,
    input  wire                          write_en,
    input  wire [`ALP_SHADOW_ADDR_W-1:0] address,
    input  wire [`ALP_COEF_W-1:0]        write_data,
    input  wire                          transfer_active,
    input  wire [`ALP_GROUP_W-1:0]       transfer_group,
    input  wire                          scan_active,
    input  wire [`ALP_SHADOW_ADDR_W-1:0] scan_address,
    output wire [`ALP_XFER_W-1:0]        group_data,
    output wire [`ALP_COEF_W-1:0]        word_data
);

    localparam integer LANES = `ALP_XFER_LANES;
    localparam integer WIDTH = `ALP_COEF_W;
    localparam integer WORDS = `ALP_SHADOW_WORDS;
    localparam integer LANE_W = `ALP_SHADOW_ADDR_W - `ALP_GROUP_W;

    wire [WORDS*WIDTH-1:0]        words;
    wire [`ALP_SHADOW_ADDR_W-1:0] read_address;
    wire [`ALP_GROUP_W-1:0]       read_group;
    wire [LANE_W-1:0]             read_lane;
    wire [`ALP_GROUP_W-1:0]       write_group;
    wire [LANE_W-1:0]             write_lane;
    wire [`ALP_GROUPS-1:0]        group_write;
    wire [`ALP_XFER_W-1:0]        write_next;
    reg  [`ALP_XFER_W-1:0]        write_data_reg;
    reg  [WIDTH-1:0]              selected_word;
    integer                       lane;

    // Latch bank written one group at a time
    alp_coef_bank #(
        .TAPS (WORDS),
        .WIDTH(WIDTH)
    ) u_bank (
        .clk        (clk),
        .test_enable(1'b0),
        .group_write(group_write),
        .write_data (write_data_reg),
        .coef       (words)
    );

    // Select the read address. An operation reads the group of the next update slot, so that the write
    // register holds group g in the preload clock of slot g.
    assign read_address = scan_active ? scan_address : address;
    assign read_group   = transfer_active && !scan_active ? transfer_group : read_address[`ALP_GROUP_W-1:0];
    assign read_lane    = read_address[`ALP_SHADOW_ADDR_W-1:`ALP_GROUP_W];
    assign write_group  = address[`ALP_GROUP_W-1:0];
    assign write_lane   = address[`ALP_SHADOW_ADDR_W-1:`ALP_GROUP_W];

    // Pick each lane's next word from the capture, the APB word or the read group. The sources are
    // selected one-hot per lane, so the group read and the merge share one AND-OR level.
    genvar g;
    genvar l;
    generate
        for (l = 0; l < LANES; l = l + 1) begin : g_lane
            wire                   take_capture;
            wire                   take_write;
            wire [`ALP_GROUPS-1:0] take_group;
            reg  [WIDTH-1:0]       group_word;
            integer                group;

            assign take_capture = capture_en;
            assign take_write   = !capture_en && write_en && write_lane == l;

            for (g = 0; g < `ALP_GROUPS; g = g + 1) begin : g_take
                assign take_group[g] = !capture_en && !take_write && read_group == g;
            end

            always @(*) begin
                group_word = {WIDTH{1'b0}};
                for (group = 0; group < `ALP_GROUPS; group = group + 1) begin
                    group_word = group_word |
                        (words[(l*`ALP_GROUPS+group)*WIDTH+:WIDTH] & {WIDTH{take_group[group]}});
                end
            end

            assign write_next[l*WIDTH+:WIDTH] = (capture_data[l*WIDTH+:WIDTH] & {WIDTH{take_capture}}) |
                                                (write_data & {WIDTH{take_write}}) | group_word;
        end
    endgenerate

    // Read one word of the read group. No read meets a capture or a write, so the next word is the bank word.
    always @(*) begin
        selected_word = {WIDTH{1'b0}};
        for (lane = 0; lane < LANES; lane = lane + 1) begin
            if (read_lane == lane[LANE_W-1:0]) begin
                selected_word = write_next[lane*WIDTH+:WIDTH];
            end
        end
    end

    assign word_data = selected_word;

    // Load the write register in every clock, which saves its hold multiplexer. The bank takes it only in
    // the slot of a written group. Outside a capture or a write it holds the group read for the next slot,
    // which the preload lanes take from the register to keep the read multiplexer out of their path.
    always @(posedge clk) begin
        write_data_reg <= write_next;
    end

    assign group_data = write_data_reg;

    // Open the written group in the clock in which its data is registered
    generate
        for (g = 0; g < `ALP_GROUPS; g = g + 1) begin : g_write
            assign group_write[g] = capture_en ? (capture_group == g) : (write_en && write_group == g);
        end
    endgenerate

endmodule
