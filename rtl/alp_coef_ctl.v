// Coefficient operation control

`include "alp_defines.vh"

module alp_coef_ctl (
    input  wire                                          clk,
    input  wire                                          core_rst_n,
    input  wire                                          apb_rst_n,
    input  wire                                          op_start,
    input  wire [1:0]                                    op_code,
    input  wire [`ALP_FILT_W-1:0]                        op_filter,
    input  wire                                          cfg_mode_100tx,
    input  wire                                          seq_idle,
    input  wire                                          diag_snap_req,
    input  wire [1:0]                                    cfg_diag_pair,
    output wire                                          op_busy,
    output wire                                          op_done,
    output wire                                          op_error,
    output wire                                          op_aborted,
    output wire                                          diag_done,
    output wire [`ALP_GROUP_W-1:0]                       grp_next,
    output wire [`ALP_FILTERS-1:0]                       op_sel,
    output wire                                          op_snapshot,
    output wire                                          op_preload,
    input  wire                                          cap_valid,
    input  wire [`ALP_GROUP_W-1:0]                       cap_group,
    output wire                                          shadow_wr_en,
    output wire [`ALP_GROUP_W-1:0]                       shadow_wr_group,
    output wire [`ALP_GROUP_W-1:0]                       shadow_rd_group,
    input  wire [`ALP_FILTERS-1:0]                       bank_cleared,
    output wire [`ALP_FILTERS-1:0]                       bank_valid,
    output wire                                          scan_start,
    input  wire                                          scan_busy,
    input  wire                                          scan_done
);

    localparam [1:0] OP_SNAPSHOT = 2'd1;
    localparam [1:0] OP_PRELOAD = 2'd2;

    localparam [1:0] ST_IDLE = 2'd0;
    localparam [1:0] ST_TRANSFER = 2'd1;
    localparam [1:0] ST_SCAN = 2'd2;

    localparam integer COUNT_W = 8;
    localparam [COUNT_W-1:0] PRELOAD_LAST = 8'd3;
    localparam [COUNT_W-1:0] SNAPSHOT_LAST = 8'd4;
    localparam [COUNT_W-1:0] SCAN_LIMIT = 8'd255;
    localparam [`ALP_FILT_W-1:0] FIRST_UNGATED = `ALP_FILT_FFE;
    localparam [`ALP_GROUP_W-1:0] FIRST_NEXT_GROUP = 2'd1;

    reg  [                 1:0] state_reg;
    reg  [                 1:0] state_next;
    reg  [         COUNT_W-1:0] count_reg;
    reg  [         COUNT_W-1:0] count_next;
    reg  [     `ALP_FILT_W-1:0] target_reg;
    reg  [     `ALP_FILT_W-1:0] target_next;
    reg                         preload_reg;
    reg                         preload_next;
    reg                         diag_reg;
    reg                         diag_next;
    reg  [    `ALP_GROUP_W-1:0] next_group_reg;
    reg                         done_reg;
    reg                         done_next;
    reg                         error_reg;
    reg                         error_next;
    reg                         aborted_reg;
    reg                         aborted_next;
    reg                         diag_done_reg;
    reg                         diag_done_next;
    reg                         scan_start_reg;
    reg                         scan_start_next;
    reg                         abort_pending_reg;
    reg                         diag_pending_reg;
    reg                         diag_request_reg;
    reg  [    `ALP_FILTERS-1:0] valid_reg;
    reg  [    `ALP_FILTERS-1:0] valid_set;
    reg  [    `ALP_FILTERS-1:0] valid_clear;

    wire                        control_reset;
    wire                        running;
    wire                        transferring;
    wire                        abort_now;
    wire                        abort_emit;
    wire                        diag_rise;
    wire                        diag_start;
    wire                        start_gated;
    wire                        start_bad;
    wire                        target_gated;
    wire [    `ALP_FILTERS-1:0] target_onehot;
    wire [     `ALP_FILT_W-1:0] diag_filter;

    // Reset and abort conditions
    assign control_reset = !core_rst_n || !apb_rst_n;
    assign running       = state_reg != ST_IDLE;
    assign transferring  = state_reg == ST_TRANSFER && !count_reg[2];
    assign abort_now     = control_reset && (running || op_start);
    assign abort_emit    = apb_rst_n && (abort_now || abort_pending_reg);

    // Detect a diagnostic request from the sequencer
    assign diag_rise   = diag_snap_req && !diag_request_reg;
    assign diag_start  = diag_pending_reg && !running && !op_start;
    assign diag_filter = `ALP_FILT_EC + {3'd0, cfg_diag_pair};

    // Check a software command
    assign start_gated  = cfg_mode_100tx && op_filter < FIRST_UNGATED;
    assign start_bad    = (op_code != OP_SNAPSHOT && op_code != OP_PRELOAD) || op_filter >= `ALP_FILTERS;
    assign target_gated = cfg_mode_100tx && target_reg < FIRST_UNGATED;

    // Decode the target bank
    genvar f;
    generate
        for (f = 0; f < `ALP_FILTERS; f = f + 1) begin : g_target
            assign target_onehot[f] = target_reg == f;
        end
    endgenerate

    // Operation sequence
    always @(*) begin
        state_next      = state_reg;
        count_next      = count_reg + 1'b1;
        target_next     = target_reg;
        preload_next    = preload_reg;
        diag_next       = diag_reg;
        done_next       = 1'b0;
        error_next      = 1'b0;
        aborted_next    = 1'b0;
        diag_done_next  = 1'b0;
        scan_start_next = 1'b0;
        valid_set       = bank_cleared;
        valid_clear     = {`ALP_FILTERS{1'b0}};

        case (state_reg)
            ST_IDLE: begin
                count_next = {COUNT_W{1'b0}};

                // Start a software command
                if (op_start) begin
                    target_next  = op_filter;
                    preload_next = op_code == OP_PRELOAD;
                    diag_next    = 1'b0;
                    if (start_bad || start_gated || (op_code == OP_PRELOAD && !seq_idle)) begin
                        done_next  = 1'b1;
                        error_next = 1'b1;
                    end else begin
                        state_next = ST_TRANSFER;
                    end
                end else if (diag_start) begin
                    // Start the diagnostic snapshot
                    target_next  = diag_filter;
                    preload_next = 1'b0;
                    diag_next    = 1'b1;
                    if (cfg_mode_100tx) begin
                        diag_done_next = 1'b1;
                    end else begin
                        state_next = ST_TRANSFER;
                    end
                end
            end

            ST_TRANSFER: begin
                // Stop at once when the filter's clock is gated. Stop a preload too when the sequencer leaves
                // idle, because its bank clear would otherwise mix with the preloaded words.
                if (target_gated || (preload_reg && !seq_idle)) begin
                    state_next = ST_IDLE;
                    if (diag_reg) begin
                        diag_done_next = 1'b1;
                    end else begin
                        done_next  = 1'b1;
                        error_next = 1'b1;
                    end
                    if (preload_reg) begin
                        valid_clear = target_onehot;
                    end
                end else if (preload_reg && count_reg == PRELOAD_LAST) begin
                    // Finish a preload in its last transfer clock
                    state_next = ST_IDLE;
                    done_next  = 1'b1;
                    valid_set  = bank_cleared | target_onehot;
                end else if (!preload_reg && count_reg == SNAPSHOT_LAST) begin
                    // Finish a snapshot once the last group is captured
                    count_next = {COUNT_W{1'b0}};
                    if (diag_reg) begin
                        state_next      = ST_SCAN;
                        scan_start_next = 1'b1;
                    end else begin
                        state_next = ST_IDLE;
                        done_next  = 1'b1;
                    end
                end
            end

            ST_SCAN: begin
                // End the scan, or give up after the scan limit
                if (scan_done || count_reg == SCAN_LIMIT) begin
                    state_next     = ST_IDLE;
                    diag_done_next = 1'b1;
                end
            end

            default: begin
                state_next = ST_IDLE;
            end
        endcase

        // Abort on either reset
        if (control_reset) begin
            state_next     = ST_IDLE;
            count_next     = {COUNT_W{1'b0}};
            done_next      = abort_emit;
            error_next     = abort_emit;
            aborted_next   = abort_emit;
            diag_done_next = core_rst_n && ((running && diag_reg) || diag_pending_reg);
            valid_set      = {`ALP_FILTERS{1'b0}};
            valid_clear    = {`ALP_FILTERS{1'b1}};
        end else if (abort_pending_reg) begin
            done_next    = 1'b1;
            error_next   = 1'b1;
            aborted_next = 1'b1;
        end
    end

    // Operation state
    always @(posedge clk) begin
        state_reg       <= state_next;
        count_reg       <= count_next;
        done_reg        <= done_next;
        error_reg       <= error_next;
        aborted_reg     <= aborted_next;
        diag_done_reg   <= diag_done_next;
        scan_start_reg  <= scan_start_next;
        target_reg      <= target_next;
        preload_reg     <= preload_next;
        diag_reg        <= diag_next;
        valid_reg       <= (valid_reg | valid_set) & ~valid_clear;
    end

    // Keep an abort seen during the APB reset until the status can take it
    always @(posedge clk) begin
        if (!core_rst_n && !apb_rst_n) begin
            abort_pending_reg <= 1'b0;
        end else begin
            abort_pending_reg <= !apb_rst_n && (abort_pending_reg || abort_now);
        end
    end

    // Hold a diagnostic request until the machine is free
    always @(posedge clk) begin
        if (control_reset) begin
            diag_pending_reg <= 1'b0;
        end else begin
            diag_pending_reg <= (diag_pending_reg && !diag_start) || diag_rise;
        end
    end

    always @(posedge clk) begin
        if (!core_rst_n) begin
            diag_request_reg <= 1'b0;
        end else begin
            diag_request_reg <= diag_snap_req;
        end
    end

    // Count update slots from the end of core reset, one slot ahead. Every filter registers its own
    // copy of the slot, because the slot drives over a thousand lane and bank loads. The next slot
    // reads 0 during core reset, so that every copy holds slot 0 in the first clock after it.
    always @(posedge clk) begin
        if (!core_rst_n) begin
            next_group_reg <= FIRST_NEXT_GROUP;
        end else begin
            next_group_reg <= next_group_reg + 1'b1;
        end
    end

    assign grp_next        = next_group_reg & {`ALP_GROUP_W{core_rst_n}};
    assign op_sel          = transferring ? target_onehot : {`ALP_FILTERS{1'b0}};
    assign op_snapshot     = transferring && !preload_reg;
    assign op_preload      = transferring && preload_reg;
    assign shadow_wr_en    = cap_valid && state_reg == ST_TRANSFER && !preload_reg;
    assign shadow_wr_group = cap_group;
    assign scan_start      = scan_start_reg;
    assign bank_valid      = valid_reg;
    assign op_busy         = running || done_reg || abort_pending_reg || diag_pending_reg || scan_busy;
    assign op_done         = done_reg;
    assign op_error        = error_reg;
    assign op_aborted      = aborted_reg;
    assign diag_done       = diag_done_reg;

    // Read the shadow for the next slot, because its write register delays the words by one clock
    assign shadow_rd_group = next_group_reg;

endmodule
