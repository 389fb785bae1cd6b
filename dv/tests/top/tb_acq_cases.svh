// Acquisition window cases

localparam logic [11:0] ACQ_REG_STATUS = 12'h118;
localparam logic [31:0] ACQ_CTRL_LINK_EN = 32'h001;
localparam logic [31:0] ACQ_CTRL_ROLE_MASTER = 32'h002;
localparam logic [31:0] ACQ_CTRL_USE_LOADED = 32'h008;
localparam logic [31:0] ACQ_CTRL_RESTART = 32'h010;
localparam logic [31:0] ACQ_CTRL_MODE_100TX = 32'h020;
localparam int ACQ_CTRL_RX_PAIR_LSB = 6;
localparam logic [31:0] ACQ_FORCE_W1 = 32'h11;
localparam logic [31:0] ACQ_FORCE_W2 = 32'h21;
localparam logic [31:0] ACQ_T_QUIET = 32'h40;
localparam logic [31:0] ACQ_T_W2SUB = 32'h40;
localparam logic [31:0] ACQ_AGC_MANUAL = 32'h01072000;
localparam int ACQ_STATE_W2 = 4;
localparam int ACQ_FFE_BANK = 16;
localparam int ACQ_DFE_BANK = 20;
localparam logic [`ALP_FILTERS-1:0] ACQ_EQ_BANKS = 24'hFF0000;
localparam logic [`ALP_PAIRS-1:0] ACQ_ALL_PAIRS = '1;
localparam int ACQ_ACTIVE_TIMEOUT = 16000;
localparam int ACQ_START_TIMEOUT = 20000;
localparam int ACQ_IDLE_CLOCKS = 8;
localparam int ACQ_IDLE_HOLD = 256;
localparam int ACQ_HELD_WATCH = 512;
localparam int ACQ_MASTER_WATCH = 2200;
localparam int ACQ_TAKE_CLOCKS = 2;
localparam int ACQ_RX_WATCH = 3000;
localparam int ACQ_RX_TRAINING = 5100;
localparam int ACQ_FAIL_PRINTS = 12;

// Read the sequencer's ports directly, because a pair control that lasts one clock never reaches a register
`define ACQ_SEQ g_end[MASTER].u_top.u_seq

bit acq_on;
int acq_state;
int acq_state_before;
longint acq_state_clock;
logic [`ALP_RSN_W-1:0] acq_reason;
int acq_fail_prints;

// Rules that a test arms around its change, with what they saw
int acq_held_phase;
longint acq_held_clock;
int acq_held_loads;
int acq_master_phase;
longint acq_master_clock;
int acq_rx_phase;
int acq_rx_pair;
bit acq_start_armed;
longint acq_start_clock;
logic [`ALP_PAIRS-1:0] acq_start_pairs;

// Count a rule failure and print the first ones with the clock
function automatic void acq_fail(input string rule, input string seen);
  errors++;
  if (acq_fail_prints < ACQ_FAIL_PRINTS) begin
    $display("FAIL: %s: clock %0d, state %0d, expected %s, seen %s", test_name, cycles[MASTER],
             acq_state, rule, seen);
  end
  acq_fail_prints++;
endfunction

always @(negedge clk[MASTER]) begin
  logic [`ALP_FILTERS-1:0] clear;
  logic [`ALP_PAIRS-1:0] start;
  logic [`ALP_PAIRS-1:0] retry;
  logic [`ALP_PAIRS-1:0] offset;
  logic [`ALP_PAIRS-1:0] mask;
  logic [`ALP_PAIRS-1:0] adapt;
  logic [`ALP_PAIRS-1:0] hold;
  logic [`ALP_PAIRS-1:0] lead;
  logic [`ALP_FILTERS-1:0] lead_banks;
  logic [15:0] status;
  logic loop_run;
  logic [1:0] tx_mode;
  int state;

  if (acq_on && core_rst_n[MASTER]) begin
    state = int'(`ACQ_SEQ.state);
    clear = `ACQ_SEQ.coef_clear;
    start = `ACQ_SEQ.tim_pair_start;
    retry = `ACQ_SEQ.tim_pair_retry;
    offset = `ACQ_SEQ.tim_offset_run;
    mask = `ACQ_SEQ.tim_common_mask;
    adapt = `ACQ_SEQ.ffe_adapt | `ACQ_SEQ.dfe_adapt;
    hold = `ACQ_SEQ.ffe_hold;
    status = 16'(`ACQ_SEQ.acq_status);
    loop_run = `ACQ_SEQ.tim_loop_run;
    tx_mode = `ACQ_SEQ.tx_mode;

    // Note every state change
    if (state != acq_state) begin
      acq_state_before = acq_state;
      acq_state = state;
      acq_state_clock = cycles[MASTER];
    end

    // Keep the idle state free of clears, adaptation and acquisition
    if (state == STATE_IDLE) begin
      if (!(clear == '0 && adapt == '0 && `ACQ_SEQ.ec_adapt == '0 && `ACQ_SEQ.next_adapt == '0)) begin
        acq_fail("no clear and no adaptation in idle",
                 $sformatf("coef_clear 0x%06x, FFE or DFE adapt 0x%0x, EC adapt 0x%0x, NEXT adapt 0x%0x",
                           clear, adapt, `ACQ_SEQ.ec_adapt, `ACQ_SEQ.next_adapt));
      end
      if (!((start | retry | offset | `ACQ_SEQ.preset_load) == '0 && !loop_run &&
                     tx_mode == `ALP_TXM_SILENT && status[13:0] == '0)) begin
        acq_fail("no pair start, retry, offset loop or preset load, the loop stopped, silent, acq_status 0 in idle",
                 $sformatf("start 0x%0x, retry 0x%0x, offset 0x%0x, preset_load 0x%0x, loop_run %0d, tx_mode %0d, acq_status 0x%04x",
                           start, retry, offset, `ACQ_SEQ.preset_load, loop_run, tx_mode, status));
      end
    end

    // Record the first pair start after a test armed the recorder
    if (acq_start_armed && start != '0) begin
      acq_start_armed = 1'b0;
      acq_start_clock = cycles[MASTER];
      acq_start_pairs = start;
    end

    // Held attempt after a restart: no clear of a valid bank, straight into training without offset loops
    if (acq_held_phase == 1) begin
      if (state == STATE_QUIET) begin
        acq_held_phase = 2;
        acq_held_clock = cycles[MASTER];
        acq_held_loads = 0;
      end else if (state != ACQ_STATE_W2) begin
        acq_fail("the restart from W2 into the quiet state", $sformatf("state %0d", state));
      end
    end
    case (acq_held_phase)
      2: begin
        if (!(state == STATE_QUIET || state == ACQ_STATE_W2)) begin
          acq_fail("the held attempt in its quiet state or W2", $sformatf("state %0d", state));
        end
        if (clear != '0) begin
          acq_fail("no clear in the held attempt while every bank is valid",
                   $sformatf("coef_clear 0x%06x, %0d clocks after the quiet entry", clear,
                             cycles[MASTER] - acq_held_clock));
        end
        if (state == STATE_QUIET && `ACQ_SEQ.tim_loop_clear) begin
          acq_fail("no loop clear in a held quiet state", "tim_loop_clear 1");
        end
        acq_held_loads += int'(`ACQ_SEQ.held_load);
        if (start != '0) begin
          if (!(state == ACQ_STATE_W2 && start == ACQ_ALL_PAIRS && acq_held_loads == 1)) begin
            acq_fail("every pair started together in W2 after one held load",
                     $sformatf("start 0x%0x in state %0d after %0d held loads", start, state, acq_held_loads));
          end
          $display("%s: held attempt starts pairs 0x%0x at clock %0d, %0d clocks after its quiet entry",
                   test_name, start, cycles[MASTER], cycles[MASTER] - acq_held_clock);
          acq_held_phase = 3;
          acq_held_clock = cycles[MASTER];
        end
      end
      3: begin
        if (!(state == ACQ_STATE_W2 && clear == '0 && offset == '0)) begin
          acq_fail("held pairs in training in W2 with no clear and no offset loop",
                   $sformatf("state %0d, coef_clear 0x%06x, offset 0x%0x", state, clear, offset));
        end
        if (cycles[MASTER] - acq_held_clock >= ACQ_HELD_WATCH) begin
          acq_held_phase = 4;
        end
      end
      default: ;
    endcase

    // Master's acquisition after a change of CTRL: every pair in its clear until the new value is taken, then the
    // acquisition ends with W2 or with the role, and no pair control returns in W2
    if (acq_master_phase == 1) begin
      if (state != ACQ_STATE_W2) begin
        $display("%s: the sequencer left W2 for state %0d at clock %0d", test_name, state, cycles[MASTER]);
        acq_master_phase = 2;
      end else if (cycles[MASTER] - acq_master_clock <= ACQ_TAKE_CLOCKS) begin
        if (!(((start | retry | offset | adapt) == '0 && clear == ACQ_EQ_BANKS && hold == ACQ_ALL_PAIRS) ||
              (start | retry | offset | adapt | hold | clear) == '0)) begin
          acq_fail("every pair in the master's clear, or the acquisition ended, while the new value is taken",
                   $sformatf("coef_clear 0x%06x, ffe_hold 0x%0x, adapt 0x%0x, start 0x%0x, retry 0x%0x, offset 0x%0x",
                             clear, hold, adapt, start, retry, offset));
        end
      end else begin
        if ((start | retry | offset | adapt | hold | clear) != '0) begin
          acq_fail("the acquisition ended in W2 after the role change",
                   $sformatf("coef_clear 0x%06x, ffe_hold 0x%0x, adapt 0x%0x, start 0x%0x, retry 0x%0x, offset 0x%0x",
                             clear, hold, adapt, start, retry, offset));
        end
        if (cycles[MASTER] - acq_master_clock >= ACQ_MASTER_WATCH) begin
          $display("%s: no pair control in W2 from clock %0d to %0d", test_name,
                   acq_master_clock + ACQ_TAKE_CLOCKS + 1, cycles[MASTER]);
          acq_master_phase = 2;
        end
      end
    end

    // 100BASE-TX slave attempt: the receive pair alone, leading on the common loop, until W1 is left
    if (acq_rx_phase == 1) begin
      if (state != STATE_W1) begin
        $display("%s: the sequencer left W1 for state %0d at clock %0d", test_name, state, cycles[MASTER]);
        acq_rx_phase = 2;
      end else begin
        lead = `ALP_PAIRS'(1) << acq_rx_pair;
        lead_banks = (`ALP_FILTERS'(1) << (ACQ_FFE_BANK + acq_rx_pair)) |
            (`ALP_FILTERS'(1) << (ACQ_DFE_BANK + acq_rx_pair));
        if (!(((start | retry | adapt | hold) & ~lead) == '0 && offset == '0 &&
                       (clear & ~lead_banks) == '0 && `ACQ_SEQ.ec_adapt == '0 && `ACQ_SEQ.next_adapt == '0)) begin
          acq_fail($sformatf("pair %0d alone active, no offset loop, no canceller clear or adaptation", acq_rx_pair),
                   $sformatf("start 0x%0x, retry 0x%0x, adapt 0x%0x, ffe_hold 0x%0x, offset 0x%0x, coef_clear 0x%06x",
                             start, retry, adapt, hold, offset, clear));
        end
        if (adapt[acq_rx_pair] && !start[acq_rx_pair] && !(loop_run && mask == lead)) begin
          acq_fail($sformatf("pair %0d alone in the common mask with the loop running while it adapts", acq_rx_pair),
                   $sformatf("loop_run %0d, common mask 0x%0x", loop_run, mask));
        end
        if (tx_mode == `ALP_TXM_TRAIN) begin
          acq_fail("no training pattern in 100BASE-TX W1",
                   $sformatf("tx_mode %0d", tx_mode));
        end
      end
    end
  end
end

// Read ACQ_STATUS until ACTIVE is nonzero, or exactly the pairs given
task automatic acq_wait_active(input logic [3:0] wanted, output logic [3:0] active, output bit seen);
  logic [31:0] data;
  longint start;
  start = cycles[MASTER];
  seen = 1'b0;
  active = '0;
  while (!seen && cycles[MASTER] - start < ACQ_ACTIVE_TIMEOUT) begin
    reg_read(MASTER, ACQ_REG_STATUS, data);
    active = data[7:4];
    seen = (wanted == '0) ? (active != '0) : (active == wanted);
  end
  check(seen, $sformatf("ACQ_STATUS.ACTIVE did not read %s within %0d clocks, last 0x%0x",
                        wanted == '0 ? "nonzero" : $sformatf("0x%0x", wanted), ACQ_ACTIVE_TIMEOUT, active));
endtask

// Wait at most a number of clocks for a sequencer state
task automatic acq_wait_seq_state(input int state, input int timeout, output bit reached);
  longint start;
  start = cycles[MASTER];
  reached = 1'b0;
  while (!reached && cycles[MASTER] - start <= timeout) begin
    @(negedge clk[MASTER]);
    reached = (acq_state == state);
  end
endtask

// Expect the sequencer in idle shortly after a change, entered from the window, and quiet there
task automatic acq_expect_idle(input int window, input longint change_clock, input string change);
  bit reached;
  logic [31:0] data;
  acq_wait_seq_state(STATE_IDLE, ACQ_IDLE_CLOCKS + 4, reached);
  check(reached && acq_state_clock - change_clock <= ACQ_IDLE_CLOCKS && acq_state_before == window,
        $sformatf("%s: idle entered from state %0d within %0d clocks, seen state %0d entered from %0d after %0d clocks",
                  change, window, ACQ_IDLE_CLOCKS, acq_state, acq_state_before, acq_state_clock - change_clock));
  if (!reached) begin
    return;
  end
  $display("%s: %s, idle from clock %0d, %0d clocks after the change, entered from state %0d", test_name, change,
           acq_state_clock, acq_state_clock - change_clock, acq_state_before);

  // Stay idle and read the status back
  wait_clocks(MASTER, ACQ_IDLE_HOLD);
  check(acq_state == STATE_IDLE && acq_state_clock - change_clock <= ACQ_IDLE_CLOCKS,
        $sformatf("%s: idle left at clock %0d for state %0d", change, acq_state_clock, acq_state));
  reg_expect(MASTER, REG_STATUS, 32'(STATE_IDLE), 32'h1F, 1'b0);
  reg_read(MASTER, ACQ_REG_STATUS, data);
  check(data[13:0] == '0, $sformatf("%s: ACQ_STATUS 0x%08x in idle, expected 0 outside PRESET", change, data));
  check(`ACQ_SEQ.reason == acq_reason,
        $sformatf("%s: reason %0d in idle, expected %0d from before the change", change, `ACQ_SEQ.reason,
                  acq_reason));
endtask

// Set the timers and the forced window, then enable the link in the role given
task automatic acq_start(input logic [31:0] force_word, input logic [31:0] ctrl, input bit held_valid,
                         input bit manual_agc);
  reg_write(MASTER, REG_T_QUIET, ACQ_T_QUIET);
  reg_write(MASTER, REG_T_W2SUB, ACQ_T_W2SUB);
  if (manual_agc) begin
    reg_write(MASTER, REG_AGC, ACQ_AGC_MANUAL);
  end
  reg_write(MASTER, REG_HELD_VALID, 32'h0);
  if (held_valid) begin
    reg_write(MASTER, REG_HELD_VALID, 32'h1);
  end
  reg_write(MASTER, REG_FORCE, force_word);
  acq_reason = `ACQ_SEQ.reason;
  reg_write(MASTER, REG_CTRL, ctrl);
endtask

// Slave in forced W1: LINK_EN cleared while pair A is in its acquisition clear
task automatic test_acq_link_off_in_clear();
  int offsets[3] = '{100, 500, 900};
  logic [3:0] active;
  logic [`ALP_FILTERS-1:0] clear;
  longint change_clock;
  bit seen;

  power_up();
  acq_on = 1'b1;
  foreach (offsets[i]) begin
    $display("%s: point %0d, slave forced into W1, LINK_EN cleared %0d clocks after ACQ_STATUS.ACTIVE rises",
             test_name, i, offsets[i]);
    acq_start(ACQ_FORCE_W1, ACQ_CTRL_LINK_EN, 1'b0, 1'b1);
    acq_wait_active('0, active, seen);
    if (!seen) begin
      return;
    end
    check(active == 4'h1, $sformatf("ACQ_STATUS.ACTIVE 0x%0x, expected pair A alone", active));
    $display("%s: ACQ_STATUS.ACTIVE 0x%0x at clock %0d", test_name, active, cycles[MASTER]);

    // Clear LINK_EN with pair A's FFE and DFE banks in their clear
    wait_clocks(MASTER, offsets[i]);
    @(negedge clk[MASTER]);
    clear = `ACQ_SEQ.coef_clear;
    check(acq_state == STATE_W1 && clear == ((`ALP_FILTERS'(1) << ACQ_FFE_BANK) | (`ALP_FILTERS'(1) << ACQ_DFE_BANK)),
          $sformatf("stimulus: state %0d and coef_clear 0x%06x before the write, expected W1 with pair A's FFE and DFE clear",
                    acq_state, clear));
    change_clock = cycles[MASTER];
    reg_write(MASTER, REG_CTRL, 32'h0);
    acq_expect_idle(STATE_W1, change_clock, $sformatf("CTRL = 0 at clock %0d in pair A's clear", change_clock));
  end
endtask

// Master in forced W2: restart into a held attempt while every pair is in its acquisition clear
task automatic test_acq_held_restart();
  int offsets[3] = '{100, 450, 800};
  logic [3:0] active;
  logic [`ALP_FILTERS-1:0] clear;
  longint change_clock;
  bit seen;

  power_up();
  acq_on = 1'b1;
  foreach (offsets[i]) begin
    $display("%s: point %0d, master forced into W2 with HELD_VALID set, restart with USE_LOADED %0d clocks after ACQ_STATUS.ACTIVE reads 0xF",
             test_name, i, offsets[i]);
    acq_start(ACQ_FORCE_W2, ACQ_CTRL_LINK_EN | ACQ_CTRL_ROLE_MASTER, 1'b1, 1'b0);
    acq_wait_active(4'hF, active, seen);
    if (!seen) begin
      return;
    end
    $display("%s: ACQ_STATUS.ACTIVE 0x%0x at clock %0d", test_name, active, cycles[MASTER]);

    // Restart into a held attempt with every bank valid and the equalizer banks in their clear
    wait_clocks(MASTER, offsets[i]);
    reg_expect(MASTER, REG_BANK_VALID, 32'hFFFFFF, 32'hFFFFFF, 1'b0);
    @(negedge clk[MASTER]);
    clear = `ACQ_SEQ.coef_clear;
    check(acq_state == ACQ_STATE_W2 && clear == ACQ_EQ_BANKS,
          $sformatf("stimulus: state %0d and coef_clear 0x%06x before the write, expected W2 with every FFE and DFE bank in its clear",
                    acq_state, clear));
    change_clock = cycles[MASTER];
    acq_held_phase = 1;
    reg_write(MASTER, REG_CTRL, ACQ_CTRL_LINK_EN | ACQ_CTRL_ROLE_MASTER | ACQ_CTRL_USE_LOADED | ACQ_CTRL_RESTART);
    $display("%s: restart written at clock %0d", test_name, change_clock);

    // Follow the held attempt to its start and through its first clocks of training
    wait (acq_held_phase >= 4 || cycles[MASTER] - change_clock > ACQ_START_TIMEOUT);
    check(acq_held_phase >= 4, $sformatf("held attempt: no start watched within %0d clocks, phase %0d",
                                         ACQ_START_TIMEOUT, acq_held_phase));
    acq_held_phase = 0;
    reg_expect(MASTER, REG_BANK_VALID, 32'hFFFFFF, 32'hFFFFFF, 1'b0);

    // Disable the link for the next point, keeping the role of the attempt
    acq_reason = `ACQ_SEQ.reason;
    change_clock = cycles[MASTER];
    reg_write(MASTER, REG_CTRL, ACQ_CTRL_ROLE_MASTER);
    acq_expect_idle(ACQ_STATE_W2, change_clock, "CTRL = ROLE_MASTER in the held attempt");
  end
endtask

// Master in forced W2: APB reset, CTRL = 0 or CTRL = LINK_EN while every pair is in its acquisition clear
task automatic test_acq_role_change();
  string kinds[6] = '{"reset", "off", "slave", "reset", "off", "slave"};
  int offsets[6] = '{0, 150, 300, 450, 600, 600};
  logic [3:0] active;
  logic [`ALP_FILTERS-1:0] clear;
  longint change_clock;
  bit seen;
  int window;
  string change;

  power_up();
  acq_on = 1'b1;
  foreach (offsets[i]) begin
    change = kinds[i] == "reset" ? "apb_rst_n low for 2 clocks" :
        kinds[i] == "off" ? "CTRL = 0" : "CTRL = LINK_EN";
    $display("%s: point %0d, master forced into W2, %s %0d clocks after ACQ_STATUS.ACTIVE reads 0xF",
             test_name, i, change, offsets[i]);
    acq_start(ACQ_FORCE_W2, ACQ_CTRL_LINK_EN | ACQ_CTRL_ROLE_MASTER, 1'b0, 1'b0);
    acq_wait_active(4'hF, active, seen);
    if (!seen) begin
      return;
    end
    $display("%s: ACQ_STATUS.ACTIVE 0x%0x at clock %0d", test_name, active, cycles[MASTER]);

    // Change with every pair's equalizer banks in their clear
    wait_clocks(MASTER, offsets[i]);
    @(negedge clk[MASTER]);
    clear = `ACQ_SEQ.coef_clear;
    check(acq_state == ACQ_STATE_W2 && clear == ACQ_EQ_BANKS,
          $sformatf("stimulus: state %0d and coef_clear 0x%06x before the change, expected W2 with every FFE and DFE bank in its clear",
                    acq_state, clear));
    change_clock = cycles[MASTER];
    change = $sformatf("%s at clock %0d", change, change_clock);
    acq_master_phase = 1;
    acq_master_clock = change_clock;
    if (kinds[i] == "reset") begin
      apb_reset(MASTER, 2);
      acq_expect_idle(ACQ_STATE_W2, change_clock, change);
      acq_master_phase = 0;
    end else if (kinds[i] == "off") begin
      reg_write(MASTER, REG_CTRL, 32'h0);
      acq_expect_idle(ACQ_STATE_W2, change_clock, change);
      acq_master_phase = 0;
    end else begin
      reg_write(MASTER, REG_CTRL, ACQ_CTRL_LINK_EN);
      wait (acq_master_phase == 2);
      acq_master_phase = 0;
      acq_reason = `ACQ_SEQ.reason;
      window = acq_state;
      change_clock = cycles[MASTER];
      reg_write(MASTER, REG_CTRL, 32'h0);
      acq_expect_idle(window, change_clock, "CTRL = 0 after the role change");
    end
  end
endtask

// Build T slave in 100BASE-TX mode on receive pair p: CTRL changed while pair p trains
task automatic test_acq_rx_pair_change();
  logic [31:0] data;
  logic [31:0] ctrl;
  logic [31:0] build;
  longint start_clock;
  longint change_clock;
  int window;
  int pair;
  int other;
  int offset;
  string kind;
  string change;

  if (!$value$plusargs("acq_pair=%d", pair)) begin
    pair = 1;
  end
  if (!$value$plusargs("acq_other=%d", other)) begin
    other = 1;
  end
  if (!$value$plusargs("acq_offset=%d", offset)) begin
    offset = 1200;
  end
  if (!$value$plusargs("acq_change=%s", kind)) begin
    kind = "off";
  end
  ctrl = ACQ_CTRL_LINK_EN | ACQ_CTRL_MODE_100TX | (32'(pair) << ACQ_CTRL_RX_PAIR_LSB);
  case (kind)
    "off": begin
      data = 32'h0;
      change = "CTRL = 0";
    end
    "mode": begin
      data = ACQ_CTRL_LINK_EN | (32'(pair) << ACQ_CTRL_RX_PAIR_LSB);
      change = "MODE_100TX cleared";
    end
    default: begin
      data = ACQ_CTRL_LINK_EN | ACQ_CTRL_MODE_100TX | (32'(other) << ACQ_CTRL_RX_PAIR_LSB);
      change = $sformatf("RX_PAIR set to %0d", other);
    end
  endcase
  $display("%s: build T slave in 100BASE-TX on pair %0d against a gigabit master in forced W1, %s %0d clocks after the pair's start",
           test_name, pair, change, offset);

  power_up();
  reg_read(MASTER, REG_BUILD, build);
  check(build[0], "100BASE-TX mode needs build T, build with dv/tb/run.sh probe_t");
  if (!build[0]) begin
    return;
  end
  acq_on = 1'b1;

  // Put training on every pair of the line from the far end
  reg_write(SLAVE, REG_T_QUIET, ACQ_T_QUIET);
  reg_write(SLAVE, REG_FORCE, ACQ_FORCE_W1);
  reg_write(SLAVE, REG_CTRL, ACQ_CTRL_LINK_EN | ACQ_CTRL_ROLE_MASTER);

  // Start the receive pair and note its first clock of training
  acq_start_armed = 1'b1;
  acq_start(32'h0, ctrl, 1'b0, 1'b0);
  wait (!acq_start_armed || cycles[MASTER] > ACQ_START_TIMEOUT);
  check(!acq_start_armed, $sformatf("no pair start within %0d clocks", ACQ_START_TIMEOUT));
  if (acq_start_armed) begin
    return;
  end
  start_clock = acq_start_clock;
  check(acq_start_pairs == `ALP_PAIRS'(1) << pair && acq_state == STATE_W1,
        $sformatf("first start of pairs 0x%0x in state %0d, expected pair %0d alone in W1", acq_start_pairs,
                  acq_state, pair));
  $display("%s: pair %0d starts at clock %0d", test_name, pair, start_clock);
  acq_rx_pair = pair;
  acq_rx_phase = 1;

  // Change CTRL while the pair trains
  while (cycles[MASTER] < start_clock + offset) begin
    @(negedge clk[MASTER]);
  end
  check(acq_state == STATE_W1 && `ACQ_SEQ.ffe_adapt[pair] && `ACQ_SEQ.ffe_hold[pair],
        $sformatf("stimulus: state %0d, FFE adapt 0x%0x and hold 0x%0x before the change, expected pair %0d training in W1",
                  acq_state, `ACQ_SEQ.ffe_adapt, `ACQ_SEQ.ffe_hold, pair));
  change_clock = cycles[MASTER];
  change = $sformatf("%s at clock %0d, %0d clocks after the start", change, change_clock,
                     change_clock - start_clock);
  reg_write(MASTER, REG_CTRL, data);
  if (kind == "off") begin
    acq_expect_idle(STATE_W1, change_clock, change);
    acq_rx_phase = 0;
    return;
  end

  // Watch the attempt until it leaves W1, for a while or up to the pair's check, then disable the link
  while (acq_rx_phase == 1 && cycles[MASTER] - change_clock < ACQ_RX_WATCH &&
         cycles[MASTER] - start_clock < ACQ_RX_TRAINING) begin
    @(negedge clk[MASTER]);
  end
  $display("%s: %s, attempt watched to clock %0d in state %0d", test_name, change, cycles[MASTER], acq_state);
  acq_rx_phase = 0;
  acq_reason = `ACQ_SEQ.reason;
  window = acq_state;
  change_clock = cycles[MASTER];
  reg_write(MASTER, REG_CTRL, 32'h0);
  acq_expect_idle(window, change_clock, "CTRL = 0 after the change");
endtask

`undef ACQ_SEQ
