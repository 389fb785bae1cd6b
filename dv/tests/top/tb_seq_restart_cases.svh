// Restarts in the quiet state

localparam logic [31:0] SEQ_RESTART_CTRL_ENABLE = 32'h03;
localparam logic [31:0] SEQ_RESTART_CTRL_LOADED = 32'h0B;
localparam logic [31:0] SEQ_RESTART_CTRL_RESTART = 32'h13;
localparam logic [31:0] SEQ_RESTART_CTRL_LOADED_RESTART = 32'h1B;
localparam logic [31:0] SEQ_RESTART_CTRL_OFF = 32'h02;
localparam logic [31:0] SEQ_RESTART_T_QUIET = 32'h40;
localparam logic [`ALP_FILTERS-1:0] SEQ_RESTART_ALL_BANKS = '1;
localparam int SEQ_RESTART_CLEAR_CLOCKS = 8;
localparam int SEQ_RESTART_TRACE = 48;
localparam int SEQ_RESTART_SHOWN = 16;
localparam int SEQ_RESTART_QUIET_TIMEOUT = 64;
localparam int SEQ_RESTART_W1_TIMEOUT = 4096;
localparam int SEQ_RESTART_IDLE_TIMEOUT = 64;
localparam int SEQ_RESTART_W1_OFFSET = 32;
localparam int SEQ_RESTART_SNAPSHOT_DELAY = 50;
localparam int SEQ_RESTART_FILL_BASE = 100;
localparam int SEQ_RESTART_FILL_STEP = 13;
localparam int SEQ_RESTART_FFE_CURSOR = 2;
localparam logic [15:0] SEQ_RESTART_FFE_INIT = 16'h1200;

// Read the sequencer's ports directly, because a clear and its report never reach a register
`define SEQ_RESTART_SEQ g_end[MASTER].u_top.u_seq

// Per-clock trace of the master's sequencer from a start clock
longint seq_restart_trace_start = -1;
int seq_restart_state_at[SEQ_RESTART_TRACE];
logic [`ALP_FILTERS-1:0] seq_restart_clear_at[SEQ_RESTART_TRACE];
logic [`ALP_FILTERS-1:0] seq_restart_cleared_at[SEQ_RESTART_TRACE];
logic [`ALP_FILTERS-1:0] seq_restart_valid_at[SEQ_RESTART_TRACE];
bit seq_restart_event_at[SEQ_RESTART_TRACE];

// Clear statistics per bank while a test watches
bit seq_restart_watch = 1'b0;
int seq_restart_clear_clocks[`ALP_FILTERS];
int seq_restart_run[`ALP_FILTERS];
int seq_restart_shortest[`ALP_FILTERS];
int seq_restart_clears[`ALP_FILTERS];
int seq_restart_reported[`ALP_FILTERS];
int seq_restart_reports[`ALP_FILTERS];

// Sample in the middle of each clock, where the ports hold that clock's values
always @(negedge clk[MASTER]) begin
  longint offset;
  logic [`ALP_FILTERS-1:0] clear;
  logic [`ALP_FILTERS-1:0] cleared;

  clear = `SEQ_RESTART_SEQ.coef_clear;
  cleared = `SEQ_RESTART_SEQ.bank_cleared;
  if (seq_restart_trace_start >= 0) begin
    offset = cycles[MASTER] - seq_restart_trace_start;
    if (offset >= 0 && offset < SEQ_RESTART_TRACE) begin
      seq_restart_state_at[offset] = int'(`SEQ_RESTART_SEQ.state);
      seq_restart_clear_at[offset] = clear;
      seq_restart_cleared_at[offset] = cleared;
      seq_restart_valid_at[offset] = `SEQ_RESTART_SEQ.bank_valid;
      seq_restart_event_at[offset] = `SEQ_RESTART_SEQ.ev_restart;
    end
  end

  // Close each clear in the clock in which it falls, and note whether it is reported there
  if (seq_restart_watch) begin
    for (int i = 0; i < `ALP_FILTERS; i++) begin
      if (clear[i]) begin
        seq_restart_run[i]++;
        seq_restart_clear_clocks[i]++;
      end else if (seq_restart_run[i] > 0) begin
        seq_restart_clears[i]++;
        seq_restart_reported[i] += int'(cleared[i]);
        if (seq_restart_shortest[i] < 0 || seq_restart_run[i] < seq_restart_shortest[i]) begin
          seq_restart_shortest[i] = seq_restart_run[i];
        end
        seq_restart_run[i] = 0;
      end
      seq_restart_reports[i] += int'(cleared[i]);
    end
  end
end

// Start the statistics with no clear open
task automatic seq_restart_watch_start();
  for (int i = 0; i < `ALP_FILTERS; i++) begin
    seq_restart_clear_clocks[i] = 0;
    seq_restart_run[i] = 0;
    seq_restart_shortest[i] = -1;
    seq_restart_clears[i] = 0;
    seq_restart_reported[i] = 0;
    seq_restart_reports[i] = 0;
  end
  seq_restart_watch = 1'b1;
endtask

// Start a trace whose first entry is a given clock
task automatic seq_restart_trace_from(input longint clock);
  for (int i = 0; i < SEQ_RESTART_TRACE; i++) begin
    seq_restart_state_at[i] = -1;
    seq_restart_clear_at[i] = 'x;
    seq_restart_cleared_at[i] = 'x;
    seq_restart_valid_at[i] = 'x;
    seq_restart_event_at[i] = 1'b0;
  end
  seq_restart_trace_start = clock;
endtask

// Wait for the master's sequencer to enter a state, up to a number of clocks
task automatic seq_restart_wait_state(input int state, input int timeout, output longint entry);
  int clocks;
  clocks = 0;
  @(negedge clk[MASTER]);
  while (int'(`SEQ_RESTART_SEQ.state) != state && clocks < timeout) begin
    @(negedge clk[MASTER]);
    clocks++;
  end
  entry = int'(`SEQ_RESTART_SEQ.state) == state ? cycles[MASTER] : -1;
endtask

// Disable the link, keeping the role, and wait for idle
task automatic seq_restart_to_idle(input string label);
  longint entry;
  reg_write(MASTER, REG_CTRL, SEQ_RESTART_CTRL_OFF);
  seq_restart_wait_state(STATE_IDLE, SEQ_RESTART_IDLE_TIMEOUT, entry);
  check(entry >= 0, $sformatf("%s: sequencer not idle within %0d clocks of CTRL = ROLE_MASTER", label,
                              SEQ_RESTART_IDLE_TIMEOUT));
endtask

// Clear and set HELD_VALID, so that loaded state may be used again
task automatic seq_restart_held_valid();
  reg_write(MASTER, REG_HELD_VALID, 32'h0);
  reg_write(MASTER, REG_HELD_VALID, 32'h1);
endtask

// Taps of a filter index
function automatic int seq_restart_taps(input int filter);
  if (filter < `ALP_PAIRS) begin
    return `ALP_EC_TAPS;
  end
  if (filter < 16) begin
    return `ALP_NEXT_TAPS;
  end
  if (filter < 20) begin
    return `ALP_FFE_TAPS;
  end
  return `ALP_DFE_TAPS;
endfunction

// Give a word of a bank after its clear: an FFE clear outside the acquisition loads FFE_INIT.INIT (reset
// value here) into the cursor tap and its negated half into the tap after it
function automatic logic [15:0] seq_restart_clear_word(input int filter, input int k);
  if (filter >= 16 && filter < 20 && k == SEQ_RESTART_FFE_CURSOR) begin
    return SEQ_RESTART_FFE_INIT;
  end
  if (filter >= 16 && filter < 20 && k == SEQ_RESTART_FFE_CURSOR + 1) begin
    return -($signed(SEQ_RESTART_FFE_INIT) >>> 1);
  end
  return 16'h0;
endfunction

// Words of the trace as hex, one per clock over a span
function automatic string seq_restart_words(input logic [`ALP_FILTERS-1:0] words[SEQ_RESTART_TRACE], input int first,
                                            input int last);
  string text;
  text = "";
  for (int i = first; i <= last; i++) begin
    text = {text, $sformatf(" %06x", words[i])};
  end
  return text;
endfunction

// States of the trace from S on
function automatic string seq_restart_states(input int first);
  string text;
  text = "";
  for (int i = first; i < first + SEQ_RESTART_SHOWN; i++) begin
    text = {text, $sformatf(" %0d", seq_restart_state_at[i])};
  end
  return text;
endfunction

// Restart into a loaded attempt j clocks into the quiet state's clear of every bank
task automatic seq_restart_clear_point(input int j);
  longint entry;
  longint setup;
  longint last_entry;
  longint fall;
  logic first_error;
  logic second_error;
  int waits;
  int first;
  int events;
  string event_text;
  int cut;
  int unreported;
  int late;
  int shortest;
  int longest;
  string label;

  label = $sformatf("j = %0d", j);
  seq_restart_held_valid();
  reg_write(MASTER, REG_CTRL, SEQ_RESTART_CTRL_ENABLE);
  seq_restart_wait_state(STATE_W1, SEQ_RESTART_W1_TIMEOUT, entry);
  check(entry >= 0, $sformatf("%s: stimulus: no W1 within %0d clocks of CTRL = LINK_EN | ROLE_MASTER", label,
                              SEQ_RESTART_W1_TIMEOUT));
  if (entry < 0) begin
    return;
  end
  reg_expect(MASTER, REG_BANK_VALID, 32'hFFFFFF, 32'hFFFFFFFF, 1'b0);
  wait_clocks(MASTER, SEQ_RESTART_W1_OFFSET);

  // RESTART in clock S, the loaded restart in S + 2 + j
  @(negedge clk[MASTER]);
  setup = cycles[MASTER] + 1;
  first = 2;
  seq_restart_trace_from(setup - first);
  g_end[MASTER].u_apb.write_pair(REG_CTRL, SEQ_RESTART_CTRL_RESTART, SEQ_RESTART_CTRL_LOADED_RESTART, j, first_error,
                                 second_error, waits);
  check(!first_error && !second_error && waits == 0,
        $sformatf("%s: stimulus: CTRL writes answered PSLVERR %0d and %0d with %0d wait states", label, first_error,
                  second_error, waits));
  $display("%s: %s: W1 entry at clock %0d, CTRL = LINK_EN | ROLE_MASTER | RESTART in clock S = %0d, CTRL = LINK_EN | ROLE_MASTER | USE_LOADED | RESTART in S + %0d",
           test_name, label, entry, setup, 2 + j);
  while (cycles[MASTER] < seq_restart_trace_start + SEQ_RESTART_TRACE) begin
    @(negedge clk[MASTER]);
  end

  // Show the clocks around both restarts
  $display("%s: %s: states S to S + %0d:%s", test_name, label, SEQ_RESTART_SHOWN - 1, seq_restart_states(first));
  $display("%s: %s: coef_clear S to S + %0d:%s", test_name, label, SEQ_RESTART_SHOWN - 1,
           seq_restart_words(seq_restart_clear_at, first, first + SEQ_RESTART_SHOWN - 1));
  $display("%s: %s: bank_cleared S to S + %0d:%s", test_name, label, SEQ_RESTART_SHOWN - 1,
           seq_restart_words(seq_restart_cleared_at, first, first + SEQ_RESTART_SHOWN - 1));
  $display("%s: %s: bank_valid S to S + %0d:%s", test_name, label, SEQ_RESTART_SHOWN - 1,
           seq_restart_words(seq_restart_valid_at, first, first + SEQ_RESTART_SHOWN - 1));
  events = 0;
  event_text = "";
  for (int c = 0; c < SEQ_RESTART_TRACE; c++) begin
    if (seq_restart_event_at[c]) begin
      events++;
      event_text = {event_text, c < first ? $sformatf(" S - %0d", first - c) : $sformatf(" S + %0d", c - first)};
    end
  end
  $display("%s: %s: ev_restart in %0d clocks:%s", test_name, label, events, event_text);

  // Stimulus: the quiet state and a clear of every bank begin in S + 2, and both restarts act
  check(seq_restart_state_at[first+1] != STATE_QUIET && seq_restart_state_at[first+2] == STATE_QUIET &&
            seq_restart_clear_at[first+1] == '0 && seq_restart_clear_at[first+2] == SEQ_RESTART_ALL_BANKS,
        $sformatf("%s: stimulus: state %0d then %0d and coef_clear 0x%06x then 0x%06x in S + 1 and S + 2, expected the quiet state and a clear of every bank from S + 2",
                  label, seq_restart_state_at[first+1], seq_restart_state_at[first+2], seq_restart_clear_at[first+1],
                  seq_restart_clear_at[first+2]));
  check(events == 2, $sformatf("%s: stimulus: %0d ev_restart pulses from S - 2 to S + %0d, expected two",
                               label, events, SEQ_RESTART_TRACE - first - 1));

  // Every bank: cleared without a gap for at least 8 clocks from S + 2, reported in the clock in which the clear falls
  last_entry = first + 4 + j;
  cut = 0;
  unreported = 0;
  late = 0;
  shortest = SEQ_RESTART_TRACE;
  longest = 0;
  for (int i = 0; i < `ALP_FILTERS; i++) begin
    fall = -1;
    for (int c = first + 2; c < SEQ_RESTART_TRACE && fall < 0; c++) begin
      if (seq_restart_clear_at[c][i] !== 1'b1) begin
        fall = c;
      end
    end
    if (fall < 0) begin
      late++;
      shortest = 0;
      continue;
    end
    shortest = int'(fall) - first - 2 < shortest ? int'(fall) - first - 2 : shortest;
    longest = int'(fall) - first - 2 > longest ? int'(fall) - first - 2 : longest;
    cut += int'(fall - first - 2 < SEQ_RESTART_CLEAR_CLOCKS);
    late += int'(fall > last_entry + SEQ_RESTART_CLEAR_CLOCKS);
    unreported += int'(seq_restart_cleared_at[fall][i] !== 1'b1);
  end
  $display("%s: %s: the clear begun in S + 2 lasted %0d to %0d clocks, %0d banks cut short, %0d without their report, %0d still cleared past S + %0d",
           test_name, label, shortest, longest, cut, unreported, late, last_entry - first + SEQ_RESTART_CLEAR_CLOCKS);
  check(cut == 0, $sformatf("%s: %0d banks cleared for fewer than %0d clocks from S + 2 (shortest %0d)", label, cut,
                            SEQ_RESTART_CLEAR_CLOCKS, shortest));
  check(unreported == 0, $sformatf("%s: %0d banks without bank_cleared in the clock in which their clear fell", label,
                                   unreported));
  check(late == 0, $sformatf("%s: %0d banks still cleared past 8 clocks after the last quiet entry (S + %0d)", label,
                             late, last_entry - first));

  // Every bank has been cleared and reported, so every valid bit is set
  reg_expect(MASTER, REG_BANK_VALID, 32'hFFFFFF, 32'hFFFFFFFF, 1'b0);
  seq_restart_to_idle(label);
endtask

task automatic test_seq_restart_in_quiet_clear();
  power_up();
  require_probe();
  reg_write(MASTER, REG_T_QUIET, SEQ_RESTART_T_QUIET);
  $display("%s: master, T_QUIET 0x%02x, a restart into a loaded attempt 0 to 4 clocks into the quiet state's clear",
           test_name, SEQ_RESTART_T_QUIET);
  for (int j = 0; j <= 4; j++) begin
    seq_restart_clear_point(j);
  end
endtask

// Fill the shadow buffer with nonzero words that every bank keeps as they are
task automatic seq_restart_fill();
  reg_write(MASTER, REG_COEF_ADDR, 32'h0);
  for (int k = 0; k < `ALP_EC_TAPS; k++) begin
    reg_write(MASTER, REG_COEF_DATA, 32'(SEQ_RESTART_FILL_BASE + SEQ_RESTART_FILL_STEP * k));
  end
endtask

// Snapshot a filter and count its tap words that differ from the expected ones
task automatic seq_restart_snapshot(input int filter, input bit expect_cleared, output int wrong, output int first_wrong,
                                    output logic [15:0] first_word);
  logic [31:0] data;
  logic [15:0] expected;
  reg_write(MASTER, REG_COEF_CMD, 32'h80000000 | (32'(OP_SNAPSHOT) << 8) | 32'(filter));
  wait_clocks(MASTER, 8);
  reg_expect(MASTER, REG_COEF_STATUS, 32'h2, 32'hF, 1'b0);
  reg_write(MASTER, REG_COEF_ADDR, 32'h0);
  wrong = 0;
  first_wrong = -1;
  first_word = '0;
  for (int k = 0; k < seq_restart_taps(filter); k++) begin
    reg_read(MASTER, REG_COEF_DATA, data);
    expected = expect_cleared ? seq_restart_clear_word(filter, k) : 16'(SEQ_RESTART_FILL_BASE + SEQ_RESTART_FILL_STEP * k);
    if (data[15:0] != expected) begin
      wrong++;
      if (first_wrong < 0) begin
        first_wrong = k;
        first_word = data[15:0];
      end
    end
  end
endtask

// Restart in a loaded attempt's quiet state into a full training
task automatic seq_restart_loaded_point(input int delay, input bit first_point);
  logic [31:0] status;
  longint quiet;
  longint restart;
  longint w1;
  longint entry;
  int early_clears;
  int cut;
  int unreported;
  int uncleared;
  int shortest;
  int wrong;
  int first_wrong;
  int uncleared_filters;
  logic [15:0] first_word;
  string label;

  label = $sformatf("restart %0d clocks into the quiet state", delay);

  // Preload every bank with nonzero words
  seq_restart_fill();
  for (int filter = 0; filter < `ALP_FILTERS; filter++) begin
    reg_write(MASTER, REG_COEF_CMD, 32'h80000000 | (32'(OP_PRELOAD) << 8) | 32'(filter));
    wait_coef_done(MASTER, 20, status);
    check(!status[2], $sformatf("%s: stimulus: preload of filter %0d ended with an error", label, filter));
  end
  reg_expect(MASTER, REG_BANK_VALID, 32'hFFFFFF, 32'hFFFFFFFF, 1'b0);
  if (first_point) begin
    seq_restart_snapshot(15, 1'b0, wrong, first_wrong, first_word);
    $display("%s: %s: filter 15 preloaded, %0d of %0d words read back differ", test_name, label, wrong,
             `ALP_NEXT_TAPS);
    check(wrong == 0, $sformatf("%s: stimulus: %0d words of filter 15 differ from the preload, first word %0d = 0x%04x",
                                label, wrong, first_wrong, first_word));
  end

  // Loaded attempt, whose quiet state clears no bank
  seq_restart_held_valid();
  seq_restart_watch_start();
  reg_write(MASTER, REG_CTRL, SEQ_RESTART_CTRL_LOADED);
  seq_restart_wait_state(STATE_QUIET, SEQ_RESTART_QUIET_TIMEOUT, quiet);
  check(quiet >= 0, $sformatf("%s: stimulus: no quiet state within %0d clocks of CTRL = LINK_EN | ROLE_MASTER | USE_LOADED",
                              label, SEQ_RESTART_QUIET_TIMEOUT));
  if (quiet < 0) begin
    seq_restart_watch = 1'b0;
    return;
  end
  while (cycles[MASTER] < quiet + delay - 1) begin
    @(negedge clk[MASTER]);
  end
  restart = cycles[MASTER] + 1;
  check(int'(`SEQ_RESTART_SEQ.state) == STATE_QUIET,
        $sformatf("%s: stimulus: state %0d before the restart, quiet expected", label, int'(`SEQ_RESTART_SEQ.state)));
  reg_write(MASTER, REG_CTRL, SEQ_RESTART_CTRL_RESTART);
  early_clears = 0;
  for (int i = 0; i < `ALP_FILTERS; i++) begin
    early_clears += seq_restart_clear_clocks[i];
  end
  $display("%s: %s: quiet entry at clock %0d, CTRL = LINK_EN | ROLE_MASTER | RESTART in clock %0d, %0d bank clear clocks before it",
           test_name, label, quiet, restart, early_clears);
  check(early_clears == 0, $sformatf("%s: %0d bank clear clocks in the loaded attempt's quiet state with every bank valid",
                                     label, early_clears));

  // The full training clears every bank before W1
  seq_restart_watch_start();
  seq_restart_wait_state(STATE_W1, SEQ_RESTART_W1_TIMEOUT, w1);
  seq_restart_watch = 1'b0;
  check(w1 >= 0, $sformatf("%s: stimulus: no W1 within %0d clocks of the restart", label, SEQ_RESTART_W1_TIMEOUT));
  if (w1 < 0) begin
    return;
  end
  uncleared = 0;
  cut = 0;
  unreported = 0;
  shortest = -1;
  for (int i = 0; i < `ALP_FILTERS; i++) begin
    uncleared += int'(seq_restart_clears[i] == 0);
    cut += int'(seq_restart_clears[i] > 0 && seq_restart_shortest[i] < SEQ_RESTART_CLEAR_CLOCKS);
    unreported += int'(seq_restart_clears[i] > seq_restart_reported[i]);
    if (seq_restart_clears[i] > 0 && (shortest < 0 || seq_restart_shortest[i] < shortest)) begin
      shortest = seq_restart_shortest[i];
    end
  end
  $display("%s: %s: W1 entry at clock %0d, between the restart and W1 %0d banks cleared (shortest clear %s), %0d cut short, %0d clears without their report",
           test_name, label, w1, `ALP_FILTERS - uncleared, shortest < 0 ? "none" : $sformatf("%0d clocks", shortest),
           cut, unreported);
  check(uncleared == 0, $sformatf("%s: %0d banks not cleared between the restart and W1", label, uncleared));
  check(cut == 0, $sformatf("%s: %0d banks cleared for fewer than %0d clocks", label, cut, SEQ_RESTART_CLEAR_CLOCKS));
  check(unreported == 0, $sformatf("%s: %0d bank clears without bank_cleared", label, unreported));
  reg_expect(MASTER, REG_BANK_VALID, 32'hFFFFFF, 32'hFFFFFFFF, 1'b0);

  // Snapshot every filter in W1, where no class adapts
  while (cycles[MASTER] < w1 + SEQ_RESTART_SNAPSHOT_DELAY) begin
    @(negedge clk[MASTER]);
  end
  uncleared_filters = 0;
  for (int filter = 0; filter < `ALP_FILTERS; filter++) begin
    check(int'(`SEQ_RESTART_SEQ.state) == STATE_W1,
          $sformatf("%s: stimulus: state %0d at the snapshot of filter %0d, W1 expected", label,
                    int'(`SEQ_RESTART_SEQ.state), filter));
    seq_restart_snapshot(filter, 1'b1, wrong, first_wrong, first_word);
    uncleared_filters += int'(wrong != 0);
    check(wrong == 0, $sformatf("%s: filter %0d in W1: %0d of %0d words not at their clear value (word %0d = 0x%04x)",
                                label, filter, wrong, seq_restart_taps(filter), first_wrong, first_word));
  end
  $display("%s: %s: snapshots from W1 entry + %0d to clock %0d, %0d of %0d filters not at their clear value", test_name,
           label, SEQ_RESTART_SNAPSHOT_DELAY, cycles[MASTER], uncleared_filters, `ALP_FILTERS);
  seq_restart_to_idle(label);
endtask

task automatic test_seq_restart_in_loaded_quiet();
  int delays[3] = '{100, 300, 500};
  power_up();
  require_probe();
  reg_write(MASTER, REG_T_QUIET, SEQ_RESTART_T_QUIET);
  reg_write(MASTER, REG_CTRL, SEQ_RESTART_CTRL_OFF);
  $display("%s: master, T_QUIET 0x%02x, every bank preloaded, a loaded attempt restarted into a full training",
           test_name, SEQ_RESTART_T_QUIET);
  foreach (delays[i]) begin
    seq_restart_loaded_point(delays[i], i == 0);
  end
endtask

`undef SEQ_RESTART_SEQ
