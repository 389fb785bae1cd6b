// Reset tests

// Release a reset and run one read whose setup phase is in the first clock after it
task automatic release_and_read(input int e, input bit core, input logic [11:0] address,
                                output logic [31:0] data, output logic error, output int waits);
  if (core) begin
    core_rst_n[e] <= 1'b1;
  end else begin
    apb_rst_n[e] <= 1'b1;
  end
  reg_read_error(e, address, data, error);
  waits = (e == MASTER) ? g_end[MASTER].u_apb.last_waits : g_end[SLAVE].u_apb.last_waits;
endtask

// Count clocks with ready high or transfers for a while
task automatic count_pcs(input int e, input int clocks, output int ready_clocks,
                         output int transfers);
  ready_clocks = 0;
  transfers = 0;
  repeat (clocks) begin
    @(posedge clk[e]);
    ready_clocks += int'(s_pcs_tx_ready[e]);
    transfers += int'(s_pcs_tx_ready[e] && s_pcs_tx_valid[e]);
  end
endtask

// Start the master in forced link so that the PCS port takes data
task automatic start_forced_link(input int e);
  bit reached;
  reg_write(e, REG_T_QUIET, 32'd64);
  reg_write(e, REG_FORCE, 32'h51);
  reg_write(e, REG_CTRL, 32'h43);
  wait_state(e, STATE_LINK, 4000, reached);
  check(reached, "forced link not reached within 4000 clocks");
endtask

task automatic test_reset_traffic(input bit core);
  logic [31:0] data;
  logic error;
  int waits;
  int ready_clocks;
  int transfers;
  bit reached;
  string which;

  which = core ? "core reset" : "APB reset";
  power_up();
  g_end[MASTER].u_pcs_source.enable = 1'b1;
  g_end[MASTER].u_pcs_source.stall_permille = 100;
  start_forced_link(MASTER);
  count_pcs(MASTER, 200, ready_clocks, transfers);
  $display("%s: forced link, %0d ready clocks and %0d transfers in 200 clocks", test_name,
           ready_clocks, transfers);
  check(ready_clocks == 200 && transfers > 150, "PCS port does not take data in forced link");

  // Assert the reset in the middle of APB and PCS traffic
  reg_write(MASTER, REG_TX_PATTERN, 32'h00ABCDEF);
  fork
    begin
      for (int i = 0; i < 6; i++) begin
        reg_write(MASTER, REG_GEAR_T0 + 12'h8, 32'(i + 16'h1000));
      end
    end
    begin
      wait_clocks(MASTER, 7);
      $display("%s: %s asserted in mid-traffic at clock %0d", test_name, which, cycles[MASTER]);
      if (core) begin
        core_rst_n[MASTER] <= 1'b0;
      end else begin
        apb_rst_n[MASTER] <= 1'b0;
      end
      wait_clocks(MASTER, 4);
      if (core) begin
        core_rst_n[MASTER] <= 1'b1;
      end else begin
        apb_rst_n[MASTER] <= 1'b1;
      end
    end
  join
  reg_expect(MASTER, REG_GEAR_T0 + 12'h8, 32'h1005, 32'hFFFFFFFF, 1'b0);
  reg_expect(MASTER, REG_TX_PATTERN, core ? 32'h00ABCDEF : 32'h0, 32'hFFFFFFFF, 1'b0);
  reg_expect(MASTER, REG_CTRL, core ? 32'h43 : 32'h40, 32'hFFFFFFFF, 1'b0);

  if (core) begin
    // The sequencer starts again from the quiet time and the link returns
    count_pcs(MASTER, 200, ready_clocks, transfers);
    check(ready_clocks == 0, $sformatf("%0d ready clocks in the quiet time after a core reset",
                                       ready_clocks));
    wait_state(MASTER, STATE_LINK, 4000, reached);
    check(reached, "forced link not reached again after the core reset");
  end else begin
    // Link enable is cleared, so the sequencer returns to idle and ready falls
    wait_state(MASTER, STATE_IDLE, 2000, reached);
    check(reached, "sequencer not idle after the APB reset");
    count_pcs(MASTER, 100, ready_clocks, transfers);
    check(ready_clocks == 0 && !link_up[MASTER], "PCS port still ready after the APB reset");
    start_forced_link(MASTER);
  end
  count_pcs(MASTER, 200, ready_clocks, transfers);
  check(ready_clocks == 200 && transfers > 150, $sformatf("PCS port does not take data after the %s",
                                                          which));

  // Access and offer a transfer in the first clock after the reset
  reg_write(MASTER, REG_TX_PATTERN, 32'h00ABCDEF);
  @(posedge clk[MASTER]);
  if (core) begin
    core_rst_n[MASTER] <= 1'b0;
  end else begin
    apb_rst_n[MASTER] <= 1'b0;
  end
  wait_clocks(MASTER, 3);
  release_and_read(MASTER, core, REG_TX_PATTERN, data, error, waits);
  check(!error && waits == 0, $sformatf("first access after the %s: PSLVERR %0d, %0d waits",
                                         which, error, waits));
  check(data == (core ? 32'h00ABCDEF : 32'h0),
        $sformatf("TX_PATTERN reads 0x%08x in the first access after the %s", data, which));
  reg_expect(MASTER, REG_COEF_ADDR, 32'h0, 32'hFFFFFFFF, 1'b0);
  if (core) begin
    count_pcs(MASTER, 100, ready_clocks, transfers);
    check(ready_clocks == 0, "PCS port ready right after a core reset");
  end

  // A reset whose last clock meets a setup phase
  wait_clocks(MASTER, 2);
  fork
    begin
      if (core) begin
        core_rst_n[MASTER] <= 1'b0;
      end else begin
        apb_rst_n[MASTER] <= 1'b0;
      end
      wait_clocks(MASTER, 3);
      if (core) begin
        core_rst_n[MASTER] <= 1'b1;
      end else begin
        apb_rst_n[MASTER] <= 1'b1;
      end
    end
    begin
      wait_clocks(MASTER, 1);
      reg_read_error(MASTER, REG_T_W3, data, error);
    end
  join
  waits = g_end[MASTER].u_apb.last_waits;
  check(!error && data == 32'h2000 && waits == (core ? 0 : 1),
        $sformatf("access across the end of the %s: data 0x%08x, PSLVERR %0d, %0d waits", which,
                  data, error, waits));
  g_end[MASTER].u_pcs_source.enable = 1'b0;
endtask

// Start a coefficient operation and reset one domain while it runs
task automatic reset_during_operation(input logic [1:0] op, input bit core);
  logic [31:0] data;
  logic [31:0] status;
  logic error;
  int waits;
  int filter;
  string which;
  logic [15:0] words[96];

  which = core ? "core reset" : "APB reset";
  filter = (op == OP_PRELOAD) ? 2 : 5;
  for (int k = 0; k < 96; k++) begin
    words[k] = 16'(k * 3 + 1);
  end
  shadow_fill(MASTER, words);
  reg_write(MASTER, REG_IRQ_STATUS, 32'hFF);
  reg_write(MASTER, REG_IRQ_ENABLE, 32'h18);

  // Command, then the reset in the next clock
  reg_write(MASTER, REG_COEF_CMD, 32'h80000000 | (32'(op) << 8) | 32'(filter));
  if (core) begin
    core_rst_n[MASTER] <= 1'b0;
  end else begin
    apb_rst_n[MASTER] <= 1'b0;
  end
  $display("%s: %s during a %s of filter %0d at clock %0d", test_name, which,
           op == OP_PRELOAD ? "preload" : "snapshot", filter, cycles[MASTER]);
  wait_clocks(MASTER, 2);

  // Access in the first clock after the reset
  release_and_read(MASTER, core, REG_COEF_STATUS, status, error, waits);
  check(!error && waits == 0, $sformatf("first access after the %s: PSLVERR %0d, %0d waits",
                                         which, error, waits));
  if (!core) begin
    check(status[0] == 1'b1, $sformatf("COEF_STATUS 0x%08x right after the APB reset, BUSY expected",
                                       status));
  end
  wait_clocks(MASTER, 4);
  reg_expect(MASTER, REG_COEF_STATUS, 32'hE, 32'hF, 1'b0);
  reg_expect(MASTER, REG_IRQ_STATUS, 32'h18, 32'h18, 1'b0);
  reg_expect(MASTER, REG_BANK_VALID, 32'h0, 32'hFFFFFFFF, 1'b0);
  reg_expect(MASTER, REG_IRQ_ENABLE, core ? 32'h18 : 32'h0, 32'hFF, 1'b0);
  check(irq[MASTER] == core, $sformatf("irq %0d after the aborted operation", irq[MASTER]));

  // The machine takes the next command normally
  reg_write(MASTER, REG_IRQ_STATUS, 32'hFF);
  reg_write(MASTER, REG_COEF_CMD, 32'h80000000 | (32'(op) << 8) | 32'(filter));
  wait_clocks(MASTER, 6);
  reg_expect(MASTER, REG_COEF_STATUS, 32'h2, 32'hF, 1'b0);
  reg_expect(MASTER, REG_IRQ_STATUS, 32'h08, 32'h18, 1'b0);
  if (op == OP_PRELOAD) begin
    reg_expect(MASTER, REG_BANK_VALID, 32'(1) << filter, 32'hFFFFFFFF, 1'b0);
  end
  reg_write(MASTER, REG_IRQ_ENABLE, 32'h0);
endtask

task automatic test_reset_during_operation(input logic [1:0] op);
  power_up();
  reset_during_operation(op, 1'b1);
  reset_during_operation(op, 1'b0);
  $display("%s: both resets done", test_name);
endtask

// Wait until every phase code of one end is 0 and return the clocks taken, or -1 past a limit
task automatic wait_codes_zero(input int e, input int limit, output int clocks);
  clocks = 0;
  while (afe_phase_code[e] != '0 && clocks <= limit) begin
    @(posedge clk[e]);
    clocks++;
  end
  if (afe_phase_code[e] != '0) begin
    clocks = -1;
  end
endtask

// Reset the core of a slave whose codes a held load has walked far from 0, after the walk and during it
task automatic test_reset_slave_code();
  logic [31:0] codes;
  int clocks;

  power_up();
  codes = 32'h5A641440;
  reg_write(SLAVE, REG_HELD_PHASE, codes);
  reg_write(SLAVE, REG_HELD_VALID, 32'h1);
  reg_write(SLAVE, REG_T_QUIET, 32'd64);
  reg_write(SLAVE, REG_FORCE, 32'h01);
  reg_write(SLAVE, REG_CTRL, 32'h49);
  wait_clocks(SLAVE, 256);
  reg_expect(SLAVE, REG_LIVE_PHASE, codes, 32'h7F7F7F7F, 1'b0);

  // Stop the sequencer, so that only the reset moves the codes
  reg_write(SLAVE, REG_CTRL, 32'h40);
  wait_clocks(SLAVE, 64);
  reg_expect(SLAVE, REG_LIVE_PHASE, codes, 32'h7F7F7F7F, 1'b0);
  $display("%s: one-clock core reset of the slave at clock %0d with codes 0x%07x", test_name, cycles[SLAVE],
           afe_phase_code[SLAVE]);
  core_reset(SLAVE, 1);
  wait_codes_zero(SLAVE, 160, clocks);
  $display("%s: every code at 0 %0d clocks after the reset ended, %0d steps counted over one", test_name, clocks,
           g_end[SLAVE].u_phase_step_check.violations);
  check(clocks >= 0 && clocks <= 127, "the codes did not reach 0 within 127 clocks of the reset");
  wait_clocks(SLAVE, 16);
  reg_expect(SLAVE, REG_LIVE_PHASE, 32'h0, 32'h7F7F7F7F, 1'b0);

  // Reset for four clocks while a held load walks the codes, and stop the sequencer meanwhile
  reg_write(SLAVE, REG_CTRL, 32'h49);
  clocks = 0;
  while (afe_phase_code[SLAVE][`ALP_PHASE_W-1:0] < 7'd40 && clocks < 4096) begin
    @(posedge clk[SLAVE]);
    clocks++;
  end
  check(afe_phase_code[SLAVE][`ALP_PHASE_W-1:0] >= 7'd40, "the held load did not walk code A to 40");
  $display("%s: four-clock core reset of the slave at clock %0d with codes 0x%07x in a held-load walk", test_name,
           cycles[SLAVE], afe_phase_code[SLAVE]);
  fork
    core_reset(SLAVE, 4);
    reg_write(SLAVE, REG_CTRL, 32'h40);
  join
  wait_codes_zero(SLAVE, 160, clocks);
  $display("%s: every code at 0 %0d clocks after the reset ended, %0d steps counted over one", test_name, clocks,
           g_end[SLAVE].u_phase_step_check.violations);
  check(clocks >= 0 && clocks <= 127, "the codes did not reach 0 within 127 clocks of the reset");
  check(g_end[SLAVE].u_phase_step_check.violations == 0,
        $sformatf("%0d slave code steps over one per clock", g_end[SLAVE].u_phase_step_check.violations));
endtask
