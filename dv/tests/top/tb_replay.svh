// Frozen filters against integer convolution, with the probe log

localparam int TAG_PRELOAD = 0;
localparam int TAG_SNAPSHOT = 100;
localparam int TAG_CHECK_FROM = 200;
localparam int TAG_CHECK_TO = 201;

// Draw one preload word: full range, small, or the extremes
function automatic logic [15:0] draw_word(input int style, input int tap);
  int value;
  case (style)
    0: value = int'($urandom_range(0, 65535)) - 32768;
    1: value = int'($urandom_range(0, 1023)) - 512;
    default: value = ($urandom_range(0, 1) == 0) ? -32768 : 32767;
  endcase
  return value[15:0];
endfunction

// Preload every bank of one end with random words and log them
task automatic preload_all_banks(input int e);
  logic [15:0] words[96];
  int logged[96];
  logic [31:0] status;
  int style;
  for (int filter = 0; filter < `ALP_FILTERS; filter++) begin
    style = $urandom_range(0, 5);
    style = (style < 3) ? 0 : (style < 5) ? 1 : 2;
    for (int k = 0; k < 96; k++) begin
      words[k] = draw_word(style, k);
      logged[k] = int'($signed(words[k]));
    end
    shadow_fill(e, words);
    reg_write(e, REG_COEF_CMD, 32'h80000000 | (32'(OP_PRELOAD) << 8) | 32'(filter));
    wait_coef_done(e, 20, status);
    check(!status[2], $sformatf("end %0d preload of filter %0d ended with an error", e, filter));
    alp_probe_pkg::write_words(e, TAG_PRELOAD + filter, int'(cycles[e]), logged, 96);
  end
  $display("%s: end %0d, every bank preloaded at clock %0d", test_name, e, cycles[e]);
endtask

// Snapshot every bank of one end into the log
task automatic snapshot_all_banks(input int e);
  logic [31:0] status;
  logic [31:0] data;
  int words[96];
  for (int filter = 0; filter < `ALP_FILTERS; filter++) begin
    reg_write(e, REG_COEF_CMD, 32'h80000000 | (32'(OP_SNAPSHOT) << 8) | 32'(filter));
    wait_coef_done(e, 20, status);
    reg_write(e, REG_COEF_ADDR, 32'd0);
    for (int k = 0; k < 96; k++) begin
      reg_read(e, REG_COEF_DATA, data);
      words[k] = int'($signed(data[15:0]));
    end
    alp_probe_pkg::write_words(e, TAG_SNAPSHOT + filter, int'(cycles[e]), words, 96);
  end
endtask

// Set the transmit pattern, shape and PGA of both ends
task automatic frozen_phase(input string name, input logic [31:0] tx_ctrl, input logic [31:0] shape,
                            input int pga, input int clocks);
  fork
    begin
      reg_write(MASTER, REG_TX_SHAPE, shape);
      reg_write(MASTER, REG_AGC, 32'h01004000 | (32'(pga) << 16));
      reg_write(MASTER, REG_TX_CTRL, tx_ctrl);
    end
    begin
      reg_write(SLAVE, REG_TX_SHAPE, shape);
      reg_write(SLAVE, REG_AGC, 32'h01004000 | (32'(pga) << 16));
      reg_write(SLAVE, REG_TX_CTRL, tx_ctrl);
    end
  join
  $display("%s: phase %s, TX_CTRL 0x%08x, TX_SHAPE 0x%08x, PGA %0d, %0d clocks from master clock %0d",
           test_name, name, tx_ctrl, shape, pga, clocks, cycles[MASTER]);
  wait_clocks(MASTER, clocks);
endtask

task automatic test_frozen();
  int none[96];
  int clocks;
  if (!$value$plusargs("phase_clocks=%d", clocks)) begin
    clocks = 3000;
  end
  power_up();
  check(alp_probe_pkg::bound, "probe points are not bound, build with dv/tb/run.sh probe");
  check(alp_probe_pkg::enabled, "no probe log, give +probe=FILE");
  if (errors != 0) begin
    return;
  end

  // Both sequencers stay idle, so no bank adapts; the preload needs idle anyway
  fork
    preload_all_banks(MASTER);
    preload_all_banks(SLAVE);
  join
  wait_clocks(MASTER, 64);
  alp_probe_pkg::write_words(MASTER, TAG_CHECK_FROM, int'(cycles[MASTER]), none, 0);
  alp_probe_pkg::write_words(SLAVE, TAG_CHECK_FROM, int'(cycles[SLAVE]), none, 0);

  // Raw training, then clipping, then a fixed full-scale pattern
  frozen_phase("training", 32'h00000002, 32'h00001848, 20, clocks);
  frozen_phase("clipping", 32'h00000002, 32'h7F7F7F7F, 31, clocks);
  reg_write(MASTER, REG_TX_PATTERN, 32'h00CB6592);
  reg_write(SLAVE, REG_TX_PATTERN, 32'h00D905B2);
  frozen_phase("fixed", 32'h00000001, 32'h00C040C0, 28, clocks);
  frozen_phase("training at low gain", 32'h00000002, 32'h00001848, 8, clocks);
  frozen_phase("training at the least gain", 32'h00000002, 32'h00000810, 0, clocks);
  alp_probe_pkg::write_words(MASTER, TAG_CHECK_TO, int'(cycles[MASTER]), none, 0);
  alp_probe_pkg::write_words(SLAVE, TAG_CHECK_TO, int'(cycles[SLAVE]), none, 0);

  // Read every bank back for the frozen check
  fork
    snapshot_all_banks(MASTER);
    snapshot_all_banks(SLAVE);
  join
  $display("%s: every bank read back, the checker compares them with the preload", test_name);
endtask
