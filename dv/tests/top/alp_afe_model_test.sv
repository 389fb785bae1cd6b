// AFE model contract test

`include "alp_defines.vh"

module alp_afe_model_test;

  import alp_channel_pkg::*;

  localparam int ENDS = 2;
  localparam int CLOCKS = 6000;
  localparam int HISTORY = 8;
  localparam int SLAVE_PPB = 125000;
  localparam longint SLAVE_PERIOD_FS = 15998000;
  localparam int MASTER_PPB = 33333;
  localparam int ADC_MAX = (1 << (`ALP_ADC_W - 1)) - 1;
  localparam int ADC_MIN = -(1 << (`ALP_ADC_W - 1));

  logic [ENDS-1:0] clk;
  logic [`ALP_PAIRS*2*`ALP_DAC_W-1:0] dac_code[ENDS];
  logic [`ALP_PAIRS*`ALP_PGA_W-1:0] pga_code[ENDS];
  logic [`ALP_PAIRS*`ALP_PHASE_W-1:0] phase_code[ENDS];
  logic [`ALP_PAIRS*2*`ALP_ADC_W-1:0] adc_sample[ENDS];

  int errors;
  int checked_samples;
  int checked_lengths;
  int forward_wraps;
  int backward_wraps;
  int clipped_samples;
  int steered_clocks;
  int cycles[ENDS];
  longint master_start_fs;

  alp_afe_model #(
      .END_INDEX(0),
      .START_FS (1000000)
  ) u_master_afe (
      .run           (1'b1),
      .master_mode   (1'b1),
      .offset_ppb    (MASTER_PPB),
      .clk           (clk[0]),
      .afe_dac_code  (dac_code[0]),
      .afe_pga_code  (pga_code[0]),
      .afe_phase_code(phase_code[0]),
      .afe_adc_sample(adc_sample[0])
  );

  alp_afe_model #(
      .END_INDEX(1),
      .START_FS (3300000)
  ) u_slave_afe (
      .run           (1'b1),
      .master_mode   (1'b0),
      .offset_ppb    (SLAVE_PPB),
      .clk           (clk[1]),
      .afe_dac_code  (dac_code[1]),
      .afe_pga_code  (pga_code[1]),
      .afe_phase_code(phase_code[1]),
      .afe_adc_sample(adc_sample[1])
  );

  // Expected ADC code of one probe instant
  function automatic int expected_code(input longint grid, input int code);
    real value;
    longint rounded;
    value   = real'(grid % 1024) - 512.0;
    rounded = longint'($floor(value * (2.0 ** ((code - 16) / 8.0)) + 0.5));
    if (rounded > ADC_MAX) begin
      return ADC_MAX;
    end
    if (rounded < ADC_MIN) begin
      return ADC_MIN;
    end
    return int'(rounded);
  endfunction

  // Signed step between two codes, modulo 128
  function automatic int code_step(input int now, input int previous);
    int step;
    step = (now - previous) & (`ALP_PHASE_CODES - 1);
    if (step >= `ALP_PHASE_CODES / 2) begin
      step -= `ALP_PHASE_CODES;
    end
    return step;
  endfunction

  // Check both ends with the same history rules
  for (genvar e = 0; e < ENDS; e++) begin : g_end
    longint edge_fs[HISTORY];
    int phase_seen[HISTORY][`ALP_PAIRS];
    int pga_seen[HISTORY][`ALP_PAIRS];
    int dac_odd_seen[`ALP_PAIRS];
    int k;

    initial begin
      k = 0;
      dac_code[e] = '0;
      pga_code[e] = {`ALP_PAIRS{5'd16}};
      phase_code[e] = '0;
    end

    always @(posedge clk[e]) begin
      int slot;
      longint period_fs;
      longint expected_length;
      longint grid;
      longint offset_fs;
      int code;
      int seen;
      int offset_code;
      int step;

      slot = k % HISTORY;
      edge_fs[slot] = $time;
      for (int p = 0; p < `ALP_PAIRS; p++) begin
        phase_seen[slot][p] = int'(phase_code[e][p*`ALP_PHASE_W+:`ALP_PHASE_W]);
        pga_seen[slot][p] = int'(pga_code[e][p*`ALP_PGA_W+:`ALP_PGA_W]);
        dac_odd_seen[p] = int'($signed(dac_code[e][(2*p+1)*`ALP_DAC_W+:`ALP_DAC_W]));
      end

      // Check the clock length of the previous clock
      if (k >= 3) begin
        period_fs = edge_fs[(k-1)%HISTORY] - edge_fs[(k-2)%HISTORY];
        if (e == 1) begin
          step = code_step(phase_seen[(k-2)%HISTORY][0], phase_seen[(k-3)%HISTORY][0]);
          expected_length = SLAVE_PERIOD_FS + step * (SLAVE_PERIOD_FS / 256);
          if (step != 0) begin
            steered_clocks++;
          end
          if (step == 1 && phase_seen[(k-2)%HISTORY][0] == 0) begin
            forward_wraps++;
          end
          if (step == -1 && phase_seen[(k-2)%HISTORY][0] == 127) begin
            backward_wraps++;
          end
          if (period_fs != expected_length) begin
            $display("FAIL: slave clock %0d lasts %0d fs, expected %0d fs", k - 2, period_fs,
                     expected_length);
            errors++;
          end
        end else if (period_fs != 15999466 && period_fs != 15999467) begin
          $display("FAIL: master clock %0d lasts %0d fs", k - 2, period_fs);
          errors++;
        end
        checked_lengths++;
      end

      // Check the DAC instant and code of this clock's odd symbol
      if (k >= 1) begin
        for (int p = 0; p < `ALP_PAIRS; p++) begin
          alp_channel_last_dac(e, p, grid, seen);
          period_fs = (e == 1) ? SLAVE_PERIOD_FS : 15999467;
          if ((grid - ($time + period_fs / 2 + GRID_FS / 2) / GRID_FS) > 0 ||
              (grid - ($time + (period_fs - 1) / 2 + GRID_FS / 2) / GRID_FS) < 0 ||
              seen != dac_odd_seen[p]) begin
            $display("FAIL: end %0d pair %0d DAC symbol at grid %0d code %0d, expected code %0d",
                     e, p, grid, seen, dac_odd_seen[p]);
            errors++;
          end
        end
      end

      // Check the samples of the clock three edges back
      if (k >= 4) begin
        slot = (k - 3) % HISTORY;
        period_fs = edge_fs[(k-2)%HISTORY] - edge_fs[slot];
        if (e == 1) begin
          period_fs = SLAVE_PERIOD_FS;
        end
        for (int p = 0; p < `ALP_PAIRS; p++) begin
          offset_code = phase_seen[slot][p];
          if (e == 1 && p == 0) begin
            offset_code = 0;
          end
          for (int s = 0; s < 2; s++) begin
            offset_fs = s * (period_fs / 2) + offset_code * period_fs / 256;
            grid = (edge_fs[slot] + offset_fs + GRID_FS / 2) / GRID_FS;
            code = expected_code(grid, pga_seen[slot][p]);
            seen = int'($signed(adc_sample[e][(2*p+s)*`ALP_ADC_W+:`ALP_ADC_W]));
            if (seen == ADC_MAX || seen == ADC_MIN) begin
              clipped_samples++;
            end
            if (seen != code) begin
              $display("FAIL: end %0d clock %0d pair %0d symbol %0d sample %0d, expected %0d", e,
                       k - 3, p, s, seen, code);
              errors++;
            end
            checked_samples++;
          end
        end
      end

      // Drive the next codes as the core would
      for (int p = 0; p < `ALP_PAIRS; p++) begin
        code = int'(phase_code[e][p*`ALP_PHASE_W+:`ALP_PHASE_W]);
        if (e == 0) begin
          if ($urandom_range(7) == 0) begin
            code = $urandom_range(127);
          end
        end else if (p == 0) begin
          step = $urandom_range(7);
          if (k < CLOCKS / 2) begin
            code += (step < 4) ? 1 : ((step == 4) ? -1 : 0);
          end else begin
            code += (step < 4) ? -1 : ((step == 4) ? 1 : 0);
          end
        end else if (k % 500 == 250) begin
          code = $urandom_range(127);
        end
        phase_code[e][p*`ALP_PHASE_W+:`ALP_PHASE_W] <= code[`ALP_PHASE_W-1:0];
        pga_code[e][p*`ALP_PGA_W+:`ALP_PGA_W] <= ($urandom_range(
            1
        ) == 0) ? 5'd16 : 5'($urandom_range(
            31
        ));
        dac_code[e][(2*p)*`ALP_DAC_W+:2*`ALP_DAC_W] <= 16'($urandom);
      end

      k++;
      cycles[e] = k;
    end
  end

  // Run, report and stop
  initial begin
    errors = 0;
    checked_samples = 0;
    checked_lengths = 0;
    forward_wraps = 0;
    backward_wraps = 0;
    clipped_samples = 0;
    steered_clocks = 0;
    void'($urandom(7));
    alp_channel_probe(PROBE_TIME, 0.0);
    $display("tb_afe_contract: master at %0d ppb free-running, slave at %0d ppb steered by code A",
             MASTER_PPB, SLAVE_PPB);
    for (int block = 1; block <= 4; block++) begin
      wait (cycles[1] >= block * CLOCKS / 4);
      $display("tb_afe_contract: %0d slave clocks, %0d samples checked, %0d errors", cycles[1],
               checked_samples, errors);
    end
    wait (cycles[0] >= CLOCKS);
    master_start_fs = g_end[0].edge_fs[(CLOCKS-1)%HISTORY];
    $display("tb_afe_contract: forward wraps %0d, backward wraps %0d, steered clocks %0d",
             forward_wraps, backward_wraps, steered_clocks);
    $display("tb_afe_contract: clipped samples %0d, clock lengths checked %0d", clipped_samples,
             checked_lengths);
    if (forward_wraps == 0 || backward_wraps == 0 || clipped_samples == 0) begin
      $display("FAIL: the run did not reach every case");
      errors++;
    end
    if ((master_start_fs - 1000000) != longint'(CLOCKS - 1) * 16000000
        - (longint'(CLOCKS - 1) * 16000000 * MASTER_PPB) / 1000000000) begin
      $display("FAIL: master ran %0d fs over %0d clocks", master_start_fs - 1000000, CLOCKS - 1);
      errors++;
    end
    if (errors == 0) begin
      $display("PASS: tb_afe_contract");
    end else begin
      $display("FAIL: tb_afe_contract with %0d errors", errors);
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    #(longint'(CLOCKS + 100) * 20000000);
    $display("FAIL: tb_afe_contract watchdog expired");
    $finish;
  end

endmodule
