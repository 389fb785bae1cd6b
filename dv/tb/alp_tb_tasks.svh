// Testbench tasks shared by the top-level tests

// Wait a number of clocks of one end
task automatic wait_clocks(input int e, input int clocks);
  repeat (clocks) @(posedge clk[e]);
endtask

// Write a register and expect no error
task automatic reg_write(input int e, input logic [11:0] address, input logic [31:0] data);
  if (e == MASTER) begin
    g_end[MASTER].u_apb.write_ok(address, data);
  end else begin
    g_end[SLAVE].u_apb.write_ok(address, data);
  end
endtask

// Write a register and check the error response
task automatic reg_write_expect(input int e, input logic [11:0] address, input logic [31:0] data,
                                input logic expect_error);
  if (e == MASTER) begin
    g_end[MASTER].u_apb.write_expect(address, data, expect_error);
  end else begin
    g_end[SLAVE].u_apb.write_expect(address, data, expect_error);
  end
endtask

// Read a register and expect no error
task automatic reg_read(input int e, input logic [11:0] address, output logic [31:0] data);
  if (e == MASTER) begin
    g_end[MASTER].u_apb.read_ok(address, data);
  end else begin
    g_end[SLAVE].u_apb.read_ok(address, data);
  end
endtask

// Read a register and check masked data and the error response
task automatic reg_expect(input int e, input logic [11:0] address, input logic [31:0] expected,
                          input logic [31:0] mask, input logic expect_error);
  if (e == MASTER) begin
    g_end[MASTER].u_apb.read_expect(address, expected, mask, expect_error);
  end else begin
    g_end[SLAVE].u_apb.read_expect(address, expected, mask, expect_error);
  end
endtask

// Read a register and return the error response
task automatic reg_read_error(input int e, input logic [11:0] address, output logic [31:0] data,
                              output logic error);
  if (e == MASTER) begin
    g_end[MASTER].u_apb.read(address, data, error);
  end else begin
    g_end[SLAVE].u_apb.read(address, data, error);
  end
endtask

// Drive the core reset of one end low for a number of clocks
task automatic core_reset(input int e, input int clocks);
  @(posedge clk[e]);
  core_rst_n[e] <= 1'b0;
  repeat (clocks) @(posedge clk[e]);
  core_rst_n[e] <= 1'b1;
endtask

// Drive the APB reset of one end low for a number of clocks
task automatic apb_reset(input int e, input int clocks);
  @(posedge clk[e]);
  apb_rst_n[e] <= 1'b0;
  repeat (clocks) @(posedge clk[e]);
  apb_rst_n[e] <= 1'b1;
endtask

// Hold both resets of both ends low together, then release them
task automatic power_up();
  fork
    wait_clocks(MASTER, 3);
    if (end_run[SLAVE]) begin
      wait_clocks(SLAVE, 3);
    end
  join

  // Check assertions from the first reset edge on, because the state before it is random
  $asserton;
  fork
    begin
      wait_clocks(MASTER, 2);
      core_rst_n[MASTER] <= 1'b1;
      apb_rst_n[MASTER] <= 1'b1;
    end
    if (end_run[SLAVE]) begin
      wait_clocks(SLAVE, 2);
      core_rst_n[SLAVE] <= 1'b1;
      apb_rst_n[SLAVE] <= 1'b1;
    end
  join
  wait_clocks(MASTER, 2);
  $display("%s: both ends out of reset at master clock %0d", test_name, cycles[MASTER]);
endtask

// Check a condition and count a failure
task automatic check(input bit condition, input string message);
  if (!condition) begin
    $display("FAIL: %s", message);
    errors++;
  end
endtask

// Read STATUS.STATE of one end
task automatic read_state(input int e, output int state);
  logic [31:0] data;
  reg_read(e, REG_STATUS, data);
  state = int'(data[4:0]);
endtask

// Wait until one end reports a sequencer state, polling every 256 clocks
task automatic wait_state(input int e, input int state, input longint timeout, output bit reached);
  int seen;
  longint start;
  start = cycles[e];
  reached = 1'b0;
  while (!reached && cycles[e] - start < timeout) begin
    read_state(e, seen);
    reached = (seen == state);
    if (!reached) begin
      wait_clocks(e, 256);
    end
  end
endtask

// Report the result and stop
task automatic finish_test();
  int total;
  total = errors + g_end[MASTER].u_apb.errors + g_end[SLAVE].u_apb.errors;
  $display("%s: %0d APB accesses, %0d clocks", test_name,
           g_end[MASTER].u_apb.accesses + g_end[SLAVE].u_apb.accesses, cycles[MASTER]);
  if (log_handle != 0) begin
    $fclose(log_handle);
  end
  if (total == 0) begin
    $display("PASS: %s", test_name);
  end else begin
    $display("FAIL: %s with %0d errors", test_name, total);
  end
  $finish;
endtask

// Delay each pair's through path by whole symbols, given as +pair_delay=A,B,C,D
int pair_delay[`ALP_PAIRS] = '{0, 0, 0, 0};

task automatic set_pair_delays();
  string text;
  if (!$value$plusargs("pair_delay=%s", text)) begin
    return;
  end
  if ($sscanf(text, "%d,%d,%d,%d", pair_delay[0], pair_delay[1], pair_delay[2], pair_delay[3]) != 4) begin
    $display("FAIL: +pair_delay=%s does not hold four values", text);
    errors++;
    return;
  end
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    if (pair_delay[p] < 0 || pair_delay[p] > 64) begin
      $display("FAIL: +pair_delay=%s holds a delay outside 0 to 64 symbols", text);
      errors++;
      return;
    end
    alp_channel_delay(p, pair_delay[p]);
  end
  $display("%s: through paths of pairs A to D delayed by %0d, %0d, %0d and %0d symbols", test_name,
           pair_delay[0], pair_delay[1], pair_delay[2], pair_delay[3]);
endtask
