// Fixed and training pattern generators on the DAC codes

localparam int DAC_RING = 8192;
localparam int PRBS_BITS = 1 << 20;
localparam int PRBS_PAIR_PHASE = 1 << 18;
localparam int PATTERN_TRAIN_CLOCKS = 1024;
localparam int PATTERN_FIXED_CLOCKS = 256;
localparam int PATTERN_STOP_LIMIT = 6;
localparam int PATTERN_START_LIMIT = 8;

// DAC codes of the master by clock, kept while a pattern test runs
bit dac_record;
logic [DAC_BUS_W-1:0] dac_ring[DAC_RING];

always @(negedge clk[MASTER]) begin
  if (dac_record) begin
    dac_ring[cycles[MASTER]%DAC_RING] <= afe_dac_code[MASTER];
  end
end

// Bits of the master (0) and slave (1) sequences from the all-ones seed
bit prbs_bits[2][PRBS_BITS];

function automatic void make_prbs();
  for (int k = 0; k < PRBS_BITS; k++) begin
    if (k < 20) begin
      prbs_bits[0][k] = 1'b1;
      prbs_bits[1][k] = 1'b1;
    end else begin
      prbs_bits[0][k] = prbs_bits[0][k-20] ^ prbs_bits[0][k-17];
      prbs_bits[1][k] = prbs_bits[1][k-20] ^ prbs_bits[1][k-19] ^ prbs_bits[1][k-16] ^ prbs_bits[1][k-14];
    end
  end
endfunction

// Symbol of a raw training frame (flags clear) in training clock t
function automatic int training_symbol(input int role, input int pair, input int t, input int slot);
  int header[12] = '{2, -2, 2, -2, -2, 2, -2, 2, -2, 2, -2, 2};
  int frame_clock;
  int index;
  frame_clock = t % `ALP_FRAME_CLKS;
  if (2 * frame_clock < `ALP_FRAME_HDR_SYMS) begin
    return header[2*frame_clock+slot];
  end
  index = (4 * t + pair * PRBS_PAIR_PHASE + 2 * slot) % (PRBS_BITS - 1);
  return 2 * (int'(prbs_bits[role][index]) - int'(prbs_bits[role][(index+1)%(PRBS_BITS-1)]));
endfunction

// Symbol n of the fixed pattern, illegal codes sent as 0
function automatic int fixed_symbol(input logic [23:0] pattern, input int n);
  int value;
  value = int'($signed(pattern[3*(n%8)+:3]));
  return (value < -2 || value > 2) ? 0 : value;
endfunction

// Shaping FIR of the transmitter page
function automatic int shaped_code(input logic [31:0] taps, input int s0, input int s1, input int s2,
                                   input int s3);
  int sum;
  sum = int'($signed(taps[7:0])) * s0 + int'($signed(taps[15:8])) * s1 + int'($signed(taps[23:16])) * s2
      + int'($signed(taps[31:24])) * s3;
  sum = sum >>> 1;
  return sum > 127 ? 127 : (sum < -128 ? -128 : sum);
endfunction

// Expected symbol n of a pattern run, zero before its start
function automatic int pattern_symbol(input int kind, input int role, input logic [23:0] pattern,
                                      input int pair, input int n);
  if (n < 0) begin
    return 0;
  end
  if (kind == 1) begin
    return fixed_symbol(pattern, n);
  end
  return training_symbol(role, pair, n / 2, n % 2);
endfunction

// Run one pattern for a number of clocks, stop it and check every DAC code against the FIR
task automatic run_pattern(input string label, input int kind, input int role, input logic [23:0] pattern,
                           input logic [31:0] taps, input logic [3:0] silence, input int clocks);
  longint write_clock;
  longint stop_clock;
  longint first;
  longint last;
  longint code_errors;
  int expected;
  int seen;
  int n;
  logic [DAC_BUS_W-1:0] codes;

  reg_write(MASTER, REG_TX_SHAPE, taps);
  reg_write(MASTER, REG_TX_PATTERN, 32'(pattern));
  wait_clocks(MASTER, 8);
  write_clock = cycles[MASTER];
  reg_write(MASTER, REG_TX_CTRL, 32'h00000E00 | (32'(silence) << 4) | 32'(kind));
  wait_clocks(MASTER, clocks);
  stop_clock = cycles[MASTER];
  reg_write(MASTER, REG_TX_CTRL, 32'h00000E00);
  wait_clocks(MASTER, 64);

  // Find the first and last clock with a code on any pair
  first = -1;
  last = -1;
  for (longint c = write_clock; c < cycles[MASTER] - 1; c++) begin
    if (dac_ring[c%DAC_RING] != '0) begin
      if (first < 0) begin
        first = c;
      end
      last = c;
    end
  end
  check(first >= 0, $sformatf("%s: no DAC code after the pattern was selected", label));
  if (first < 0) begin
    return;
  end
  $display("%s: %s, first code %0d clocks after the TX_CTRL write began, last code %0d clocks after the stop",
           test_name, label, first - write_clock, last - stop_clock);
  check(first - write_clock <= PATTERN_START_LIMIT,
        $sformatf("%s: first code %0d clocks after the write", label, first - write_clock));
  check(last - stop_clock <= PATTERN_STOP_LIMIT,
        $sformatf("%s: codes %0d clocks after the stop", label, last - stop_clock));

  // Compare every code from the start to the end of the run, the FIR tail cut at the stop
  code_errors = 0;
  for (longint c = first; c <= last; c++) begin
    codes = dac_ring[c%DAC_RING];
    for (int p = 0; p < `ALP_PAIRS; p++) begin
      for (int s = 0; s < 2; s++) begin
        n = 2 * int'(c - first) + s;
        expected = silence[p] ? 0 : shaped_code(
            taps,
            pattern_symbol(kind, role, pattern, p, n),
            pattern_symbol(kind, role, pattern, p, n - 1),
            pattern_symbol(kind, role, pattern, p, n - 2),
            pattern_symbol(kind, role, pattern, p, n - 3)
        );
        seen = int'($signed(codes[(2*p+s)*`ALP_DAC_W+:`ALP_DAC_W]));
        if (seen != expected) begin
          if (code_errors < 8) begin
            $display("%s: %s, clock %0d of the run, pair %0d slot %0d: code %0d, expected %0d", test_name, label,
                     c - first, p, s, seen, expected);
          end
          code_errors++;
        end
      end
    end
  end
  $display("%s: %s, %0d clocks and %0d codes compared, %0d differ", test_name, label, last - first + 1,
           8 * (last - first + 1), code_errors);
  check(code_errors == 0, $sformatf("%s: %0d DAC codes differ from the FIR of the pattern", label, code_errors));
endtask

task automatic test_tx_patterns();
  logic [31:0] taps;
  logic [23:0] pattern;

  power_up();
  make_prbs();
  dac_record = 1'b1;

  // Fixed pattern with the default taps
  reg_write(MASTER, REG_CTRL, 32'h42);
  pattern = {3'(-1), 3'(1), 3'(2), 3'(-2), 3'(1), 3'(0), 3'(-1), 3'(2)};
  run_pattern("fixed pattern, default taps", 1, 0, pattern, 32'h00001848, 4'h0, PATTERN_FIXED_CLOCKS);

  // Fixed pattern with illegal codes, extreme taps that saturate, and pair C silenced
  pattern = {3'(-2), 3'(3), 3'(2), 3'(-4), 3'(2), 3'(-3), 3'(2), 3'(2)};
  taps = {8'(-128), 8'(100), 8'(127), 8'(127)};
  run_pattern("fixed pattern, illegal codes, saturating taps, pair C silent", 1, 0, pattern, taps, 4'h4,
              PATTERN_FIXED_CLOCKS);
  reg_expect(MASTER, REG_ILLEGAL, 32'h0, 32'hFFFF, 1'b0);

  // Random taps with a nonzero first tap
  taps = $urandom;
  if (taps[7:0] == 8'h00) begin
    taps[7:0] = 8'h11;
  end
  pattern = {3'(1), 3'(-1), 3'(0), 3'(2), 3'(-2), 3'(-1), 3'(1), 3'(-2)};
  run_pattern($sformatf("fixed pattern, taps 0x%08x", taps), 1, 0, pattern, taps, 4'h0, PATTERN_FIXED_CLOCKS);

  // Raw training in both roles
  run_pattern("raw training, master", 2, 0, 24'h0, 32'h00001848, 4'h0, PATTERN_TRAIN_CLOCKS);
  reg_write(MASTER, REG_CTRL, 32'h40);
  run_pattern("raw training, slave", 2, 1, 24'h0, 32'h00001848, 4'h0, PATTERN_TRAIN_CLOCKS);
  run_pattern($sformatf("raw training, slave, taps 0x%08x, pair B silent", taps), 2, 1, 24'h0, taps, 4'h2,
              PATTERN_TRAIN_CLOCKS);
  reg_write(MASTER, REG_TX_SHAPE, 32'h00001848);
  dac_record = 1'b0;
endtask
