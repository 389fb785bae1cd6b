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
    wire [`ALP_XFER_W-1:0]        bank_group     [0:`ALP_GROUPS-1];
    reg  [`ALP_XFER_W-1:0]        write_data_reg;
    reg  [`ALP_XFER_W-1:0]        selected_group;
    reg  [`ALP_XFER_W-1:0]        merged;
    reg  [WIDTH-1:0]              selected_word;
    integer                       lane;
    integer                       merge_lane;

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

    // Select the read address
    assign read_address = scan_active ? scan_address : address;
    assign read_group   = transfer_active && !scan_active ? transfer_group : read_address[`ALP_GROUP_W-1:0];
    assign read_lane    = read_address[`ALP_SHADOW_ADDR_W-1:`ALP_GROUP_W];
    assign write_group  = address[`ALP_GROUP_W-1:0];
    assign write_lane   = address[`ALP_SHADOW_ADDR_W-1:`ALP_GROUP_W];

    // Read one group, lane l carrying word 4l + g
    genvar g;
    genvar l;
    generate
        for (g = 0; g < `ALP_GROUPS; g = g + 1) begin : g_group
            for (l = 0; l < LANES; l = l + 1) begin : g_lane
                assign bank_group[g][l*WIDTH+:WIDTH] = words[(l*`ALP_GROUPS+g)*WIDTH+:WIDTH];
            end
        end
    endgenerate

    always @(*) begin
        selected_group = bank_group[read_group];
    end

    assign group_data = selected_group;

    // Read one word of the selected group
    always @(*) begin
        selected_word = {WIDTH{1'b0}};
        for (lane = 0; lane < LANES; lane = lane + 1) begin
            if (read_lane == lane[LANE_W-1:0]) begin
                selected_word = selected_group[lane*WIDTH+:WIDTH];
            end
        end
    end

    assign word_data = selected_word;

    // Merge one APB word into the rest of its group
    always @(*) begin
        for (merge_lane = 0; merge_lane < LANES; merge_lane = merge_lane + 1) begin
            if (write_lane == merge_lane[LANE_W-1:0]) begin
                merged[merge_lane*WIDTH+:WIDTH] = write_data;
            end else begin
                merged[merge_lane*WIDTH+:WIDTH] = selected_group[merge_lane*WIDTH+:WIDTH];
            end
        end
    end

    // Load the write register in every clock, which saves its hold multiplexer. The bank takes it only in
    // the slot of a written group.
    always @(posedge clk) begin
        if (capture_en) begin
            write_data_reg <= capture_data;
        end else begin
            write_data_reg <= merged;
        end
    end

    // Open the written group in the clock in which its data is registered
    generate
        for (g = 0; g < `ALP_GROUPS; g = g + 1) begin : g_write
            assign group_write[g] = capture_en ? (capture_group == g) : (write_en && write_group == g);
        end
    endgenerate

endmodule
