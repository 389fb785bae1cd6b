// Register map test

`include "alp_dfe_taper.vh"

typedef struct {
  logic [11:0] address;
  logic [31:0] reset_value;
  logic [31:0] check_mask;
  logic [31:0] write_mask;
  string name;
} reg_entry_t;

// Registers with their reset values, checked bits and RW bits
function automatic void reg_table(ref reg_entry_t table_out[$]);
  table_out = '{
      '{REG_ID, 32'h414C5048, 32'hFFFFFFFF, 32'h0, "ID"},
      '{REG_BUILD, 32'h00000400, 32'hFFFFFFFF, 32'h0, "BUILD"},
      '{REG_CTRL, 32'h00000040, 32'hFFFFFFFF, 32'h000001CF, "CTRL"},
      '{REG_TX_CTRL, 32'h00000E00, 32'hFFFFFFFF, 32'h00031FF3, "TX_CTRL"},
      '{REG_TX_PATTERN, 32'h0, 32'hFFFFFFFF, 32'h00FFFFFF, "TX_PATTERN"},
      '{REG_TX_SHAPE, 32'h00001848, 32'hFFFFFFFF, 32'hFFFFFFFF, "TX_SHAPE"},
      '{REG_T_QUIET, 32'h0400, 32'hFFFFFFFF, 32'h0000FFFF, "T_QUIET"},
      '{REG_T_W1, 32'h1000, 32'hFFFFFFFF, 32'h0000FFFF, "T_W1"},
      '{REG_T_W2, 32'h2000, 32'hFFFFFFFF, 32'h0000FFFF, "T_W2"},
      '{REG_T_W2SUB, 32'h0080, 32'hFFFFFFFF, 32'h0000FFFF, "T_W2SUB"},
      '{REG_T_W3, 32'h2000, 32'hFFFFFFFF, 32'h0000FFFF, "T_W3"},
      '{REG_T_W4, 32'h1000, 32'hFFFFFFFF, 32'h0000FFFF, "T_W4"},
      '{REG_T_READY, 32'h0400, 32'hFFFFFFFF, 32'h0000FFFF, "T_READY"},
      '{REG_SEQ_THRESH, 32'h00024242, 32'hFFFFFFFF, 32'h0007FFFF, "SEQ_THRESH"},
      '{REG_MSE_THRESH, 32'h2000, 32'hFFFFFFFF, 32'h0000FFFF, "MSE_THRESH"},
      '{REG_ENERGY_THRESH, 32'h0010000C, 32'hFFFFFFFF, 32'hFFFFFFFF, "ENERGY_THRESH"},
      '{REG_SNR_REQ, 32'h50, 32'hFFFFFFFF, 32'h000000FF, "SNR_REQ"},
      '{REG_AGC, 32'h00102000, 32'hFFFFFFFF, 32'h011FFFFF, "AGC"},
      '{REG_FFE_INIT, 32'h00021200, 32'hFFFFFFFF, 32'h000F3FFF, "FFE_INIT"},
      '{REG_CANC, 32'h1246, 32'hFFFFFFFF, 32'h0000FFFF, "CANC"},
      '{REG_CANC + 12'h4, 32'h366, 32'hFFFFFFFF, 32'h00000FFF, "FINE_INIT"},
      '{REG_GEAR0, 32'h156741DD, 32'hFFFFFFFF, 32'hFFFFFFFF, "GEAR0"},
      '{REG_GEAR0 + 12'h4, 32'h267942BB, 32'hFFFFFFFF, 32'hFFFFFFFF, "GEAR1"},
      '{REG_GEAR0 + 12'h8, 32'h378A6499, 32'hFFFFFFFF, 32'hFFFFFFFF, "GEAR2"},
      '{REG_GEAR0 + 12'hC, 32'h58AA8755, 32'hFFFFFFFF, 32'hFFFFFFFF, "GEAR3"},
      '{REG_GEAR_T0, 32'h0200, 32'hFFFFFFFF, 32'h0000FFFF, "GEAR_T0"},
      '{REG_GEAR_T0 + 12'h4, 32'h0400, 32'hFFFFFFFF, 32'h0000FFFF, "GEAR_T1"},
      '{REG_GEAR_T0 + 12'h8, 32'h0400, 32'hFFFFFFFF, 32'h0000FFFF, "GEAR_T2"},
      '{REG_GEAR_CTRL, 32'h0, 32'hFFFFFFFF, 32'h00000031, "GEAR_CTRL"},
      '{REG_FORCE, 32'h0, 32'hFFFFFFFF, 32'h00000071, "FORCE"},
      '{REG_FORCE + 12'h4, 32'h0010, 32'hFFFFFFFF, 32'h0000FFFF, "CLIP_THRESH"},
      '{REG_FORCE + 12'h8, 32'h005633A0, 32'hFFFFFFFF, 32'h00FFFFF0, "ACQ_CTRL"},
      '{REG_FORCE + 12'hC, 32'h0000001A, 32'hFFFFFFFF, 32'h000003FF, "ACQ_THRESH"},
      '{REG_FORCE + 12'h10, 32'h01000E00, 32'hFFFFFFFF, 32'hFFFFFFFF, "T_ACQ"},
      '{REG_FORCE + 12'h14, 32'h00009876, 32'hFFFFFFFF, 32'h0000FFFF, "GEAR_KO"},
      '{REG_FORCE + 12'h18, 32'h01CD1933, 32'hFFFFFFFF, 32'h03FF3FFF, "FFE_PRESET"},
      '{REG_LIVE_PGA, 32'h10101010, 32'hFFFFFFFF, 32'h0, "LIVE_PGA"},
      '{REG_LIVE_PHASE, 32'h0, 32'hFFFFFFFF, 32'h0, "LIVE_PHASE"},
      '{REG_LIVE_FINE_AB, 32'h0, 32'hF000F000, 32'h0, "LIVE_FINE_AB"},
      '{REG_LIVE_FINE_CD, 32'h0, 32'hF000F000, 32'h0, "LIVE_FINE_CD"},
      '{REG_LIVE_FREQ, 32'h0, 32'hFFFFFFFF, 32'h0, "LIVE_FREQ"},
      '{REG_LIVE_FREQ + 12'h4, 32'h0, 32'hFFFFFFFF, 32'h0, "LIVE_FAR_AB"},
      '{REG_LIVE_FREQ + 12'h8, 32'h0, 32'hFFFFFFFF, 32'h0, "LIVE_FAR_CD"},
      '{REG_HELD_PGA, 32'h10101010, 32'hFFFFFFFF, 32'h1F1F1F1F, "HELD_PGA"},
      '{REG_HELD_PHASE, 32'h0, 32'hFFFFFFFF, 32'h7F7F7F7F, "HELD_PHASE"},
      '{REG_HELD_FINE_AB, 32'h04000400, 32'hFFFFFFFF, 32'h0FFF0FFF, "HELD_FINE_AB"},
      '{REG_HELD_FINE_CD, 32'h04000400, 32'hFFFFFFFF, 32'h0FFF0FFF, "HELD_FINE_CD"},
      '{REG_HELD_FREQ, 32'h0, 32'hFFFFFFFF, 32'h0000FFFF, "HELD_FREQ"},
      '{REG_HELD_VALID, 32'h0, 32'hFFFFFFFF, 32'h00000001, "HELD_VALID"},
      '{REG_STATUS, 32'h0, 32'hFFFFFFFF, 32'h0, "STATUS"},
      '{REG_PAIR_STATUS, 32'h0, 32'hFFFFFFFF, 32'h0, "PAIR_STATUS"},
      '{REG_MSE_AB, 32'h0, 32'h0, 32'h0, "MSE_AB"},
      '{REG_MSE_CD, 32'h0, 32'h0, 32'h0, "MSE_CD"},
      '{REG_SNR, 32'h0, 32'h0, 32'h0, "SNR"},
      '{REG_SNR_MARGIN, 32'h0, 32'h0, 32'h0, "SNR_MARGIN"},
      '{REG_SNR_MARGIN + 12'h4, 32'h0, 32'hFFFFFFFF, 32'h0, "ACQ_STATUS"},
      '{REG_CLIP_A, 32'h0, 32'hFFFFFFFF, 32'h0, "CLIP_A"},
      '{REG_CLIP_A + 12'h4, 32'h0, 32'hFFFFFFFF, 32'h0, "CLIP_B"},
      '{REG_CLIP_A + 12'h8, 32'h0, 32'hFFFFFFFF, 32'h0, "CLIP_C"},
      '{REG_CLIP_A + 12'hC, 32'h0, 32'hFFFFFFFF, 32'h0, "CLIP_D"},
      '{REG_ILLEGAL, 32'h0, 32'hFFFFFFFF, 32'h0, "ILLEGAL"},
      '{REG_SAT_STATUS, 32'h0, 32'hFFFFFFC0, 32'h0, "SAT_STATUS"},
      '{REG_IRQ_STATUS, 32'h0, 32'hFFFFFF3F, 32'h0, "IRQ_STATUS"},
      '{REG_IRQ_ENABLE, 32'h0, 32'hFFFFFFFF, 32'h000000FF, "IRQ_ENABLE"},
      '{REG_COEF_CMD, 32'h0, 32'hFFFFFFFF, 32'h0000031F, "COEF_CMD"},
      '{REG_COEF_STATUS, 32'h0, 32'hFFFFFFFF, 32'h0, "COEF_STATUS"},
      '{REG_BANK_VALID, 32'h0, 32'hFFFFFFFF, 32'h0, "BANK_VALID"},
      '{REG_DIAG_CTRL, 32'h00000800, 32'hFFFFFFFF, 32'h001F7F30, "DIAG_CTRL"},
      '{REG_DIAG_THRESH, 32'h000C, 32'hFFFFFFFF, 32'h0000FFFF, "DIAG_THRESH"},
      '{REG_DIAG_RESULT, 32'h0, 32'hFFFFFFFF, 32'h0, "DIAG_RESULT"}
  };
endfunction

// Check a mapped address
function automatic bit reg_mapped(input logic [11:0] address, ref reg_entry_t entries[$]);
  foreach (entries[i]) begin
    if (entries[i].address == address) begin
      return 1'b1;
    end
  end
  return address == REG_COEF_ADDR || address == REG_COEF_DATA;
endfunction

// Wait for COEF_STATUS.DONE with a bound
task automatic wait_coef_done(input int e, input int reads, output logic [31:0] status);
  int count;
  count = 0;
  do begin
    reg_read(e, REG_COEF_STATUS, status);
    count++;
  end while (!status[1] && count < reads);
  check(status[1] && !status[0], $sformatf("coefficient operation not done after %0d reads (0x%08x)",
                                           reads, status));
endtask

// Fill the shadow buffer from a word list
task automatic shadow_fill(input int e, input logic [15:0] words[96]);
  reg_write(e, REG_COEF_ADDR, 32'd0);
  for (int k = 0; k < 96; k++) begin
    reg_write(e, REG_COEF_DATA, {16'h0, words[k]});
  end
endtask

// Saturate a word to a signed width
function automatic logic [15:0] saturate_word(input logic [15:0] word, input int width);
  int value;
  int limit;
  value = int'($signed(word));
  limit = 1 << (width - 1);
  if (value > limit - 1) begin
    value = limit - 1;
  end
  if (value < -limit) begin
    value = -limit;
  end
  return value[15:0];
endfunction

// Preload a filter, snapshot it and read the words back
// Used width of tap k of a bank: the DFE banks keep fewer bits on taps 4 to 15
function automatic int tap_width(input int filter, input int k, input int width);
  logic [8*`ALP_DFE_LANES-1:0] dfe_widths;
  dfe_widths = `ALP_DFE_SEG_WIDTHS;
  if (filter >= 20 && filter < 24) begin
    return int'(dfe_widths[8*(k/4)+:8]);
  end
  return width;
endfunction

task automatic preload_and_check(input int e, input int filter, input int taps, input int width);
  logic [15:0] words[96];
  logic [31:0] status;
  logic [31:0] valid;
  logic [15:0] expected;
  for (int k = 0; k < 96; k++) begin
    words[k] = 16'($urandom);
  end
  words[0] = 16'h7FFF;
  words[1] = 16'h8000;
  shadow_fill(e, words);
  reg_write(e, REG_COEF_CMD, 32'h80000000 | (32'(OP_PRELOAD) << 8) | 32'(filter));
  wait_clocks(e, 4);
  reg_read(e, REG_COEF_STATUS, status);
  check(status[2:0] == 3'b010, $sformatf("preload of filter %0d: status 0x%08x in the sixth clock",
                                          filter, status));
  reg_read(e, REG_BANK_VALID, valid);
  check(valid[filter], $sformatf("preload of filter %0d left BANK_VALID 0x%06x", filter, valid));

  // Overwrite the shadow, then snapshot the filter back
  for (int k = 0; k < 96; k++) begin
    words[k] = ~words[k];
  end
  shadow_fill(e, words);
  for (int k = 0; k < 96; k++) begin
    words[k] = ~words[k];
  end
  reg_write(e, REG_COEF_CMD, 32'h80000000 | (32'(OP_SNAPSHOT) << 8) | 32'(filter));
  wait_clocks(e, 5);
  reg_read(e, REG_COEF_STATUS, status);
  check(status[2:0] == 3'b010, $sformatf("snapshot of filter %0d: status 0x%08x in the seventh clock",
                                          filter, status));
  reg_write(e, REG_COEF_ADDR, 32'd0);
  for (int k = 0; k < 96; k++) begin
    expected = (k < taps) ? saturate_word(words[k], tap_width(filter, k, width)) : 16'h0;
    reg_expect(e, REG_COEF_DATA, {16'h0, expected}, 32'hFFFFFFFF, 1'b0);
  end
  $display("%s: filter %0d preloaded and read back through a snapshot", test_name, filter);
endtask

task automatic test_regs();
  reg_entry_t entries[$];
  logic [31:0] data;
  logic [31:0] previous_value;
  logic error;
  logic [11:0] unmapped[$];

  reg_table(entries);
  power_up();

  // Check every reset value
  $display("%s: reset values of %0d registers", test_name, entries.size());
  foreach (entries[i]) begin
    reg_expect(MASTER, entries[i].address, entries[i].reset_value, entries[i].check_mask, 1'b0);
  end
  reg_expect(MASTER, REG_COEF_ADDR, 32'h0, 32'hFFFFFFFF, 1'b0);

  // Write ones and zeros, then restore
  $display("%s: access types", test_name);
  foreach (entries[i]) begin
    if (entries[i].name == "COEF_CMD" || entries[i].name == "DIAG_CTRL" ||
        entries[i].write_mask == 0) begin
      continue;
    end
    reg_write(MASTER, entries[i].address, 32'hFFFFFFFF & ~32'h10);
    reg_expect(MASTER, entries[i].address, entries[i].write_mask & ~32'h10, 32'hFFFFFFFF, 1'b0);
    reg_write(MASTER, entries[i].address, 32'h0);
    reg_expect(MASTER, entries[i].address, 32'h0, 32'hFFFFFFFF, 1'b0);
    reg_write(MASTER, entries[i].address, entries[i].reset_value);
  end

  // Write read-only registers and expect no change and no error
  foreach (entries[i]) begin
    if (entries[i].write_mask == 0 && entries[i].check_mask == 32'hFFFFFFFF &&
        entries[i].name != "IRQ_STATUS" && entries[i].name != "SAT_STATUS" &&
        entries[i].name.substr(0, 3) != "CLIP" && entries[i].name != "ILLEGAL") begin
      reg_read(MASTER, entries[i].address, previous_value);
      reg_write(MASTER, entries[i].address, ~previous_value);
      reg_expect(MASTER, entries[i].address, previous_value, 32'hFFFFFFFF, 1'b0);
    end
  end

  // Pulse fields read 0
  reg_write(MASTER, REG_DIAG_CTRL, 32'h00150830);
  reg_expect(MASTER, REG_DIAG_CTRL, 32'h00150830, 32'hFFFFFFFF, 1'b0);
  reg_write(MASTER, REG_DIAG_CTRL, 32'h00000800);
  reg_write(MASTER, REG_CTRL, 32'h00000050);
  reg_expect(MASTER, REG_CTRL, 32'h00000040, 32'hFFFFFFFF, 1'b0);
  reg_write(MASTER, REG_COEF_CMD, 32'h00000117);
  reg_expect(MASTER, REG_COEF_CMD, 32'h00000117, 32'hFFFFFFFF, 1'b0);
  reg_write(MASTER, REG_COEF_CMD, 32'h0);

  // Unmapped and misaligned addresses answer PSLVERR, read 0 and change nothing
  $display("%s: unmapped and misaligned addresses", test_name);
  unmapped = '{12'h008, 12'h00C, 12'h020, 12'h03C, 12'h05C, 12'h0BC, 12'h0DC, 12'h0F8,
               12'h11C, 12'h138, 12'h148, 12'h17C, 12'h194, 12'h1BC, 12'h1CC, 12'h200, 12'h400,
               12'h800, 12'hFFC, 12'h011, 12'h012, 12'h013, 12'h071, 12'h142};
  reg_read(MASTER, REG_CTRL, previous_value);
  foreach (unmapped[i]) begin
    check(!reg_mapped(unmapped[i], entries), "unmapped list holds a mapped address");
    reg_expect(MASTER, unmapped[i], 32'h0, 32'hFFFFFFFF, 1'b1);
    reg_write_expect(MASTER, unmapped[i], 32'hFFFFFFFF, 1'b1);
  end
  reg_expect(MASTER, REG_CTRL, previous_value, 32'hFFFFFFFF, 1'b0);
  reg_expect(MASTER, REG_AGC, 32'h00102000, 32'hFFFFFFFF, 1'b0);
  reg_expect(MASTER, REG_IRQ_ENABLE, 32'h0, 32'hFFFFFFFF, 1'b0);

  // Step the shadow address through the window and wrap it
  $display("%s: coefficient window", test_name);
  reg_write(MASTER, REG_COEF_ADDR, 32'd94);
  reg_write(MASTER, REG_COEF_DATA, 32'hFFFF1234);
  reg_write(MASTER, REG_COEF_DATA, 32'h0000ABCD);
  reg_expect(MASTER, REG_COEF_ADDR, 32'd0, 32'hFFFFFFFF, 1'b0);
  reg_write(MASTER, REG_COEF_ADDR, 32'd94);
  reg_expect(MASTER, REG_COEF_DATA, 32'h00001234, 32'hFFFFFFFF, 1'b0);
  reg_expect(MASTER, REG_COEF_DATA, 32'h0000ABCD, 32'hFFFFFFFF, 1'b0);
  reg_expect(MASTER, REG_COEF_ADDR, 32'd0, 32'hFFFFFFFF, 1'b0);
  reg_write_expect(MASTER, REG_COEF_ADDR, 32'd96, 1'b1);
  reg_expect(MASTER, REG_COEF_ADDR, 32'd0, 32'hFFFFFFFF, 1'b0);
  reg_write_expect(MASTER, REG_COEF_CMD, 32'h80000005, 1'b1);
  reg_write_expect(MASTER, REG_COEF_CMD, 32'h80000305, 1'b1);
  reg_write_expect(MASTER, REG_COEF_CMD, 32'h80000118, 1'b1);
  reg_expect(MASTER, REG_COEF_STATUS, 32'h0, 32'hFFFFFFFF, 1'b0);

  // Preload and snapshot one filter of each class
  reg_write(MASTER, REG_IRQ_STATUS, 32'hFF);
  preload_and_check(MASTER, 0, 96, 16);
  preload_and_check(MASTER, 9, 40, `ALP_COEF_W);
  preload_and_check(MASTER, 17, 12, `ALP_FFE_C_W);
  preload_and_check(MASTER, 22, 16, `ALP_DFE_C_W);
  // The access checks set LINK_EN for a few clocks, and the quiet state's bank clear that began
  // then runs to its end, so every bank is valid as well as the preloaded ones
  reg_expect(MASTER, REG_BANK_VALID, 32'h00FFFFFF, 32'hFFFFFFFF, 1'b0);

  // Raise and clear the completion interrupt
  $display("%s: interrupt status, enable and write-one-to-clear", test_name);
  reg_expect(MASTER, REG_IRQ_STATUS, 32'h08, 32'h18, 1'b0);
  check(!irq[MASTER], "irq high with every enable clear");
  reg_write(MASTER, REG_IRQ_ENABLE, 32'h08);
  wait_clocks(MASTER, 1);
  check(irq[MASTER], "irq low with COEF_DONE set and enabled");
  reg_write(MASTER, REG_IRQ_STATUS, 32'h0);
  reg_expect(MASTER, REG_IRQ_STATUS, 32'h08, 32'h08, 1'b0);
  reg_write(MASTER, REG_IRQ_STATUS, 32'h08);
  reg_expect(MASTER, REG_IRQ_STATUS, 32'h00, 32'h08, 1'b0);
  wait_clocks(MASTER, 1);
  check(!irq[MASTER], "irq high after COEF_DONE was cleared");

  // A preload while the sequencer runs ends with an error and no change
  $display("%s: preload refused outside idle", test_name);
  reg_write(MASTER, REG_CTRL, 32'h00000043);
  wait_clocks(MASTER, 8);
  reg_write(MASTER, REG_COEF_CMD, 32'h80000000 | (32'(OP_PRELOAD) << 8) | 32'd3);
  wait_clocks(MASTER, 4);
  reg_expect(MASTER, REG_COEF_STATUS, 32'h6, 32'hF, 1'b0);
  reg_expect(MASTER, REG_IRQ_STATUS, 32'h18, 32'h18, 1'b0);
  reg_write(MASTER, REG_CTRL, 32'h00000040);
  reg_write(MASTER, REG_IRQ_STATUS, 32'hFF);

  // Core-side accesses answer PSLVERR during a core reset, others work
  $display("%s: accesses during a core reset", test_name);
  fork
    core_reset(MASTER, 60);
    begin
      wait_clocks(MASTER, 3);
      reg_write_expect(MASTER, REG_COEF_CMD, 32'h80000100, 1'b1);
      reg_write_expect(MASTER, REG_COEF_ADDR, 32'd5, 1'b1);
      reg_read_error(MASTER, REG_COEF_ADDR, data, error);
      check(error, "COEF_ADDR read during a core reset answered without PSLVERR");
      reg_read_error(MASTER, REG_COEF_DATA, data, error);
      check(error, "COEF_DATA read during a core reset answered without PSLVERR");
      reg_write_expect(MASTER, REG_COEF_DATA, 32'h1, 1'b1);
      reg_write_expect(MASTER, REG_DIAG_CTRL, 32'h00000801, 1'b1);
      reg_write(MASTER, REG_T_W4, 32'h1234);
      reg_expect(MASTER, REG_T_W4, 32'h1234, 32'hFFFFFFFF, 1'b0);
      reg_expect(MASTER, REG_BANK_VALID, 32'h0, 32'hFFFFFFFF, 1'b0);
      reg_expect(MASTER, REG_LIVE_PGA, 32'h10101010, 32'hFFFFFFFF, 1'b0);
    end
  join
  reg_expect(MASTER, REG_COEF_ADDR, 32'd0, 32'hFFFFFFFF, 1'b0);
  reg_expect(MASTER, REG_COEF_STATUS, 32'h6, 32'hF, 1'b0);

  // An APB reset returns the registers to their defaults
  $display("%s: APB reset", test_name);
  apb_reset(MASTER, 3);
  foreach (entries[i]) begin
    if (entries[i].write_mask != 0) begin
      reg_expect(MASTER, entries[i].address, entries[i].reset_value, entries[i].check_mask, 1'b0);
    end
  end
endtask
