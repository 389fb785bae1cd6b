// Back-to-back link tests

// Acquisition registers
localparam logic [11:0] REG_ACQ_CTRL = 12'h0A8;
localparam logic [11:0] REG_ACQ_THRESH = 12'h0AC;
localparam logic [11:0] REG_T_ACQ = 12'h0B0;
localparam logic [11:0] REG_ACQ_STATUS = 12'h118;
localparam logic [11:0] REG_LIVE_FAR_AB = 12'h0D4;
localparam logic [11:0] REG_LIVE_FAR_CD = 12'h0D8;
localparam logic [11:0] REG_FFE_PRESET = 12'h0B8;

localparam longint LINK_BUDGET_CLOCKS = (longint'(1) << 19) + 32768;
localparam longint LINK_TARGET_SYMBOLS = longint'(1) << 20;
localparam int DATA_CLOCKS = 34000;

// Snapshot one bank per end every +snapshot_every= clocks, so that the probe log holds every bank at intervals
int snapshot_filter_next = 0;
longint snapshot_last = 0;

task automatic snapshot_tick();
  int every;
  logic error;
  logic [31:0] command;
  if (!$value$plusargs("snapshot_every=%d", every) || every <= 0) begin
    return;
  end
  if (cycles[MASTER] - snapshot_last < every) begin
    return;
  end
  snapshot_last = cycles[MASTER];
  command = 32'h80000000 | (32'(OP_SNAPSHOT) << 8) | 32'(snapshot_filter_next);
  g_end[MASTER].u_apb.write(REG_COEF_CMD, command, error);
  g_end[SLAVE].u_apb.write(REG_COEF_CMD, command, error);
  snapshot_filter_next = (snapshot_filter_next + 1) % `ALP_FILTERS;
endtask

// Require the probe points, which these tests read
task automatic require_probe();
  check(alp_probe_pkg::bound, "probe points are not bound, build with dv/tb/run.sh probe");
endtask

// Configure both ends for a link and enable them
task automatic start_link();
  logic [31:0] energy_thresh;
  logic [31:0] ffe_init;
  logic [31:0] ffe_preset;
  if ($value$plusargs("energy_thresh=%h", energy_thresh)) begin
    $display("%s: ENERGY_THRESH 0x%08x at both ends", test_name, energy_thresh);
    reg_write(MASTER, REG_ENERGY_THRESH, energy_thresh);
    reg_write(SLAVE, REG_ENERGY_THRESH, energy_thresh);
  end

  // Start the FFEs from another cursor preset, a negative one to exercise the baseline-wander sign
  if ($value$plusargs("ffe_init=%h", ffe_init)) begin
    $display("%s: FFE_INIT 0x%08x at both ends", test_name, ffe_init);
    reg_write(MASTER, REG_FFE_INIT, ffe_init);
    reg_write(SLAVE, REG_FFE_INIT, ffe_init);
  end
  if ($value$plusargs("ffe_preset=%h", ffe_preset)) begin
    $display("%s: FFE_PRESET 0x%08x at both ends", test_name, ffe_preset);
    reg_write(MASTER, REG_FFE_PRESET, ffe_preset);
    reg_write(SLAVE, REG_FFE_PRESET, ffe_preset);
  end
  alp_probe_pkg::clear_stats(MASTER);
  alp_probe_pkg::clear_stats(SLAVE);

  // Offer PCS symbols from the start, as a PCS sends idle whenever the PHY is in data mode
  g_end[MASTER].u_pcs_source.stall_permille = 0;
  g_end[SLAVE].u_pcs_source.stall_permille = 0;
  g_end[MASTER].u_pcs_source.enable = 1'b1;
  g_end[SLAVE].u_pcs_source.enable = 1'b1;
  reg_write(MASTER, REG_CTRL, 32'h43);
  reg_write(SLAVE, REG_CTRL, 32'h41);
endtask

// Print the far-end logs of the AGC and the base preset of each pair's last start (1 is FAR)
task automatic report_presets(input longint clock, input logic [31:0] master_acq, input logic [31:0] slave_acq);
  logic [31:0] far_log[ENDS][2];
  for (int e = 0; e < ENDS; e++) begin
    reg_read(e, REG_LIVE_FAR_AB, far_log[e][0]);
    reg_read(e, REG_LIVE_FAR_CD, far_log[e][1]);
  end
  $display("%s: clock %0d, far logs master %0d %0d %0d %0d, slave %0d %0d %0d %0d, presets master 0x%x slave 0x%x",
           test_name, clock, far_log[MASTER][0][9:0], far_log[MASTER][0][25:16], far_log[MASTER][1][9:0],
           far_log[MASTER][1][25:16], far_log[SLAVE][0][9:0], far_log[SLAVE][0][25:16], far_log[SLAVE][1][9:0],
           far_log[SLAVE][1][25:16], master_acq[19:16], slave_acq[19:16]);
endtask

// Wait for link on both ends and print the sequencer progress
task automatic wait_link(input longint budget, output bit reached, output longint clocks);
  logic [31:0] master_status;
  logic [31:0] slave_status;
  logic [31:0] master_acq;
  logic [31:0] slave_acq;
  longint start;
  longint last_report;
  start = cycles[MASTER];
  last_report = start;
  reached = 1'b0;
  while (!reached && cycles[MASTER] - start < budget) begin
    wait_clocks(MASTER, 512);
    snapshot_tick();
    reached = link_up[MASTER] && link_up[SLAVE];
    if (cycles[MASTER] - last_report >= 32768 || reached) begin
      last_report = cycles[MASTER];
      reg_read(MASTER, REG_STATUS, master_status);
      reg_read(SLAVE, REG_STATUS, slave_status);
      reg_read(MASTER, REG_ACQ_STATUS, master_acq);
      reg_read(SLAVE, REG_ACQ_STATUS, slave_acq);
      $display("%s: clock %0d, master state %0d gear %0d reason %0d acq 0x%04x, slave state %0d gear %0d reason %0d acq 0x%04x",
               test_name, cycles[MASTER] - start, master_status[4:0], master_status[9:8],
               master_status[15:12], master_acq[15:0], slave_status[4:0], slave_status[9:8], slave_status[15:12],
               slave_acq[15:0]);
      report_presets(cycles[MASTER] - start, master_acq, slave_acq);
    end
  end
  clocks = cycles[MASTER] - start;
endtask

// Report the link-up time from the master's last W1 entry against the target
task automatic report_link_time();
  longint training;
  longint link_clock;
  link_clock = alp_probe_pkg::state_entry[MASTER][STATE_LINK];
  if (alp_probe_pkg::state_entry[SLAVE][STATE_LINK] > link_clock) begin
    link_clock = alp_probe_pkg::state_entry[SLAVE][STATE_LINK];
  end
  training = link_clock - alp_probe_pkg::state_entry[MASTER][STATE_W1];
  $display("%s: link up %0d symbols after the master entered W1, target %0d symbols (%.2f of it)",
           test_name, 2 * training, LINK_TARGET_SYMBOLS, real'(2 * training) / real'(LINK_TARGET_SYMBOLS));
  check(2 * training <= LINK_TARGET_SYMBOLS,
        $sformatf("link-up took %0d symbols, above the target of 2^20", 2 * training));
endtask

// Send PCS data both ways, count symbol errors and measure the slicer SNR of every pair
task automatic run_data(input int clocks, input string phase);
  longint compared[ENDS];
  longint symbol_errors[ENDS];
  for (int e = 0; e < ENDS; e++) begin
    compared[e] = (e == MASTER) ? g_end[MASTER].u_pcs_checker.compared
                                : g_end[SLAVE].u_pcs_checker.compared;
    symbol_errors[e] = (e == MASTER) ? g_end[MASTER].u_pcs_checker.symbol_errors
                                     : g_end[SLAVE].u_pcs_checker.symbol_errors;
  end
  g_end[MASTER].u_pcs_source.stall_permille = 100;
  g_end[SLAVE].u_pcs_source.stall_permille = 100;
  g_end[MASTER].u_pcs_source.enable = 1'b1;
  g_end[SLAVE].u_pcs_source.enable = 1'b1;

  // Let the checkers align before the measured window
  wait_clocks(MASTER, 512);
  for (int e = 0; e < ENDS; e++) begin
    for (int p = 0; p < `ALP_PAIRS; p++) begin
      alp_probe_pkg::stat_err_square[e][p] = 0;
      alp_probe_pkg::stat_err_count[e][p] = 0;
    end
  end
  for (int waited = 0; waited < clocks; waited += 512) begin
    wait_clocks(MASTER, (clocks - waited < 512) ? clocks - waited : 512);
    snapshot_tick();
  end
  compared[MASTER] = g_end[MASTER].u_pcs_checker.compared - compared[MASTER];
  compared[SLAVE] = g_end[SLAVE].u_pcs_checker.compared - compared[SLAVE];
  symbol_errors[MASTER] = g_end[MASTER].u_pcs_checker.symbol_errors - symbol_errors[MASTER];
  symbol_errors[SLAVE] = g_end[SLAVE].u_pcs_checker.symbol_errors - symbol_errors[SLAVE];
  $display("%s: %s, slave to master %0d symbols %0d errors, master to slave %0d symbols %0d errors",
           test_name, phase, compared[MASTER], symbol_errors[MASTER], compared[SLAVE],
           symbol_errors[SLAVE]);
  for (int e = 0; e < ENDS; e++) begin
    $display("%s: %s, %s slicer SNR over the last %0d symbols: A %.1f dB, B %.1f dB, C %.1f dB, D %.1f dB",
             test_name, phase, e == MASTER ? "master" : "slave", 2 * clocks,
             alp_probe_pkg::snr_db(e, 0), alp_probe_pkg::snr_db(e, 1), alp_probe_pkg::snr_db(e, 2),
             alp_probe_pkg::snr_db(e, 3));
  end
  report_twin_snr();
  check(compared[MASTER] >= 65536 && compared[SLAVE] >= 65536,
        $sformatf("%s: fewer than 2^16 symbols compared", phase));
  check(symbol_errors[MASTER] == 0 && symbol_errors[SLAVE] == 0,
        $sformatf("%s: symbol errors after link", phase));
endtask

// Print the double-precision twin's slicer SNR of the same channel, given as
// +twin_snr=master A,B,C,D,slave A,B,C,D in dB
task automatic report_twin_snr();
  string text;
  real twin[8];
  int fields;
  if (!$value$plusargs("twin_snr=%s", text)) begin
    return;
  end
  fields = $sscanf(text, "%f,%f,%f,%f,%f,%f,%f,%f", twin[0], twin[1], twin[2], twin[3], twin[4], twin[5],
                   twin[6], twin[7]);
  check(fields == 8, $sformatf("+twin_snr=%s does not hold eight values", text));
  for (int e = 0; e < ENDS && fields == 8; e++) begin
    $display("%s: the twin's %s slicer SNR on this channel: A %.1f dB, B %.1f dB, C %.1f dB, D %.1f dB",
             test_name, e == MASTER ? "master" : "slave", twin[4*e], twin[4*e+1], twin[4*e+2], twin[4*e+3]);
  end
endtask

// No ADC clipping after W2, no FFE input at full scale in link
task automatic check_levels();
  for (int e = 0; e < ENDS; e++) begin
    for (int p = 0; p < `ALP_PAIRS; p++) begin
      check(alp_probe_pkg::stat_adc_clip_late[e][p] == 0,
            $sformatf("%s pair %0d: %0d clipped ADC samples after W2",
                      e == MASTER ? "master" : "slave", p, alp_probe_pkg::stat_adc_clip_late[e][p]));
      check(alp_probe_pkg::stat_ffe_x_full_link[e][p] == 0,
            $sformatf("%s pair %0d: %0d FFE input samples at full scale in link",
                      e == MASTER ? "master" : "slave", p, alp_probe_pkg::stat_ffe_x_full_link[e][p]));
    end
  end
endtask

// Read the pairs that the channel case crosses, as the bits of a mask; a missing meta file fails
task automatic read_inverted_pairs(output logic [`ALP_PAIRS-1:0] mask, output bit found);
  int handle;
  string line;
  string key;
  string text;
  int start;
  mask = '0;
  handle = $fopen({channel_folder, "/meta.txt"}, "r");
  found = (handle != 0);
  if (!found) begin
    return;
  end
  while ($fgets(line, handle) != 0) begin
    if ($sscanf(line, "%s = %s", key, text) == 2 && key == "inverted_pairs") begin
      start = 0;
      for (int i = 0; i <= text.len(); i++) begin
        if (i == text.len() || text[i] == ",") begin
          mask[text.substr(start, i - 1).atoi()] = 1'b1;
          start = i + 1;
        end
      end
    end
  end
  $fclose(handle);
endtask

// Compare PAIR_STATUS.INVERTED of both ends with the crossed pairs of the channel case. A negative
// cursor preset from +ffe_init makes every pair decide in the other sign, so it flips every bit.
task automatic check_polarity();
  logic [`ALP_PAIRS-1:0] crossed;
  logic [`ALP_PAIRS-1:0] expected;
  logic [31:0] ffe_init;
  logic [31:0] data;
  bit found;
  read_inverted_pairs(crossed, found);
  check(found, $sformatf("cannot read %s/meta.txt for the crossed pairs", channel_folder));
  expected = crossed;
  if ($value$plusargs("ffe_init=%h", ffe_init) && ffe_init[13]) begin
    expected = ~crossed;
  end
  for (int e = 0; e < ENDS; e++) begin
    reg_read(e, REG_PAIR_STATUS, data);
    $display("%s: %s PAIR_STATUS 0x%08x, INVERTED 0x%01x, expected 0x%01x (crossed pairs 0x%01x)", test_name,
             e == MASTER ? "master" : "slave", data, data[11:8], expected, crossed);
    check(data[11:8] == expected, $sformatf("%s PAIR_STATUS.INVERTED 0x%01x, expected 0x%01x",
                                            e == MASTER ? "master" : "slave", data[11:8], expected));
  end
endtask

task automatic test_b2b_link(input bit short_reset);
  bit reached;
  longint clocks;
  int reset_end;

  power_up();
  require_probe();
  start_link();
  wait_link(LINK_BUDGET_CLOCKS, reached, clocks);
  check(reached, $sformatf("no link within %0d clocks", LINK_BUDGET_CLOCKS));
  if (!reached) begin
    return;
  end
  report_link_time();
  check_polarity();
  run_data(DATA_CLOCKS, "first link");
  check_levels();
  if (!short_reset) begin
    return;
  end

  // Reset one end for four clocks and expect both to retrain
  if (!$value$plusargs("reset_end=%d", reset_end)) begin
    reset_end = SLAVE;
  end
  $display("%s: four-clock core reset of the %s in link", test_name,
           reset_end == MASTER ? "master" : "slave");
  if (reset_end == MASTER) begin
    g_end[SLAVE].u_pcs_checker.suspend = 1'b1;
  end else begin
    g_end[MASTER].u_pcs_checker.suspend = 1'b1;
  end
  core_reset(reset_end, 4);
  clocks = 0;
  while (link_up[1-reset_end] && clocks < 8192) begin
    wait_clocks(MASTER, 16);
    clocks += 16;
  end
  check(!link_up[1-reset_end], "the other end stayed in link after the reset");
  $display("%s: the other end left the link %0d clocks after the reset", test_name, clocks);
  wait_clocks(MASTER, 64);
  wait_link(LINK_BUDGET_CLOCKS, reached, clocks);
  check(reached, "no link again after the reset");
  if (reached) begin
    report_link_time();
    check_polarity();
    run_data(DATA_CLOCKS, "after retrain");
    check_levels();
  end
endtask

task automatic test_b2b_ready_order(input int last);
  bit reached;
  longint clocks;
  int state;

  power_up();
  require_probe();
  reg_write(last, REG_MSE_THRESH, 32'h0);
  start_link();

  // Hold the last end's receiver unready until the other end waits in the ready state
  clocks = 0;
  state = 0;
  while (state != 7 && clocks < LINK_BUDGET_CLOCKS) begin
    wait_clocks(MASTER, 1024);
    clocks += 1024;
    read_state(1 - last, state);
  end
  check(state == 7, "the first end never reached the ready state");
  wait_clocks(MASTER, 2048);
  $display("%s: %s ready at clock %0d, %s released at clock %0d, %0d marker periods later", test_name,
           last == MASTER ? "slave" : "master", alp_probe_pkg::state_entry[1-last][7],
           last == MASTER ? "master" : "slave", cycles[MASTER],
           (cycles[MASTER] - alp_probe_pkg::state_entry[1-last][7]) / `ALP_FRAME_CLKS);
  reg_write(last, REG_MSE_THRESH, 32'h2000);
  wait_link(32768, reached, clocks);
  check(reached, "no link after the last end converged");
  if (reached) begin
    report_link_time();
    run_data(DATA_CLOCKS, "link");
    check_levels();
  end
endtask

// Link from a free-running slave, link-up counted across restarts
localparam logic [31:0] ACQ_THRESH_RESET = 32'h0000_001A;

task automatic report_acq(input string phase);
  logic [31:0] status[ENDS];
  for (int e = 0; e < ENDS; e++) begin
    reg_read(e, REG_ACQ_STATUS, status[e]);
  end
  $display("%s: %s, acquisition status master 0x%04x, slave 0x%04x", test_name, phase, status[MASTER][15:0],
           status[SLAVE][15:0]);
endtask

task automatic force_first_failure();
  logic [31:0] status;
  longint waited;
  reg_write(SLAVE, REG_ACQ_THRESH, 32'h0000_0000);
  status = '0;
  waited = 0;
  while (status[11:8] == 4'd0 && status[13] == 1'b0 && waited < LINK_BUDGET_CLOCKS) begin
    wait_clocks(MASTER, 256);
    waited += 256;
    reg_read(SLAVE, REG_ACQ_STATUS, status);
  end
  $display("%s: slave acquisition status 0x%04x after the forced failure at clock %0d", test_name, status[15:0],
           cycles[MASTER]);
  check(status[11:8] != 4'd0, "the forced check failure did not lead to a retry");
  reg_write(SLAVE, REG_ACQ_THRESH, ACQ_THRESH_RESET);
endtask

task automatic test_b2b_acq();
  bit reached;
  longint clocks;
  longint link_clock;
  longint training;
  logic [31:0] acq_ctrl;

  power_up();
  require_probe();
  if ($value$plusargs("acq_ctrl=%h", acq_ctrl)) begin
    $display("%s: ACQ_CTRL 0x%08x at both ends", test_name, acq_ctrl);
    for (int e = 0; e < ENDS; e++) begin
      reg_write(e, REG_ACQ_CTRL, acq_ctrl);
    end
  end

  // Give the timing loop the gains of the acquisition steps: 6 and 4 while the pairs acquire, then 7 and 5,
  // then 8 and 7, with the other fields of every gear at their reset values
  reg_write(SLAVE, REG_GEAR0, 32'h466741DD);
  reg_write(SLAVE, REG_GEAR0 + 12'h4, 32'h577942BB);
  reg_write(SLAVE, REG_GEAR0 + 12'h8, 32'h788A6499);
  start_link();

  // Force the slave's first check to fail by a check threshold of 0, then restore it for the retry
  if ($test$plusargs("fail_first_check")) begin
    force_first_failure();
  end
  wait_link(LINK_BUDGET_CLOCKS, reached, clocks);
  report_acq("end of the link wait");

  // Count from the master's first training symbol, across every restart
  if (reached) begin
    link_clock = alp_probe_pkg::state_entry[MASTER][STATE_LINK];
    if (alp_probe_pkg::state_entry[SLAVE][STATE_LINK] > link_clock) begin
      link_clock = alp_probe_pkg::state_entry[SLAVE][STATE_LINK];
    end
  end else begin
    link_clock = cycles[MASTER];
  end
  training = link_clock - alp_probe_pkg::first_entry[MASTER][STATE_W1];
  $display("%s: %s %0d symbols after the master's first W1 entry, target %0d symbols (%.2f of it)", test_name,
           reached ? "link up" : "no link", 2 * training, LINK_TARGET_SYMBOLS,
           real'(2 * training) / real'(LINK_TARGET_SYMBOLS));
  check(reached, $sformatf("no link within %0d clocks", LINK_BUDGET_CLOCKS));
  if (!reached) begin
    return;
  end
  check(2 * training <= LINK_TARGET_SYMBOLS,
        $sformatf("link-up took %0d symbols across restarts, above the target of 2^20", 2 * training));
  check_polarity();
  run_data(DATA_CLOCKS, "first link");
  check_levels();
endtask
