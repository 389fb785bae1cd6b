// Acquisition robustness, forced failures and retrain at the top level

localparam int STATE_W2_ROBUST = 4;
localparam int STATE_W4_ROBUST = 6;
localparam int STATE_READY_ROBUST = 7;
localparam int GUARD_CLOCKS = 1024;
localparam longint ATTEMPT_CLOCKS = longint'(1) << 19;
localparam longint RETRAIN_BUDGET_CLOCKS = (longint'(1) << 19) + 65536;
localparam int STEP_SLACK_CLOCKS = 8192;
localparam real SNR_TWIN_MARGIN_DB = 1.0;

// W1 entries of each end since the last mark, the slave's pair A wraps, and held codes
int attempt_count[ENDS];
longint attempt_first[ENDS];
longint attempt_last[ENDS];
int wrap_forward[ENDS];
int wrap_backward[ENDS];
bit hold_watch;
logic [PHASE_BUS_W-1:0] hold_codes[ENDS];
int hold_moves[ENDS];
longint ready_release = -1;

// Saved state of the preloaded retrain
logic [15:0] saved_words[ENDS][`ALP_FILTERS][96];
logic [31:0] saved_live[ENDS][5];

for (genvar me = 0; me < ENDS; me++) begin : g_robust_monitor
  int state_previous = -1;
  logic [`ALP_PHASE_W-1:0] code_a_previous = '0;

  always @(negedge clk[me]) begin
    int state;
    logic [`ALP_PHASE_W-1:0] code_a;
    logic [`ALP_PHASE_W-1:0] code;

    // Count training attempts
    state = alp_probe_pkg::end_value[me][alp_probe_pkg::E_STATE];
    if (state == STATE_W1 && state_previous != STATE_W1) begin
      attempt_count[me]++;
      attempt_last[me] = cycles[me];
      if (attempt_first[me] < 0) begin
        attempt_first[me] = cycles[me];
      end
      $display("%s: %s W1 entry %0d at clock %0d, restart reason %0d", test_name, me == MASTER ? "master" : "slave",
               attempt_count[me], cycles[me], alp_probe_pkg::end_value[me][alp_probe_pkg::E_REASON]);
    end
    state_previous = state;

    // Count wraps of code A
    code_a = afe_phase_code[me][`ALP_PHASE_W-1:0];
    if (core_rst_n[me] && code_a_previous == 7'd127 && code_a == 7'd0) begin
      wrap_forward[me]++;
    end
    if (core_rst_n[me] && code_a_previous == 7'd0 && code_a == 7'd127) begin
      wrap_backward[me]++;
    end
    code_a_previous = code_a;

    // Offset codes stay at their held values from the retrain's W1 entry to link
    if (hold_watch && attempt_first[me] >= 0 && !link_up[me]) begin
      for (int p = (me == SLAVE) ? 1 : 0; p < `ALP_PAIRS; p++) begin
        code = afe_phase_code[me][p*`ALP_PHASE_W+:`ALP_PHASE_W];
        if (code != hold_codes[me][p*`ALP_PHASE_W+:`ALP_PHASE_W]) begin
          if (hold_moves[me] < 4) begin
            $display("%s: %s pair %0d code %0d at clock %0d, held %0d", test_name, me == MASTER ? "master" : "slave",
                     p, code, cycles[me], hold_codes[me][p*`ALP_PHASE_W+:`ALP_PHASE_W]);
          end
          hold_moves[me]++;
        end
      end
    end
  end
end

// Unwrapped walk of every code: the net steps since power-up, and the largest walk of one offset-loop start
longint code_unwrapped[ENDS][`ALP_PAIRS];
longint code_start[ENDS][`ALP_PAIRS];
longint walk_largest[ENDS][`ALP_PAIRS];
longint walk_largest_clock[ENDS][`ALP_PAIRS];
int start_count[ENDS][`ALP_PAIRS];
int held_moves[ENDS][`ALP_PAIRS];

for (genvar me = 0; me < ENDS; me++) begin : g_walk_monitor
  int code_previous[`ALP_PAIRS];
  int moving_previous = 0;
  int running_previous = 0;
  bit seen = 1'b0;

  always @(negedge clk[me]) begin
    int codes;
    int starts;
    int running;
    int walking;
    int code;
    int step;
    longint walk;

    // Count each code's steps without the wrap, from the timing probe of the clock just ended
    if ((alp_probe_pkg::timing_value[me][alp_probe_pkg::T_SEEN] & alp_probe_pkg::SEEN_TIMING) != 0 && core_rst_n[me])
    begin
      codes = alp_probe_pkg::timing_value[me][alp_probe_pkg::T_PHASE_CODE];
      starts = alp_probe_pkg::timing_value[me][alp_probe_pkg::T_PAIR_START];
      running = alp_probe_pkg::timing_value[me][alp_probe_pkg::T_OFFSET_RUN];
      walking = alp_probe_pkg::timing_value[me][alp_probe_pkg::T_CODE_WALKING];
      for (int p = 0; p < `ALP_PAIRS; p++) begin
        code = (codes >> (p * `ALP_PHASE_W)) & 127;
        step = seen ? ((code - code_previous[p] + 64 + 128) % 128) - 64 : 0;
        code_previous[p] = code;
        code_unwrapped[me][p] += step;

        // Measure the walk of a start from the code of its start clock
        if (starts[p]) begin
          code_start[me][p] = code_unwrapped[me][p];
          start_count[me][p]++;
        end
        walk = code_unwrapped[me][p] - code_start[me][p];
        walk = walk < 0 ? -walk : walk;
        if (start_count[me][p] > 0 && running_previous[p] && walk > walk_largest[me][p]) begin
          walk_largest[me][p] = walk;
          walk_largest_clock[me][p] = cycles[me];
        end

        // An offset code moves only in its loop or a walk, whose controls lead the code by one clock
        if (step != 0 && !moving_previous[p] && !(me == SLAVE && p == 0)) begin
          held_moves[me][p]++;
        end
      end
      moving_previous = running | walking;
      running_previous = running;
      seen = 1'b1;
    end else begin
      seen = 1'b0;
    end
  end
end

// Report every code's walk and check the offset codes against +walk_bound= codes
task automatic check_walks();
  int bound;
  for (int e = 0; e < ENDS; e++) begin
    for (int p = 0; p < `ALP_PAIRS; p++) begin
      $display("%s: %s code %c net %0d steps unwrapped, %0d starts, largest walk of a start in its loop %0d steps at clock %0d, %0d steps outside its loop",
               test_name, end_name(e), 8'(65 + p), code_unwrapped[e][p], start_count[e][p],
               walk_largest[e][p], walk_largest_clock[e][p], held_moves[e][p]);
    end
  end
  if (!$value$plusargs("walk_bound=%d", bound)) begin
    return;
  end
  for (int e = 0; e < ENDS; e++) begin
    for (int p = (e == SLAVE) ? 1 : 0; p < `ALP_PAIRS; p++) begin
      check(start_count[e][p] > 0, $sformatf("%s code %c never started", end_name(e), 8'(65 + p)));
      check(walk_largest[e][p] <= bound, $sformatf("%s code %c walked %0d steps in a start, above %0d",
                                                   end_name(e), 8'(65 + p), walk_largest[e][p], bound));
      check(held_moves[e][p] == 0, $sformatf("%s code %c moved %0d steps outside its loop and walks", end_name(e),
                                             8'(65 + p), held_moves[e][p]));
    end
  end
endtask

// Start counting attempts from here
function automatic void mark_attempts();
  for (int e = 0; e < ENDS; e++) begin
    attempt_count[e] = 0;
    attempt_first[e] = -1;
    attempt_last[e] = -1;
  end
endfunction

function automatic string end_name(input int e);
  return e == MASTER ? "master" : "slave";
endfunction

// Force one pair's ADC samples of one end to zero on the port
function automatic void mute_pair(input int e, input int pair, input bit mute);
  if (e == MASTER) begin
    g_end[MASTER].u_afe.adc_mute[pair] = mute;
  end else begin
    g_end[SLAVE].u_afe.adc_mute[pair] = mute;
  end
endfunction

// Wait until an end's sequencer is in a state, watching the probe every 64 clocks
task automatic wait_probe_state(input int e, input int state, input longint timeout, output bit reached);
  longint waited;
  waited = 0;
  reached = 1'b0;
  while (!reached && waited < timeout) begin
    reached = (alp_probe_pkg::end_value[e][alp_probe_pkg::E_STATE] == state);
    if (!reached) begin
      wait_clocks(e, 64);
      waited += 64;
    end
  end
endtask

// Configure the acquisition as the 200 ppm link test does
task automatic robust_configure();
  logic [31:0] acq_ctrl;

  // Keep every register at its default, as the fixed-phase link tests do
  if ($test$plusargs("default_acq")) begin
    $display("%s: acquisition registers and gears at their defaults", test_name);
    return;
  end
  if ($value$plusargs("acq_ctrl=%h", acq_ctrl)) begin
    $display("%s: ACQ_CTRL 0x%08x at both ends", test_name, acq_ctrl);
    for (int e = 0; e < ENDS; e++) begin
      reg_write(e, REG_ACQ_CTRL, acq_ctrl);
    end
  end
  reg_write(SLAVE, REG_GEAR0, 32'h466741DD);
  reg_write(SLAVE, REG_GEAR0 + 12'h4, 32'h577942BB);
  reg_write(SLAVE, REG_GEAR0 + 12'h8, 32'h788A6499);
endtask

// Fail one pair's acquisition check by zero samples from its window's entry to the first retry
task automatic fail_one_check(input int e, input int pair, input int window);
  bit reached;
  logic [31:0] status;
  int retries_before;
  longint waited;
  wait_probe_state(e, window, LINK_BUDGET_CLOCKS, reached);
  check(reached, $sformatf("the %s never entered state %0d for the forced failure", end_name(e), window));
  if (!reached) begin
    return;
  end
  mute_pair(e, pair, 1'b1);
  $display("%s: %s pair %0d samples forced to zero at clock %0d", test_name, end_name(e), pair, cycles[e]);

  // A pair B to D is checked after pair A passes, so count its retry from there
  reg_read(e, REG_ACQ_STATUS, status);
  waited = 0;
  while (pair != 0 && !status[0] && !status[13] && waited < LINK_BUDGET_CLOCKS) begin
    wait_clocks(e, 256);
    waited += 256;
    reg_read(e, REG_ACQ_STATUS, status);
  end
  retries_before = int'(status[11:8]);
  while (int'(status[11:8]) == retries_before && !status[13] && waited < LINK_BUDGET_CLOCKS) begin
    wait_clocks(e, 256);
    waited += 256;
    reg_read(e, REG_ACQ_STATUS, status);
  end
  mute_pair(e, pair, 1'b0);
  $display("%s: %s pair %0d samples released at clock %0d, acquisition status 0x%04x", test_name, end_name(e),
           pair, cycles[e], status[15:0]);
  check(int'(status[11:8]) > retries_before, $sformatf("the forced failure of %s pair %0d led to no retry",
                                                        end_name(e), pair));
endtask

// Fail every start of one pair in one attempt by zero samples until the end leaves the window
task automatic fail_attempt(input int e, input int pair, input int window);
  bit reached;
  logic [31:0] status;
  longint waited;
  wait_probe_state(e, window, LINK_BUDGET_CLOCKS, reached);
  check(reached, $sformatf("the %s never entered state %0d for the forced failure", end_name(e), window));
  if (!reached) begin
    return;
  end
  mute_pair(e, pair, 1'b1);
  $display("%s: %s pair %0d samples forced to zero at clock %0d", test_name, end_name(e), pair, cycles[e]);
  waited = 0;
  while (alp_probe_pkg::end_value[e][alp_probe_pkg::E_STATE] == window && waited < LINK_BUDGET_CLOCKS) begin
    wait_clocks(e, 64);
    waited += 64;
  end
  reg_read(e, REG_STATUS, status);
  mute_pair(e, pair, 1'b0);
  $display("%s: %s pair %0d samples released at clock %0d in state %0d, reason %0d", test_name, end_name(e), pair,
           cycles[e], status[4:0], status[15:12]);
  check(int'(status[4:0]) != window + 1, $sformatf("the %s went on to the next window with pair %0d silent",
                                                   end_name(e), pair));
endtask

task automatic forced_failure(input string kind);
  case (kind)
    "slave_a": fail_one_check(SLAVE, 0, STATE_W1);
    "slave_c": fail_one_check(SLAVE, 2, STATE_W1);
    "slave_c_every": fail_attempt(SLAVE, 2, STATE_W1);
    "master_b": fail_attempt(MASTER, 1, STATE_W2_ROBUST);
    default: check(1'b0, $sformatf("unknown +force_fail=%s", kind));
  endcase
endtask

// Hold one end unready until the other waits in the ready state
task automatic hold_unready(input int last);
  bit reached;
  wait_probe_state(1 - last, STATE_READY_ROBUST, LINK_BUDGET_CLOCKS, reached);
  check(reached, $sformatf("the %s never reached the ready state", end_name(1 - last)));
  wait_clocks(MASTER, 2048);
  $display("%s: %s ready at clock %0d, %s released at clock %0d", test_name, end_name(1 - last),
           alp_probe_pkg::state_entry[1-last][STATE_READY_ROBUST], end_name(last), cycles[MASTER]);
  reg_write(last, REG_MSE_THRESH, 32'h2000);
  ready_release = cycles[MASTER];
endtask

// The held end must have kept both ends out of link until its release
task automatic check_ready_order(input int last);
  longint link_clock[ENDS];
  for (int e = 0; e < ENDS; e++) begin
    link_clock[e] = alp_probe_pkg::state_entry[e][STATE_LINK];
  end
  $display("%s: %s released at clock %0d, link entries master %0d, slave %0d", test_name, end_name(last),
           ready_release, link_clock[MASTER], link_clock[SLAVE]);
  check(ready_release >= 0, $sformatf("the %s was never released", end_name(last)));
  check(link_clock[MASTER] > ready_release && link_clock[SLAVE] > ready_release,
        $sformatf("an end entered the link before the %s was released, so the ready order was not exercised",
                  end_name(last)));
endtask

// A held attempt that linked ran W3 and W4 on the short retrain timers at both ends
task automatic check_short_timers();
  logic [31:0] t_w3;
  logic [31:0] t_w4;
  logic [31:0] thresholds;
  longint short_w3;
  longint short_w4;
  longint w3;
  longint w4;
  reg_read(MASTER, REG_T_W3, t_w3);
  reg_read(MASTER, REG_T_W4, t_w4);
  reg_read(MASTER, REG_SEQ_THRESH, thresholds);
  short_w3 = 16 * longint'(t_w3[15:0] >> thresholds[18:16]);
  short_w4 = 16 * longint'(t_w4[15:0] >> thresholds[18:16]);
  for (int e = 0; e < ENDS; e++) begin
    w3 = alp_probe_pkg::state_entry[e][STATE_W4_ROBUST] - alp_probe_pkg::state_entry[e][STATE_W3];
    w4 = alp_probe_pkg::state_entry[e][STATE_READY_ROBUST] - alp_probe_pkg::state_entry[e][STATE_W4_ROBUST];
    $display("%s: %s W3 %0d clocks, W4 %0d clocks, short timers %0d and %0d clocks", test_name, end_name(e), w3, w4,
             short_w3, short_w4);

    // The slave keeps the guard in its W3 and shortens once it has seen the master's flag
    check(w3 > 0 && w3 <= short_w3 + 2 * GUARD_CLOCKS,
          $sformatf("%s W3 of the held retrain took %0d clocks, not the short timer of %0d", end_name(e), w3,
                    short_w3));
    check(w4 > 0 && w4 <= short_w4 + GUARD_CLOCKS,
          $sformatf("%s W4 of the held retrain took %0d clocks, not the short timer of %0d", end_name(e), w4,
                    short_w4));
  end
endtask

// Every code of both ends moved at most one step per clock
task automatic check_phase_steps();
  int violations[ENDS];
  violations[MASTER] = g_end[MASTER].u_phase_step_check.violations;
  violations[SLAVE] = g_end[SLAVE].u_phase_step_check.violations;
  $display("%s: phase code steps larger than one per clock: master %0d, slave %0d", test_name,
           violations[MASTER], violations[SLAVE]);
  check(violations[MASTER] == 0 && violations[SLAVE] == 0, "a phase code moved by more than one step in a clock");
endtask

// Time from the master's first W1 entry since the mark to link of both ends
task automatic check_attempt_time(input string phase, input longint limit_clocks);
  longint link_clock;
  longint training;
  link_clock = alp_probe_pkg::state_entry[MASTER][STATE_LINK];
  if (alp_probe_pkg::state_entry[SLAVE][STATE_LINK] > link_clock) begin
    link_clock = alp_probe_pkg::state_entry[SLAVE][STATE_LINK];
  end
  training = link_clock - attempt_first[MASTER];
  $display("%s: %s, link up %0d symbols after the master's first training symbol, %0d master and %0d slave W1 entries, target %0d symbols (%.2f of it)",
           test_name, phase, 2 * training, attempt_count[MASTER], attempt_count[SLAVE], 2 * limit_clocks,
           real'(training) / real'(limit_clocks));
  check(attempt_first[MASTER] >= 0 && training <= limit_clocks,
        $sformatf("%s: link-up took %0d symbols, above %0d", phase, 2 * training, 2 * limit_clocks));
endtask

// Both ends restart together: one slave W1 per master W1, each soon after it
task automatic check_in_step(input string phase);
  longint lag;
  lag = attempt_last[SLAVE] - attempt_last[MASTER];
  $display("%s: %s, last W1 entries master %0d, slave %0d (lag %0d clocks)", test_name, phase,
           attempt_last[MASTER], attempt_last[SLAVE], lag);
  check(attempt_count[MASTER] == attempt_count[SLAVE],
        $sformatf("%s: %0d master and %0d slave W1 entries", phase, attempt_count[MASTER], attempt_count[SLAVE]));
  check(lag >= 0 && lag <= STEP_SLACK_CLOCKS,
        $sformatf("%s: the slave entered its last W1 %0d clocks after the master", phase, lag));
endtask

// Compare every pair's slicer SNR at both ends with the twin's case file
task automatic check_twin_snr_file();
  string path;
  string line;
  string key;
  real value[4];
  real twin[ENDS][`ALP_PAIRS];
  bit found[ENDS];
  int handle;
  int e;
  real snr;
  if (!$value$plusargs("twin_snr_file=%s", path)) begin
    return;
  end
  handle = $fopen(path, "r");
  check(handle != 0, $sformatf("no twin SNR case file %s", path));
  if (handle == 0) begin
    return;
  end
  found = '{1'b0, 1'b0};
  while ($fgets(line, handle) > 0) begin
    if (line.len() <= 1 || line.getc(0) == "#") begin
      continue;
    end
    if ($sscanf(line, "%s = %f %f %f %f", key, value[0], value[1], value[2], value[3]) == 5 &&
        (key == "master" || key == "slave")) begin
      e = (key == "master") ? MASTER : SLAVE;
      for (int p = 0; p < `ALP_PAIRS; p++) begin
        twin[e][p] = value[p];
      end
      found[e] = 1'b1;
    end else if ($sscanf(line, "%s = %f", key, value[0]) == 2 && key == "ppm") begin
      check(int'(value[0] * 1000.0) == offset_ppb[SLAVE],
            $sformatf("the twin ran at %.0f ppm, the slave at %0d ppb", value[0], offset_ppb[SLAVE]));
    end else begin
      check(1'b0, $sformatf("unparsed line in %s: %s", path, line));
    end
  end
  $fclose(handle);
  check(found[MASTER] && found[SLAVE], $sformatf("%s lacks the master or slave figures", path));
  for (int end_index = 0; end_index < ENDS; end_index++) begin
    for (int p = 0; p < `ALP_PAIRS && found[end_index]; p++) begin
      snr = alp_probe_pkg::snr_db(end_index, p);
      $display("%s: %s pair %0d slicer SNR %.1f dB, twin %.1f dB, difference %.1f dB", test_name, end_name(end_index), p, snr,
               twin[end_index][p], snr - twin[end_index][p]);
      check(snr >= twin[end_index][p] - SNR_TWIN_MARGIN_DB,
            $sformatf("%s pair %0d slicer SNR %.1f dB is more than 1 dB below the twin's %.1f dB",
                      end_name(end_index), p, snr, twin[end_index][p]));
    end
  end
endtask

// Save the live gain, phase and loop values and every bank of one end
task automatic save_state(input int e);
  logic [31:0] status;
  logic [31:0] data;
  reg_read(e, REG_LIVE_PGA, saved_live[e][0]);
  reg_read(e, REG_LIVE_PHASE, saved_live[e][1]);
  reg_read(e, REG_LIVE_FINE_AB, saved_live[e][2]);
  reg_read(e, REG_LIVE_FINE_CD, saved_live[e][3]);
  reg_read(e, REG_LIVE_FREQ, saved_live[e][4]);
  for (int filter = 0; filter < `ALP_FILTERS; filter++) begin
    reg_write(e, REG_COEF_CMD, 32'h80000000 | (32'(OP_SNAPSHOT) << 8) | 32'(filter));
    wait_coef_done(e, 20, status);
    reg_write(e, REG_COEF_ADDR, 32'd0);
    for (int k = 0; k < 96; k++) begin
      reg_read(e, REG_COEF_DATA, data);
      saved_words[e][filter][k] = data[15:0];
    end
  end
  $display("%s: %s state saved at clock %0d, LIVE_PHASE 0x%08x", test_name, end_name(e), cycles[e],
           saved_live[e][1]);
endtask

// Stop one end, preload its saved state and start it from that state
task automatic restore_state(input int e);
  logic [31:0] status;
  longint waited;
  int state;
  reg_write(e, REG_CTRL, e == MASTER ? 32'h42 : 32'h40);
  state = -1;
  waited = 0;
  while (state != STATE_IDLE && waited < 65536) begin
    wait_clocks(e, 64);
    waited += 64;
    read_state(e, state);
  end
  check(state == STATE_IDLE, $sformatf("the %s did not return to idle", end_name(e)));
  for (int filter = 0; filter < `ALP_FILTERS; filter++) begin
    shadow_fill(e, saved_words[e][filter]);
    reg_write(e, REG_COEF_CMD, 32'h80000000 | (32'(OP_PRELOAD) << 8) | 32'(filter));
    wait_coef_done(e, 20, status);
    check(!status[2], $sformatf("%s preload of filter %0d ended with an error", end_name(e), filter));
  end
  reg_write(e, REG_HELD_PGA, saved_live[e][0]);
  reg_write(e, REG_HELD_PHASE, saved_live[e][1]);
  reg_write(e, REG_HELD_FINE_AB, saved_live[e][2]);
  reg_write(e, REG_HELD_FINE_CD, saved_live[e][3]);
  reg_write(e, REG_HELD_FREQ, saved_live[e][4]);
  reg_write(e, REG_HELD_VALID, 32'h1);
  reg_write(e, REG_CTRL, e == MASTER ? 32'h4B : 32'h49);
  $display("%s: %s preloaded and restarted from its saved state at clock %0d", test_name, end_name(e), cycles[e]);
endtask

// Cut the cable for a number of symbols, or change it, and expect both ends to link again
task automatic cut_and_retrain(input string mode, input int cut_symbols, input string cable);
  bit reached;
  longint clocks;
  longint budget;
  bit held;
  held = (mode == "held" || mode == "preloaded");

  // Choose what the retrain starts from
  if (mode == "held") begin
    reg_write(MASTER, REG_CTRL, 32'h47);
    reg_write(SLAVE, REG_CTRL, 32'h45);
  end else if (mode == "preloaded") begin
    fork
      save_state(MASTER);
      save_state(SLAVE);
    join
  end else begin
    check(mode == "cleared", $sformatf("unknown +retrain=%s", mode));
  end
  hold_codes[MASTER] = afe_phase_code[MASTER];
  hold_codes[SLAVE] = afe_phase_code[SLAVE];
  hold_moves = '{0, 0};

  // Cut every path across the cable, both directions
  g_end[MASTER].u_pcs_checker.suspend = 1'b1;
  g_end[SLAVE].u_pcs_checker.suspend = 1'b1;
  mark_attempts();
  alp_channel_cut(1, grid_of($time));
  $display("%s: cable cut for %0d symbols at master clock %0d, retrain from %s state", test_name, cut_symbols,
           cycles[MASTER], mode);
  if (cable.len() > 0) begin
    check(alp_channel_switch(cable) == 0, $sformatf("cannot switch the channel to %s", cable));
    $display("%s: cable changed to %s", test_name, cable);
  end
  fork
    begin
      wait_clocks(MASTER, cut_symbols / 2);
      alp_channel_cut(0, grid_of($time));
      $display("%s: cable restored at master clock %0d", test_name, cycles[MASTER]);
    end
    if (mode == "preloaded") begin
      fork
        begin
          wait (!link_up[MASTER]);
          restore_state(MASTER);
        end
        begin
          wait (!link_up[SLAVE]);
          restore_state(SLAVE);
        end
      join
    end
  join
  check(!link_up[MASTER] && !link_up[SLAVE], "an end stayed in link across the cut");

  // Link again, at most two attempts after a cable change, else one attempt
  hold_watch = held && cable.len() == 0;
  budget = (cable.len() > 0) ? 2 * RETRAIN_BUDGET_CLOCKS : RETRAIN_BUDGET_CLOCKS;
  wait_link(budget, reached, clocks);
  hold_watch = 1'b0;
  report_acq("after the retrain");
  check(reached, $sformatf("no link within %0d clocks after the cut", budget));
  if (!reached) begin
    return;
  end
  if (cable.len() > 0) begin
    $display("%s: linked on attempt %0d of the master and %0d of the slave after the cable change", test_name,
             attempt_count[MASTER], attempt_count[SLAVE]);
    check(attempt_count[MASTER] <= 2 && attempt_count[SLAVE] <= 2,
          $sformatf("%0d master and %0d slave attempts after the cable change, at most 2", attempt_count[MASTER],
                    attempt_count[SLAVE]));
  end else begin
    check_attempt_time("retrain", ATTEMPT_CLOCKS);
  end
  if (held && cable.len() == 0) begin
    check_short_timers();
    $display("%s: offset code moves between the retrain and link: master %0d, slave %0d", test_name,
             hold_moves[MASTER], hold_moves[SLAVE]);
    check(hold_moves[MASTER] == 0 && hold_moves[SLAVE] == 0, "an offset code moved in a held retrain");
  end
  run_data(DATA_CLOCKS, "after the retrain");
  check_levels();
endtask

// Reset one end for four clocks in link and expect both to link again
task automatic reset_in_link(input int reset_end);
  bit reached;
  longint clocks;
  $display("%s: four-clock core reset of the %s in link, its phase codes 0x%07x", test_name, end_name(reset_end),
           afe_phase_code[reset_end]);
  g_end[MASTER].u_pcs_checker.suspend = 1'b1;
  g_end[SLAVE].u_pcs_checker.suspend = 1'b1;
  mark_attempts();
  core_reset(reset_end, 4);
  clocks = 0;
  while (link_up[1-reset_end] && clocks < 8192) begin
    wait_clocks(MASTER, 16);
    clocks += 16;
  end
  check(!link_up[1-reset_end], "the other end stayed in link after the reset");
  $display("%s: the other end left the link %0d clocks after the reset", test_name, clocks);
  wait_link(RETRAIN_BUDGET_CLOCKS, reached, clocks);
  check(reached, "no link again after the reset");
  if (!reached) begin
    return;
  end
  check_attempt_time("after the reset", ATTEMPT_CLOCKS);
  check_in_step("after the reset");
  run_data(DATA_CLOCKS, "after the reset");
  check_levels();
endtask

// Link from a free-running slave, with the options of the robustness list
task automatic test_robust_link();
  bit reached;
  longint clocks;
  string kind;
  string mode;
  string cable;
  string wrap;
  int last;
  int reset_end;
  int cut_symbols;
  int skew[`ALP_PAIRS];
  string text;

  // Delay the pairs by fractions of a symbol, given in grid steps as +pair_delay_grid=A,B,C,D
  if ($value$plusargs("pair_delay_grid=%s", text)) begin
    check($sscanf(text, "%d,%d,%d,%d", skew[0], skew[1], skew[2], skew[3]) == 4,
          $sformatf("+pair_delay_grid=%s does not hold four values", text));
    for (int p = 0; p < `ALP_PAIRS; p++) begin
      alp_channel_delay_grid(p, skew[p]);
    end
    $display("%s: through paths of pairs A to D delayed by %0d, %0d, %0d and %0d grid steps", test_name, skew[0],
             skew[1], skew[2], skew[3]);
  end
  power_up();
  require_probe();
  robust_configure();
  if ($value$plusargs("ready_last=%d", last)) begin
    reg_write(last, REG_MSE_THRESH, 32'h0);
  end
  mark_attempts();
  wrap_forward = '{0, 0};
  wrap_backward = '{0, 0};
  start_link();

  // Run the forced failure or the ready hold beside the link wait
  fork
    if ($value$plusargs("force_fail=%s", kind)) begin
      forced_failure(kind);
    end
    if ($value$plusargs("ready_last=%d", last)) begin
      hold_unready(last);
    end
  join_none
  wait_link(LINK_BUDGET_CLOCKS, reached, clocks);
  disable fork;
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    mute_pair(MASTER, p, 1'b0);
    mute_pair(SLAVE, p, 1'b0);
  end
  report_acq("end of the link wait");
  $display("%s: slave code A wrapped 127 to 0 %0d times and 0 to 127 %0d times", test_name, wrap_forward[SLAVE],
           wrap_backward[SLAVE]);
  check(reached, $sformatf("no link within %0d clocks, %0d master and %0d slave W1 entries", LINK_BUDGET_CLOCKS,
                           attempt_count[MASTER], attempt_count[SLAVE]));
  check_walks();
  if ($test$plusargs("first_attempt")) begin
    check(attempt_count[MASTER] == 1 && attempt_count[SLAVE] == 1,
          $sformatf("linked after %0d master and %0d slave W1 entries, not in the first attempt",
                    attempt_count[MASTER], attempt_count[SLAVE]));
  end
  if (!reached) begin
    check_phase_steps();
    return;
  end
  check_attempt_time("first link", ATTEMPT_CLOCKS);
  if ($value$plusargs("ready_last=%d", last)) begin
    check_ready_order(last);
  end
  if ($test$plusargs("force_fail=")) begin
    check_in_step("first link");
  end
  if ($value$plusargs("expect_wrap=%s", wrap)) begin
    check(wrap == "forward" ? wrap_forward[SLAVE] > 0 : wrap_backward[SLAVE] > 0,
          $sformatf("slave code A never wrapped %s", wrap == "forward" ? "127 to 0" : "0 to 127"));
  end
  run_data(DATA_CLOCKS, "first link");
  check_levels();
  check_twin_snr_file();

  // Retrain after a cut or a cable change, or reset one end
  if ($value$plusargs("retrain=%s", mode)) begin
    if (!$value$plusargs("cut_symbols=%d", cut_symbols)) begin
      cut_symbols = 8192;
    end
    if (!$value$plusargs("cable_change=%s", cable)) begin
      cable = "";
    end
    cut_and_retrain(mode, cut_symbols, cable);
  end
  if ($value$plusargs("reset_end=%d", reset_end)) begin
    reset_in_link(reset_end);
  end
  check_phase_steps();
endtask

// Average ADC magnitude of every pair at the master over a window
task automatic adc_level(input int clocks, output real level[`ALP_PAIRS], output longint nonzero[`ALP_PAIRS]);
  longint sum[`ALP_PAIRS];
  int sample;
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    sum[p] = 0;
    nonzero[p] = 0;
  end
  repeat (clocks) begin
    @(posedge clk[MASTER]);
    for (int p = 0; p < `ALP_PAIRS; p++) begin
      for (int s = 0; s < 2; s++) begin
        sample = int'($signed(afe_adc_sample[MASTER][(2*p+s)*`ALP_ADC_W+:`ALP_ADC_W]));
        sum[p] += (sample < 0) ? -sample : sample;
        nonzero[p] += (sample != 0);
      end
    end
  end
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    level[p] = real'(sum[p]) / real'(2 * clocks);
  end
endtask

task automatic show_levels(input string label, input real level[`ALP_PAIRS]);
  $display("%s: %s, master ADC mean magnitude A %.2f, B %.2f, C %.2f, D %.2f LSB", test_name, label, level[0],
           level[1], level[2], level[3]);
endtask

// The channel and AFE hooks, seen at the master's ADC while the slave sends its training pattern
task automatic test_channel_hooks();
  real base[`ALP_PAIRS];
  real level[`ALP_PAIRS];
  longint nonzero[`ALP_PAIRS];
  longint peak;
  int best;
  string other;

  power_up();
  reg_write(SLAVE, REG_TX_CTRL, 32'h2);
  wait_clocks(MASTER, 512);
  adc_level(2048, base, nonzero);
  show_levels("cable in", base);
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    check(base[p] > 2.0, $sformatf("pair %0d carries no far-end signal", p));
  end

  // Cut and restore
  alp_channel_cut(1, grid_of($time));
  wait_clocks(MASTER, 256);
  adc_level(2048, level, nonzero);
  show_levels("cable cut", level);
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    check(level[p] < 0.5 && level[p] < base[p] / 10.0, $sformatf("pair %0d still carries %.2f LSB when cut", p,
                                                                 level[p]));
  end
  alp_channel_cut(0, grid_of($time));
  wait_clocks(MASTER, 256);
  adc_level(2048, level, nonzero);
  show_levels("cable restored", level);
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    check(level[p] > 0.8 * base[p] && level[p] < 1.25 * base[p], $sformatf("pair %0d not restored", p));
  end

  // Zero samples of one pair on the ADC port
  mute_pair(MASTER, 2, 1'b1);
  wait_clocks(MASTER, 4);
  adc_level(1024, level, nonzero);
  show_levels("pair C forced to zero", level);
  check(nonzero[2] == 0, $sformatf("%0d pair C samples not zero", nonzero[2]));
  check(nonzero[0] > 0 && nonzero[1] > 0 && nonzero[3] > 0, "another pair was forced too");
  mute_pair(MASTER, 2, 1'b0);

  // Change the cable and back
  if (!$value$plusargs("cable_change=%s", other)) begin
    other = "dv/tests/cases/short_5m";
  end
  check(alp_channel_switch(other) == 0, $sformatf("cannot switch to %s", other));
  wait_clocks(MASTER, 256);
  adc_level(2048, level, nonzero);
  show_levels("other cable", level);
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    check(level[p] > 1.2 * base[p] || level[p] < 0.8 * base[p], $sformatf("pair %0d level unchanged by the cable", p));
  end
  check(alp_channel_switch(channel_folder) == 0, "cannot switch back");
  wait_clocks(MASTER, 256);
  adc_level(2048, level, nonzero);
  show_levels("first cable again", level);
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    check(level[p] > 0.8 * base[p] && level[p] < 1.25 * base[p], $sformatf("pair %0d not back", p));
  end

  // Delay one pair by 3.5 symbols
  peak = alp_channel_peak(MASTER, 1);
  best = alp_channel_best_phase(MASTER, 1);
  alp_channel_delay_grid(1, 448);
  $display("%s: pair B peak moved by %0d grid steps, best phase from %0d to %0d", test_name,
           alp_channel_peak(MASTER, 1) - peak, best, alp_channel_best_phase(MASTER, 1));
  check(alp_channel_peak(MASTER, 1) - peak == 448, "pair B peak not delayed by 448 grid steps");
  check(alp_channel_best_phase(MASTER, 1) == (best + 64) % 128, "pair B best phase not moved by half a symbol");
endtask

// Drive the self-test checker with steps it must pass and steps it must count
task automatic phase_drive(input int pair, input int code);
  phase_selftest_code[pair*`ALP_PHASE_W+:`ALP_PHASE_W] <= 7'(code);
  @(posedge clk[MASTER]);
endtask

task automatic test_phase_step_check();
  int expected;
  power_up();
  phase_selftest_rst_n <= 1'b1;
  phase_selftest_apb_rst_n <= 1'b1;
  wait_clocks(MASTER, 2);

  // Single steps and wraps of pair A both ways, no count
  for (int code = 1; code <= 3; code++) begin
    phase_drive(0, code);
  end
  for (int code = 2; code >= -2; code--) begin
    phase_drive(0, (code + 128) % 128);
  end
  phase_drive(0, 127);
  phase_drive(0, 0);
  phase_drive(0, 127);
  wait_clocks(MASTER, 2);
  check(u_phase_step_selftest.violations == 0, $sformatf("%0d violations counted for single steps",
                                                         u_phase_step_selftest.violations));

  // Jumps of two and of half the range, one count each
  phase_drive(1, 2);
  phase_drive(2, 64);
  phase_drive(3, 126);
  expected = 3;

  // A jump to the reset value across a core reset edge counts, and one across a reset of both domains does not
  phase_selftest_rst_n <= 1'b0;
  phase_selftest_code <= '0;
  @(posedge clk[MASTER]);
  phase_selftest_rst_n <= 1'b1;
  wait_clocks(MASTER, 3);
  expected += 3;
  phase_drive(1, 64);
  phase_drive(2, 100);
  wait_clocks(MASTER, 2);
  expected += 2;
  phase_selftest_rst_n <= 1'b0;
  phase_selftest_apb_rst_n <= 1'b0;
  phase_selftest_code <= '0;
  @(posedge clk[MASTER]);
  phase_selftest_rst_n <= 1'b1;
  phase_selftest_apb_rst_n <= 1'b1;
  wait_clocks(MASTER, 3);
  phase_drive(0, 127);
  wait_clocks(MASTER, 2);
  $display("%s: self-test checker counted %0d violations, expected %0d", test_name, u_phase_step_selftest.violations,
           expected);
  check(u_phase_step_selftest.violations == expected, "the phase step checker miscounted");
  check(g_end[MASTER].u_phase_step_check.violations == 0, "the master's own codes moved by more than one step");
endtask
