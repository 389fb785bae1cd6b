// Back-to-back link tests

localparam longint LINK_BUDGET_CLOCKS = (longint'(1) << 19) + 32768;

// Configure both ends for a link and enable them
task automatic start_link();
  logic [31:0] energy_thresh;
  if ($value$plusargs("energy_thresh=%h", energy_thresh)) begin
    $display("%s: ENERGY_THRESH 0x%08x at both ends", test_name, energy_thresh);
    reg_write(MASTER, REG_ENERGY_THRESH, energy_thresh);
    reg_write(SLAVE, REG_ENERGY_THRESH, energy_thresh);
  end
  reg_write(MASTER, REG_CTRL, 32'h43);
  reg_write(SLAVE, REG_CTRL, 32'h41);
endtask

// Wait for link on both ends and print the sequencer progress
task automatic wait_link(input longint budget, output bit reached, output longint clocks);
  logic [31:0] master_status;
  logic [31:0] slave_status;
  longint start;
  longint last_report;
  start = cycles[MASTER];
  last_report = start;
  reached = 1'b0;
  while (!reached && cycles[MASTER] - start < budget) begin
    wait_clocks(MASTER, 512);
    reached = link_up[MASTER] && link_up[SLAVE];
    if (cycles[MASTER] - last_report >= 32768 || reached) begin
      last_report = cycles[MASTER];
      reg_read(MASTER, REG_STATUS, master_status);
      reg_read(SLAVE, REG_STATUS, slave_status);
      $display("%s: clock %0d, master state %0d gear %0d reason %0d, slave state %0d gear %0d reason %0d",
               test_name, cycles[MASTER] - start, master_status[4:0], master_status[9:8],
               master_status[15:12], slave_status[4:0], slave_status[9:8], slave_status[15:12]);
    end
  end
  clocks = cycles[MASTER] - start;
endtask

// Send PCS data both ways and count symbol errors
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
  wait_clocks(MASTER, clocks);
  compared[MASTER] = g_end[MASTER].u_pcs_checker.compared - compared[MASTER];
  compared[SLAVE] = g_end[SLAVE].u_pcs_checker.compared - compared[SLAVE];
  symbol_errors[MASTER] = g_end[MASTER].u_pcs_checker.symbol_errors - symbol_errors[MASTER];
  symbol_errors[SLAVE] = g_end[SLAVE].u_pcs_checker.symbol_errors - symbol_errors[SLAVE];
  $display("%s: %s, slave to master %0d symbols %0d errors, master to slave %0d symbols %0d errors",
           test_name, phase, compared[MASTER], symbol_errors[MASTER], compared[SLAVE],
           symbol_errors[SLAVE]);
  check(compared[MASTER] > clocks && compared[SLAVE] > clocks,
        $sformatf("%s: too few symbols compared", phase));
  check(symbol_errors[MASTER] == 0 && symbol_errors[SLAVE] == 0,
        $sformatf("%s: symbol errors after link", phase));
endtask

task automatic test_b2b_link(input bit short_reset);
  bit reached;
  longint clocks;
  int reset_end;

  power_up();
  start_link();
  wait_link(LINK_BUDGET_CLOCKS, reached, clocks);
  check(reached, $sformatf("no link within %0d clocks", LINK_BUDGET_CLOCKS));
  if (!reached) begin
    return;
  end
  $display("%s: link up after %0d clocks (%0d symbols), target 2^20 symbols", test_name, clocks,
           2 * clocks);
  run_data(20000, "first link");
  if (!short_reset) begin
    return;
  end

  // Reset one end for four clocks and expect both to retrain
  if (!$value$plusargs("reset_end=%d", reset_end)) begin
    reset_end = SLAVE;
  end
  $display("%s: four-clock core reset of the %s in link", test_name,
           reset_end == MASTER ? "master" : "slave");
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
    run_data(20000, "after retrain");
  end
endtask

task automatic test_b2b_ready_order(input int last);
  bit reached;
  longint clocks;
  int state;

  power_up();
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
  $display("%s: %s released at clock %0d", test_name, last == MASTER ? "master" : "slave",
           cycles[MASTER]);
  reg_write(last, REG_MSE_THRESH, 32'h0400);
  wait_link(32768, reached, clocks);
  check(reached, "no link after the last end converged");
  if (reached) begin
    run_data(10000, "link");
  end
endtask
