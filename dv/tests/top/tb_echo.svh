// Echo cancellation target

localparam int ECHO_WINDOW = 8192;
// First FFE filter index and the FFE coefficient of unity
localparam int FFE_FILTER = 16;
localparam real FFE_ONE = 2048.0;

// Read one filter's coefficients through a snapshot
task automatic snapshot_filter(input int e, input int filter, input int taps,
                               output int coefficients[96]);
  logic [31:0] status;
  logic [31:0] data;
  reg_write(e, REG_COEF_CMD, 32'h80000000 | (32'(OP_SNAPSHOT) << 8) | 32'(filter));
  wait_coef_done(e, 20, status);
  reg_write(e, REG_COEF_ADDR, 32'd0);
  for (int k = 0; k < 96; k++) begin
    coefficients[k] = 0;
    if (k < taps) begin
      reg_read(e, REG_COEF_DATA, data);
      coefficients[k] = int'($signed(data[15:0]));
    end
  end
endtask

task automatic test_echo_target();
  logic [31:0] data;
  int pga_code;
  longint train_clocks;
  longint start;
  bit reached;
  real gain;
  real noise_rms;
  real fine;
  real floor_power;
  real echo_power[`ALP_PAIRS];
  real residual_power[`ALP_PAIRS];
  real correlation[`ALP_PAIRS];
  real estimate_power[`ALP_PAIRS];
  real worst;
  real figure;
  real unit_power;
  real ffe_gain;
  int coefficients[96];
  int signal;
  int estimate;
  int residual;

  if (!$value$plusargs("pga=%d", pga_code)) begin
    pga_code = 28;
  end
  if (!$value$plusargs("train_clocks=%d", train_clocks)) begin
    train_clocks = 131072;
  end
  if (!$value$plusargs("noise_rms=%f", noise_rms)) begin
    noise_rms = 0.1;
  end
  gain = 2.0 ** ((pga_code - 16) / 8.0);
  power_up();
  check(alp_probe_pkg::bound, "probe points are not bound, build with dv/tb/run.sh probe");
  if (errors != 0) begin
    return;
  end

  // Master forced into W3 with the far end absent: cancellers train with the far end silent
  reg_write(MASTER, REG_T_QUIET, 32'd64);
  reg_write(MASTER, REG_TX_SHAPE, 32'h00000040);
  reg_write(MASTER, REG_AGC, 32'h01000800 | (32'(pga_code) << 16));
  reg_write(MASTER, REG_FORCE, 32'h31);
  reg_write(MASTER, REG_CTRL, 32'h43);
  wait_state(MASTER, STATE_W3, 4000, reached);
  check(reached, "master not in W3 within 4000 clocks");
  start = cycles[MASTER];
  $display("%s: master in forced W3 at clock %0d, PGA code %0d, training for %0d clocks", test_name,
           start, pga_code, train_clocks);
  while (cycles[MASTER] - start < train_clocks) begin
    wait_clocks(MASTER, 16384);
    reg_read(MASTER, REG_STATUS, data);
    $display("%s: clock %0d of training, state %0d, gear %0d", test_name, cycles[MASTER] - start,
             data[4:0], data[9:8]);
  end
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    check(int'(afe_pga_code[MASTER][p*`ALP_PGA_W+:`ALP_PGA_W]) == pga_code,
          $sformatf("pair %0d PGA code %0d, manual code %0d", p,
                    afe_pga_code[MASTER][p*`ALP_PGA_W+:`ALP_PGA_W], pga_code));
  end

  // Take the FFE output and both estimates at the subtraction point, in 1/16 slicer unit
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    echo_power[p] = 0.0;
    residual_power[p] = 0.0;
    correlation[p] = 0.0;
    estimate_power[p] = 0.0;
  end
  for (int j = 0; j < ECHO_WINDOW; j++) begin
    @(negedge clk[MASTER]);
    for (int p = 0; p < `ALP_PAIRS; p++) begin
      for (int s = 0; s < 2; s++) begin
        signal = alp_probe_pkg::pair_value[MASTER][p][alp_probe_pkg::F_Y+s] * 4;
        estimate = alp_probe_pkg::pair_value[MASTER][p][alp_probe_pkg::F_EC_EST+s]
            + alp_probe_pkg::pair_value[MASTER][p][alp_probe_pkg::F_NEXT_EST+s];
        residual = signal - estimate;
        echo_power[p] += real'(signal) * real'(signal);
        residual_power[p] += real'(residual) * real'(residual);
        correlation[p] += real'(signal) * real'(estimate);
        estimate_power[p] += real'(estimate) * real'(estimate);
      end
    end
  end

  // Take the noise of the channel and the converters, through the fine gain and the held FFE, off the
  // residual. Rounding after a fine gain below 1 and the quarter-unit FFE output add their own noise.
  worst = 1000.0;
  unit_power = real'(1 << (2 * `ALP_CANC_FRAC));
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    snapshot_filter(MASTER, FFE_FILTER + p, `ALP_FFE_TAPS, coefficients);
    ffe_gain = 0.0;
    for (int k = 0; k < `ALP_FFE_TAPS; k++) begin
      ffe_gain += (real'(coefficients[k]) / FFE_ONE) ** 2;
    end
    fine = real'(alp_probe_pkg::pair_value[MASTER][p][alp_probe_pkg::F_FINE]) / 1024.0;
    floor_power = fine * fine * (noise_rms * noise_rms * gain * gain + 1.0 / 12.0);
    if (alp_probe_pkg::pair_value[MASTER][p][alp_probe_pkg::F_FINE] != 1024) begin
      floor_power += 1.0 / 12.0;
    end
    floor_power = unit_power * (ffe_gain * floor_power + 1.0 / (16.0 * 12.0));
    echo_power[p] /= real'(2 * ECHO_WINDOW);
    residual_power[p] /= real'(2 * ECHO_WINDOW);
    $display("%s: pair %0d echo %.1f dB, residual %.1f dB, noise floor %.1f dB (1/16 slicer units), fine gain %.3f, FFE noise gain %.2f",
             test_name, p, 10.0 * $log10(echo_power[p]), 10.0 * $log10(residual_power[p]),
             10.0 * $log10(floor_power), fine, ffe_gain);
    figure = residual_power[p] > floor_power ?
        10.0 * $log10(echo_power[p] / (residual_power[p] - floor_power)) : 99.0;
    $display("%s: pair %0d cancellation %.1f dB, %.1f dB with the noise floor removed", test_name, p,
             10.0 * $log10(echo_power[p] / residual_power[p]), figure);
    $display("%s: pair %0d least-squares scale of the estimate %.3f", test_name, p,
             estimate_power[p] > 0.0 ? correlation[p] / estimate_power[p] : 0.0);
    if (figure < worst) begin
      worst = figure;
    end
  end
  $display("%s: worst cancellation %.1f dB without the noise floor, target 45 dB", test_name, worst);
  check(worst >= 45.0, $sformatf("echo cancellation %.1f dB below 45 dB", worst));
endtask
