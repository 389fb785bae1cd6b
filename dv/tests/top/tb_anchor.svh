// Slave code A from its lock to the end of a link

localparam longint ANCHOR_LINK_CLOCKS = longint'(1) << 19;
localparam int ANCHOR_LOCK_STEPS = 128;
localparam int ANCHOR_REPORT_CLOCKS = 32768;

// Slave code A counted without the wrap, from the port
bit anchor_watch;
longint anchor_code;
int anchor_code_previous = 0;
bit anchor_code_seen = 1'b0;
int anchor_state_previous = -1;
int anchor_passed_previous = 0;
int anchor_jumps;
longint anchor_first_w1[ENDS];
longint anchor_link_clock = -1;

// The slave's last attempt: its W1 entry, its lock and the walk since each
longint anchor_w1_clock = -1;
longint anchor_w1_code;
longint anchor_attempt_min;
longint anchor_attempt_max;
bit anchor_locked;
longint anchor_lock_clock;
longint anchor_lock_code;
longint anchor_after_min;
longint anchor_after_max;
real anchor_drift_min;
real anchor_drift_max;

// Expected steps of code A per clock at the slave's frequency offset to the master
function automatic real anchor_drift_per_clock();
  return real'(offset_ppb[SLAVE] - offset_ppb[MASTER]) * 256.0 / 1.0e9;
endfunction

// Drift-free distance of code A from its lock value
function automatic real anchor_from_lock();
  return real'(anchor_code - anchor_lock_code) - anchor_drift_per_clock() * real'(cycles[SLAVE] - anchor_lock_clock);
endfunction

always @(negedge clk[MASTER]) begin
  int state;
  state = alp_probe_pkg::end_value[MASTER][alp_probe_pkg::E_STATE];
  if (anchor_watch && anchor_first_w1[MASTER] < 0 && state == STATE_W1) begin
    anchor_first_w1[MASTER] = cycles[MASTER];
  end
  if (anchor_watch && anchor_link_clock < 0 && link_up[MASTER] && link_up[SLAVE]) begin
    anchor_link_clock = cycles[MASTER];
  end
end

always @(negedge clk[SLAVE]) begin
  int code;
  int step;
  int state;
  int passed;
  real from_lock;

  // Count each step of code A, one per clock at most
  code = int'(afe_phase_code[SLAVE][`ALP_PHASE_W-1:0]);
  if (core_rst_n[SLAVE] && anchor_code_seen) begin
    step = ((code - anchor_code_previous + 64 + 128) % 128) - 64;
    if (step > 1 || step < -1) begin
      anchor_jumps++;
    end
    anchor_code += step;
  end
  anchor_code_previous = code;
  anchor_code_seen = core_rst_n[SLAVE];

  // Open an attempt at each W1 entry
  state = alp_probe_pkg::end_value[SLAVE][alp_probe_pkg::E_STATE];
  if (anchor_watch && state == STATE_W1 && anchor_state_previous != STATE_W1) begin
    if (anchor_w1_clock >= 0) begin
      $display("%s: slave attempt from clock %0d ends at clock %0d, code A from W1 entry %0d, min %0d, max %0d, now %0d steps",
               test_name, anchor_w1_clock, cycles[SLAVE], anchor_w1_code, anchor_attempt_min, anchor_attempt_max,
               anchor_code);
    end
    if (anchor_first_w1[SLAVE] < 0) begin
      anchor_first_w1[SLAVE] = cycles[SLAVE];
    end
    anchor_w1_clock = cycles[SLAVE];
    anchor_w1_code = anchor_code;
    anchor_attempt_min = anchor_code;
    anchor_attempt_max = anchor_code;
    anchor_locked = 1'b0;
    $display("%s: slave W1 entry at clock %0d, code A %0d steps unwrapped", test_name, cycles[SLAVE], anchor_code);
  end
  if (anchor_watch && state == STATE_W2 && anchor_state_previous != STATE_W2) begin
    $display("%s: slave W2 entry at clock %0d, code A %0d steps unwrapped", test_name, cycles[SLAVE], anchor_code);
  end
  anchor_state_previous = state;
  if (anchor_w1_clock >= 0) begin
    anchor_attempt_min = anchor_code < anchor_attempt_min ? anchor_code : anchor_attempt_min;
    anchor_attempt_max = anchor_code > anchor_attempt_max ? anchor_code : anchor_attempt_max;
  end

  // Take the lock where pair A passes its acquisition check
  passed = 0;
  if ((alp_probe_pkg::timing_value[SLAVE][alp_probe_pkg::T_SEEN] & alp_probe_pkg::SEEN_ACQ) != 0) begin
    passed = alp_probe_pkg::timing_value[SLAVE][alp_probe_pkg::T_ACQ_STATUS] & 1;
  end
  if (anchor_watch && passed != 0 && anchor_passed_previous == 0) begin
    anchor_locked = 1'b1;
    anchor_lock_clock = cycles[SLAVE];
    anchor_lock_code = anchor_code;
    anchor_after_min = anchor_code;
    anchor_after_max = anchor_code;
    anchor_drift_min = 0.0;
    anchor_drift_max = 0.0;
    $display("%s: slave pair A passed its check at clock %0d, lock at code A %0d steps unwrapped", test_name,
             cycles[SLAVE], anchor_code);
  end
  anchor_passed_previous = passed;

  // Follow the walk from the lock, with the offset's steady drift taken out
  if (anchor_locked) begin
    from_lock = anchor_from_lock();
    anchor_after_min = anchor_code < anchor_after_min ? anchor_code : anchor_after_min;
    anchor_after_max = anchor_code > anchor_after_max ? anchor_code : anchor_after_max;
    anchor_drift_min = from_lock < anchor_drift_min ? from_lock : anchor_drift_min;
    anchor_drift_max = from_lock > anchor_drift_max ? from_lock : anchor_drift_max;
  end

  // Report progress
  if (anchor_watch && cycles[SLAVE] % ANCHOR_REPORT_CLOCKS == 0) begin
    $display("%s: slave clock %0d, state %0d, code A %0d steps unwrapped", test_name, cycles[SLAVE], state,
             anchor_code);
  end
end

// Link from the register reset values with the slave free-running, and hold code A within a symbol of its lock
task automatic test_anchor_link();
  bit reached;
  longint clocks;
  longint training;
  longint budget;
  logic [31:0] mse_thresh;
  logic [31:0] status[ENDS];

  anchor_watch = 1'b0;
  anchor_code = 0;
  anchor_jumps = 0;
  anchor_first_w1 = '{-1, -1};
  anchor_link_clock = -1;
  anchor_w1_clock = -1;
  anchor_locked = 1'b0;
  power_up();
  require_probe();

  // Write MSE_THRESH here, the cursor presets in the link start
  if ($value$plusargs("mse_thresh=%h", mse_thresh)) begin
    $display("%s: MSE_THRESH 0x%08x at both ends", test_name, mse_thresh);
    reg_write(MASTER, REG_MSE_THRESH, mse_thresh);
    reg_write(SLAVE, REG_MSE_THRESH, mse_thresh);
  end
  $display("%s: expected drift of slave code A %.4f steps per clock", test_name, anchor_drift_per_clock());
  anchor_watch = 1'b1;
  start_link();

  // Wait for the master's first training symbol, then for the link within 2^20 symbols of it
  clocks = 0;
  while (anchor_first_w1[MASTER] < 0 && clocks < ANCHOR_LINK_CLOCKS) begin
    wait_clocks(MASTER, 64);
    clocks += 64;
  end
  check(anchor_first_w1[MASTER] >= 0, "the master never entered W1");
  if (anchor_first_w1[MASTER] < 0) begin
    return;
  end
  $display("%s: master's first W1 entry at clock %0d", test_name, anchor_first_w1[MASTER]);
  budget = ANCHOR_LINK_CLOCKS - (cycles[MASTER] - anchor_first_w1[MASTER]);
  wait_link(budget, reached, clocks);
  report_acq("end of the link wait");
  for (int e = 0; e < ENDS; e++) begin
    reg_read(e, REG_STATUS, status[e]);
  end
  $display("%s: STATUS master 0x%08x, slave 0x%08x", test_name, status[MASTER], status[SLAVE]);
  reached = reached && anchor_link_clock >= 0;
  training = reached ? anchor_link_clock - anchor_first_w1[MASTER] : cycles[MASTER] - anchor_first_w1[MASTER];
  $display("%s: %s at master clock %0d, %0d symbols after the master's first training symbol, target %0d symbols",
           test_name, reached ? "link up" : "no link", reached ? anchor_link_clock : cycles[MASTER], 2 * training,
           LINK_TARGET_SYMBOLS);
  check(reached, $sformatf("no link within %0d symbols of the master's first training symbol", LINK_TARGET_SYMBOLS));
  check(!reached || 2 * training <= LINK_TARGET_SYMBOLS,
        $sformatf("link-up took %0d symbols, above %0d", 2 * training, LINK_TARGET_SYMBOLS));

  // Send data both ways in the link
  if (reached) begin
    run_data(DATA_CLOCKS, "link");
    check(link_up[MASTER] && link_up[SLAVE], "an end left the link while data ran");
  end

  // Report the walk of code A
  check_walks();
  check_phase_steps();
  $display("%s: slave code A at W1 entry %0d (clock %0d), end %0d steps unwrapped at clock %0d", test_name,
           anchor_w1_code, anchor_w1_clock, anchor_code, cycles[SLAVE]);
  $display("%s: slave code A in its last attempt min %0d, max %0d steps", test_name, anchor_attempt_min,
           anchor_attempt_max);
  check(anchor_jumps == 0, $sformatf("slave code A moved more than one step in %0d clocks", anchor_jumps));
  if (!anchor_locked) begin
    $display("%s: slave code A never locked in its last attempt", test_name);
    check(!reached, "the ends linked but the slave's pair A never passed its check");
    return;
  end
  $display("%s: slave code A at lock %0d (clock %0d), after lock min %0d, max %0d, end %0d steps", test_name,
           anchor_lock_code, anchor_lock_clock, anchor_after_min, anchor_after_max, anchor_code);
  $display("%s: slave code A from lock less the drift of %.4f steps per clock: min %.1f, max %.1f, end %.1f steps",
           test_name, anchor_drift_per_clock(), anchor_drift_min, anchor_drift_max, anchor_from_lock());
  check(anchor_drift_min >= -ANCHOR_LOCK_STEPS && anchor_drift_max <= ANCHOR_LOCK_STEPS,
        $sformatf("slave code A left its lock by %.1f to %.1f steps, beyond one symbol", anchor_drift_min,
                  anchor_drift_max));
endtask
