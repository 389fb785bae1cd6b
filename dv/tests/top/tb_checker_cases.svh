// Legal inputs at the edges of the bound checkers' rules

localparam int STATE_LISTEN = 2;
localparam int STATE_W2 = 4;
localparam logic [31:0] CASE_AGC_MANUAL_20 = 32'h01142000;
localparam logic [31:0] CASE_AGC_MANUAL_23 = 32'h01172000;
localparam logic [31:0] CASE_AGC_AUTO = 32'h00172000;

// Sequencer state and reason of the master end, sampled in the middle of a clock
function automatic int seq_state();
  return int'(g_end[MASTER].u_top.u_seq.state);
endfunction

function automatic int seq_reason();
  return int'(g_end[MASTER].u_top.u_seq.reason);
endfunction

// Wait for the master's sequencer to show or to leave a state, counting clocks
task automatic wait_seq(input int state, input bit leave, input int timeout, output int clocks);
  clocks = 0;
  @(negedge clk[MASTER]);
  while ((seq_state() == state) == leave && clocks < timeout) begin
    @(negedge clk[MASTER]);
    clocks++;
  end
endtask

// Drive the core reset low in exactly one clock, five clocks after the setup phase of a CTRL write
task automatic reset_after_ctrl_setup(input int delay);
  do begin
    @(negedge clk[MASTER]);
  end while (!(s_apb_psel[MASTER] && !s_apb_penable[MASTER] && s_apb_pwrite[MASTER] &&
               s_apb_paddr[MASTER] == REG_CTRL));
  repeat (delay) @(posedge clk[MASTER]);
  core_rst_n[MASTER] <= 1'b0;
  @(posedge clk[MASTER]);
  core_rst_n[MASTER] <= 1'b1;
  $display("%s: core reset of one clock at master clock %0d, sequencer state %0d", test_name,
           cycles[MASTER], seq_state());
endtask

// Check the master's PGA code of every pair at the port, from this clock on for some clocks
task automatic check_pga_codes_for(input int expected[`ALP_PAIRS], input int clocks, input string step);
  int wrong;
  wrong = 0;
  for (int clock = 0; clock < clocks; clock++) begin
    if (clock > 0) begin
      @(negedge clk[MASTER]);
    end
    for (int p = 0; p < `ALP_PAIRS; p++) begin
      if (int'(afe_pga_code[MASTER][p*`ALP_PGA_W+:`ALP_PGA_W]) != expected[p]) begin
        wrong++;
      end
    end
  end
  check(wrong == 0, $sformatf("%s: %0d pair clocks without the expected PGA code", step, wrong));
endtask

task automatic check_pga_for(input int expected, input int clocks, input string step);
  int codes[`ALP_PAIRS];
  codes = '{default: expected};
  check_pga_codes_for(codes, clocks, step);
endtask

// Core reset of one clock after power-up
task automatic test_checker_core_reset_one();
  bit reached;
  power_up();
  wait_clocks(MASTER, 100);
  core_reset(MASTER, 1);
  $display("%s: core reset of one clock at master clock %0d", test_name, cycles[MASTER]);
  wait_clocks(MASTER, 200);
  reg_expect(MASTER, REG_ID, 32'h414C5048, 32'hFFFFFFFF, 1'b0);
  wait_state(MASTER, STATE_IDLE, 1024, reached);
  check(reached, "sequencer not idle after the core reset");
endtask

// Both resets low together for one clock from random initial state
task automatic test_checker_power_up_one();
  bit reached;
  @(posedge clk[MASTER]);
  $asserton;
  core_rst_n[MASTER] <= 1'b1;
  apb_rst_n[MASTER] <= 1'b1;
  $display("%s: both resets released after one clock at master clock %0d", test_name, cycles[MASTER]);
  wait_clocks(MASTER, 2000);
  reg_expect(MASTER, REG_ID, 32'h414C5048, 32'hFFFFFFFF, 1'b0);
  reg_expect(MASTER, REG_CTRL, 32'h40, 32'hFFFFFFFF, 1'b0);
  reg_expect(MASTER, REG_STATUS, 32'h0, 32'hF01F, 1'b0);
  wait_state(MASTER, STATE_IDLE, 1024, reached);
  check(reached, "sequencer not idle after the one-clock power-up reset");
endtask

// Core reset of one clock inside the quiet state's bank clear
task automatic test_checker_reset_in_clear();
  bit reached;
  power_up();
  reg_write(MASTER, REG_T_QUIET, 32'h40);
  fork
    reg_write(MASTER, REG_CTRL, 32'h43);
    reset_after_ctrl_setup(5);
  join
  wait_state(MASTER, STATE_W1, 4096, reached);
  check(reached, "master not in W1 after the reset in the bank clear");
  reg_expect(MASTER, REG_STATUS, 32'(`ALP_RSN_NONE) << 12, 32'hF000, 1'b0);
endtask

// A forced W1 held past its timer, then released
task automatic test_checker_force_release();
  int clocks;
  power_up();
  reg_write(MASTER, REG_T_QUIET, 32'h40);
  reg_write(MASTER, REG_T_W1, 32'h40);
  reg_write(MASTER, REG_FORCE, 32'h11);
  reg_write(MASTER, REG_CTRL, 32'h43);
  wait_seq(STATE_W1, 1'b0, 4096, clocks);
  check(seq_state() == STATE_W1, "master not in forced W1");
  wait_clocks(MASTER, 3000);
  check(seq_state() == STATE_W1, "master left its forced W1");
  $display("%s: forced W1 released after 3000 clocks at master clock %0d", test_name, cycles[MASTER]);
  reg_write(MASTER, REG_FORCE, 32'h10);
  wait_seq(STATE_W1, 1'b1, 64, clocks);
  check(seq_state() == STATE_QUIET && seq_reason() == `ALP_RSN_SOFTWARE,
        $sformatf("state %0d reason %0d after the release, expected the quiet state with reason %0d",
                  seq_state(), seq_reason(), `ALP_RSN_SOFTWARE));
  wait_seq(STATE_W1, 1'b0, 2048, clocks);
  check(seq_state() == STATE_W1, "no W1 after the quiet time that followed the release");
  wait_seq(STATE_W1, 1'b1, 16 * 64 + 4, clocks);
  $display("%s: W1 ran %0d clocks after the release, state %0d", test_name, clocks, seq_state());
  check(seq_state() == STATE_W2, "master W1 did not end on its timer after the release");
endtask

// CTRL.RESTART in the middle of the quiet state
task automatic test_checker_restart_in_quiet();
  int clocks;
  int quiet_clocks;
  power_up();
  reg_write(MASTER, REG_T_QUIET, 32'h40);
  reg_write(MASTER, REG_CTRL, 32'h41);
  wait_seq(STATE_QUIET, 1'b0, 64, clocks);
  check(seq_state() == STATE_QUIET, "slave not in the quiet state");
  wait_clocks(MASTER, 600);
  fork
    reg_write(MASTER, REG_CTRL, 32'h51);
    begin
      @(posedge g_end[MASTER].u_top.u_seq.ev_restart);
      $display("%s: restart in the quiet state at master clock %0d", test_name, cycles[MASTER]);
      wait_seq(STATE_QUIET, 1'b1, 2048, quiet_clocks);
    end
  join
  $display("%s: quiet for %0d clocks after the restart, then state %0d, reason %0d", test_name,
           quiet_clocks, seq_state(), seq_reason());
  check(seq_state() == STATE_LISTEN && seq_reason() == `ALP_RSN_SOFTWARE,
        $sformatf("state %0d reason %0d after the quiet time, expected %0d and %0d", seq_state(),
                  seq_reason(), STATE_LISTEN, `ALP_RSN_SOFTWARE));
  check(quiet_clocks >= 16 * 63 && quiet_clocks <= 16 * 64 + 2,
        $sformatf("quiet state lasted %0d clocks after the restart, not a whole T_QUIET", quiet_clocks));
endtask

// T_W1 lowered below the clocks already spent in W1
task automatic test_checker_timer_lowered();
  int clocks;
  power_up();
  reg_write(MASTER, REG_T_QUIET, 32'h40);
  reg_write(MASTER, REG_T_W1, 32'h200);
  reg_write(MASTER, REG_CTRL, 32'h43);
  wait_seq(STATE_W1, 1'b0, 4096, clocks);
  check(seq_state() == STATE_W1, "master not in W1");
  wait_clocks(MASTER, 3000);
  reg_write(MASTER, REG_T_W1, 32'h40);
  wait_seq(STATE_W1, 1'b1, 64, clocks);
  $display("%s: W1 ended %0d clocks after the write of T_W1 0x40, state %0d", test_name, clocks,
           seq_state());
  check(seq_state() == STATE_W2 && clocks <= 16,
        $sformatf("W1 did not end within one timer unit of the lowered T_W1 (%0d clocks)", clocks));
endtask

// Manual PGA code in force at the return to idle from a cable diagnostic
task automatic test_checker_diag_manual();
  int clocks;
  power_up();
  reg_write(MASTER, REG_AGC, CASE_AGC_MANUAL_20);
  reg_write(MASTER, REG_T_W3, 32'h40);
  for (int g = 0; g < 3; g++) begin
    reg_write(MASTER, REG_GEAR_T0 + 12'(4 * g), 32'h8);
  end
  reg_write(MASTER, REG_DIAG_CTRL, 32'h001A0801);
  wait_seq(STATE_IDLE, 1'b1, 64, clocks);
  check(seq_state() == STATE_DIAG, "no cable diagnostic after its start");
  wait_clocks(MASTER, 64);
  @(negedge clk[MASTER]);
  check_pga_for(26, 16, "cable diagnostic");
  wait_seq(STATE_IDLE, 1'b0, 16384, clocks);
  $display("%s: back in idle %0d clocks into the diagnostic", test_name, clocks);
  check(seq_state() == STATE_IDLE, "cable diagnostic did not return to idle");
  check_pga_for(20, 64, "idle after the diagnostic");
endtask

// AGC writes in a forced master W3, while the gain is held
task automatic test_checker_manual_in_w3();
  int clocks;
  int held_codes[`ALP_PAIRS];
  power_up();
  reg_write(MASTER, REG_T_QUIET, 32'h40);
  reg_write(MASTER, REG_FORCE, 32'h31);
  reg_write(MASTER, REG_CTRL, 32'h43);
  wait_seq(STATE_W3, 1'b0, 4096, clocks);
  check(seq_state() == STATE_W3, "master not in forced W3");
  wait_clocks(MASTER, 2000);
  check(g_end[MASTER].u_top.u_seq.gain_hold, "gain not held in the forced W3");
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    held_codes[p] = int'(afe_pga_code[MASTER][p*`ALP_PGA_W+:`ALP_PGA_W]);
  end
  $display("%s: forced W3 with the gain held at PGA codes %0d %0d %0d %0d", test_name, held_codes[0],
           held_codes[1], held_codes[2], held_codes[3]);

  // Each write's code is in force from the clock after its access phase
  reg_write(MASTER, REG_AGC, CASE_AGC_MANUAL_20);
  @(negedge clk[MASTER]);
  check_pga_for(20, 64, "manual code 20 set in W3");
  reg_write(MASTER, REG_AGC, CASE_AGC_MANUAL_23);
  @(negedge clk[MASTER]);
  check_pga_for(23, 64, "manual code changed to 23 in W3");
  reg_write(MASTER, REG_AGC, CASE_AGC_AUTO);
  @(negedge clk[MASTER]);
  check_pga_codes_for(held_codes, 64, "manual code cleared in W3");
  reg_write(MASTER, REG_AGC, CASE_AGC_MANUAL_20);
  @(negedge clk[MASTER]);
  check_pga_for(20, 64, "manual code 20 set again in W3");
endtask

// Leave a 100BASE-TX link by an APB reset of one to three clocks, then by a CTRL write
task automatic fx_case_link();
  bit reached;
  reg_write(MASTER, REG_T_QUIET, 32'h40);
  reg_write(MASTER, REG_T_W1, 32'h400);
  reg_write(MASTER, REG_TX_SHAPE, FX_TX_SHAPE);
  reg_write(MASTER, REG_CTRL, FX_CTRL_SLAVE);
  fx_wait_link(1'b0, reached);
endtask

task automatic test_checker_fx_leave();
  logic [31:0] data;
  bit reached;
  fx_offset_ppb = 0;
  end_run[SLAVE] = 1'b0;
  master_mode[MASTER] = 1'b0;
  fx_run = 1'b1;
  power_up();
  reg_read(MASTER, REG_BUILD, data);
  check(data[0], "100BASE-TX receive needs build T, build with dv/tb/run.sh probe_t");
  if (!data[0]) begin
    return;
  end
  for (int clocks = 1; clocks <= 4; clocks++) begin
    fx_case_link();
    if (!link_up[MASTER]) begin
      return;
    end
    if (clocks <= 3) begin
      $display("%s: APB reset of %0d clocks in the 100BASE-TX link at master clock %0d", test_name, clocks,
               cycles[MASTER]);
      apb_reset(MASTER, clocks);
    end else begin
      $display("%s: CTRL write clearing LINK_EN and MODE_100TX at master clock %0d", test_name, cycles[MASTER]);
      reg_write(MASTER, REG_CTRL, 32'h40);
    end
    wait_state(MASTER, STATE_IDLE, 4096, reached);
    check(reached && !link_up[MASTER] && !m_pcs_rx_valid[MASTER], "the link did not end in idle");
  end
endtask

// Loopback added in a gigabit link with a crossed pair
task automatic test_checker_loopback_inv();
  logic [31:0] data;
  bit reached;
  longint clocks;
  power_up();
  require_probe();
  start_link();
  wait_link(LINK_BUDGET_CLOCKS, reached, clocks);
  check(reached, $sformatf("no link within %0d clocks", LINK_BUDGET_CLOCKS));
  if (!reached) begin
    return;
  end
  check_polarity();

  // The far end's data no longer reaches the master's receive output
  g_end[MASTER].u_pcs_checker.suspend = 1'b1;
  g_end[SLAVE].u_pcs_checker.suspend = 1'b1;
  $display("%s: CTRL.LOOPBACK set at the master in link at master clock %0d", test_name, cycles[MASTER]);
  reg_write(MASTER, REG_CTRL, 32'h143);
  wait_clocks(MASTER, 2048);
  reg_read(MASTER, REG_PAIR_STATUS, data);
  $display("%s: master PAIR_STATUS 0x%08x in loopback", test_name, data);
  check(data[11:8] == 4'h0 && data[31:16] == 16'h0,
        $sformatf("PAIR_STATUS 0x%08x in loopback, expected no inverted pair and offsets of 0", data));
endtask
