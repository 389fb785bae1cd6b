// Sequencer progress checker

`include "alp_defines.vh"
`include "alp_seq_states.vh"

module alp_seq_progress_check (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    cfg_link_en,
    input wire                    cfg_role_master,
    input wire                    cfg_mode_100tx,
    input wire [1:0]              cfg_rx_pair,
    input wire                    cfg_force_en,
    input wire [`ALP_TIMER_W-1:0] cfg_t_quiet,
    input wire [`ALP_TIMER_W-1:0] cfg_t_w1,
    input wire [`ALP_TIMER_W-1:0] cfg_t_w2,
    input wire [`ALP_TIMER_W-1:0] cfg_t_w2sub,
    input wire [`ALP_TIMER_W-1:0] cfg_t_w3,
    input wire [`ALP_TIMER_W-1:0] cfg_t_w4,
    input wire [`ALP_TIMER_W-1:0] cfg_t_ready,
    input wire [`ALP_PAIRS-1:0]   energy_det,
    input wire [4:0]              state,
    input wire [4:0]              state_next,
    input wire                    window_enter,
    input wire                    armed
);

    localparam integer CW = 24;
    localparam integer UNIT = 1 << `ALP_TIMER_UNIT_LOG2;
    localparam [CW-1:0] GUARD = `ALP_SEQ_GUARD;
    localparam [CW-1:0] CLEAR_CLOCKS = 9;
    localparam [CW-1:0] FURTHER_CLOCKS = 9;

    localparam [4:0] ST_QUIET = `ALP_SEQ_QUIET;
    localparam [4:0] ST_LISTEN = `ALP_SEQ_LISTEN;
    localparam [4:0] ST_W1 = `ALP_SEQ_W1;
    localparam [4:0] ST_W2 = `ALP_SEQ_W2;
    localparam [4:0] ST_W3 = `ALP_SEQ_W3;
    localparam [4:0] ST_W4 = `ALP_SEQ_W4;
    localparam [4:0] ST_READY = `ALP_SEQ_READY;
    localparam [4:0] ST_LINK = `ALP_SEQ_LINK;
    localparam [4:0] ST_DIAG = `ALP_SEQ_DIAG;

    wire          master;
    wire [3:0]    used_pairs;
    wire          energy_all;
    wire          energy_none;
    reg  [CW-1:0] limit;
    wire [CW-1:0] timer_bound;
    wire [CW-1:0] window_bound;
    wire [CW-1:0] quiet_bound;
    reg  [`ALP_TIMER_W-1:0] quiet_reg;
    wire [CW-1:0] quiet_least;
    wire          waiting;

    assign master     = cfg_role_master && !cfg_mode_100tx;
    assign used_pairs = cfg_mode_100tx ? (4'b0001 << cfg_rx_pair) : 4'b1111;
    assign energy_all = &(energy_det | ~used_pairs);
    assign energy_none = ~|(energy_det & used_pairs);

    // Take the largest training and snapshot times of a diagnostic window, because its two steps
    // end by the values in force at their own ends
    reg  [`ALP_TIMER_W-1:0] w3_reg;
    reg  [`ALP_TIMER_W-1:0] ready_reg;
    wire [`ALP_TIMER_W-1:0] w3_most;
    wire [`ALP_TIMER_W-1:0] ready_most;

    assign w3_most    = w3_reg > cfg_t_w3 ? w3_reg : cfg_t_w3;
    assign ready_most = ready_reg > cfg_t_ready ? ready_reg : cfg_t_ready;

    always @(posedge clk) begin
        if (!rst_n || window_enter) begin
            w3_reg    <= {`ALP_TIMER_W{1'b0}};
            ready_reg <= {`ALP_TIMER_W{1'b0}};
        end else begin
            w3_reg    <= w3_most;
            ready_reg <= ready_most;
        end
    end

    // Window limit in timer units, with the guard where the window carries one
    always @(*) begin
        case (state)
            ST_QUIET:  limit = cfg_t_quiet;
            ST_LISTEN: limit = cfg_t_w1;
            ST_W1:     limit = master ? cfg_t_w1 : cfg_t_w1 + GUARD;
            ST_W2:     limit = cfg_t_w2sub + cfg_t_w2 + (master ? 3 * GUARD : GUARD);
            ST_W3:     limit = master ? cfg_t_w3 : cfg_t_w3 + GUARD;
            ST_W4:     limit = cfg_t_w4;
            ST_DIAG:   limit = w3_most + ready_most + `ALP_SEQ_DIAG_FILL;
            default:   limit = cfg_t_ready;
        endcase
    end

    // Bound in clocks. The quiet state and the diagnostic also wait for the bank clear, the diagnostic
    // waits for its lines to refill before each pass, and it takes one clock between its training and
    // its snapshot step. A new mode or new bank valid bits in the quiet state can add a further
    // clear of 9 clocks.
    assign timer_bound  = limit * UNIT + (state == ST_DIAG ? 1 : 0);
    assign window_bound = (state == ST_QUIET || state == ST_DIAG) && timer_bound < CLEAR_CLOCKS ?
                          CLEAR_CLOCKS + (state == ST_QUIET ? FURTHER_CLOCKS : 0) :
                          timer_bound + (state == ST_QUIET ? FURTHER_CLOCKS : 0);
    // The quiet bound of a restart uses the quiet time of the last clock, which the restart rule holds
    assign quiet_bound  = (quiet_reg * UNIT < CLEAR_CLOCKS ? CLEAR_CLOCKS : quiet_reg * UNIT) + FURTHER_CLOCKS;
    assign quiet_least  = cfg_t_quiet == 0 ? 0 : (cfg_t_quiet - 1) * UNIT;

    // Windows that wait on a timer. The link waits only until its training-frame check arms.
    assign waiting = state == ST_QUIET || state == ST_LISTEN || state == ST_W1 || state == ST_W2 ||
                     state == ST_W3 || state == ST_W4 || state == ST_READY || state == ST_DIAG ||
                     (state == ST_LINK && !armed && !cfg_mode_100tx);

    reg  [CW-1:0]           dwell_reg;
    reg  [CW-1:0]           most_reg;
    wire [CW-1:0]           most;
    reg                     forced_reg;
    reg                     quiet_done_reg;
    reg  [CW-1:0]           since_reg;
    reg                     calm_reg;
    reg                     reached_reg;
    reg                     heard_reg;
    reg                     master_reg;
    reg                     mode_reg;
    wire                    restart;

    assign restart = window_enter && state_next == ST_QUIET;

    // Count clocks in the window, keep its largest bound, and note a window held by FORCE. A timer
    // register written in mid-window moves the limit, and the window ends by the largest one.
    assign most = most_reg > window_bound ? most_reg : window_bound;

    always @(posedge clk) begin
        if (!rst_n) begin
            dwell_reg  <= {CW{1'b0}};
            most_reg   <= {CW{1'b0}};
            forced_reg <= 1'b0;
        end else if (window_enter) begin
            dwell_reg  <= {CW{1'b0}};
            most_reg   <= {CW{1'b0}};
            forced_reg <= cfg_force_en;
        end else begin
            dwell_reg  <= dwell_reg == {CW{1'b1}} ? dwell_reg : dwell_reg + 1'b1;
            most_reg   <= most;
            forced_reg <= forced_reg || cfg_force_en;
        end
    end

    // Note a quiet time served in full, kept through listening
    always @(posedge clk) begin
        if (!rst_n) begin
            quiet_done_reg <= 1'b0;
        end else if (window_enter) begin
            if (state == ST_QUIET) begin
                quiet_done_reg <= dwell_reg >= quiet_least;
            end else if (state != ST_LISTEN) begin
                quiet_done_reg <= 1'b0;
            end
        end
    end

    // Follow each restart until W1, while software, the role and the quiet time stay put. Count from the
    // restart or from the last clock without energy on every used pair. A gigabit slave must first have
    // heard the far end silent after the restart, because it waits for the start of the master's next W1.
    always @(posedge clk) begin
        if (!rst_n) begin
            since_reg   <= {CW{1'b0}};
            calm_reg    <= 1'b0;
            reached_reg <= 1'b0;
            heard_reg   <= 1'b0;
        end else if (restart) begin
            since_reg   <= {CW{1'b0}};
            calm_reg    <= 1'b1;
            reached_reg <= 1'b0;
            heard_reg   <= 1'b0;
        end else begin
            since_reg   <= !energy_all ? {CW{1'b0}} : since_reg == {CW{1'b1}} ? since_reg : since_reg + 1'b1;
            calm_reg    <= calm_reg && cfg_link_en && !cfg_force_en && master == master_reg &&
                           cfg_mode_100tx == mode_reg && cfg_t_quiet == quiet_reg;
            reached_reg <= reached_reg || state == ST_W1;
            heard_reg   <= heard_reg || master || cfg_mode_100tx ||
                           (energy_none && (state == ST_QUIET || state == ST_LISTEN));
        end
        master_reg <= master;
        mode_reg   <= cfg_mode_100tx;
        quiet_reg  <= cfg_t_quiet;
    end

    // Remember the last clock, to find the first clock of W1
    reg window_enter_prev_reg;
    reg w1_prev_reg;

    always @(posedge clk) begin
        window_enter_prev_reg <= window_enter;
        w1_prev_reg           <= state == ST_W1;
    end

    // Property terms, shared by the simulation and the proof
    wire leaves_in_time;
    wire w1_after_quiet;
    wire restart_reaches_w1;

    assign leaves_in_time     = !(waiting && !forced_reg) || dwell_reg <= most;
    assign w1_after_quiet     = !(state == ST_W1 && window_enter_prev_reg && !w1_prev_reg) || quiet_done_reg;
    assign restart_reaches_w1 = !(calm_reg && heard_reg && !reached_reg && state != ST_W1) ||
                                since_reg <= quiet_bound + 1;

`ifdef ALP_FORMAL
    always @(*) begin
        if (rst_n) begin
            assert (leaves_in_time);
            assert (w1_after_quiet);
            assert (restart_reaches_w1);
        end
    end
`else
    // Leave every waiting window within its timer bound, unless FORCE holds it
    assert property (@(posedge clk) disable iff (!rst_n) waiting && !forced_reg |-> dwell_reg <= most)
    else $error("seq_progress_check: state %0d waited %0d clocks, bound %0d", state, dwell_reg, most);

    // Enter W1 only after a quiet time served in full
    assert property (@(posedge clk) disable iff (!rst_n)
                     state == ST_W1 && window_enter_prev_reg && !w1_prev_reg |-> quiet_done_reg)
    else $error("seq_progress_check: W1 entered without the quiet time");

    // Reach W1 from a restart through the quiet time, with the far energy present after a silence
    assert property (@(posedge clk) disable iff (!rst_n)
                     calm_reg && heard_reg && !reached_reg && state != ST_W1 |-> since_reg <= quiet_bound + 1)
    else $error("seq_progress_check: W1 not reached %0d clocks after a restart", since_reg);
`endif

endmodule

bind alp_seq alp_seq_progress_check u_seq_progress_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_link_en    (cfg_link_en),
    .cfg_role_master(cfg_role_master),
    .cfg_mode_100tx (cfg_mode_100tx),
    .cfg_rx_pair    (cfg_rx_pair),
    .cfg_force_en   (cfg_force_en),
    .cfg_t_quiet    (cfg_t_quiet),
    .cfg_t_w1       (cfg_t_w1),
    .cfg_t_w2       (cfg_t_w2),
    .cfg_t_w2sub    (cfg_t_w2sub),
    .cfg_t_w3       (cfg_t_w3),
    .cfg_t_w4       (cfg_t_w4),
    .cfg_t_ready    (cfg_t_ready),
    .energy_det     (energy_det),
    .state          (state_reg),
    .state_next     (state_next),
    .window_enter   (window_enter),
    .armed          (armed)
);
