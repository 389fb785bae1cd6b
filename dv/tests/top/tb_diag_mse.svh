// MSE, SNR margin and energy detect against the testbench's own measurement

localparam int MSE_WINDOW_CLOCKS = 32768;
localparam int ENERGY_WINDOW_CLOCKS = 256;
localparam int DIAG_RING = 65536;
localparam int DIAG_ALIGN = 24;
localparam int DIAG_PGA = 8;
localparam int DIAG_SNR_REQ = 48;
localparam int DIAG_SNR_REQ_HIGH = 200;
localparam int DIAG_ED_LO = 12;
localparam int DIAG_ED_HI = 16;
localparam int DIAG_SOFT_ARRIVAL = 16;
localparam int DIAG_POLL_SLACK = 8;
localparam int DIAG_DETECT_LIMIT = 2 * ENERGY_WINDOW_CLOCKS + 3;
localparam real DIAG_TOLERANCE_DB = 0.25;
// MSE step and the least mean square errors, in slicer units squared, that keep the MSE and the SNR within a
// quarter dB
localparam real DIAG_MSE_STEP = 0.125;
localparam real DIAG_MSE_QUARTER_DB = 1.07;
localparam real DIAG_SNR_QUARTER_DB = 1.57;

// Slicer errors and soft values of the master by clock, from the probe points
bit diag_record;
longint diag_reset_clock = -1;
longint err_square_ring[`ALP_PAIRS][DIAG_RING];
int soft_magnitude_ring[`ALP_PAIRS][DIAG_RING];
int soft_peak_ring[`ALP_PAIRS][DIAG_RING];

always @(negedge clk[MASTER]) begin
  int value;
  longint square;
  int magnitude;
  int peak;
  if (!core_rst_n[MASTER]) begin
    diag_reset_clock <= -1;
  end else if (diag_reset_clock < 0) begin
    diag_reset_clock <= cycles[MASTER];
  end
  if (diag_record) begin
    for (int p = 0; p < `ALP_PAIRS; p++) begin
      square = 0;
      magnitude = 0;
      peak = 0;
      for (int s = 0; s < 2; s++) begin
        value = alp_probe_pkg::pair_value[MASTER][p][alp_probe_pkg::F_EQ_ERR+s];
        if (value == -2048) begin
          value = 2047;
        end
        square += longint'(value) * longint'(value);
        value = alp_probe_pkg::pair_value[MASTER][p][alp_probe_pkg::F_DEC_SOFT+s];
        magnitude += value < 0 ? -1 - value : value;
        if ((value < 0 ? -value : value) > peak) begin
          peak = value < 0 ? -value : value;
        end
      end
      err_square_ring[p][cycles[MASTER]%DIAG_RING] <= square;
      soft_magnitude_ring[p][cycles[MASTER]%DIAG_RING] <= magnitude;
      soft_peak_ring[p][cycles[MASTER]%DIAG_RING] <= peak;
    end
  end
end

// Clamp a signed value to 8 bits
function automatic int saturate8(input int value);
  return value > 127 ? 127 : (value < -128 ? -128 : value);
endfunction

// SNR in quarter dB from an MSE by the table of the diagnostics page
function automatic int snr_of_mse(input longint mse);
  int exponent;
  int mantissa;
  int a;
  int b;
  real value;
  if (mse == 0) begin
    return 255;
  end
  exponent = 0;
  while ((mse >> (exponent + 1)) != 0) begin
    exponent++;
  end
  mantissa = int'(((mse << 6) >> exponent) & 63);
  a = int'($floor(16.0 * 40.0 * $log10(2.0) * real'(exponent) + 0.5));
  b = int'($floor(16.0 * 40.0 * $log10(1.0 + real'(mantissa) / 64.0) + 0.5));
  value = $floor(real'(3468 - a - b + 8) / 16.0);
  return value < 0.0 ? 0 : (value > 255.0 ? 255 : int'(value));
endfunction

// MSE register value of a window sum, rounded to 1/8 slicer unit squared and saturated
function automatic longint mse_of_sum(input longint sum);
  return ((sum + 4096) >> 13) > 65535 ? 65535 : ((sum + 4096) >> 13);
endfunction

// Check one pair's MSE, SNR and margin against the window sum that the testbench recorded
task automatic check_mse_pair(input string label, input int p, input int mse_reg, input int snr_reg,
                              input int margin_reg, input longint sum, input int snr_req, input bit in_link);
  real measured;
  real difference;
  real true_snr;

  measured = real'(sum) / 65536.0;
  true_snr = sum == 0 ? 255.0 / 4.0 : 10.0 * $log10(32768.0 / measured);
  difference = mse_reg == 0 ? (sum == 0 ? 0.0 : -99.0) : 10.0 * $log10(real'(mse_reg) * DIAG_MSE_STEP / measured);
  $display("%s: %s pair %0d, MSE %0d (%.3f) against %.4f measured (%.3f dB), SNR %0d quarter dB (%.2f dB) against %.2f dB, margin %0d",
           test_name, label, p, mse_reg, real'(mse_reg) * DIAG_MSE_STEP, measured, difference, snr_reg,
           real'(snr_reg) / 4.0, true_snr, margin_reg);
  check(mse_reg < 65535, $sformatf("%s pair %0d MSE saturated", label, p));
  if (in_link) begin
    check(mse_reg > 0, $sformatf("%s pair %0d MSE 0 in link", label, p));
  end
  if (measured >= DIAG_MSE_QUARTER_DB) begin
    check(difference <= DIAG_TOLERANCE_DB && difference >= -DIAG_TOLERANCE_DB,
          $sformatf("%s pair %0d MSE %0d is %.3f dB off the measured %.4f", label, p, mse_reg, difference, measured));
  end else begin
    check(mse_reg == mse_of_sum(sum),
          $sformatf("%s pair %0d MSE %0d, the rounded sum gives %0d", label, p, mse_reg, mse_of_sum(sum)));
  end
  check(snr_reg == snr_of_mse(mse_reg),
        $sformatf("%s pair %0d SNR %0d, the table gives %0d for MSE %0d", label, p, snr_reg, snr_of_mse(mse_reg),
                  mse_reg));
  if (measured >= DIAG_SNR_QUARTER_DB) begin
    check(real'(snr_reg) / 4.0 - true_snr <= DIAG_TOLERANCE_DB && true_snr - real'(snr_reg) / 4.0 <= DIAG_TOLERANCE_DB,
          $sformatf("%s pair %0d SNR %.2f dB against %.2f dB measured", label, p, real'(snr_reg) / 4.0, true_snr));
  end
  check(margin_reg == saturate8(snr_reg - snr_req),
        $sformatf("%s pair %0d margin %0d, SNR %0d and required %0d give %0d", label, p, margin_reg, snr_reg,
                  snr_req, saturate8(snr_reg - snr_req)));
endtask

// Grid position of an end's first clock edge, as the testbench places the ends
function automatic longint end_start_grid(input int e);
  return alp_channel_pkg::grid_of(1000000 + e * 5300000);
endfunction

// Level of the last whole energy window limit_clock a clock, from the soft values
function automatic int energy_level(input int pair, input longint limit_clock);
  longint window;
  longint sum;
  window = (limit_clock - diag_reset_clock) / ENERGY_WINDOW_CLOCKS - 1;
  sum = 0;
  for (longint c = diag_reset_clock + window * ENERGY_WINDOW_CLOCKS;
       c < diag_reset_clock + (window + 1) * ENERGY_WINDOW_CLOCKS; c++) begin
    sum += soft_magnitude_ring[pair][c%DIAG_RING];
  end
  return int'(sum >> 7);
endfunction

// Read the MSE, SNR and margin of one window and compare them with the recorded slicer errors
task automatic compare_mse_window(input string label, input longint start);
  logic [31:0] mse_word[2];
  logic [31:0] snr_word;
  logic [31:0] margin_word;
  longint sums[2*DIAG_ALIGN+1][`ALP_PAIRS];
  int mse_reg;
  int exact;
  int chosen;
  bit all_exact;

  while (cycles[MASTER] < start + MSE_WINDOW_CLOCKS + 64) begin
    wait_clocks(MASTER, 64);
  end
  reg_read(MASTER, REG_MSE_AB, mse_word[0]);
  reg_read(MASTER, REG_MSE_CD, mse_word[1]);
  reg_read(MASTER, REG_SNR, snr_word);
  reg_read(MASTER, REG_SNR_MARGIN, margin_word);

  // Sum the window at every alignment near the nominal one
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    sums[0][p] = 0;
    for (longint c = start - DIAG_ALIGN; c < start - DIAG_ALIGN + MSE_WINDOW_CLOCKS; c++) begin
      sums[0][p] += err_square_ring[p][c%DIAG_RING];
    end
    for (int d = 1; d <= 2 * DIAG_ALIGN; d++) begin
      sums[d][p] = sums[d-1][p] - err_square_ring[p][(start-DIAG_ALIGN+d-1)%DIAG_RING]
          + err_square_ring[p][(start-DIAG_ALIGN+d-1+MSE_WINDOW_CLOCKS)%DIAG_RING];
    end
  end
  exact = -1;
  for (int d = 0; d <= 2 * DIAG_ALIGN && exact < 0; d++) begin
    all_exact = 1'b1;
    for (int p = 0; p < `ALP_PAIRS; p++) begin
      mse_reg = int'(mse_word[p/2][16*(p%2)+:16]);
      all_exact &= (mse_of_sum(sums[d][p]) == mse_reg);
    end
    if (all_exact) begin
      exact = d;
    end
  end
  chosen = exact >= 0 ? exact : DIAG_ALIGN;
  if (exact >= 0) begin
    $display("%s: %s, every register MSE equals the recorded sum at window offset %0d clocks", test_name, label,
             exact - DIAG_ALIGN);
  end else begin
    $display("%s: %s, no window offset within %0d clocks gives every register MSE exactly", test_name, label,
             DIAG_ALIGN);
  end

  for (int p = 0; p < `ALP_PAIRS; p++) begin
    check_mse_pair(label, p, int'(mse_word[p/2][16*(p%2)+:16]), int'(snr_word[8*p+:8]),
                   int'($signed(margin_word[8*p+:8])), sums[chosen][p], DIAG_SNR_REQ, 1'b0);
  end
endtask

// Poll PAIR_STATUS.ENERGY until it reads a value, and note when each pair's bit took it
task automatic wait_energy(input logic [3:0] wanted, input longint limit, output longint changed[`ALP_PAIRS]);
  logic [31:0] data;
  longint start;
  start = cycles[MASTER];
  foreach (changed[p]) begin
    changed[p] = -1;
  end
  do begin
    reg_read(MASTER, REG_PAIR_STATUS, data);
    for (int p = 0; p < `ALP_PAIRS; p++) begin
      if (changed[p] < 0 && data[p] == wanted[p]) begin
        changed[p] = cycles[MASTER];
      end
    end
  end while (data[3:0] != wanted && cycles[MASTER] - start < limit);
endtask

// First or last clock in a span at which a pair's soft value reaches the arrival level
function automatic longint soft_edge(input int pair, input longint from, input longint to, input bit last);
  longint found;
  found = -1;
  for (longint c = from; c < to; c++) begin
    if (soft_peak_ring[pair][c%DIAG_RING] >= DIAG_SOFT_ARRIVAL) begin
      found = c;
      if (!last) begin
        return found;
      end
    end
  end
  return found;
endfunction

task automatic test_diag_mse_energy();
  logic [31:0] data;
  logic [31:0] codes;
  longint changed[`ALP_PAIRS];
  longint edge_clock[`ALP_PAIRS];
  longint latest;
  longint start;
  longint from;
  int level;

  power_up();
  require_probe();
  if (errors != 0) begin
    return;
  end
  diag_record = 1'b1;

  // Hold the master in the quiet state, silent, with its banks cleared, a fixed PGA and each
  // pair sampling at the peak of the slave's through path
  codes = 0;
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    codes[8*p+:7] = 7'((alp_channel_peak(MASTER, p) + end_start_grid(SLAVE) - end_start_grid(MASTER)) % 128);
  end
  reg_write(MASTER, REG_AGC, 32'h01002000 | (32'(DIAG_PGA) << 16));
  reg_write(MASTER, REG_HELD_PGA, {4{8'(DIAG_PGA)}});
  reg_write(MASTER, REG_HELD_PHASE, codes);
  reg_write(MASTER, REG_HELD_VALID, 32'h1);
  reg_write(MASTER, REG_SNR_REQ, 32'(DIAG_SNR_REQ));
  reg_write(MASTER, REG_T_QUIET, 32'd64);
  reg_write(MASTER, REG_FORCE, 32'h01);
  reg_write(MASTER, REG_CTRL, 32'h4B);
  wait_clocks(MASTER, 2048);
  reg_expect(MASTER, REG_STATUS, 32'(STATE_QUIET), 32'h1F, 1'b0);
  reg_expect(MASTER, REG_LIVE_PHASE, codes, 32'h7F7F7F7F, 1'b0);
  $display("%s: master held in the quiet state, PGA code %0d, phase codes 0x%08x, core reset ended at clock %0d",
           test_name, DIAG_PGA, codes, diag_reset_clock);

  // A whole window with the far end silent
  start = diag_reset_clock + ((cycles[MASTER] - diag_reset_clock) / MSE_WINDOW_CLOCKS + 1) * MSE_WINDOW_CLOCKS;
  compare_mse_window("far end silent", start);
  reg_read(MASTER, REG_PAIR_STATUS, data);
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    level = energy_level(p, cycles[MASTER]);
    $display("%s: far end silent, pair %0d energy level %0d, energy detect %0d", test_name, p, level, data[p]);
    check(level < DIAG_ED_LO, $sformatf("pair %0d level %0d with the far end silent", p, level));
  end
  check(data[3:0] == 4'h0, $sformatf("energy detect 0x%x with the far end silent", data[3:0]));

  // Start raw training at the far end and time the detection against the arrival at the slicer
  from = cycles[MASTER];
  reg_write(SLAVE, REG_TX_CTRL, 32'h00000E02);
  wait_energy(4'hF, 4096, changed);
  latest = 0;
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    edge_clock[p] = soft_edge(p, from, cycles[MASTER], 1'b0);
    $display("%s: far end on, pair %0d arrives at clock %0d, detected at %0d (%0d clocks)", test_name, p,
             edge_clock[p], changed[p], changed[p] - edge_clock[p]);
    check(edge_clock[p] >= 0 && changed[p] >= 0, $sformatf("pair %0d energy not detected", p));
    check(changed[p] - edge_clock[p] <= DIAG_DETECT_LIMIT + DIAG_POLL_SLACK && changed[p] > edge_clock[p],
          $sformatf("pair %0d detected %0d clocks after its arrival", p, changed[p] - edge_clock[p]));
    if (edge_clock[p] > latest) begin
      latest = edge_clock[p];
    end
  end

  // A whole window with the far end sending raw training
  start = diag_reset_clock + ((latest + 64 - diag_reset_clock) / MSE_WINDOW_CLOCKS + 1) * MSE_WINDOW_CLOCKS;
  compare_mse_window("far end training", start);
  reg_read(MASTER, REG_PAIR_STATUS, data);
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    level = energy_level(p, cycles[MASTER]);
    $display("%s: far end training, pair %0d energy level %0d, energy detect %0d, pattern good %0d", test_name, p,
             level, data[p], data[4+p]);
    check(level >= DIAG_ED_HI, $sformatf("pair %0d level %0d with the far end training", p, level));
  end
  check(data[3:0] == 4'hF, $sformatf("energy detect 0x%x with the far end training", data[3:0]));
  check(data[7:4] == 4'hF, $sformatf("training pattern good 0x%x with the far end sending raw training", data[7:4]));

  // The margin follows a new required SNR at once
  reg_read(MASTER, REG_SNR, codes);
  reg_write(MASTER, REG_SNR_REQ, 32'(DIAG_SNR_REQ_HIGH));
  reg_read(MASTER, REG_SNR_MARGIN, data);
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    check(int'($signed(data[8*p+:8])) == saturate8(int'(codes[8*p+:8]) - DIAG_SNR_REQ_HIGH),
          $sformatf("pair %0d margin %0d after SNR_REQ %0d with SNR %0d", p, $signed(data[8*p+:8]),
                    DIAG_SNR_REQ_HIGH, codes[8*p+:8]));
  end
  $display("%s: SNR_MARGIN 0x%08x with SNR 0x%08x and SNR_REQ %0d", test_name, data, codes, DIAG_SNR_REQ_HIGH);
  reg_write(MASTER, REG_SNR_REQ, 32'(DIAG_SNR_REQ));

  // Stop the far end and time the release against the last arrival
  from = cycles[MASTER];
  reg_write(SLAVE, REG_TX_CTRL, 32'h00000E00);
  wait_energy(4'h0, 4096, changed);
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    edge_clock[p] = soft_edge(p, from, cycles[MASTER], 1'b1);
    $display("%s: far end off, pair %0d last arrival at clock %0d, released at %0d (%0d clocks)", test_name, p,
             edge_clock[p], changed[p], changed[p] - edge_clock[p]);
    check(changed[p] >= 0, $sformatf("pair %0d energy detect not released", p));
    check(changed[p] - edge_clock[p] <= DIAG_DETECT_LIMIT + DIAG_POLL_SLACK && changed[p] > edge_clock[p],
          $sformatf("pair %0d released %0d clocks after its last arrival", p, changed[p] - edge_clock[p]));
  end
  wait_clocks(MASTER, 1024);
  reg_expect(MASTER, REG_PAIR_STATUS, 32'h0, 32'hFF, 1'b0);
  diag_record = 1'b0;
endtask
