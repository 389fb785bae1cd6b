// Mode changes and APB resets in the quiet state's clear

localparam logic [31:0] SEQ_CLEAR_CTRL_GIGABIT = 32'h43;
localparam logic [31:0] SEQ_CLEAR_CTRL_100TX = 32'h63;
localparam logic [31:0] SEQ_CLEAR_CTRL_LOADED = 32'h0B;
localparam logic [31:0] SEQ_CLEAR_CTRL_RESET = 32'h40;
localparam logic [`ALP_FILTERS-1:0] SEQ_CLEAR_EQUALIZERS = 24'hFF0000;
localparam int SEQ_CLEAR_CANCELLERS = 16;
localparam int SEQ_CLEAR_RESET_CLOCKS = 4;
localparam int SEQ_CLEAR_ECHO_FILTER = 2;
localparam int SEQ_CLEAR_QUIET_TO_IDLE = 9;
localparam int SEQ_CLEAR_AFTER_TRACE = 256;

`define SEQ_CLEAR_SEQ g_end[MASTER].u_top.u_seq

// Hold both resets of the master low together, which leaves it as after power-up
task automatic seq_clear_power_cycle();
  @(posedge clk[MASTER]);
  core_rst_n[MASTER] <= 1'b0;
  apb_rst_n[MASTER] <= 1'b0;
  repeat (SEQ_CLEAR_RESET_CLOCKS) @(posedge clk[MASTER]);
  core_rst_n[MASTER] <= 1'b1;
  apb_rst_n[MASTER] <= 1'b1;
  wait_clocks(MASTER, 2);
  $display("%s: both resets of the master low for %0d clocks, released at clock %0d", test_name,
           SEQ_CLEAR_RESET_CLOCKS, cycles[MASTER]);
endtask

// Fail unless this is build T
task automatic seq_clear_require_build_t(output bit build_t);
  logic [31:0] data;
  reg_read(MASTER, REG_BUILD, data);
  build_t = data[0];
  check(build_t, "this test needs build T, run it with dv/tb/run.sh probe_t");
endtask

// Preload every bank with the nonzero words of the shadow buffer
task automatic seq_clear_preload_all(input string label);
  logic [31:0] status;
  logic [31:0] valid;
  seq_restart_fill();
  for (int filter = 0; filter < `ALP_FILTERS; filter++) begin
    reg_write(MASTER, REG_COEF_CMD, 32'h80000000 | (32'(OP_PRELOAD) << 8) | 32'(filter));
    wait_coef_done(MASTER, 20, status);
    check(!status[2], $sformatf("%s: stimulus: preload of filter %0d ended with an error", label, filter));
  end
  reg_read(MASTER, REG_BANK_VALID, valid);
  check(valid == 32'hFFFFFF, $sformatf("%s: stimulus: BANK_VALID 0x%06x after preloading every bank, 0xFFFFFF expected",
                                       label, valid));
endtask

// Show the traced clocks from S on
task automatic seq_clear_show_trace(input string label, input int first);
  $display("%s: %s: states S to S + %0d:%s", test_name, label, SEQ_RESTART_SHOWN - 1, seq_restart_states(first));
  $display("%s: %s: coef_clear S to S + %0d:%s", test_name, label, SEQ_RESTART_SHOWN - 1,
           seq_restart_words(seq_restart_clear_at, first, first + SEQ_RESTART_SHOWN - 1));
  $display("%s: %s: bank_cleared S to S + %0d:%s", test_name, label, SEQ_RESTART_SHOWN - 1,
           seq_restart_words(seq_restart_cleared_at, first, first + SEQ_RESTART_SHOWN - 1));
  $display("%s: %s: bank_valid S to S + %0d:%s", test_name, label, SEQ_RESTART_SHOWN - 1,
           seq_restart_words(seq_restart_valid_at, first, first + SEQ_RESTART_SHOWN - 1));
endtask

// Wait until the trace is full
task automatic seq_clear_finish_trace();
  while (cycles[MASTER] < seq_restart_trace_start + SEQ_RESTART_TRACE) begin
    @(negedge clk[MASTER]);
  end
endtask

// Set MODE_100TX j clocks into a gigabit full training's clear of every bank
task automatic seq_clear_mode_set_point(input int j);
  logic [31:0] data;
  logic first_error;
  logic second_error;
  longint setup;
  int waits;
  int first;
  int fall;
  int reports;
  int cut;
  int long_clears;
  int unreported;
  int extra_reports;
  int cut_cancellers;
  int shortest;
  string label;

  label = $sformatf("j = %0d", j);
  reg_write(MASTER, REG_T_QUIET, SEQ_RESTART_T_QUIET);
  reg_read(MASTER, REG_BANK_VALID, data);
  check(data == 32'h0, $sformatf("%s: stimulus: BANK_VALID 0x%06x after power-up, 0 expected", label, data));

  // CTRL = 0x43 in clock S, CTRL = 0x63 in S + 2 + j
  @(negedge clk[MASTER]);
  setup = cycles[MASTER] + 1;
  first = 2;
  seq_restart_trace_from(setup - first);
  g_end[MASTER].u_apb.write_pair(REG_CTRL, SEQ_CLEAR_CTRL_GIGABIT, SEQ_CLEAR_CTRL_100TX, j, first_error,
                                 second_error, waits);
  check(!first_error && !second_error && waits == 0,
        $sformatf("%s: stimulus: CTRL writes answered PSLVERR %0d and %0d with %0d wait states", label, first_error,
                  second_error, waits));
  $display("%s: %s: CTRL = 0x%02x in clock S = %0d, CTRL = 0x%02x in S + %0d", test_name, label,
           SEQ_CLEAR_CTRL_GIGABIT, setup, SEQ_CLEAR_CTRL_100TX, 2 + j);
  seq_clear_finish_trace();
  seq_clear_show_trace(label, first);

  // Stimulus: the quiet state and a clear of every bank begin in S + 2
  check(seq_restart_state_at[first+1] != STATE_QUIET && seq_restart_state_at[first+2] == STATE_QUIET &&
            seq_restart_clear_at[first+1] == '0 && seq_restart_clear_at[first+2] == SEQ_RESTART_ALL_BANKS,
        $sformatf("%s: stimulus: state %0d then %0d and coef_clear 0x%06x then 0x%06x in S + 1 and S + 2, expected the quiet state and a clear of every bank from S + 2",
                  label, seq_restart_state_at[first+1], seq_restart_state_at[first+2], seq_restart_clear_at[first+1],
                  seq_restart_clear_at[first+2]));
  reg_read(MASTER, REG_CTRL, data);
  check(data == SEQ_CLEAR_CTRL_100TX, $sformatf("%s: stimulus: CTRL 0x%08x after the writes, 0x%02x expected", label,
                                                data, SEQ_CLEAR_CTRL_100TX));

  // Every bank: cleared for exactly 8 clocks from S + 2, reported once from S on, in the clock in which the clear falls
  cut = 0;
  long_clears = 0;
  unreported = 0;
  extra_reports = 0;
  cut_cancellers = 0;
  shortest = SEQ_RESTART_TRACE;
  for (int i = 0; i < `ALP_FILTERS; i++) begin
    fall = -1;
    for (int c = first + 2; c < SEQ_RESTART_TRACE && fall < 0; c++) begin
      if (seq_restart_clear_at[c][i] !== 1'b1) begin
        fall = c;
      end
    end
    if (fall < 0) begin
      long_clears++;
      continue;
    end
    shortest = fall - first - 2 < shortest ? fall - first - 2 : shortest;
    cut += int'(fall - first - 2 < SEQ_RESTART_CLEAR_CLOCKS);
    cut_cancellers += int'(i < SEQ_CLEAR_CANCELLERS && fall - first - 2 < SEQ_RESTART_CLEAR_CLOCKS);
    long_clears += int'(fall - first - 2 > SEQ_RESTART_CLEAR_CLOCKS);
    unreported += int'(seq_restart_cleared_at[fall][i] !== 1'b1);
    reports = 0;
    for (int c = first; c < SEQ_RESTART_TRACE; c++) begin
      reports += int'(seq_restart_cleared_at[c][i] === 1'b1);
    end
    extra_reports += int'(reports > 1);
  end
  $display("%s: %s: the clear begun in S + 2 lasted at least %0d clocks, %0d banks cut short (%0d of them cancellers), %0d without their report, %0d longer than %0d clocks, %0d reported more than once",
           test_name, label, shortest, cut, cut_cancellers, unreported, long_clears, SEQ_RESTART_CLEAR_CLOCKS,
           extra_reports);
  check(cut == 0, $sformatf("%s: expected every bank cleared for %0d clocks from S + 2 and reported, seen %0d banks cut short (%0d cancellers), shortest clear %0d clocks",
                            label, SEQ_RESTART_CLEAR_CLOCKS, cut, cut_cancellers, shortest));
  check(unreported == 0, $sformatf("%s: expected bank_cleared in the clock in which each clear fell, seen %0d banks without it",
                                   label, unreported));
  check(long_clears == 0, $sformatf("%s: expected every clear to fall in S + %0d, seen %0d banks still cleared after it",
                                    label, 2 + SEQ_RESTART_CLEAR_CLOCKS, long_clears));
  check(extra_reports == 0, $sformatf("%s: expected one bank_cleared pulse per bank, seen %0d banks with more",
                                      label, extra_reports));

  // Every bank has been cleared and reported, so every valid bit is set
  reg_read(MASTER, REG_BANK_VALID, data);
  $display("%s: %s: BANK_VALID 0x%06x after the clear", test_name, label, data);
  check(data == 32'hFFFFFF, $sformatf("%s: expected BANK_VALID 0xFFFFFF after the clear, seen 0x%06x", label, data));
endtask

task automatic test_seq_mode_set_in_quiet_clear();
  bit build_t;
  power_up();
  require_probe();
  seq_clear_require_build_t(build_t);
  if (!build_t) begin
    return;
  end
  $display("%s: master, T_QUIET 0x%02x, MODE_100TX set 0 to 4 clocks into a gigabit full training's clear",
           test_name, SEQ_RESTART_T_QUIET);
  for (int j = 0; j <= 4; j++) begin
    if (j > 0) begin
      seq_clear_power_cycle();
    end
    seq_clear_mode_set_point(j);
  end
endtask

// Clear MODE_100TX in clock S + offset of a 100BASE-TX full training whose quiet state begins in S + 2
task automatic seq_clear_mode_cleared_point(input int offset);
  logic [31:0] data;
  logic first_error;
  logic second_error;
  logic [15:0] first_word;
  longint setup;
  longint w1;
  int waits;
  int first;
  int uncleared;
  int open_clears;
  int short_clears;
  int unreported;
  int shortest;
  int wrong;
  int first_wrong;
  string label;

  label = $sformatf("MODE_100TX cleared in S + %0d", offset);
  reg_write(MASTER, REG_T_QUIET, SEQ_RESTART_T_QUIET);
  seq_clear_preload_all(label);

  // CTRL = 0x63 in clock S, CTRL = 0x43 in S + offset
  @(negedge clk[MASTER]);
  setup = cycles[MASTER] + 1;
  first = 2;
  seq_restart_trace_from(setup - first);
  seq_restart_watch_start();
  g_end[MASTER].u_apb.write_pair(REG_CTRL, SEQ_CLEAR_CTRL_100TX, SEQ_CLEAR_CTRL_GIGABIT, offset - 2, first_error,
                                 second_error, waits);
  check(!first_error && !second_error && waits == 0,
        $sformatf("%s: stimulus: CTRL writes answered PSLVERR %0d and %0d with %0d wait states", label, first_error,
                  second_error, waits));
  $display("%s: %s: CTRL = 0x%02x in clock S = %0d, CTRL = 0x%02x in S + %0d", test_name, label,
           SEQ_CLEAR_CTRL_100TX, setup, SEQ_CLEAR_CTRL_GIGABIT, offset);
  seq_clear_finish_trace();
  seq_clear_show_trace(label, first);
  check(seq_restart_state_at[first+2] == STATE_QUIET && seq_restart_clear_at[first+2] == SEQ_CLEAR_EQUALIZERS,
        $sformatf("%s: stimulus: state %0d and coef_clear 0x%06x in S + 2, expected the quiet state and a clear of the equalizer banks",
                  label, seq_restart_state_at[first+2], seq_restart_clear_at[first+2]));

  // Every bank of the gigabit full training is cleared for 8 clocks and reported before W1
  seq_restart_wait_state(STATE_W1, SEQ_RESTART_W1_TIMEOUT, w1);
  seq_restart_watch = 1'b0;
  check(w1 >= 0, $sformatf("%s: stimulus: no W1 within %0d clocks", label, SEQ_RESTART_W1_TIMEOUT));
  if (w1 < 0) begin
    return;
  end
  uncleared = 0;
  open_clears = 0;
  short_clears = 0;
  unreported = 0;
  shortest = -1;
  for (int i = 0; i < `ALP_FILTERS; i++) begin
    uncleared += int'(seq_restart_clears[i] == 0);
    open_clears += int'(seq_restart_run[i] > 0);
    short_clears += int'(seq_restart_clears[i] > 0 && seq_restart_shortest[i] < SEQ_RESTART_CLEAR_CLOCKS);
    unreported += int'(seq_restart_clears[i] > seq_restart_reported[i]);
    if (seq_restart_clears[i] > 0 && (shortest < 0 || seq_restart_shortest[i] < shortest)) begin
      shortest = seq_restart_shortest[i];
    end
  end
  $display("%s: %s: W1 entry at clock %0d (S + %0d), before it %0d banks cleared (shortest clear %s), %0d shorter than %0d clocks, %0d clears without their report, %0d still open",
           test_name, label, w1, w1 - setup, `ALP_FILTERS - uncleared,
           shortest < 0 ? "none" : $sformatf("%0d clocks", shortest), short_clears, SEQ_RESTART_CLEAR_CLOCKS,
           unreported, open_clears);
  check(uncleared == 0 && open_clears == 0,
        $sformatf("%s: expected all %0d banks cleared and reported before W1, seen %0d banks not cleared and %0d still in their clear at W1",
                  label, `ALP_FILTERS, uncleared, open_clears));
  check(short_clears == 0, $sformatf("%s: expected no clear shorter than %0d clocks, seen %0d banks with one (shortest %0d clocks)",
                                     label, SEQ_RESTART_CLEAR_CLOCKS, short_clears, shortest));
  check(unreported == 0, $sformatf("%s: expected bank_cleared at the end of every clear, seen %0d clears without it", label,
                                   unreported));
  reg_read(MASTER, REG_BANK_VALID, data);
  check(data == 32'hFFFFFF, $sformatf("%s: expected BANK_VALID 0xFFFFFF in W1, seen 0x%06x", label, data));

  // Snapshot echo filter 2 in W1, where no class adapts
  while (cycles[MASTER] < w1 + SEQ_RESTART_SNAPSHOT_DELAY) begin
    @(negedge clk[MASTER]);
  end
  check(int'(`SEQ_CLEAR_SEQ.state) == STATE_W1,
        $sformatf("%s: stimulus: state %0d at the snapshot, W1 expected", label, int'(`SEQ_CLEAR_SEQ.state)));
  seq_restart_snapshot(SEQ_CLEAR_ECHO_FILTER, 1'b1, wrong, first_wrong, first_word);
  $display("%s: %s: snapshot of filter %0d from W1 entry + %0d, %0d of %0d words not zero", test_name, label,
           SEQ_CLEAR_ECHO_FILTER, SEQ_RESTART_SNAPSHOT_DELAY, wrong, `ALP_EC_TAPS);
  check(wrong == 0, $sformatf("%s: expected all %0d words of filter %0d zero in W1, seen %0d not zero (word %0d = 0x%04x)",
                              label, `ALP_EC_TAPS, SEQ_CLEAR_ECHO_FILTER, wrong, first_wrong, first_word));
endtask

task automatic test_seq_mode_cleared_in_quiet_clear();
  int offsets[3] = '{6, 7, 8};
  bit build_t;
  power_up();
  require_probe();
  seq_clear_require_build_t(build_t);
  if (!build_t) begin
    return;
  end
  $display("%s: master, T_QUIET 0x%02x, every bank preloaded, MODE_100TX cleared in the 100BASE-TX quiet clear",
           test_name, SEQ_RESTART_T_QUIET);
  foreach (offsets[i]) begin
    if (i > 0) begin
      seq_clear_power_cycle();
    end
    seq_clear_mode_cleared_point(offsets[i]);
  end
endtask

// APB reset sampled low at the edge that ends clock S + offset of a loaded attempt whose quiet state begins in S + 2
task automatic seq_clear_apb_reset_point(input int offset);
  logic [31:0] data;
  longint setup;
  longint reset_clock;
  int first;
  int idle;
  int active;
  int clear_clocks;
  int reports;
  string label;

  label = $sformatf("APB reset in S + %0d", offset);
  reg_write(MASTER, REG_T_QUIET, SEQ_RESTART_T_QUIET);
  seq_clear_preload_all(label);
  seq_restart_held_valid();

  // CTRL = 0x0B in clock S, apb_rst_n low in clock S + offset
  @(negedge clk[MASTER]);
  setup = cycles[MASTER] + 2;
  first = 2;
  seq_restart_trace_from(setup - first);
  seq_restart_watch_start();
  seq_case_write_at(MASTER, setup, REG_CTRL, SEQ_CLEAR_CTRL_LOADED);
  seq_case_wait_until(setup + offset - 2);
  reset_clock = cycles[MASTER] + 1;
  apb_reset(MASTER, 1);
  $display("%s: %s: CTRL = 0x%02x in clock S = %0d, apb_rst_n low in S + %0d", test_name, label,
           SEQ_CLEAR_CTRL_LOADED, setup, reset_clock - setup);
  seq_clear_finish_trace();
  wait_clocks(MASTER, SEQ_CLEAR_AFTER_TRACE);
  seq_restart_watch = 1'b0;
  seq_clear_show_trace(label, first);
  check(reset_clock == setup + offset,
        $sformatf("%s: stimulus: apb_rst_n low in clock S + %0d", label, reset_clock - setup));
  check(seq_restart_state_at[first+1] != STATE_QUIET && seq_restart_state_at[first+2] == STATE_QUIET,
        $sformatf("%s: stimulus: state %0d then %0d in S + 1 and S + 2, quiet expected from S + 2", label,
                  seq_restart_state_at[first+1], seq_restart_state_at[first+2]));
  reg_read(MASTER, REG_CTRL, data);
  check(data == SEQ_CLEAR_CTRL_RESET, $sformatf("%s: stimulus: CTRL 0x%08x after the APB reset, reset value 0x%02x expected",
                                                label, data, SEQ_CLEAR_CTRL_RESET));

  // No bank is cleared or reported, and the sequencer is idle 9 clocks after its quiet entry
  clear_clocks = 0;
  reports = 0;
  for (int i = 0; i < `ALP_FILTERS; i++) begin
    clear_clocks += seq_restart_clear_clocks[i];
    reports += seq_restart_reports[i];
  end
  idle = -1;
  for (int c = first + 2; c < SEQ_RESTART_TRACE && idle < 0; c++) begin
    if (seq_restart_state_at[c] == STATE_IDLE) begin
      idle = c;
    end
  end
  active = 0;
  for (int c = idle < 0 ? SEQ_RESTART_TRACE : idle; c < SEQ_RESTART_TRACE; c++) begin
    active += int'(seq_restart_state_at[c] != STATE_IDLE);
  end
  $display("%s: %s: from S to S + %0d, %0d bank clear clocks and %0d bank_cleared pulses, %s", test_name, label,
           SEQ_RESTART_TRACE - first + SEQ_CLEAR_AFTER_TRACE - 1, clear_clocks, reports,
           idle < 0 ? "no idle in the trace" : $sformatf("idle from S + %0d", idle - first));
  check(clear_clocks == 0 && reports == 0,
        $sformatf("%s: expected no bank cleared or reported, seen %0d bank clear clocks and %0d bank_cleared pulses",
                  label, clear_clocks, reports));
  check(idle >= 0 && idle <= first + 2 + SEQ_CLEAR_QUIET_TO_IDLE && active == 0,
        $sformatf("%s: expected idle from S + %0d at the latest and then throughout the trace, seen %s and %0d clocks outside idle after it",
                  label, 2 + SEQ_CLEAR_QUIET_TO_IDLE,
                  idle < 0 ? "no idle" : $sformatf("idle from S + %0d", idle - first), active));

  // The reset cleared every valid bit and no clear set one again
  reg_read(MASTER, REG_BANK_VALID, data);
  $display("%s: %s: BANK_VALID 0x%06x after the reset", test_name, label, data);
  check(data == 32'h0, $sformatf("%s: expected BANK_VALID 0 after the APB reset, seen 0x%06x", label, data));
endtask

task automatic test_seq_apb_reset_in_loaded_quiet();
  int offsets[2] = '{7, 8};
  power_up();
  require_probe();
  $display("%s: master, T_QUIET 0x%02x, every bank preloaded, HELD_VALID set, an APB reset in a loaded attempt's quiet state",
           test_name, SEQ_RESTART_T_QUIET);
  foreach (offsets[i]) begin
    if (i > 0) begin
      seq_clear_power_cycle();
    end
    seq_clear_apb_reset_point(offsets[i]);
  end
endtask

`undef SEQ_CLEAR_SEQ
