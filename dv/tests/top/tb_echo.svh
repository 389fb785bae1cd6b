// Echo cancellation target

localparam int ECHO_WINDOW = 2048;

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

// Value of a coefficient as the filter uses it, in estimate units
function automatic int used_value(input int state, input int state_width, input int use_width);
  return state >>> (state_width - use_width);
endfunction

task automatic test_echo_target();
  logic [31:0] data;
  logic [ADC_BUS_W-1:0] adc_window[ECHO_WINDOW];
  logic [DAC_BUS_W-1:0] dac_window[ECHO_WINDOW];
  int symbol[`ALP_PAIRS][2*ECHO_WINDOW];
  int sample[`ALP_PAIRS][2*ECHO_WINDOW];
  int ec[`ALP_PAIRS][96];
  int next_coef[`ALP_PAIRS][`ALP_PAIRS][96];
  int pga_code;
  int bulk;
  longint train_clocks;
  longint start;
  bit reached;
  real gain;
  real noise_rms;
  real floor_power;
  real echo_power;
  real residual_power;
  real worst;
  real best_power;
  real nominal_power;
  real correlation;
  real estimate_power;
  int best_shift;
  int estimate;
  int residual;
  int first;
  int code;
  int unit;
  int use_width;
  int next_state_width;

  if (!$value$plusargs("pga=%d", pga_code)) begin
    pga_code = 28;
  end
  if (!$value$plusargs("train_clocks=%d", train_clocks)) begin
    train_clocks = 131072;
  end
  if (!$value$plusargs("noise_rms=%f", noise_rms)) begin
    noise_rms = 0.1;
  end
  bulk = 0;
  unit = 1 << `ALP_CANC_FRAC;
  next_state_width = `ALP_NEXT_USE_W + `ALP_CANC_FRAC;
  gain = 2.0 ** ((pga_code - 16) / 8.0);
  power_up();

  // Master forced into W3 with the far end absent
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

  // Record a window of samples and DAC codes
  for (int j = 0; j < ECHO_WINDOW; j++) begin
    @(posedge clk[MASTER]);
    adc_window[j] = afe_adc_sample[MASTER];
    dac_window[j] = afe_dac_code[MASTER];
  end

  // Read every canceller of the master
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    snapshot_filter(MASTER, `ALP_FILT_EC + p, `ALP_EC_TAPS, ec[p]);
    for (int k = 0; k < `ALP_NEXT_PER_PAIR; k++) begin
      code = (k < p) ? k : k + 1;
      snapshot_filter(MASTER, `ALP_FILT_NEXT + 3 * p + k, `ALP_NEXT_TAPS, next_coef[p][code]);
    end
  end
  $display("%s: cancellers read at clock %0d", test_name, cycles[MASTER] - start);

  // Recover the symbols from the DAC codes of the single-tap shape (tap 0 is 64)
  for (int j = 0; j < ECHO_WINDOW; j++) begin
    for (int p = 0; p < `ALP_PAIRS; p++) begin
      for (int s = 0; s < 2; s++) begin
        code = int'($signed(dac_window[j][(2*p+s)*`ALP_DAC_W+:`ALP_DAC_W]));
        check(code % 32 == 0, $sformatf("DAC code %0d is not a symbol of the single-tap shape", code));
        symbol[p][2*j+s] = code / 32;
        sample[p][2*j+s] = int'($signed(adc_window[j][(2*p+s)*`ALP_ADC_W+:`ALP_ADC_W]));
      end
    end
  end

  // Compute the residual at the subtraction point from the port values
  first = `ALP_EC_TAPS + bulk + 2 + 4;
  floor_power = real'(unit * unit) * (noise_rms * noise_rms * gain * gain + 1.0 / 12.0);
  worst = 1000.0;
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    best_shift = 0;
    best_power = 0.0;
    correlation = 0.0;
    estimate_power = 0.0;
    for (int shift = -4; shift <= 4; shift++) begin
      echo_power = 0.0;
      residual_power = 0.0;
      for (int m = first; m < 2 * ECHO_WINDOW - 4; m++) begin
        estimate = 0;
        for (int k = 0; k < `ALP_EC_TAPS; k++) begin
          use_width = (k < `ALP_EC_HEAD_TAPS) ? `ALP_EC_HEAD_USE_W : `ALP_EC_USE_W;
          estimate += used_value(ec[p][k], `ALP_COEF_W, use_width) * symbol[p][m-k-bulk-2-shift];
        end
        for (int q = 0; q < `ALP_PAIRS; q++) begin
          if (q != p) begin
            for (int k = 0; k < `ALP_NEXT_TAPS; k++) begin
              estimate += used_value(next_coef[p][q][k], next_state_width, `ALP_NEXT_USE_W)
                  * symbol[q][m-k-bulk-2-shift];
            end
          end
        end
        residual = unit * sample[p][m] - estimate;
        if (shift == 0) begin
          correlation += real'(unit * sample[p][m]) * real'(estimate);
          estimate_power += real'(estimate) * real'(estimate);
        end
        echo_power += real'(unit * sample[p][m]) * real'(unit * sample[p][m]);
        residual_power += real'(residual) * real'(residual);
      end
      echo_power /= real'(2 * ECHO_WINDOW - 4 - first);
      residual_power /= real'(2 * ECHO_WINDOW - 4 - first);
      if (shift == 0) begin
        nominal_power = residual_power;
      end
      if (shift == -4 || residual_power < best_power) begin
        best_power = residual_power;
        best_shift = shift;
      end
    end
    residual_power = nominal_power;
    $display("%s: pair %0d echo %.1f dB, residual %.1f dB, noise floor %.1f dB (1/%0d LSB units)",
             test_name, p, 10.0 * $log10(echo_power), 10.0 * $log10(residual_power),
             10.0 * $log10(floor_power), unit);
    $display("%s: pair %0d cancellation %.1f dB, %.1f dB with the noise floor removed", test_name,
             p, 10.0 * $log10(echo_power / residual_power),
             residual_power > floor_power ?
                 10.0 * $log10(echo_power / (residual_power - floor_power)) : 99.0);
    $display("%s: pair %0d least-squares scale of the estimate %.3f", test_name, p,
             estimate_power > 0.0 ? correlation / estimate_power : 0.0);
    check(best_shift == 0, $sformatf("pair %0d residual is least %0d symbols away from the datapath alignment (%.1f dB)",
                                     p, best_shift, 10.0 * $log10(echo_power / best_power)));
    if (residual_power <= floor_power) begin
      residual_power = floor_power * 1.0e-3;
    end else begin
      residual_power -= floor_power;
    end
    if (10.0 * $log10(echo_power / residual_power) < worst) begin
      worst = 10.0 * $log10(echo_power / residual_power);
    end
  end
  $display("%s: worst cancellation %.1f dB without the noise floor, target 45 dB", test_name, worst);
  check(worst >= 45.0, $sformatf("echo cancellation %.1f dB below 45 dB", worst));
endtask
