// Top-level corner cases

localparam int CORNER_RING = 65536;
localparam int CORNER_ALIGN = 24;
localparam int CORNER_AGC_PARTS = 4;
localparam int CORNER_SETTLE_CLOCKS = 53;
localparam int CORNER_APPLY_CLOCKS = 21;
localparam int CORNER_ADC_LATENCY = 2;
localparam int CORNER_MOVES = 8;
localparam int CORNER_READ_SLACK = 32;
localparam int CORNER_TIMER_CLOCKS = 16;
localparam int CORNER_LEVEL_CLOCKS = 8192;
localparam int CORNER_QUIET_CLOCKS = 20000;
localparam int CORNER_IRQ_LATENCY = 8;
localparam int CORNER_ADC_MAX = (1 << (`ALP_ADC_W - 1)) - 1;
localparam int CORNER_ADC_MIN = -(1 << (`ALP_ADC_W - 1));
localparam real CORNER_CODE_DB = 0.7526;
localparam real CORNER_CODE_TOLERANCE = 1.5;
localparam int CORNER_ENERGY_WINDOWS = 8;
localparam int CORNER_TAIL_CLOCKS = 512;
localparam int CORNER_ED_HI = 16;
localparam int CORNER_ED_LO = 12;
localparam int CORNER_SNR_REQ = 80;

// Slicer errors and soft values of both ends by clock, from the probe points
bit corner_record;
longint corner_reset_clock[ENDS] = '{-1, -1};
longint corner_err_square[ENDS][`ALP_PAIRS][CORNER_RING];
int corner_soft_magnitude[ENDS][`ALP_PAIRS][CORNER_RING];
real corner_residual_square[ENDS][`ALP_PAIRS];
longint corner_residual_count[ENDS];

// ADC clipping, PGA moves and the interrupt of the slave, by clock
bit corner_watch;
longint corner_clip_count[`ALP_PAIRS];
longint corner_clip_first;
longint corner_clip_last;
longint corner_pga_move_last[`ALP_PAIRS];
int corner_pga_moves[`ALP_PAIRS];
longint corner_pga_move_clock[`ALP_PAIRS][CORNER_MOVES];
int corner_pga_move_code[`ALP_PAIRS][CORNER_MOVES];
int corner_clip_ring[`ALP_PAIRS][CORNER_RING];
int corner_pga_previous[`ALP_PAIRS];
longint corner_irq_rise;
longint corner_w1_entry;
longint corner_level_sum[`ALP_PAIRS];
longint corner_level_count;
bit corner_level_on;

// Snapshot words on the master's capture bus, by pair and group
bit corner_capture_on;
int corner_capture_word[`ALP_PAIRS][`ALP_GROUPS][`ALP_XFER_LANES];
longint corner_capture_clock[`ALP_PAIRS][`ALP_GROUPS];
int corner_capture_groups[`ALP_PAIRS];
int corner_capture_error_nonzero[`ALP_PAIRS];

for (genvar e = 0; e < ENDS; e++) begin : g_corner_record
  always @(negedge clk[e]) begin
    int value;
    longint square;
    int magnitude;
    int residual;
    if (!core_rst_n[e]) begin
      corner_reset_clock[e] <= -1;
    end else if (corner_reset_clock[e] < 0) begin
      corner_reset_clock[e] <= cycles[e];
    end
    if (corner_record) begin
      corner_residual_count[e] += 2;
      for (int p = 0; p < `ALP_PAIRS; p++) begin
        square = 0;
        magnitude = 0;
        for (int s = 0; s < 2; s++) begin
          value = alp_probe_pkg::pair_value[e][p][alp_probe_pkg::F_EQ_ERR+s];
          if (value == -2048) begin
            value = 2047;
          end
          square += longint'(value) * longint'(value);
          value = alp_probe_pkg::pair_value[e][p][alp_probe_pkg::F_DEC_SOFT+s];
          magnitude += value < 0 ? -1 - value : value;
          residual = alp_probe_pkg::pair_value[e][p][alp_probe_pkg::F_Y+s] * 4
              - alp_probe_pkg::pair_value[e][p][alp_probe_pkg::F_EC_EST+s]
              - alp_probe_pkg::pair_value[e][p][alp_probe_pkg::F_NEXT_EST+s];
          corner_residual_square[e][p] += real'(residual) * real'(residual);
        end
        corner_err_square[e][p][cycles[e]%CORNER_RING] <= square;
        corner_soft_magnitude[e][p][cycles[e]%CORNER_RING] <= magnitude;
      end
    end
  end
end

always @(negedge clk[SLAVE]) begin
  int code;
  int sample;
  if (corner_watch) begin
    if (corner_w1_entry < 0 && alp_probe_pkg::end_value[SLAVE][alp_probe_pkg::E_STATE] == STATE_W1) begin
      corner_w1_entry = cycles[SLAVE];
    end
    if (corner_irq_rise < 0 && irq[SLAVE]) begin
      corner_irq_rise = cycles[SLAVE];
    end
    for (int p = 0; p < `ALP_PAIRS; p++) begin
      code = int'(afe_pga_code[SLAVE][p*`ALP_PGA_W+:`ALP_PGA_W]);
      if (code != corner_pga_previous[p]) begin
        if (corner_pga_moves[p] < CORNER_MOVES) begin
          corner_pga_move_clock[p][corner_pga_moves[p]] = cycles[SLAVE];
          corner_pga_move_code[p][corner_pga_moves[p]] = code;
        end
        corner_pga_moves[p]++;
        corner_pga_move_last[p] = cycles[SLAVE];
        corner_pga_previous[p] = code;
      end
      corner_clip_ring[p][cycles[SLAVE]%CORNER_RING] = 0;
      for (int s = 0; s < 2; s++) begin
        sample = int'($signed(afe_adc_sample[SLAVE][(2*p+s)*`ALP_ADC_W+:`ALP_ADC_W]));
        if (core_rst_n[SLAVE] && (sample == CORNER_ADC_MAX || sample == CORNER_ADC_MIN)) begin
          corner_clip_ring[p][cycles[SLAVE]%CORNER_RING]++;
          corner_clip_count[p]++;
          if (corner_clip_first < 0) begin
            corner_clip_first = cycles[SLAVE];
          end
          corner_clip_last = cycles[SLAVE];
        end
        if (corner_level_on) begin
          corner_level_sum[p] += sample < 0 ? -sample : sample;
        end
      end
    end
    if (corner_level_on) begin
      corner_level_count += 2;
    end
  end
end

always @(negedge clk[MASTER]) begin
  int group;
  if (corner_capture_on) begin
    for (int p = 0; p < `ALP_PAIRS; p++) begin
      if (alp_probe_pkg::capture_valid[MASTER][p]) begin
        group = alp_probe_pkg::capture_group[MASTER][p];
        corner_capture_groups[p]++;
        corner_capture_clock[p][group] = cycles[MASTER];
        for (int l = 0; l < `ALP_XFER_LANES; l++) begin
          corner_capture_word[p][group][l] = alp_probe_pkg::capture_word[MASTER][p][l];
        end
        for (int s = 0; s < 2; s++) begin
          if (alp_probe_pkg::pair_value[MASTER][p][alp_probe_pkg::F_CANC_ERR+s] != 0) begin
            corner_capture_error_nonzero[p]++;
          end
        end
      end
    end
  end
end

// Set the line gain ahead of one end's PGA
function automatic void corner_line_gain(input int e, input real gain);
  if (e == MASTER) begin
    g_end[MASTER].u_afe.line_gain = gain;
  end else begin
    g_end[SLAVE].u_afe.line_gain = gain;
  end
endfunction

// ADC clipping while the slave's AGC steps its PGA code in W1
task automatic test_corner_agc_clip();
  real gain;
  int step_part;
  logic [31:0] data;
  logic [31:0] status;
  int target;
  int part_clocks;
  longint bound;
  longint deadline;
  longint final_move;
  longint clips_in_steps;
  longint clips_in_step;
  longint move;
  string moves;
  longint clips_before[`ALP_PAIRS];
  int codes[`ALP_PAIRS];
  real mean;
  real offset_db;
  bit reached;

  if (!$value$plusargs("line_gain=%f", gain)) begin
    gain = 3.0;
  end
  if (!$value$plusargs("line_gain_part=%d", step_part)) begin
    step_part = -1;
  end
  corner_w1_entry = -1;
  corner_irq_rise = -1;
  corner_clip_first = -1;
  corner_clip_last = -1;
  corner_level_count = 0;
  corner_level_on = 1'b0;
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    corner_clip_count[p] = 0;
    corner_pga_moves[p] = 0;
    corner_pga_move_last[p] = -1;
    corner_pga_previous[p] = `ALP_PGA_RESET;
    corner_level_sum[p] = 0;
  end
  power_up();
  require_probe();
  if (errors != 0) begin
    return;
  end
  corner_watch = 1'b1;

  // Read the AGC target and the gain sub-window that sets the length of each measurement part
  reg_read(SLAVE, REG_AGC, data);
  target = int'(data[15:0]);
  reg_read(SLAVE, REG_T_W2SUB, data);
  part_clocks = int'(data[15:0]) * CORNER_TIMER_CLOCKS / CORNER_AGC_PARTS;
  bound = CORNER_AGC_PARTS * (part_clocks + CORNER_SETTLE_CLOCKS + CORNER_READ_SLACK);
  reg_write(SLAVE, REG_IRQ_ENABLE, 32'h80);

  // Start with the far end loud, or step the line gain in the middle of one measurement part
  if (step_part < 0) begin
    corner_line_gain(SLAVE, gain);
    $display("%s: slave line gain %.2f from the start, AGC target %0d, parts of %0d clocks", test_name, gain,
             target, part_clocks);
  end else begin
    $display("%s: slave line gain %.2f from the middle of measurement part %0d, AGC target %0d, parts of %0d clocks",
             test_name, gain, step_part, target, part_clocks);
  end
  start_link();
  wait_probe_state(SLAVE, STATE_W1, 200000, reached);
  check(reached, "the slave never entered W1");
  if (!reached) begin
    return;
  end
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    clips_before[p] = corner_clip_count[p];
  end
  $display("%s: slave in W1 at clock %0d, %0d, %0d, %0d and %0d clipped samples before it", test_name,
           corner_w1_entry, clips_before[0], clips_before[1], clips_before[2], clips_before[3]);
  if (step_part >= 0) begin
    while (cycles[SLAVE] < corner_w1_entry + step_part * part_clocks + part_clocks / 2) begin
      wait_clocks(SLAVE, 1);
    end
    corner_line_gain(SLAVE, gain);
    $display("%s: slave line gain stepped to %.2f at clock %0d", test_name, gain, cycles[SLAVE]);
  end

  // Require every PGA move within the four parts and their steps
  deadline = corner_w1_entry + bound;
  while (cycles[SLAVE] < deadline + CORNER_SETTLE_CLOCKS) begin
    wait_clocks(SLAVE, 64);
  end
  final_move = corner_w1_entry;
  clips_in_steps = 0;
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    codes[p] = int'(afe_pga_code[SLAVE][p*`ALP_PGA_W+:`ALP_PGA_W]);
    if (corner_pga_move_last[p] > final_move) begin
      final_move = corner_pga_move_last[p];
    end

    // Count the samples taken with the old code while each step ran, which reach the port two clocks later
    moves = "";
    for (int i = 0; i < corner_pga_moves[p] && i < CORNER_MOVES; i++) begin
      move = corner_pga_move_clock[p][i];
      clips_in_step = 0;
      for (longint c = move - CORNER_APPLY_CLOCKS + CORNER_ADC_LATENCY; c < move + CORNER_ADC_LATENCY; c++) begin
        clips_in_step += corner_clip_ring[p][c%CORNER_RING];
      end
      if (move > corner_w1_entry) begin
        clips_in_steps += clips_in_step;
      end
      moves = {moves, $sformatf(" to %0d at %0d (%0d clipped in the step)", corner_pga_move_code[p][i],
                                move - corner_w1_entry, clips_in_step)};
    end
    $display("%s: pair %0d PGA code %0d, %0d clipped samples in W1, moves after the W1 entry:%s", test_name, p,
             codes[p], corner_clip_count[p] - clips_before[p], moves);
  end
  $display("%s: last PGA move %0d clocks after the W1 entry, bound %0d clocks", test_name,
           final_move - corner_w1_entry, bound);
  $display("%s: %0d samples clipped while a PGA step ran", test_name, clips_in_steps);
  check(clips_in_steps > 0, "the ADC never clipped while a PGA step ran, so the case was not run");
  check(final_move - corner_w1_entry <= bound,
        $sformatf("last PGA move %0d clocks after the W1 entry, above %0d", final_move - corner_w1_entry, bound));

  // Measure the settled level of the far end at the ADC against the target
  corner_level_on = 1'b1;
  wait_clocks(SLAVE, CORNER_LEVEL_CLOCKS);
  corner_level_on = 1'b0;
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    mean = real'(corner_level_sum[p]) / real'(corner_level_count);
    offset_db = 20.0 * $log10(mean / $sqrt(real'(target)));
    $display("%s: pair %0d mean ADC magnitude %.1f LSB at code %0d, target %.1f LSB, %.2f dB (%.2f codes) off",
             test_name, p, mean, codes[p], $sqrt(real'(target)), offset_db, offset_db / CORNER_CODE_DB);
    check(offset_db <= CORNER_CODE_TOLERANCE * CORNER_CODE_DB && offset_db >= -CORNER_CODE_TOLERANCE * CORNER_CODE_DB,
          $sformatf("pair %0d settled level %.2f codes off the AGC target", p, offset_db / CORNER_CODE_DB));
  end

  // Check the interrupt after the first clipped sample and the count of every clipped sample
  $display("%s: first clipped sample at clock %0d, irq high at %0d, last clipped sample at %0d", test_name,
           corner_clip_first, corner_irq_rise, corner_clip_last);
  check(corner_irq_rise > corner_clip_first && corner_irq_rise - corner_clip_first <= CORNER_IRQ_LATENCY,
        $sformatf("irq rose at clock %0d for the first clipped sample at %0d", corner_irq_rise, corner_clip_first));
  reg_read(SLAVE, REG_IRQ_STATUS, status);
  check(status[7], $sformatf("IRQ_STATUS 0x%08x without CLIP after clipping", status));
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    reg_read(SLAVE, REG_CLIP_A + 12'(4 * p), data);
    $display("%s: pair %0d CLIP count %0d, %0d clipped samples seen at the port", test_name, p, data[15:0],
             corner_clip_count[p]);
    check(int'(data[15:0]) == (corner_clip_count[p] > 65535 ? 65535 : int'(corner_clip_count[p])),
          $sformatf("pair %0d CLIP count %0d, %0d clipped samples at the port", p, data[15:0], corner_clip_count[p]));
    reg_write(SLAVE, REG_CLIP_A + 12'(4 * p), 32'h0);
    reg_expect(SLAVE, REG_CLIP_A + 12'(4 * p), 32'h0, 32'hFFFF, 1'b0);
  end
  reg_write(SLAVE, REG_IRQ_STATUS, 32'h80);
  wait_clocks(SLAVE, 2);
  check(!irq[SLAVE], "irq still high after CLIP was cleared");

  // Expect no clipping, no PGA move and no interrupt once the AGC has settled
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    clips_before[p] = corner_clip_count[p];
  end
  wait_clocks(SLAVE, CORNER_QUIET_CLOCKS);
  reg_read(SLAVE, REG_STATUS, status);
  $display("%s: slave state %0d at clock %0d, %0d clocks after the last PGA move", test_name, status[4:0],
           cycles[SLAVE], cycles[SLAVE] - final_move);
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    check(corner_clip_count[p] == clips_before[p],
          $sformatf("pair %0d clipped %0d samples after the AGC settled", p, corner_clip_count[p] - clips_before[p]));
    check(corner_pga_move_last[p] <= final_move,
          $sformatf("pair %0d PGA code moved at clock %0d in W1 after the steps", p, corner_pga_move_last[p]));
    reg_expect(SLAVE, REG_CLIP_A + 12'(4 * p), 32'h0, 32'hFFFF, 1'b0);
  end
  check(!irq[SLAVE], "irq high after the AGC settled");
  reg_read(SLAVE, REG_SAT_STATUS, data);
  $display("%s: slave SAT_STATUS 0x%02x", test_name, data[5:0]);
endtask

// Snapshot of adapting cancellers through the APB path, against the capture bus
task automatic corner_snapshot(input int filter, input int previous[96], output int words[96], output bit fresh);
  logic [31:0] status;
  logic [31:0] data;
  int pair;
  int taps;
  int mismatches;
  int changed;
  longint first;
  string gear;

  pair = filter < `ALP_PAIRS ? filter : (filter - `ALP_PAIRS) / `ALP_NEXT_PER_PAIR;
  taps = filter < `ALP_PAIRS ? `ALP_EC_TAPS : `ALP_NEXT_TAPS;
  corner_capture_groups[pair] = 0;
  corner_capture_error_nonzero[pair] = 0;
  for (int g = 0; g < `ALP_GROUPS; g++) begin
    corner_capture_clock[pair][g] = -1;
  end
  reg_read(MASTER, REG_STATUS, data);
  gear = $sformatf("state %0d gear %0d", data[4:0], data[9:8]);

  reg_write(MASTER, REG_COEF_CMD, 32'h80000000 | (32'(OP_SNAPSHOT) << 8) | 32'(filter));
  wait_coef_done(MASTER, 20, status);
  check(!status[2], $sformatf("snapshot of filter %0d ended with an error", filter));
  reg_write(MASTER, REG_COEF_ADDR, 32'd0);
  for (int k = 0; k < 96; k++) begin
    reg_read(MASTER, REG_COEF_DATA, data);
    words[k] = int'($signed(data[15:0]));
  end

  // Compare each word with the bus, which must carry four groups in four consecutive clocks
  first = corner_capture_clock[pair][0];
  for (int g = 0; g < `ALP_GROUPS; g++) begin
    if (corner_capture_clock[pair][g] < first) begin
      first = corner_capture_clock[pair][g];
    end
  end
  check(corner_capture_groups[pair] == `ALP_GROUPS,
        $sformatf("filter %0d: %0d captured groups", filter, corner_capture_groups[pair]));
  for (int g = 0; g < `ALP_GROUPS; g++) begin
    check(corner_capture_clock[pair][g] >= 0 && corner_capture_clock[pair][g] - first < `ALP_GROUPS,
          $sformatf("filter %0d: group %0d captured at clock %0d, the first at %0d", filter, g,
                    corner_capture_clock[pair][g], first));
  end
  mismatches = 0;
  changed = 0;
  for (int k = 0; k < taps; k++) begin
    if (words[k] != corner_capture_word[pair][k%`ALP_GROUPS][k/`ALP_GROUPS]) begin
      if (mismatches == 0) begin
        $display("FAIL: filter %0d tap %0d reads %0d through COEF_DATA, the capture bus carried %0d", filter, k,
                 words[k], corner_capture_word[pair][k%`ALP_GROUPS][k/`ALP_GROUPS]);
      end
      mismatches++;
    end
    if (words[k] != previous[k]) begin
      changed++;
    end
  end
  check(mismatches == 0, $sformatf("filter %0d: %0d words differ from the capture bus", filter, mismatches));
  fresh = changed > 0;
  $display("%s: filter %0d (pair %0d) snapshot from clock %0d in %s, %0d taps equal the capture bus, %0d changed since the last snapshot, canceller error nonzero in %0d of 8 symbols",
           test_name, filter, pair, first - 1, gear, taps - mismatches, changed, corner_capture_error_nonzero[pair]);
  alp_probe_pkg::write_words(MASTER, TAG_SNAPSHOT + filter, int'(first - 1), words, 96);
endtask

task automatic test_corner_snapshot();
  int filters[4] = '{0, 9, 3, 4};
  int offsets[8] = '{1024, 5120, 10240, 20480, 26624, 36864, 43008, 47104};
  int last_words[4][96];
  int words[96];
  int filter;
  longint start;
  bit reached;
  bit fresh;
  bit taken[4];

  power_up();
  require_probe();
  if (errors != 0) begin
    return;
  end

  // Force the master into W3 with the far end absent, as the echo target test does
  reg_write(MASTER, REG_T_QUIET, 32'd64);
  reg_write(MASTER, REG_TX_SHAPE, 32'h00000040);
  reg_write(MASTER, REG_AGC, 32'h01000800 | (32'd28 << 16));
  reg_write(MASTER, REG_FORCE, 32'h31);
  reg_write(MASTER, REG_CTRL, 32'h43);
  wait_state(MASTER, STATE_W3, 4000, reached);
  check(reached, "master not in W3 within 4000 clocks");
  if (!reached) begin
    return;
  end
  start = cycles[MASTER];
  $display("%s: master in forced W3 at clock %0d", test_name, start);
  corner_capture_on = 1'b1;
  for (int f = 0; f < 4; f++) begin
    taken[f] = 1'b0;
    for (int k = 0; k < 96; k++) begin
      last_words[f][k] = 0;
    end
  end

  // Take two snapshots, an echo and a NEXT canceller, at each time, in every gear
  for (int i = 0; i < 8; i++) begin
    while (cycles[MASTER] - start < offsets[i]) begin
      wait_clocks(MASTER, 64);
    end
    for (int j = 0; j < 2; j++) begin
      filter = (2 * i + j) % 4;
      corner_snapshot(filters[filter], last_words[filter], words, fresh);
      if (taken[filter]) begin
        check(fresh, $sformatf("filter %0d did not change between two snapshots", filters[filter]));
      end
      taken[filter] = 1'b1;
      last_words[filter] = words;
    end
  end
  corner_capture_on = 1'b0;
endtask

// Compare one end's MSE, SNR and margin registers with the recorded slicer errors of one window
task automatic corner_compare_mse(input int e, input longint start, output int offset);
  logic [31:0] mse_word[2];
  logic [31:0] snr_word;
  logic [31:0] margin_word;
  longint sums[2*CORNER_ALIGN+1][`ALP_PAIRS];
  int mse_reg;
  int exact;
  int chosen;
  bit all_exact;
  string name;

  name = e == MASTER ? "master" : "slave";
  while (cycles[e] < start + MSE_WINDOW_CLOCKS + 64) begin
    wait_clocks(e, 64);
  end
  reg_read(e, REG_MSE_AB, mse_word[0]);
  reg_read(e, REG_MSE_CD, mse_word[1]);
  reg_read(e, REG_SNR, snr_word);
  reg_read(e, REG_SNR_MARGIN, margin_word);

  // Sum the window at every alignment near the nominal one
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    sums[0][p] = 0;
    for (longint c = start - CORNER_ALIGN; c < start - CORNER_ALIGN + MSE_WINDOW_CLOCKS; c++) begin
      sums[0][p] += corner_err_square[e][p][c%CORNER_RING];
    end
    for (int d = 1; d <= 2 * CORNER_ALIGN; d++) begin
      sums[d][p] = sums[d-1][p] - corner_err_square[e][p][(start-CORNER_ALIGN+d-1)%CORNER_RING]
          + corner_err_square[e][p][(start-CORNER_ALIGN+d-1+MSE_WINDOW_CLOCKS)%CORNER_RING];
    end
  end
  exact = -1;
  for (int d = 0; d <= 2 * CORNER_ALIGN && exact < 0; d++) begin
    all_exact = 1'b1;
    for (int p = 0; p < `ALP_PAIRS; p++) begin
      mse_reg = int'(mse_word[p/2][16*(p%2)+:16]);
      all_exact &= (mse_of_sum(sums[d][p]) == mse_reg);
    end
    if (all_exact) begin
      exact = d;
    end
  end
  chosen = exact >= 0 ? exact : CORNER_ALIGN;
  offset = chosen - CORNER_ALIGN;
  if (exact >= 0) begin
    $display("%s: %s, every register MSE equals the recorded sum at window offset %0d clocks", test_name, name,
             offset);
  end else begin
    $display("%s: %s, no window offset within %0d clocks gives every register MSE exactly", test_name, name,
             CORNER_ALIGN);
  end

  for (int p = 0; p < `ALP_PAIRS; p++) begin
    check_mse_pair({name, " in link"}, p, int'(mse_word[p/2][16*(p%2)+:16]), int'(snr_word[8*p+:8]),
                   int'($signed(margin_word[8*p+:8])), sums[chosen][p], CORNER_SNR_REQ, 1'b1);
  end
endtask

// Measure the slicer input of one end in link while the other end's transmitter is silent
task automatic corner_silent_residual(input int e, input int offset, output int worst);
  longint base;
  longint window;
  longint sum;
  int level;
  real rms;
  string name;

  name = e == MASTER ? "master" : "slave";
  reg_write(e, REG_ENERGY_THRESH, {16'(CORNER_ED_HI), 16'h0});
  reg_write(1 - e, REG_TX_CTRL, 32'h00000EF0);
  $display("%s: %s transmitter silent at its clock %0d, the %s's energy release threshold at 0 to keep the link",
           test_name, e == MASTER ? "slave" : "master", cycles[1-e], name);
  wait_clocks(e, CORNER_TAIL_CLOCKS);
  corner_residual_count[e] = 0;
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    corner_residual_square[e][p] = 0.0;
  end

  // Take whole energy windows on the MSE grid
  base = corner_reset_clock[e] + offset;
  window = (cycles[e] - base) / ENERGY_WINDOW_CLOCKS + 1;
  while (cycles[e] < base + (window + CORNER_ENERGY_WINDOWS) * ENERGY_WINDOW_CLOCKS + 64) begin
    wait_clocks(e, 64);
  end
  worst = 0;
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    level = 0;
    for (longint w = window; w < window + CORNER_ENERGY_WINDOWS; w++) begin
      sum = 0;
      for (longint c = base + w * ENERGY_WINDOW_CLOCKS; c < base + (w + 1) * ENERGY_WINDOW_CLOCKS; c++) begin
        sum += corner_soft_magnitude[e][p][c%CORNER_RING];
      end
      if (int'(sum >> 7) > level) begin
        level = int'(sum >> 7);
      end
    end
    rms = $sqrt(corner_residual_square[e][p] / real'(corner_residual_count[e])) / 16.0;
    $display("%s: %s pair %0d silent residual, largest energy level %0d of %0d windows against ED_LO %0d, %.2f slicer units rms at the subtraction point",
             test_name, name, p, level, CORNER_ENERGY_WINDOWS, CORNER_ED_LO, rms);
    if (level > worst) begin
      worst = level;
    end
  end
  $display("%s: %s largest silent residual level %0d, %.1f dB below ED_LO %0d", test_name, name, worst,
           worst > 0 ? 20.0 * $log10(real'(CORNER_ED_LO) / real'(worst)) : 99.0, CORNER_ED_LO);
  check(worst < CORNER_ED_LO, $sformatf("%s silent residual level %0d not below ED_LO %0d", name, worst, CORNER_ED_LO));
  check(link_up[e], $sformatf("%s left the link with the far end silent and ED_LO at 0", name));
endtask

task automatic test_corner_link_mse();
  bit reached;
  longint clocks;
  longint start[ENDS];
  longint compared[ENDS];
  longint symbol_errors[ENDS];
  longint written;
  longint changed[`ALP_PAIRS];
  int offset[ENDS];
  int worst;
  logic [31:0] data;

  power_up();
  require_probe();
  if (errors != 0) begin
    return;
  end
  start_link();
  wait_link(LINK_BUDGET_CLOCKS, reached, clocks);
  check(reached, $sformatf("no link within %0d clocks", LINK_BUDGET_CLOCKS));
  if (!reached) begin
    return;
  end
  report_link_time();

  // Send PCS data both ways over one whole MSE window of each end
  corner_record = 1'b1;
  g_end[MASTER].u_pcs_source.stall_permille = 100;
  g_end[SLAVE].u_pcs_source.stall_permille = 100;
  compared[MASTER] = g_end[MASTER].u_pcs_checker.compared;
  compared[SLAVE] = g_end[SLAVE].u_pcs_checker.compared;
  symbol_errors[MASTER] = g_end[MASTER].u_pcs_checker.symbol_errors;
  symbol_errors[SLAVE] = g_end[SLAVE].u_pcs_checker.symbol_errors;
  wait_clocks(MASTER, 512);
  for (int e = 0; e < ENDS; e++) begin
    start[e] = corner_reset_clock[e] +
        ((cycles[e] + CORNER_ALIGN - corner_reset_clock[e]) / MSE_WINDOW_CLOCKS + 1) * MSE_WINDOW_CLOCKS;
  end
  $display("%s: MSE windows from master clock %0d and slave clock %0d", test_name, start[MASTER], start[SLAVE]);
  fork
    corner_compare_mse(MASTER, start[MASTER], offset[MASTER]);
    corner_compare_mse(SLAVE, start[SLAVE], offset[SLAVE]);
  join
  compared[MASTER] = g_end[MASTER].u_pcs_checker.compared - compared[MASTER];
  compared[SLAVE] = g_end[SLAVE].u_pcs_checker.compared - compared[SLAVE];
  symbol_errors[MASTER] = g_end[MASTER].u_pcs_checker.symbol_errors - symbol_errors[MASTER];
  symbol_errors[SLAVE] = g_end[SLAVE].u_pcs_checker.symbol_errors - symbol_errors[SLAVE];
  $display("%s: over the windows, slave to master %0d symbols %0d errors, master to slave %0d symbols %0d errors",
           test_name, compared[MASTER], symbol_errors[MASTER], compared[SLAVE], symbol_errors[SLAVE]);
  check(link_up[MASTER] && link_up[SLAVE], "an end left the link during the MSE windows");

  // Measure the silent residual at the master, then at the slave
  g_end[MASTER].u_pcs_checker.suspend = 1'b1;
  g_end[SLAVE].u_pcs_checker.suspend = 1'b1;
  corner_silent_residual(MASTER, offset[MASTER], worst);
  reg_write(SLAVE, REG_TX_CTRL, 32'h00000E00);
  reg_write(MASTER, REG_ENERGY_THRESH, {16'(CORNER_ED_HI), 16'(CORNER_ED_LO)});
  wait_clocks(MASTER, 1024);
  $display("%s: slave transmitter back, master link_up %0d", test_name, link_up[MASTER]);
  corner_silent_residual(SLAVE, offset[SLAVE], worst);

  // Restore the slave's release threshold, which must drop its energy detect and its link
  written = cycles[SLAVE];
  reg_write(SLAVE, REG_ENERGY_THRESH, {16'(CORNER_ED_HI), 16'(CORNER_ED_LO)});
  foreach (changed[p]) begin
    changed[p] = -1;
  end
  do begin
    reg_read(SLAVE, REG_PAIR_STATUS, data);
    for (int p = 0; p < `ALP_PAIRS; p++) begin
      if (changed[p] < 0 && !data[p]) begin
        changed[p] = cycles[SLAVE];
      end
    end
  end while (data[3:0] != 4'h0 && cycles[SLAVE] - written < 4096);
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    $display("%s: slave pair %0d energy detect released %0d clocks after ED_LO was restored", test_name, p,
             changed[p] - written);
    check(changed[p] >= 0 && changed[p] - written <= DIAG_DETECT_LIMIT + DIAG_POLL_SLACK,
          $sformatf("slave pair %0d energy detect released %0d clocks after ED_LO was restored", p,
                    changed[p] - written));
  end
  wait_clocks(SLAVE, 64);
  reg_read(SLAVE, REG_STATUS, data);
  $display("%s: slave state %0d, reason %0d, link_up %0d", test_name, data[4:0], data[15:12], link_up[SLAVE]);
  check(!link_up[SLAVE], "the slave stayed in link after losing energy");
  check(data[15:12] == `ALP_RSN_ENERGY, $sformatf("slave restart reason %0d, not energy", data[15:12]));
  corner_record = 1'b0;
endtask
