// Cable fault location

// FFE cursor tap at its register default, and the largest error of the located tap in symbols
localparam int DIAG_FFE_CURSOR = 2;
localparam real DIAG_TOLERANCE = 2.0;
localparam logic [31:0] DIAG_DONE_BIT = 32'h20;
localparam logic [31:0] DIAG_BUSY_BIT = 32'h20000;

// Read the fault and its round trip on one pair from the channel's meta file
task automatic read_fault_meta(input int pair, output string fault, output real peak_symbols);
  int handle;
  string line;
  string key;
  string text;
  int pulse_peak;
  int round_trip;
  fault = "";
  pulse_peak = -1;
  round_trip = -1;
  handle = $fopen({channel_folder, "/meta.txt"}, "r");
  if (handle == 0) begin
    return;
  end
  while ($fgets(line, handle) != 0) begin
    if ($sscanf(line, "%s = %s", key, text) == 2) begin
      if (key == "fault") begin
        fault = text;
      end else if (key == "pulse_peak") begin
        pulse_peak = text.atoi();
      end else if (key == $sformatf("fault_delay_%0d", pair)) begin
        round_trip = text.atoi();
      end
    end
  end
  $fclose(handle);
  peak_symbols = (pulse_peak < 0 || round_trip < 0) ? -1.0 : real'(pulse_peak + round_trip) / 100.0;
endtask

// Run the diagnostic on one pair of the master and check the located fault against the channel model
task automatic test_diag_fault();
  logic [31:0] data;
  logic [31:0] control;
  int pair;
  int t_w3;
  int tap;
  int amplitude;
  int pga;
  bit found;
  bit short_seen;
  bit done;
  string fault;
  real peak;
  real expected;
  real miss;
  longint start;
  longint limit;

  if (!$value$plusargs("diag_pair=%d", pair)) begin
    pair = 0;
  end
  if (!$value$plusargs("t_w3=%d", t_w3)) begin
    t_w3 = 4096;
  end
  read_fault_meta(pair, fault, peak);
  check(fault == "none" || fault == "open" || fault == "short",
        $sformatf("no fault kind in %s/meta.txt", channel_folder));
  check(fault == "none" || peak > 0.0,
        $sformatf("no pulse peak or round trip of pair %0d in %s/meta.txt", pair, channel_folder));
  if (errors != 0) begin
    return;
  end
  expected = peak + real'(DIAG_FFE_CURSOR);
  power_up();

  // Start both passes with the register defaults of the PGA code, start tap and threshold
  reg_write(MASTER, REG_T_W3, 32'(t_w3));
  if ($test$plusargs("role_master")) begin
    reg_write(MASTER, REG_CTRL, 32'h2);
  end
  reg_read(MASTER, REG_DIAG_CTRL, control);
  pga = int'(control[20:16]);
  reg_write(MASTER, REG_DIAG_CTRL, (control & ~32'h31) | (32'(pair) << 4) | 32'h1);
  start = cycles[MASTER];
  $display("%s: pair %0d, fault %s, training %0d clocks per pass at PGA code %0d, %s role", test_name,
           pair, fault, t_w3 * 16, pga, $test$plusargs("role_master") ? "master" : "slave");

  // Poll the completion, and check the PGA code of the pair while the diagnostic trains
  limit = 2 * (longint'(t_w3) * 16 + 8192);
  done = 1'b0;
  while (!done && cycles[MASTER] - start < limit) begin
    wait_clocks(MASTER, 4096);
    reg_read(MASTER, REG_STATUS, data);
    if (data[4:0] == 5'd9) begin
      check(int'(afe_pga_code[MASTER][pair*`ALP_PGA_W+:`ALP_PGA_W]) == pga,
            $sformatf("PGA code %0d while the diagnostic trains, register %0d",
                      afe_pga_code[MASTER][pair*`ALP_PGA_W+:`ALP_PGA_W], pga));
    end
    if ((cycles[MASTER] - start) % 32768 < 4096) begin
      $display("%s: clock %0d, state %0d", test_name, cycles[MASTER] - start, data[4:0]);
    end
    reg_read(MASTER, REG_IRQ_STATUS, data);
    done = (data & DIAG_DONE_BIT) != 0;
  end
  check(done, $sformatf("no diagnostic completion within %0d clocks", limit));
  if (!done) begin
    return;
  end
  reg_read(MASTER, REG_STATUS, data);
  check((data & DIAG_BUSY_BIT) == 0 && data[4:0] == 5'd0, "sequencer not idle after the diagnostic");

  // Compare the result with the fault of the channel model
  reg_read(MASTER, REG_DIAG_RESULT, data);
  found = data[0];
  short_seen = data[1];
  tap = int'(data[15:8]);
  amplitude = int'(data[31:16]);
  $display("%s: result after %0d clocks: found %0d, tap %0d, %s, amplitude %0d", test_name,
           cycles[MASTER] - start, found, tap, short_seen ? "short" : "open", amplitude);
  if (fault == "none") begin
    $display("%s: no fault on the cable, largest amplitude %0d", test_name, amplitude);
    check(!found, $sformatf("fault reported at tap %0d on a cable without one", tap));
  end else begin
    miss = real'(tap) - expected;
    $display("%s: %s at %.2f symbols in the channel model, located at tap %0d, off by %.2f symbols (limit %.0f)",
             test_name, fault, expected, tap, miss, DIAG_TOLERANCE);
    check(found, "no fault found");
    check(miss <= DIAG_TOLERANCE && miss >= -DIAG_TOLERANCE,
          $sformatf("located tap %0d is %.2f symbols from the channel model's fault", tap, miss));
    check(short_seen == (fault == "short"), $sformatf("%s reported as %s", fault,
                                                      short_seen ? "short" : "open"));
  end
endtask
