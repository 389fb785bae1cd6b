// Sequencer corner cases at the top level

localparam logic [11:0] SEQ_CASE_REG_FFE_PRESET = 12'h0B8;
localparam int SEQ_CASE_STATE_W2 = 4;
localparam int SEQ_CASE_STATE_W4 = 6;
localparam int SEQ_CASE_TIMER_CLOCKS = 16;
localparam int SEQ_CASE_QUIET_TO_IDLE = 9;
localparam int SEQ_CASE_AGC_STEPS = 4;
localparam int SEQ_CASE_RESET_BOUND = 8;
localparam int SEQ_CASE_DAC_DRAIN = 8;
localparam int SEQ_CASE_SILENT_CLOCKS = 2000;
localparam int SEQ_CASE_DATA_CLOCKS = 12000;
localparam real SEQ_CASE_SNR_SLACK_DB = 3.0;
localparam longint SEQ_CASE_LINK_BUDGET = (longint'(1) << 19) + 32768;
localparam int SEQ_CASE_ATTEMPTS = 16;
localparam int SEQ_CASE_FFE_A = 16;

// Per-clock trace of the master from a start clock: sequencer state, irq and DAC activity
localparam int SEQ_CASE_TRACE = 64;
longint seq_case_trace_start = -1;
int seq_case_state_at[SEQ_CASE_TRACE];
bit seq_case_irq_at[SEQ_CASE_TRACE];
bit seq_case_dac_at[SEQ_CASE_TRACE];

// Record the master's training attempts: quiet clocks, loop clears, PGA steps, echo measurement, W3 and W4
bit seq_case_watch = 1'b0;
int seq_case_attempts = 0;
int seq_case_previous_state = -1;
longint seq_case_quiet_entry[SEQ_CASE_ATTEMPTS];
int seq_case_quiet_clocks[SEQ_CASE_ATTEMPTS];
int seq_case_loop_clears[SEQ_CASE_ATTEMPTS];
int seq_case_agc_sets[SEQ_CASE_ATTEMPTS][`ALP_PAIRS];
int seq_case_echo_clocks[SEQ_CASE_ATTEMPTS];
longint seq_case_w3_entry[SEQ_CASE_ATTEMPTS];
longint seq_case_w3_clocks[SEQ_CASE_ATTEMPTS];
longint seq_case_w4_entry[SEQ_CASE_ATTEMPTS];
longint seq_case_w4_clocks[SEQ_CASE_ATTEMPTS];
bit seq_case_linked[SEQ_CASE_ATTEMPTS];

// The probes hold the values of the clock before the one in which this edge falls
always @(negedge clk[MASTER]) begin
  longint offset;
  longint clock;
  int state;
  int last;

  if (seq_case_trace_start >= 0) begin
    offset = cycles[MASTER] - 1 - seq_case_trace_start;
    if (offset >= 0 && offset < SEQ_CASE_TRACE) begin
      seq_case_state_at[offset] = alp_probe_pkg::end_value[MASTER][alp_probe_pkg::E_STATE];
    end
    offset = cycles[MASTER] - seq_case_trace_start;
    if (offset >= 0 && offset < SEQ_CASE_TRACE) begin
      seq_case_irq_at[offset] = irq[MASTER];
      seq_case_dac_at[offset] = afe_dac_code[MASTER] != '0;
    end
  end

  if (seq_case_watch) begin
    clock = cycles[MASTER] - 1;
    state = alp_probe_pkg::end_value[MASTER][alp_probe_pkg::E_STATE];

    // Open a record at every quiet entry
    if (state == STATE_QUIET && seq_case_previous_state != STATE_QUIET && seq_case_attempts < SEQ_CASE_ATTEMPTS) begin
      last = seq_case_attempts;
      seq_case_attempts++;
      seq_case_quiet_entry[last] = clock;
      seq_case_quiet_clocks[last] = 0;
      seq_case_loop_clears[last] = 0;
      seq_case_echo_clocks[last] = 0;
      seq_case_w3_entry[last] = -1;
      seq_case_w3_clocks[last] = -1;
      seq_case_w4_entry[last] = -1;
      seq_case_w4_clocks[last] = -1;
      seq_case_linked[last] = 1'b0;
      for (int p = 0; p < `ALP_PAIRS; p++) begin
        seq_case_agc_sets[last][p] = 0;
      end
    end

    // Count into the open record
    if (seq_case_attempts > 0) begin
      last = seq_case_attempts - 1;
      if (state == STATE_QUIET) begin
        seq_case_quiet_clocks[last]++;
        seq_case_loop_clears[last] += int'(alp_probe_pkg::timing_value[MASTER][alp_probe_pkg::T_LOOP_CLEAR] != 0);
      end
      if (state == STATE_W1 || state == SEQ_CASE_STATE_W2) begin
        for (int p = 0; p < `ALP_PAIRS; p++) begin
          seq_case_agc_sets[last][p] += int'(alp_probe_pkg::control_value[MASTER][p][15] != 0);
        end
      end
      if (state == STATE_W1) begin
        seq_case_echo_clocks[last] += int'(alp_probe_pkg::control_value[MASTER][0][13] != 0);
      end
      if (state == STATE_W3 && seq_case_previous_state != STATE_W3) begin
        seq_case_w3_entry[last] = clock;
      end
      if (state == SEQ_CASE_STATE_W4 && seq_case_previous_state == STATE_W3) begin
        seq_case_w3_clocks[last] = clock - seq_case_w3_entry[last];
        seq_case_w4_entry[last] = clock;
      end
      if (state != SEQ_CASE_STATE_W4 && seq_case_previous_state == SEQ_CASE_STATE_W4) begin
        seq_case_w4_clocks[last] = clock - seq_case_w4_entry[last];
      end
      if (state == STATE_LINK) begin
        seq_case_linked[last] = 1'b1;
      end
    end
    seq_case_previous_state = state;
  end
end

// Start a trace whose first entry is a given clock
task automatic seq_case_trace_from(input longint clock);
  for (int i = 0; i < SEQ_CASE_TRACE; i++) begin
    seq_case_state_at[i] = -1;
    seq_case_irq_at[i] = 1'b0;
    seq_case_dac_at[i] = 1'b0;
  end
  seq_case_trace_start = clock;
endtask

// Traced state of one clock
function automatic int seq_case_state(input longint clock);
  return seq_case_state_at[clock-seq_case_trace_start];
endfunction

// Print the traced states over a span of clocks, numbered from a reference clock
task automatic seq_case_show_states(input longint first, input longint last, input longint reference,
                                    input string label);
  string text;
  text = "";
  for (longint c = first; c <= last; c++) begin
    text = {text, $sformatf(" %0d", seq_case_state(c))};
  end
  $display("%s: master states from %s + %0d to %s + %0d:%s", test_name, label, first - reference, label,
           last - reference, text);
endtask

// Run one APB access whose setup phase is in a given clock of the end
task automatic seq_case_access_at(input int e, input longint setup, input bit write, input logic [11:0] address,
                                  input logic [31:0] data, output logic [31:0] read_data, output logic error);
  bit completed;
  @(negedge clk[e]);
  if (cycles[e] >= setup) begin
    $display("FAIL: access to 0x%03x is due with its setup phase in clock %0d, already in clock %0d", address,
             setup, cycles[e]);
    errors++;
  end
  while (cycles[e] < setup - 1) begin
    @(negedge clk[e]);
  end

  // The model raises PSEL at the next rising edge
  if (e == MASTER) begin
    g_end[MASTER].u_apb.transfer(address, write, data, read_data, error, completed);
  end else begin
    g_end[SLAVE].u_apb.transfer(address, write, data, read_data, error, completed);
  end
  check(completed, $sformatf("access to 0x%03x with its setup phase in clock %0d did not complete", address, setup));
endtask

// Write in a given clock and expect no error
task automatic seq_case_write_at(input int e, input longint setup, input logic [11:0] address,
                                 input logic [31:0] data);
  logic [31:0] unused;
  logic error;
  seq_case_access_at(e, setup, 1'b1, address, data, unused, error);
  check(!error, $sformatf("write 0x%03x = 0x%08x in clock %0d answered PSLVERR", address, data, setup));
endtask

// Read in a given clock and expect no error
task automatic seq_case_read_at(input int e, input longint setup, input logic [11:0] address,
                                output logic [31:0] data);
  logic error;
  seq_case_access_at(e, setup, 1'b0, address, 32'h0, data, error);
  check(!error, $sformatf("read 0x%03x in clock %0d answered PSLVERR", address, setup));
endtask

// Wait until a clock of the master has passed
task automatic seq_case_wait_until(input longint clock);
  while (cycles[MASTER] <= clock) begin
    @(negedge clk[MASTER]);
  end
endtask

// Refused cable diagnostic in 100BASE-TX mode
task automatic seq_case_refused_request(input string label, input logic [31:0] diag_result);
  logic [31:0] data;
  longint setup;
  longint rise;
  longint fall;

  reg_write(MASTER, REG_IRQ_STATUS, 32'hFF);
  reg_expect(MASTER, REG_IRQ_STATUS, 32'h0, 32'h3F, 1'b0);
  @(negedge clk[MASTER]);
  check(!irq[MASTER], $sformatf("%s: irq high before the request", label));

  // Request, then the first status read that the APB model can make after it
  @(negedge clk[MASTER]);
  setup = cycles[MASTER] + 4;
  seq_case_trace_from(setup);
  seq_case_write_at(MASTER, setup, REG_DIAG_CTRL, 32'h00000801);
  seq_case_read_at(MASTER, setup + 3, REG_IRQ_STATUS, data);
  seq_case_wait_until(setup + SEQ_CASE_TRACE - 2);
  rise = -1;
  for (int i = 0; i < SEQ_CASE_TRACE - 1; i++) begin
    if (rise < 0 && seq_case_irq_at[i]) begin
      rise = setup + i;
    end
  end
  fall = -1;
  for (longint c = rise + 1; rise >= 0 && c < setup + SEQ_CASE_TRACE - 1; c++) begin
    if (fall < 0 && !seq_case_irq_at[c-setup]) begin
      fall = c;
    end
  end
  $display("%s: %s: DIAG_CTRL = 0x801 with its setup phase in clock S, IRQ_STATUS 0x%02x read in clock S + 3, %s",
           test_name, label, data[7:0], rise < 0 ? "irq low throughout" : $sformatf("irq high from clock S + %0d",
                                                                               rise - setup));
  check(data[5], $sformatf("%s: IRQ_STATUS 0x%02x in clock S + 3, DIAG_DONE expected at once", label, data[7:0]));
  check(rise >= setup + 2 && rise <= setup + 4,
        $sformatf("%s: %s, expected high from the clock after DIAG_DONE is set (S + 2 to S + 4)", label,
                  rise < 0 ? "irq low in clocks S to S + 62" : $sformatf("irq high from clock S + %0d", rise - setup)));
  check(rise < 0 || fall < 0, $sformatf("%s: irq fell in clock S + %0d with DIAG_DONE still set", label, fall - setup));

  // No scan and no training: the sequencer stays idle and the line silent
  for (int i = 0; i < SEQ_CASE_TRACE - 2; i++) begin
    check(seq_case_state_at[i] == STATE_IDLE,
          $sformatf("%s: sequencer state %0d in clock S + %0d, idle expected", label, seq_case_state_at[i], i));
    check(!seq_case_dac_at[i], $sformatf("%s: DAC codes not zero in clock S + %0d", label, i));
  end
  reg_expect(MASTER, REG_STATUS, 32'h0, 32'h0002001F, 1'b0);
  reg_expect(MASTER, REG_COEF_STATUS, 32'h0, 32'hF, 1'b0);
  reg_expect(MASTER, REG_DIAG_RESULT, diag_result, 32'hFFFFFFFF, 1'b0);
  reg_expect(MASTER, REG_IRQ_STATUS, 32'h20, 32'h3F, 1'b0);

  // Write one to clear: irq falls in the clock after
  reg_write(MASTER, REG_IRQ_STATUS, 32'h20);
  @(negedge clk[MASTER]);
  check(!irq[MASTER], $sformatf("%s: irq high in the clock after DIAG_DONE was cleared", label));
  reg_expect(MASTER, REG_IRQ_STATUS, 32'h0, 32'h20, 1'b0);
endtask

task automatic test_seq_diag_refused_100tx();
  logic [31:0] data;
  logic [31:0] result;

  power_up();
  require_probe();
  reg_read(MASTER, REG_BUILD, data);
  check(data[0], "this test needs build T, run it with dv/tb/run.sh probe_t");
  if (!data[0]) begin
    return;
  end

  // 100BASE-TX mode with the link disabled, DIAG_DONE enabled
  reg_write(MASTER, REG_CTRL, 32'h60);
  reg_expect(MASTER, REG_CTRL, 32'h60, 32'hFFFFFFFF, 1'b0);
  reg_write(MASTER, REG_IRQ_ENABLE, 32'h20);
  reg_read(MASTER, REG_DIAG_RESULT, result);
  $display("%s: CTRL 0x60 (MODE_100TX, LINK_EN clear), IRQ_ENABLE 0x20, DIAG_RESULT 0x%08x", test_name, result);
  seq_case_refused_request("first request", result);

  // A second request is refused in the same way
  wait_clocks(MASTER, 200);
  seq_case_refused_request("second request", result);
  reg_write(MASTER, REG_IRQ_ENABLE, 32'h0);
endtask

// LINK_EN cleared during the quiet state's bank clear
task automatic seq_case_enable_then_clear(output longint setup);
  @(negedge clk[MASTER]);
  setup = cycles[MASTER] + 4;
  seq_case_trace_from(setup - 2);
  seq_case_write_at(MASTER, setup, REG_CTRL, 32'h43);
  seq_case_write_at(MASTER, setup + 4, REG_CTRL, 32'h42);
endtask

// Check the traced quiet state: entry in clock S + 2, quiet through entry + 8, idle from entry + 9
task automatic seq_case_check_quiet(input longint setup, input string label);
  longint quiet;
  quiet = -1;
  for (longint c = setup - 2; c <= setup + 40; c++) begin
    if (quiet < 0 && seq_case_state(c) == STATE_QUIET) begin
      quiet = c;
    end
  end
  seq_case_show_states(setup - 1, setup + 14, setup, "S");
  check(quiet == setup + 2, $sformatf("%s: quiet entry in clock S + %0d, expected S + 2 after the CTRL write in clock S",
                                      label, quiet - setup));
  if (quiet < 0) begin
    return;
  end
  for (longint c = quiet; c < quiet + SEQ_CASE_QUIET_TO_IDLE; c++) begin
    check(seq_case_state(c) == STATE_QUIET, $sformatf("%s: state %0d in quiet entry + %0d, quiet expected", label,
                                                       seq_case_state(c), c - quiet));
  end
  for (longint c = quiet + SEQ_CASE_QUIET_TO_IDLE; c <= setup + 40; c++) begin
    check(seq_case_state(c) == STATE_IDLE, $sformatf("%s: state %0d in quiet entry + %0d, idle expected from + %0d",
                                                      label, seq_case_state(c), c - quiet, SEQ_CASE_QUIET_TO_IDLE));
  end
  for (longint c = setup; c <= setup + 40; c++) begin
    check(!seq_case_dac_at[c-seq_case_trace_start], $sformatf("%s: DAC codes not zero in clock S + %0d", label,
                                                              c - setup));
  end
endtask

task automatic test_seq_link_off_in_clear();
  logic [31:0] data;
  logic [15:0] words[`ALP_FFE_TAPS];
  longint setup;

  power_up();
  require_probe();
  reg_write(MASTER, REG_T_QUIET, 32'h40);
  reg_expect(MASTER, REG_STATUS, 32'h0, 32'h1F, 1'b0);

  // Status read in quiet entry + 9
  seq_case_enable_then_clear(setup);
  seq_case_read_at(MASTER, setup + 11, REG_STATUS, data);
  $display("%s: CTRL = LINK_EN | ROLE_MASTER in clock S, CTRL = ROLE_MASTER in S + 4, STATUS 0x%08x read in S + 11",
           test_name, data);
  seq_case_wait_until(setup + 42);
  seq_case_check_quiet(setup, "status read");
  check(data[4:0] == 5'(STATE_IDLE), $sformatf("STATUS.STATE %0d read in clock S + 11 (quiet entry + 9), idle expected",
                                               data[4:0]));
  reg_expect(MASTER, REG_BANK_VALID, 32'hFFFFFF, 32'hFFFFFFFF, 1'b0);

  // Fill the shadow with FFE words
  reg_write(MASTER, REG_COEF_ADDR, 32'h0);
  for (int k = 0; k < `ALP_FFE_TAPS; k++) begin
    words[k] = 16'(101 + 37 * k);
    reg_write(MASTER, REG_COEF_DATA, 32'(words[k]));
  end
  reg_write(MASTER, REG_IRQ_STATUS, 32'hFF);

  // Preload of FFE A in quiet entry + 9, its status in the sixth clock after its access phase
  seq_case_enable_then_clear(setup);
  seq_case_write_at(MASTER, setup + 11, REG_COEF_CMD, 32'h80000000 | (32'(OP_PRELOAD) << 8) | 32'(SEQ_CASE_FFE_A));
  seq_case_read_at(MASTER, setup + 18, REG_COEF_STATUS, data);
  $display("%s: the same writes, preload of filter %0d in clock S + 11, COEF_STATUS 0x%08x read in S + 18", test_name,
           SEQ_CASE_FFE_A, data);
  seq_case_wait_until(setup + 42);
  seq_case_check_quiet(setup, "preload");
  check(data[3:0] == 4'h2, $sformatf("COEF_STATUS 0x%01x after a preload in quiet entry + 9, DONE without ERROR expected",
                                     data[3:0]));
  reg_expect(MASTER, REG_IRQ_STATUS, 32'h08, 32'h18, 1'b0);
  reg_expect(MASTER, REG_BANK_VALID, 32'hFFFFFF, 32'hFFFFFFFF, 1'b0);

  // Read the preloaded words back through a snapshot
  reg_write(MASTER, REG_COEF_CMD, 32'h80000000 | (32'(OP_SNAPSHOT) << 8) | 32'(SEQ_CASE_FFE_A));
  wait_clocks(MASTER, 8);
  reg_expect(MASTER, REG_COEF_STATUS, 32'h2, 32'hF, 1'b0);
  reg_write(MASTER, REG_COEF_ADDR, 32'h0);
  for (int k = 0; k < `ALP_FFE_TAPS; k++) begin
    reg_expect(MASTER, REG_COEF_DATA, 32'(words[k]), 32'hFFFF, 1'b0);
  end
endtask

// APB reset during the first pass of a cable diagnostic's training
task automatic test_seq_diag_apb_reset();
  logic [31:0] data;
  longint start;
  longint delay;
  longint reset_clock;
  longint idle_clock;
  int active;
  int loud;
  int busy_clocks;
  bit done;

  power_up();
  require_probe();
  reg_write(MASTER, REG_T_W3, 32'h40);
  reg_write(MASTER, REG_DIAG_CTRL, 32'h00000801);
  start = cycles[MASTER];
  delay = 300 + longint'($urandom_range(0, 600));
  $display("%s: T_W3 0x40, DIAG_CTRL 0x801 at clock %0d, APB reset due %0d clocks later", test_name, start, delay);

  // The first pass trains on pair A with no scan running
  seq_case_wait_until(start + delay - 80);
  active = 0;
  repeat (64) begin
    @(negedge clk[MASTER]);
    active += int'(afe_dac_code[MASTER][2*`ALP_DAC_W-1:0] != '0);
  end
  reg_read(MASTER, REG_STATUS, data);
  check(data[4:0] == 5'(STATE_DIAG) && data[17], $sformatf("STATUS 0x%08x before the reset, diagnostic expected", data));
  reg_read(MASTER, REG_COEF_STATUS, data);
  check(!data[0], $sformatf("COEF_STATUS 0x%08x before the reset, no scan expected", data));
  $display("%s: pair A sent training in %0d of 64 clocks before the reset", test_name, active);
  check(active > 0, "pair A silent in the diagnostic's training before the reset");

  // Two clocks of APB reset; the reset clocks are R and R + 1
  seq_case_wait_until(start + delay - 1);
  @(negedge clk[MASTER]);
  reset_clock = cycles[MASTER] + 1;
  seq_case_trace_from(reset_clock - 4);
  apb_reset(MASTER, 2);
  $display("%s: apb_rst_n low in clocks %0d and %0d, %0d clocks after the request", test_name, reset_clock,
           reset_clock + 1, reset_clock - start);
  seq_case_wait_until(reset_clock + SEQ_CASE_TRACE - 8);
  idle_clock = -1;
  for (longint c = reset_clock; c < reset_clock + SEQ_CASE_TRACE - 8; c++) begin
    if (idle_clock < 0 && seq_case_state(c) == STATE_IDLE) begin
      idle_clock = c;
    end
  end
  seq_case_show_states(reset_clock - 2, reset_clock + 12, reset_clock, "R");
  $display("%s: %s", test_name, idle_clock < 0 ? $sformatf("sequencer not idle up to clock R + %0d", SEQ_CASE_TRACE - 9) :
           $sformatf("sequencer idle from clock R + %0d", idle_clock - reset_clock));
  check(idle_clock >= 0 && idle_clock <= reset_clock + SEQ_CASE_RESET_BOUND,
        $sformatf("sequencer not idle within %0d clocks of the APB reset", SEQ_CASE_RESET_BOUND));

  // Idle and silent from then on
  loud = 0;
  active = 0;
  for (int i = 0; i < SEQ_CASE_SILENT_CLOCKS; i++) begin
    @(negedge clk[MASTER]);
    active += int'(alp_probe_pkg::end_value[MASTER][alp_probe_pkg::E_STATE] != STATE_IDLE);
    if (idle_clock >= 0 && cycles[MASTER] >= idle_clock + SEQ_CASE_DAC_DRAIN) begin
      loud += int'(afe_dac_code[MASTER] != '0);
    end else if (idle_clock < 0 && cycles[MASTER] >= reset_clock + SEQ_CASE_RESET_BOUND + SEQ_CASE_DAC_DRAIN) begin
      loud += int'(afe_dac_code[MASTER] != '0);
    end
  end
  $display("%s: in the %0d clocks after the trace, %0d clocks outside idle and %0d with DAC codes not zero", test_name,
           SEQ_CASE_SILENT_CLOCKS, active, loud);
  check(active == 0, $sformatf("sequencer outside idle in %0d of %0d clocks after the APB reset", active,
                               SEQ_CASE_SILENT_CLOCKS));
  check(loud == 0, $sformatf("DAC codes not zero in %0d of %0d clocks after the APB reset", loud,
                             SEQ_CASE_SILENT_CLOCKS));
  reg_read(MASTER, REG_STATUS, data);
  $display("%s: STATUS 0x%08x %0d clocks after the reset", test_name, data, cycles[MASTER] - reset_clock);
  check(data[4:0] == 5'(STATE_IDLE) && !data[17], $sformatf("STATUS 0x%08x after the APB reset, idle expected", data));
  reg_expect(MASTER, REG_COEF_STATUS, 32'h0, 32'hF, 1'b0);
  reg_expect(MASTER, REG_BANK_VALID, 32'h0, 32'hFFFFFFFF, 1'b0);
  reg_expect(MASTER, REG_CTRL, 32'h40, 32'hFFFFFFFF, 1'b0);

  // A new diagnostic is accepted and completes
  reg_write(MASTER, REG_T_W3, 32'h20);
  reg_write(MASTER, REG_DIAG_CTRL, 32'h00000801);
  reg_read(MASTER, REG_STATUS, data);
  check(data[4:0] == 5'(STATE_DIAG) && data[17], $sformatf("STATUS 0x%08x after a new start, diagnostic expected",
                                                           data));
  busy_clocks = 0;
  done = 1'b0;
  while (!done && busy_clocks < 8192) begin
    wait_clocks(MASTER, 64);
    busy_clocks += 64;
    reg_read(MASTER, REG_STATUS, data);
    done = !data[17];
  end
  reg_read(MASTER, REG_IRQ_STATUS, data);
  $display("%s: the new diagnostic ended within %0d clocks, IRQ_STATUS 0x%02x", test_name, busy_clocks, data[7:0]);
  check(done && data[5], "the diagnostic started after the reset did not complete with DIAG_DONE");
  reg_expect(MASTER, REG_STATUS, 32'h0, 32'h0002001F, 1'b0);
endtask

// Write the registers given as +seq_regs=ADDR:VALUE,... in hex, to fit the case to a channel
task automatic seq_case_overrides(input int e);
  string text;
  string item;
  int start;
  logic [31:0] address;
  logic [31:0] value;
  if (!$value$plusargs("seq_regs=%s", text)) begin
    return;
  end
  start = 0;
  for (int i = 0; i <= text.len(); i++) begin
    if (i == text.len() || text[i] == ",") begin
      item = text.substr(start, i - 1);
      start = i + 1;
      if ($sscanf(item, "%h:%h", address, value) != 2) begin
        $display("FAIL: +seq_regs item %s is not ADDR:VALUE", item);
        errors++;
      end else begin
        $display("%s: %s register 0x%03x = 0x%08x from +seq_regs", test_name, e == MASTER ? "master" : "slave",
                 address[11:0], value);
        reg_write(e, address[11:0], value);
      end
    end
  end
endtask

// Timers, thresholds and presets of the held retrain case, the same at both ends
task automatic seq_case_configure(input int e);
  reg_write(e, REG_T_QUIET, 32'h40);
  reg_write(e, REG_T_W1, 32'h200);
  reg_write(e, REG_T_W2SUB, 32'h40);
  reg_write(e, REG_T_W2, 32'h200);
  reg_write(e, REG_T_W3, 32'h200);
  reg_write(e, REG_T_W4, 32'h100);
  reg_write(e, REG_T_READY, 32'h1000);
  reg_write(e, REG_T_ACQ, 32'h01000180);
  for (int g = 0; g < 3; g++) begin
    reg_write(e, REG_GEAR_T0 + 12'(4 * g), 32'h40);
  end
  reg_write(e, REG_ACQ_CTRL, 32'h00563380);
  reg_write(e, REG_MSE_THRESH, 32'hFFFF);
  reg_write(e, REG_FFE_INIT, 32'h0002107C);
  reg_write(e, SEQ_CASE_REG_FFE_PRESET, 32'h01CD107C);
  seq_case_overrides(e);
endtask

// Send PCS data both ways for a window, count symbol errors and measure every pair's slicer SNR
task automatic seq_case_data(input string phase, output real snr[ENDS][`ALP_PAIRS]);
  longint compared[ENDS];
  longint symbol_errors[ENDS];
  compared[MASTER] = g_end[MASTER].u_pcs_checker.compared;
  compared[SLAVE] = g_end[SLAVE].u_pcs_checker.compared;
  symbol_errors[MASTER] = g_end[MASTER].u_pcs_checker.symbol_errors;
  symbol_errors[SLAVE] = g_end[SLAVE].u_pcs_checker.symbol_errors;
  for (int e = 0; e < ENDS; e++) begin
    for (int p = 0; p < `ALP_PAIRS; p++) begin
      alp_probe_pkg::stat_err_square[e][p] = 0;
      alp_probe_pkg::stat_err_count[e][p] = 0;
    end
  end
  wait_clocks(MASTER, SEQ_CASE_DATA_CLOCKS);
  compared[MASTER] = g_end[MASTER].u_pcs_checker.compared - compared[MASTER];
  compared[SLAVE] = g_end[SLAVE].u_pcs_checker.compared - compared[SLAVE];
  symbol_errors[MASTER] = g_end[MASTER].u_pcs_checker.symbol_errors - symbol_errors[MASTER];
  symbol_errors[SLAVE] = g_end[SLAVE].u_pcs_checker.symbol_errors - symbol_errors[SLAVE];
  for (int e = 0; e < ENDS; e++) begin
    for (int p = 0; p < `ALP_PAIRS; p++) begin
      snr[e][p] = alp_probe_pkg::snr_db(e, p);
    end
  end
  $display("%s: %s, %0d clocks: slave to master %0d symbols %0d errors, master to slave %0d symbols %0d errors",
           test_name, phase, SEQ_CASE_DATA_CLOCKS, 4 * compared[MASTER], symbol_errors[MASTER], 4 * compared[SLAVE],
           symbol_errors[SLAVE]);
  for (int e = 0; e < ENDS; e++) begin
    $display("%s: %s, %s slicer SNR A %.1f dB, B %.1f dB, C %.1f dB, D %.1f dB", test_name, phase,
             e == MASTER ? "master" : "slave", snr[e][0], snr[e][1], snr[e][2], snr[e][3]);
  end
  check(compared[MASTER] >= SEQ_CASE_DATA_CLOCKS && compared[SLAVE] >= SEQ_CASE_DATA_CLOCKS,
        $sformatf("%s: fewer than %0d symbol periods compared each way", phase, SEQ_CASE_DATA_CLOCKS));
  check(symbol_errors[MASTER] == 0 && symbol_errors[SLAVE] == 0, $sformatf("%s: symbol errors in link", phase));
endtask

// Check that a recorded attempt of the master was a full training
task automatic seq_case_check_full(input int index, input string label);
  logic [31:0] t_w3;
  logic [31:0] t_w4;
  longint w3_least;
  longint w3_most;
  longint w4_least;
  longint w4_most;
  reg_read(MASTER, REG_T_W3, t_w3);
  reg_read(MASTER, REG_T_W4, t_w4);
  w3_least = SEQ_CASE_TIMER_CLOCKS * (longint'(t_w3[15:0]) - 1) + 1;
  w3_most = SEQ_CASE_TIMER_CLOCKS * longint'(t_w3[15:0]) + 1;
  w4_least = SEQ_CASE_TIMER_CLOCKS * (longint'(t_w4[15:0]) - 1) + 1;
  w4_most = SEQ_CASE_TIMER_CLOCKS * longint'(t_w4[15:0]) + 1;
  $display("%s: %s, master attempt %0d from clock %0d: loop clear in %0d of %0d quiet clocks, PGA steps %0d %0d %0d %0d, echo measured %0d clocks, W3 %0d clocks, W4 %0d clocks%s",
           test_name, label, index, seq_case_quiet_entry[index], seq_case_loop_clears[index],
           seq_case_quiet_clocks[index], seq_case_agc_sets[index][0], seq_case_agc_sets[index][1],
           seq_case_agc_sets[index][2], seq_case_agc_sets[index][3], seq_case_echo_clocks[index],
           seq_case_w3_clocks[index], seq_case_w4_clocks[index], seq_case_linked[index] ? ", linked" : "");
  check(seq_case_quiet_clocks[index] > 0 && seq_case_loop_clears[index] == seq_case_quiet_clocks[index],
        $sformatf("%s: timing loop cleared in %0d of %0d quiet clocks, a full attempt clears it in every one", label,
                  seq_case_loop_clears[index], seq_case_quiet_clocks[index]));
  check(seq_case_echo_clocks[index] > 0, $sformatf("%s: no echo measurement in W1", label));
  if (seq_case_w3_entry[index] >= 0) begin
    for (int p = 0; p < `ALP_PAIRS; p++) begin
      check(seq_case_agc_sets[index][p] == SEQ_CASE_AGC_STEPS,
            $sformatf("%s: %0d PGA steps on pair %0d before W3, %0d expected", label, seq_case_agc_sets[index][p], p,
                      SEQ_CASE_AGC_STEPS));
    end
  end
  if (seq_case_w3_clocks[index] >= 0) begin
    check(seq_case_w3_clocks[index] >= w3_least && seq_case_w3_clocks[index] <= w3_most,
          $sformatf("%s: W3 of %0d clocks, full T_W3 gives %0d to %0d", label, seq_case_w3_clocks[index], w3_least,
                    w3_most));
  end
  if (seq_case_w4_clocks[index] >= 0) begin
    check(seq_case_w4_clocks[index] >= w4_least && seq_case_w4_clocks[index] <= w4_most,
          $sformatf("%s: W4 of %0d clocks, full T_W4 gives %0d to %0d", label, seq_case_w4_clocks[index], w4_least,
                    w4_most));
  end
endtask

// APB reset of the master in a link with RETRAIN_HELD, then a full attempt and a clean link
task automatic test_seq_held_apb_reset();
  real first_snr[ENDS][`ALP_PAIRS];
  real after_snr[ENDS][`ALP_PAIRS];
  bit reached;
  longint clocks;
  longint delay;
  int first_attempts;

  power_up();
  require_probe();
  seq_case_configure(MASTER);
  seq_case_configure(SLAVE);
  alp_probe_pkg::clear_stats(MASTER);
  alp_probe_pkg::clear_stats(SLAVE);
  g_end[MASTER].u_pcs_source.stall_permille = 100;
  g_end[SLAVE].u_pcs_source.stall_permille = 100;
  g_end[MASTER].u_pcs_source.enable = 1'b1;
  g_end[SLAVE].u_pcs_source.enable = 1'b1;
  seq_case_watch = 1'b1;
  reg_write(MASTER, REG_CTRL, 32'h47);
  reg_write(SLAVE, REG_CTRL, 32'h45);
  $display("%s: both ends enabled with RETRAIN_HELD", test_name);

  // First link
  wait_link(SEQ_CASE_LINK_BUDGET, reached, clocks);
  check(reached, $sformatf("no first link within %0d clocks", SEQ_CASE_LINK_BUDGET));
  if (!reached) begin
    return;
  end
  $display("%s: first link after %0d clocks, %0d master attempts", test_name, clocks, seq_case_attempts);
  seq_case_check_full(seq_case_attempts - 1, "first link");
  wait_clocks(MASTER, 512);
  seq_case_data("first link", first_snr);

  // Two clocks of APB reset at the master in link
  delay = 500 + longint'($urandom_range(0, 2500));
  wait_clocks(MASTER, int'(delay));
  g_end[MASTER].u_pcs_checker.suspend = 1'b1;
  g_end[SLAVE].u_pcs_checker.suspend = 1'b1;
  first_attempts = seq_case_attempts;
  $display("%s: APB reset of the master for 2 clocks at clock %0d, %0d clocks after the first data window", test_name,
           cycles[MASTER], delay);
  apb_reset(MASTER, 2);
  reg_expect(MASTER, REG_BANK_VALID, 32'h0, 32'hFFFFFFFF, 1'b0);
  reg_expect(MASTER, REG_CTRL, 32'h40, 32'hFFFFFFFF, 1'b0);

  // The same registers again, then link enable with RETRAIN_HELD
  seq_case_configure(MASTER);
  reg_write(MASTER, REG_CTRL, 32'h47);
  $display("%s: master registers written again and CTRL 0x47 at clock %0d", test_name, cycles[MASTER]);
  wait_clocks(MASTER, 64);
  wait_link(SEQ_CASE_LINK_BUDGET, reached, clocks);
  check(reached, $sformatf("no link within %0d clocks after the APB reset", SEQ_CASE_LINK_BUDGET));
  $display("%s: %s %0d clocks after the re-enable, %0d master attempts since the reset", test_name,
           reached ? "link again" : "no link", clocks, seq_case_attempts - first_attempts);
  check(seq_case_attempts > first_attempts, "no master attempt after the APB reset");
  for (int i = first_attempts; i < seq_case_attempts; i++) begin
    seq_case_check_full(i, "after the APB reset");
  end
  if (!reached) begin
    return;
  end

  // The link after the reset is as good as the first one
  wait_clocks(MASTER, 512);
  seq_case_data("after the APB reset", after_snr);
  for (int e = 0; e < ENDS; e++) begin
    for (int p = 0; p < `ALP_PAIRS; p++) begin
      check(after_snr[e][p] >= first_snr[e][p] - SEQ_CASE_SNR_SLACK_DB,
            $sformatf("%s pair %0d slicer SNR %.1f dB after the APB reset, %.1f dB in the first link",
                      e == MASTER ? "master" : "slave", p, after_snr[e][p], first_snr[e][p]));
    end
  end
  seq_case_watch = 1'b0;
endtask

// Mode change from 100BASE-TX to gigabit
localparam logic [11:0] SEQ_CASE_REG_FINE_INIT = 12'h07C;
localparam logic [31:0] SEQ_CASE_FINE_INIT_RESET = 32'h366;
localparam logic [31:0] SEQ_CASE_TX_SHAPE_RESET = 32'h00001848;
localparam logic [31:0] SEQ_CASE_CTRL_ROLE_MASTER = 32'h002;
localparam logic [31:0] SEQ_CASE_CTRL_100TX_HELD = 32'h065;
localparam logic [31:0] SEQ_CASE_CTRL_GIGABIT_HELD = 32'h005;
localparam logic [31:0] SEQ_CASE_CTRL_GIGABIT_CLEARED = 32'h001;
localparam logic [31:0] SEQ_CASE_BANKS_100TX = 32'hFF0000;
localparam int SEQ_CASE_100TX_LINK_CLOCKS = 2000;
localparam int SEQ_CASE_IDLE_CLOCKS = 1024;
localparam int SEQ_CASE_CABLE_CLOCKS = 1024;
localparam longint SEQ_CASE_MODE_LINK_BUDGET = 131072;

// Timers and presets of the 100BASE-TX link, the same at both ends
task automatic seq_case_configure_100tx(input int e);
  reg_write(e, REG_T_QUIET, 32'h40);
  reg_write(e, REG_T_W1, 32'h200);
  reg_write(e, REG_T_W2SUB, 32'h40);
  reg_write(e, REG_ACQ_CTRL, 32'h00563380);
  reg_write(e, REG_TX_SHAPE, FX_TX_SHAPE);
  reg_write(e, SEQ_CASE_REG_FINE_INIT, 32'h400);
  reg_write(e, REG_FFE_INIT, 32'h00020712);
  reg_write(e, REG_MSE_THRESH, 32'hFFFF);
endtask

// A 100BASE-TX link with RETRAIN_HELD, then idle, a gigabit cable and a gigabit attempt with RETRAIN_HELD,
// which must be a full training and carry no symbol error. With +retrain=cleared the gigabit attempt has
// RETRAIN_HELD clear, as a comparison run.
task automatic test_seq_held_after_100tx();
  logic [31:0] data;
  logic [31:0] gigabit_ctrl;
  real snr[ENDS][`ALP_PAIRS];
  string cable;
  string retrain;
  bit reached;
  bit idle;
  longint clocks;
  int first_attempts;

  power_up();
  require_probe();
  reg_read(MASTER, REG_BUILD, data);
  check(data[0], "this test needs build T, run it with dv/tb/run.sh probe_t");
  check($value$plusargs("cable_change=%s", cable), "no gigabit cable given with +cable_change=");
  if (!$value$plusargs("retrain=%s", retrain)) begin
    retrain = "held";
  end
  check(retrain == "held" || retrain == "cleared", $sformatf("+retrain=%s is neither held nor cleared", retrain));
  gigabit_ctrl = retrain == "cleared" ? SEQ_CASE_CTRL_GIGABIT_CLEARED : SEQ_CASE_CTRL_GIGABIT_HELD;
  if (!data[0] || cable == "") begin
    return;
  end

  // Link both ends in 100BASE-TX mode with RETRAIN_HELD
  seq_case_configure_100tx(MASTER);
  seq_case_configure_100tx(SLAVE);
  for (int e = 0; e < ENDS; e++) begin
    alp_probe_pkg::clear_stats(e);
  end
  g_end[MASTER].u_pcs_source.mlt3 = 1'b1;
  g_end[SLAVE].u_pcs_source.mlt3 = 1'b1;
  g_end[MASTER].u_pcs_source.enable = 1'b1;
  g_end[SLAVE].u_pcs_source.enable = 1'b1;
  seq_case_watch = 1'b1;
  reg_write(MASTER, REG_CTRL, SEQ_CASE_CTRL_100TX_HELD | SEQ_CASE_CTRL_ROLE_MASTER);
  reg_write(SLAVE, REG_CTRL, SEQ_CASE_CTRL_100TX_HELD);
  $display("%s: 100BASE-TX mode on receive pair B with RETRAIN_HELD, CTRL 0x%03x at the master and 0x%03x at the slave",
           test_name, SEQ_CASE_CTRL_100TX_HELD | SEQ_CASE_CTRL_ROLE_MASTER, SEQ_CASE_CTRL_100TX_HELD);
  fx_wait_link(1'b1, reached);
  if (!reached) begin
    return;
  end
  $display("%s: 100BASE-TX link at clock %0d, %0d master attempts", test_name, cycles[MASTER], seq_case_attempts);

  // Take both ends to idle with the link disabled
  wait_clocks(MASTER, SEQ_CASE_100TX_LINK_CLOCKS);
  reg_write(MASTER, REG_CTRL, SEQ_CASE_CTRL_ROLE_MASTER);
  reg_write(SLAVE, REG_CTRL, 32'h0);
  for (int e = 0; e < ENDS; e++) begin
    wait_state(e, STATE_IDLE, SEQ_CASE_IDLE_CLOCKS, idle);
    check(idle, $sformatf("%s not idle within %0d clocks of CTRL.LINK_EN clear", e == MASTER ? "master" : "slave",
                          SEQ_CASE_IDLE_CLOCKS));
    reg_read(e, REG_BANK_VALID, data);
    $display("%s: %s idle, BANK_VALID 0x%06x", test_name, e == MASTER ? "master" : "slave", data[23:0]);
    check(data[23:0] == SEQ_CASE_BANKS_100TX[23:0],
          $sformatf("%s BANK_VALID 0x%06x after the 100BASE-TX link, 0x%06x expected",
                    e == MASTER ? "master" : "slave", data[23:0], SEQ_CASE_BANKS_100TX[23:0]));
  end

  // Change to the gigabit cable and write the gigabit registers
  check(alp_channel_switch(cable) == 0, $sformatf("cannot switch the channel to %s", cable));
  $display("%s: cable changed to %s at clock %0d", test_name, cable, cycles[MASTER]);
  for (int e = 0; e < ENDS; e++) begin
    seq_case_configure(e);
    reg_write(e, REG_TX_SHAPE, SEQ_CASE_TX_SHAPE_RESET);
    reg_write(e, SEQ_CASE_REG_FINE_INIT, SEQ_CASE_FINE_INIT_RESET);
  end
  g_end[MASTER].u_pcs_source.mlt3 = 1'b0;
  g_end[SLAVE].u_pcs_source.mlt3 = 1'b0;
  g_end[MASTER].u_pcs_source.stall_permille = 0;
  g_end[SLAVE].u_pcs_source.stall_permille = 0;
  wait_clocks(MASTER, SEQ_CASE_CABLE_CLOCKS);

  // Enable the gigabit link, with RETRAIN_HELD unless the run compares with a cleared retrain
  first_attempts = seq_case_attempts;
  reg_write(MASTER, REG_CTRL, gigabit_ctrl | SEQ_CASE_CTRL_ROLE_MASTER);
  reg_write(SLAVE, REG_CTRL, gigabit_ctrl);
  $display("%s: gigabit CTRL 0x%03x at the master and 0x%03x at the slave at clock %0d", test_name,
           gigabit_ctrl | SEQ_CASE_CTRL_ROLE_MASTER, gigabit_ctrl, cycles[MASTER]);
  wait_link(SEQ_CASE_MODE_LINK_BUDGET, reached, clocks);
  check(reached, $sformatf("no gigabit link within %0d clocks", SEQ_CASE_MODE_LINK_BUDGET));
  $display("%s: %s %0d clocks after the gigabit enable, %0d master attempts since it", test_name,
           reached ? "gigabit link" : "no gigabit link", clocks, seq_case_attempts - first_attempts);

  // Every gigabit attempt is a full training, and the first one links
  check(seq_case_attempts > first_attempts, "no master attempt after the gigabit enable");
  for (int i = first_attempts; i < seq_case_attempts; i++) begin
    seq_case_check_full(i, "gigabit after 100BASE-TX");
  end
  check(seq_case_attempts == first_attempts + 1 && seq_case_linked[first_attempts],
        $sformatf("the first gigabit attempt did not link, %0d master attempts since the enable",
                  seq_case_attempts - first_attempts));
  if (!reached) begin
    return;
  end
  reg_read(MASTER, REG_SNR, data);
  $display("%s: master SNR 0x%08x", test_name, data);
  reg_read(SLAVE, REG_SNR, data);
  $display("%s: slave SNR 0x%08x", test_name, data);
  seq_case_data("gigabit link", snr);
  seq_case_watch = 1'b0;
endtask
