// Interrupt sources at the top level

localparam int IRQ_BITS = 8;
localparam int STATE_DIAG = 9;
localparam int FFE_A_FILTER = 16;
localparam logic [15:0] FFE_WORD_MAX = 16'h1FFF;

// Read IRQ_STATUS and IRQ_ENABLE and check the irq output against them
task automatic check_irq_level(input string step);
  logic [31:0] status;
  logic [31:0] enable;
  reg_read(MASTER, REG_IRQ_STATUS, status);
  reg_read(MASTER, REG_IRQ_ENABLE, enable);
  wait_clocks(MASTER, 1);
  check(irq[MASTER] == |(status[IRQ_BITS-1:0] & enable[IRQ_BITS-1:0]),
        $sformatf("%s: irq %0d with IRQ_STATUS 0x%02x and IRQ_ENABLE 0x%02x", step, irq[MASTER],
                  status[IRQ_BITS-1:0], enable[IRQ_BITS-1:0]));
endtask

// Take one raised status bit through masking, a write of 0, disabling and write-one-to-clear
task automatic check_irq_bit(input int index, input string name);
  logic [31:0] data;
  logic [7:0] others;

  reg_write(MASTER, REG_IRQ_ENABLE, 32'h0);
  reg_read(MASTER, REG_IRQ_STATUS, data);
  $display("%s: %s raised, IRQ_STATUS 0x%02x", test_name, name, data[7:0]);
  check(data[index], $sformatf("%s not set by its event", name));
  wait_clocks(MASTER, 1);
  check(!irq[MASTER], $sformatf("%s: irq high with every enable clear", name));

  // Clear the other bits, then enable every source but this one
  others = ~(8'h1 << index);
  reg_write(MASTER, REG_IRQ_STATUS, 32'(others));
  reg_expect(MASTER, REG_IRQ_STATUS, 32'h1 << index, 32'hFF, 1'b0);
  reg_write(MASTER, REG_IRQ_ENABLE, 32'(others));
  wait_clocks(MASTER, 1);
  check(!irq[MASTER], $sformatf("%s: irq high with only this source masked", name));

  // Enable it alone: irq rises in the clock after the enable write
  reg_write(MASTER, REG_IRQ_ENABLE, 32'h1 << index);
  wait_clocks(MASTER, 1);
  check(irq[MASTER], $sformatf("%s: irq low in the clock after its enable", name));
  reg_write(MASTER, REG_IRQ_STATUS, 32'h0);
  reg_expect(MASTER, REG_IRQ_STATUS, 32'h1 << index, 32'h1 << index, 1'b0);
  check(irq[MASTER], $sformatf("%s: irq low after a write of 0 to IRQ_STATUS", name));
  reg_write(MASTER, REG_IRQ_ENABLE, 32'h0);
  wait_clocks(MASTER, 1);
  check(!irq[MASTER], $sformatf("%s: irq high in the clock after the enable was cleared", name));
  reg_write(MASTER, REG_IRQ_ENABLE, 32'h1 << index);
  wait_clocks(MASTER, 1);
  check(irq[MASTER], $sformatf("%s: irq low after the enable was set again", name));

  // Write one to clear
  reg_write(MASTER, REG_IRQ_STATUS, 32'h1 << index);
  wait_clocks(MASTER, 1);
  check(!irq[MASTER], $sformatf("%s: irq high in the clock after write-one-to-clear", name));
  reg_expect(MASTER, REG_IRQ_STATUS, 32'h0, 32'h1 << index, 1'b0);
  reg_write(MASTER, REG_IRQ_ENABLE, 32'h0);
endtask

// Check the PGA code of every master pair at the AFE port
task automatic check_pga_codes(input int expected, input string step);
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    check(int'(afe_pga_code[MASTER][p*`ALP_PGA_W+:`ALP_PGA_W]) == expected,
          $sformatf("%s: pair %0d PGA code %0d, expected %0d", step, p,
                    afe_pga_code[MASTER][p*`ALP_PGA_W+:`ALP_PGA_W], expected));
  end
endtask

// Wait for STATUS.STATE of the master, or fail
task automatic expect_state(input int state, input longint timeout, input string step);
  bit reached;
  wait_state(MASTER, state, timeout, reached);
  check(reached, $sformatf("%s: state %0d not reached within %0d clocks", step, state, timeout));
endtask

task automatic test_irq_sources();
  logic [31:0] data;
  logic [31:0] build;
  logic [31:0] sum;
  int busy_clocks;

  power_up();
  reg_read(MASTER, REG_BUILD, build);
  $display("%s: build %s", test_name, build[0] ? "T" : "G");
  reg_write(MASTER, REG_IRQ_STATUS, 32'hFF);
  reg_expect(MASTER, REG_IRQ_STATUS, 32'h0, 32'hFF, 1'b0);
  reg_write(MASTER, REG_T_QUIET, 32'd64);
  check_irq_level("after power-up");

  // COEF_DONE from a snapshot
  reg_write(MASTER, REG_COEF_CMD, 32'h80000000 | (32'(OP_SNAPSHOT) << 8) | 32'd20);
  wait_clocks(MASTER, 16);
  reg_expect(MASTER, REG_COEF_STATUS, 32'h2, 32'hF, 1'b0);
  reg_expect(MASTER, REG_IRQ_STATUS, 32'h08, 32'h18, 1'b0);
  check_irq_bit(3, "COEF_DONE");

  // COEF_ERROR from a preload outside idle
  reg_write(MASTER, REG_FORCE, 32'h01);
  reg_write(MASTER, REG_CTRL, 32'h43);
  wait_clocks(MASTER, 16);
  reg_write(MASTER, REG_COEF_CMD, 32'h80000000 | (32'(OP_PRELOAD) << 8) | 32'd3);
  wait_clocks(MASTER, 16);
  reg_expect(MASTER, REG_COEF_STATUS, 32'h6, 32'hF, 1'b0);
  reg_expect(MASTER, REG_IRQ_STATUS, 32'h18, 32'h18, 1'b0);
  check_irq_bit(4, "COEF_ERROR");
  reg_write(MASTER, REG_CTRL, 32'h40);
  expect_state(STATE_IDLE, 4096, "link disabled from the quiet state");
  reg_expect(MASTER, REG_IRQ_STATUS, 32'h0, 32'h07, 1'b0);

  // LINK_UP from a forced link, RESTART from CTRL.RESTART in it, LINK_DOWN from link enable cleared
  reg_write(MASTER, REG_FORCE, 32'h51);
  reg_write(MASTER, REG_CTRL, 32'h43);
  expect_state(STATE_LINK, 4096, "forced link");
  check(link_up[MASTER], "link_up low in the forced link");
  check_irq_bit(0, "LINK_UP");
  reg_write(MASTER, REG_CTRL, 32'h53);
  expect_state(STATE_LINK, 4096, "forced link after the restart");
  reg_expect(MASTER, REG_STATUS, 32'(`ALP_RSN_SOFTWARE) << 12, 32'hF000, 1'b0);
  reg_expect(MASTER, REG_IRQ_STATUS, 32'h07, 32'h07, 1'b0);
  check_irq_bit(2, "RESTART");
  reg_write(MASTER, REG_CTRL, 32'h40);
  expect_state(STATE_IDLE, 4096, "link disabled");
  check(!link_up[MASTER], "link_up high after link enable was cleared");
  reg_expect(MASTER, REG_IRQ_STATUS, 32'h02, 32'h07, 1'b0);
  check_irq_bit(1, "LINK_DOWN");
  reg_write(MASTER, REG_FORCE, 32'h0);

  // DIAG_DONE from a short cable diagnostic with the far end silent
  reg_write(MASTER, REG_T_W3, 32'h20);
  reg_write(MASTER, REG_DIAG_CTRL, 32'h00000801);
  busy_clocks = 0;
  do begin
    wait_clocks(MASTER, 64);
    busy_clocks += 64;
    reg_read(MASTER, REG_STATUS, data);
  end while (data[17] && busy_clocks < 8192);
  check(!data[17], "cable diagnostic still busy after 8192 clocks");
  reg_read(MASTER, REG_DIAG_RESULT, data);
  $display("%s: cable diagnostic ended after about %0d clocks, DIAG_RESULT 0x%08x", test_name, busy_clocks, data);
  check_irq_bit(5, "DIAG_DONE");
  reg_write(MASTER, REG_T_W3, 32'h2000);
  if (build[0]) begin
    // Enter 100BASE-TX mode while the diagnostic trains, so that its scan request is refused
    reg_write(MASTER, REG_T_W3, 32'h20);
    reg_read(MASTER, REG_DIAG_RESULT, sum);
    reg_write(MASTER, REG_DIAG_CTRL, 32'h00000801);
    reg_write(MASTER, REG_CTRL, 32'h60);
    busy_clocks = 0;
    do begin
      wait_clocks(MASTER, 64);
      busy_clocks += 64;
      reg_read(MASTER, REG_STATUS, data);
    end while (data[17] && busy_clocks < 8192);
    check(!data[17], "cable diagnostic in 100BASE-TX mode still busy after 8192 clocks");
    reg_expect(MASTER, REG_DIAG_RESULT, sum, 32'hFFFFFFFF, 1'b0);
    check_irq_bit(5, "DIAG_DONE of a scan refused in 100BASE-TX mode");
    reg_write(MASTER, REG_CTRL, 32'h40);
    reg_write(MASTER, REG_T_W3, 32'h2000);
  end

  // CLIP from the far end's raw training at the largest PGA code, set by hand in idle after the
  // diagnostic, which holds its own code 0 until then
  check_pga_codes(0, "idle after the diagnostic");
  reg_write(MASTER, REG_AGC, 32'h011F2000);
  wait_clocks(MASTER, 1);
  check_pga_codes(31, "clock after the manual code 31 was set in idle");
  reg_write(SLAVE, REG_TX_SHAPE, 32'h7F7F7F7F);
  reg_write(SLAVE, REG_TX_CTRL, 32'h00000E02);
  wait_clocks(MASTER, 2048);
  check_pga_codes(31, "far end training with the manual code 31");
  reg_write(SLAVE, REG_TX_CTRL, 32'h00000E00);
  wait_clocks(MASTER, 1024);
  sum = 0;
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    reg_read(MASTER, REG_CLIP_A + 12'(4 * p), data);
    sum += data[15:0];
  end
  $display("%s: %0d clipped samples counted over the four pairs", test_name, sum);
  check(sum != 0, "no clipped sample counted");
  check_irq_bit(7, "CLIP");
  reg_write(MASTER, REG_AGC, 32'h00102000);

  // SATURATION from a preloaded FFE at its largest taps on the looped-back PCS data
  reg_write(MASTER, REG_COEF_ADDR, 32'h0);
  for (int k = 0; k < `ALP_FFE_TAPS; k++) begin
    reg_write(MASTER, REG_COEF_DATA, 32'(FFE_WORD_MAX));
  end
  reg_write(MASTER, REG_COEF_CMD, 32'h80000000 | (32'(OP_PRELOAD) << 8) | 32'(FFE_A_FILTER));
  wait_clocks(MASTER, 16);
  reg_expect(MASTER, REG_COEF_STATUS, 32'h2, 32'hF, 1'b0);
  reg_expect(MASTER, REG_BANK_VALID, 32'h1 << FFE_A_FILTER, 32'h1 << FFE_A_FILTER, 1'b0);
  reg_write(MASTER, REG_IRQ_STATUS, 32'hFF);
  reg_write(MASTER, REG_SAT_STATUS, 32'h3F);
  reg_write(MASTER, REG_HELD_VALID, 32'h1);
  g_end[MASTER].u_pcs_source.stall_permille = 100;
  g_end[MASTER].u_pcs_source.enable = 1'b1;
  reg_write(MASTER, REG_FORCE, 32'h51);
  reg_write(MASTER, REG_CTRL, 32'h14B);
  expect_state(STATE_LINK, 4096, "forced link from the loaded state in loopback");
  wait_clocks(MASTER, 1024);
  reg_write(MASTER, REG_CTRL, 32'h40);
  expect_state(STATE_IDLE, 4096, "link disabled after the loopback");
  g_end[MASTER].u_pcs_source.enable = 1'b0;
  reg_read(MASTER, REG_SAT_STATUS, data);
  $display("%s: SAT_STATUS 0x%02x after the loopback through the preloaded FFE", test_name, data[5:0]);
  check(data[`ALP_SAT_FFE], "no FFE saturation with every FFE tap at its largest value");
  check_irq_bit(6, "SATURATION");
  reg_write(MASTER, REG_SAT_STATUS, 32'h3F);
  reg_expect(MASTER, REG_SAT_STATUS, 32'h0, 32'h3F, 1'b0);

  // Every source enabled with nothing pending
  reg_write(MASTER, REG_IRQ_STATUS, 32'hFF);
  reg_write(MASTER, REG_IRQ_ENABLE, 32'hFF);
  check_irq_level("every source enabled, nothing pending");
  reg_write(MASTER, REG_IRQ_ENABLE, 32'h0);
endtask
