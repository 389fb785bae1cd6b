// Pair deskew at the top level

localparam int STATE_READY = 7;
localparam int DESKEW_SKEW_MAX = 8;

// First restart of each end, from the sequencer status
bit deskew_watch;
int watch_state[ENDS] = '{0, 0};
int watch_reason[ENDS] = '{0, 0};
bit ready_seen[ENDS] = '{1'b0, 1'b0};
longint restart_clock[ENDS] = '{-1, -1};
int restart_reason[ENDS];
int restart_from[ENDS];

always @(negedge clk[MASTER]) begin
  int state;
  int reason;
  if (deskew_watch) begin
    for (int e = 0; e < ENDS; e++) begin
      state  = alp_probe_pkg::end_value[e][alp_probe_pkg::E_STATE];
      reason = alp_probe_pkg::end_value[e][alp_probe_pkg::E_REASON];
      if (state == STATE_READY) begin
        ready_seen[e] = 1'b1;
      end
      if (restart_clock[e] < 0 && reason != watch_reason[e]) begin
        restart_clock[e]  = cycles[MASTER];
        restart_reason[e] = reason;
        restart_from[e]   = watch_state[e];
      end
      watch_state[e]  = state;
      watch_reason[e] = reason;
    end
  end
end

// Offsets that one end's deskew must find: the symbol slot in which each pair samples the peak
// of the far end's first symbol, from the channel files and the sampling instants
task automatic expected_offsets(input int e, input int codes[`ALP_PAIRS], output int offset[`ALP_PAIRS],
                                output int skew);
  longint arrival[`ALP_PAIRS];
  longint latest;
  longint earliest;
  real slot;
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    slot = real'(alp_channel_peak(e, p) - (end_start_grid(e) + codes[p] - end_start_grid(1 - e))) / 128.0;
    arrival[p] = longint'($floor(slot + 0.5));
  end
  latest = arrival[0];
  earliest = arrival[0];
  for (int p = 1; p < `ALP_PAIRS; p++) begin
    latest = arrival[p] > latest ? arrival[p] : latest;
    earliest = arrival[p] < earliest ? arrival[p] : earliest;
  end
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    offset[p] = int'(latest - arrival[p]);
  end
  skew = int'(latest - earliest);
endtask

// Compare PAIR_STATUS.OFFSET_p of one end with the expected offsets
task automatic check_offsets(input int e, input int offset[`ALP_PAIRS]);
  logic [31:0] data;
  reg_read(e, REG_PAIR_STATUS, data);
  $display("%s: %s PAIR_STATUS 0x%08x, offsets %0d %0d %0d %0d, expected %0d %0d %0d %0d", test_name,
           e == MASTER ? "master" : "slave", data, data[19:16], data[23:20], data[27:24], data[31:28], offset[0],
           offset[1], offset[2], offset[3]);
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    check(int'(data[16+4*p+:4]) == offset[p],
          $sformatf("%s pair %0d deskew offset %0d, expected %0d", e == MASTER ? "master" : "slave", p,
                    data[16+4*p+:4], offset[p]));
  end
endtask

task automatic test_deskew_link(input int skew_wanted);
  logic [31:0] data;
  int codes[`ALP_PAIRS];
  int offset[`ALP_PAIRS];
  int skew;
  bit reached;
  longint clocks;
  longint start;
  int first;

  power_up();
  require_probe();
  check($test$plusargs("fixed_slave_phase"), "the deskew tests need +fixed_slave_phase");
  if (errors != 0) begin
    return;
  end

  // Skew that the slave will see with its fixed sampling instants
  for (int p = 0; p < `ALP_PAIRS; p++) begin
    codes[p] = g_end[SLAVE].u_afe.fixed_offset[p];
  end
  expected_offsets(SLAVE, codes, offset, skew);
  $display("%s: the slave receives pairs A to D with a skew of %0d symbols, expected offsets %0d %0d %0d %0d",
           test_name, skew, offset[0], offset[1], offset[2], offset[3]);
  check(skew == skew_wanted, $sformatf("the channel delays give a skew of %0d symbols at the slave, the test needs %0d",
                                       skew, skew_wanted));
  deskew_watch = 1'b1;
  start_link();

  if (skew_wanted <= DESKEW_SKEW_MAX) begin
    // The skew is absorbed: link, the offsets found, and every symbol delivered once and in order
    wait_link(LINK_BUDGET_CLOCKS, reached, clocks);
    for (int e = 0; e < ENDS; e++) begin
      if (restart_clock[e] >= 0) begin
        $display("%s: %s restarted at clock %0d from state %0d with reason %0d", test_name,
                 e == MASTER ? "master" : "slave", restart_clock[e], restart_from[e], restart_reason[e]);
      end
      check(restart_reason[e] != `ALP_RSN_SKEW || restart_clock[e] < 0,
            $sformatf("%s restarted on a skew failure", e == MASTER ? "master" : "slave"));
    end
    check(reached, $sformatf("no link within %0d clocks", LINK_BUDGET_CLOCKS));
    if (!reached) begin
      return;
    end
    report_link_time();
    check_offsets(SLAVE, offset);
    reg_read(MASTER, REG_LIVE_PHASE, data);
    for (int p = 0; p < `ALP_PAIRS; p++) begin
      codes[p] = int'(data[8*p+:7]);
    end
    expected_offsets(MASTER, codes, offset, skew);
    $display("%s: the master samples at phase codes %0d %0d %0d %0d, a skew of %0d symbols", test_name, codes[0],
             codes[1], codes[2], codes[3], skew);
    check_offsets(MASTER, offset);
    run_data(DATA_CLOCKS, "link with skew");
    check_levels();
  end else begin
    // The skew fails deskew in the ready state, and training restarts with the skew reason
    start = cycles[MASTER];
    while (restart_clock[MASTER] < 0 && restart_clock[SLAVE] < 0 && !(link_up[MASTER] && link_up[SLAVE])
           && cycles[MASTER] - start < LINK_BUDGET_CLOCKS) begin
      wait_clocks(MASTER, 1024);
      if ((cycles[MASTER] - start) % 32768 < 1024) begin
        $display("%s: clock %0d, master state %0d, slave state %0d", test_name, cycles[MASTER] - start,
                 watch_state[MASTER], watch_state[SLAVE]);
      end
    end
    check(!(link_up[MASTER] || link_up[SLAVE]), "link reached with a skew of 9 symbols");
    first = (restart_clock[SLAVE] >= 0 && (restart_clock[MASTER] < 0 || restart_clock[SLAVE] <= restart_clock[MASTER]))
        ? SLAVE : MASTER;
    check(restart_clock[first] >= 0, $sformatf("no restart within %0d clocks", LINK_BUDGET_CLOCKS));
    if (restart_clock[first] < 0) begin
      return;
    end
    $display("%s: first restart by the %s at clock %0d, from state %0d with reason %0d", test_name,
             first == MASTER ? "master" : "slave", restart_clock[first] - start, restart_from[first],
             restart_reason[first]);
    check(restart_from[first] == STATE_READY && restart_reason[first] == `ALP_RSN_SKEW,
          $sformatf("the first restart came from state %0d with reason %0d, not from the ready state with reason %0d",
                    restart_from[first], restart_reason[first], `ALP_RSN_SKEW));
    reg_expect(first, REG_STATUS, 32'(`ALP_RSN_SKEW) << 12, 32'hF000, 1'b0);
    reg_expect(first, REG_IRQ_STATUS, 32'h04, 32'h04, 1'b0);
  end
  deskew_watch = 1'b0;
endtask
