// Canceller snapshots while the banks adapt

`include "alp_canc_taper.vh"

localparam int TAG_READBACK = 300;
localparam int SNAP_RING = 64;
localparam int SNAP_PAIR = 1;
localparam int SNAP_ECHO = SNAP_PAIR;
localparam int SNAP_NEXT = `ALP_PAIRS + `ALP_NEXT_PER_PAIR * SNAP_PAIR + 1;
localparam int SNAP_EST_CLOCK = `ALP_GROUPS + `ALP_CANC_LAT;
localparam logic [8*`ALP_EC_TAPS/8-1:0] SNAP_EC_WIDTHS = `ALP_EC_SEG_WIDTHS;

// What the master's pair slice shows around one snapshot, in probe log clocks
bit snap_watch;
longint snap_log_clock;
longint snap_first;
int snap_clocks;
int snap_select_wrong;
int snap_adapt_low;
int snap_error_nonzero;
int snap_groups;
int snap_group_wrong;
longint snap_capture_clock[`ALP_GROUPS];
int snap_capture_word[`ALP_GROUPS][`ALP_XFER_LANES];
int snap_line[`ALP_LINE_SYMS];
int snap_estimate[2];
bit snap_estimate_seen;
int snap_head_even[SNAP_RING];
int snap_head_odd[SNAP_RING];
int snap_grp_ring[SNAP_RING];
int snap_select_expected;
int snap_adapt_index;
int snap_sel_index;
int snap_op_index;

// Index of a pair slice control in the probe's name list
function automatic int snap_control(input string name);
  string names;
  int index;
  int start;
  names = {alp_probe_pkg::control_names[MASTER][SNAP_PAIR], " "};
  index = 0;
  start = 0;
  for (int i = 0; i < names.len(); i++) begin
    if (names.getc(i) == " ") begin
      if (i > start) begin
        if (names.substr(start, i - 1) == name) begin
          return index;
        end
        index++;
      end
      start = i + 1;
    end
  end
  return -1;
endfunction

// Number each clock as its record in the probe log. The testbench's cycle count can differ from that
// number by one from run to run, so take the log writer's count at the rising edge, where it is stable.
always @(posedge clk[MASTER]) begin
`ifdef ALP_PROBE
  snap_log_clock <= longint'(u_probe_log.clock_count[MASTER]);
`else
  snap_log_clock <= cycles[MASTER];
`endif
end

function automatic longint snap_clock();
  return snap_log_clock;
endfunction

always @(negedge clk[MASTER]) begin
  longint clock;
  int group;
  int select;
  int slot;
  if (snap_watch) begin
    clock = snap_clock();
    snap_head_even[clock%SNAP_RING] = alp_probe_pkg::pair_value[MASTER][SNAP_PAIR][alp_probe_pkg::F_LINE];
    snap_head_odd[clock%SNAP_RING] = alp_probe_pkg::pair_value[MASTER][SNAP_PAIR][alp_probe_pkg::F_LINE+1];
    snap_grp_ring[clock%SNAP_RING] = alp_probe_pkg::end_value[MASTER][alp_probe_pkg::E_GRP_PHASE];

    // Note the snapshot clocks and the adaptation in them
    select = alp_probe_pkg::control_value[MASTER][SNAP_PAIR][snap_sel_index];
    if (alp_probe_pkg::control_value[MASTER][SNAP_PAIR][snap_op_index] != 0 && select != 0) begin
      if (snap_clocks == 0) begin
        snap_first = clock;
      end
      snap_clocks++;
      if (select != snap_select_expected || clock - snap_first >= `ALP_GROUPS) begin
        snap_select_wrong++;
      end
      if (alp_probe_pkg::control_value[MASTER][SNAP_PAIR][snap_adapt_index] == 0) begin
        snap_adapt_low++;
      end
      for (int s = 0; s < 2; s++) begin
        if (alp_probe_pkg::pair_value[MASTER][SNAP_PAIR][alp_probe_pkg::F_CANC_ERR+s] != 0) begin
          snap_error_nonzero++;
        end
      end
    end

    // Keep the capture bus words by group
    if (alp_probe_pkg::capture_valid[MASTER][SNAP_PAIR]) begin
      group = alp_probe_pkg::capture_group[MASTER][SNAP_PAIR];
      snap_groups++;
      snap_capture_clock[group] = clock;
      if (group != snap_grp_ring[(clock-1)%SNAP_RING]) begin
        snap_group_wrong++;
      end
      for (int l = 0; l < `ALP_XFER_LANES; l++) begin
        snap_capture_word[group][l] = alp_probe_pkg::capture_word[MASTER][SNAP_PAIR][l];
      end
    end

    // Keep the line after the last snapshot slot and the estimate that it feeds
    if (snap_clocks > 0 && clock == snap_first + `ALP_GROUPS) begin
      for (int i = 0; i < `ALP_LINE_SYMS / 2; i++) begin
        slot = int'((clock - i) % SNAP_RING);
        snap_line[2*i] = snap_head_odd[slot];
        snap_line[2*i+1] = snap_head_even[slot];
      end
    end
    if (snap_clocks > 0 && clock == snap_first + SNAP_EST_CLOCK) begin
      snap_estimate[0] = alp_probe_pkg::pair_value[MASTER][SNAP_PAIR][alp_probe_pkg::F_EC_EST];
      snap_estimate[1] = alp_probe_pkg::pair_value[MASTER][SNAP_PAIR][alp_probe_pkg::F_EC_EST+1];
      snap_estimate_seen = 1'b1;
    end
  end
end

// Echo estimate of one symbol from bank states
function automatic int snap_echo_estimate(input int states[96], input int line[`ALP_LINE_SYMS], input int odd);
  longint sum;
  int width;
  int read;
  sum = 1;
  for (int k = 0; k < `ALP_EC_TAPS; k++) begin
    width = int'(SNAP_EC_WIDTHS[8*(k/`ALP_CANC_SEG_TAPS)+:8]);
    read = states[k] >>> (16 - width - `ALP_EC_FINE);
    sum += longint'(read) * longint'(line[k+1-odd]);
  end
  sum = sum >>> 1;
  if (sum > 32767) begin
    sum = 32767;
  end else if (sum < -32768) begin
    sum = -32768;
  end
  return int'(sum);
endfunction

// Snapshot one canceller of the pair, read it back and check it against the probe points
task automatic snap_take(input int filter, output int words[96], output longint first);
  logic [31:0] status;
  logic [31:0] data;
  logic [31:0] valid_before;
  logic [31:0] valid_after;
  logic [31:0] irq_status;
  int taps;
  int mismatches;
  int estimate;
  int state_before;
  int gear_before;
  bit echo;

  echo = filter < `ALP_PAIRS;
  taps = echo ? `ALP_EC_TAPS : `ALP_NEXT_TAPS;
  snap_select_expected = echo ? 1 : 2 << (filter - `ALP_PAIRS - `ALP_NEXT_PER_PAIR * SNAP_PAIR);
  snap_adapt_index = snap_control(echo ? "ec_adapt" : "next_adapt");
  snap_clocks = 0;
  snap_select_wrong = 0;
  snap_adapt_low = 0;
  snap_error_nonzero = 0;
  snap_groups = 0;
  snap_group_wrong = 0;
  snap_estimate_seen = 1'b0;
  for (int g = 0; g < `ALP_GROUPS; g++) begin
    snap_capture_clock[g] = -1;
  end
  reg_read(MASTER, REG_STATUS, data);
  state_before = int'(data[4:0]);
  gear_before = int'(data[9:8]);
  check(state_before == STATE_W3, $sformatf("filter %0d: master in state %0d, not W3", filter, state_before));
  check(gear_before < 3, $sformatf("filter %0d: master in gear %0d, not an acquisition gear", filter, gear_before));
  reg_read(MASTER, REG_BANK_VALID, valid_before);
  check(valid_before[filter], $sformatf("filter %0d: bank valid bit low before the snapshot", filter));

  // Request the snapshot, wait for it and read every word
  reg_write(MASTER, REG_COEF_CMD, 32'h80000000 | (32'(OP_SNAPSHOT) << 8) | 32'(filter));
  wait_coef_done(MASTER, 20, status);
  check(status[3:0] == 4'b0010, $sformatf("filter %0d: COEF_STATUS 0x%0x after the snapshot", filter, status[3:0]));
  reg_read(MASTER, REG_IRQ_STATUS, irq_status);
  check(irq_status[3] && !irq_status[4], $sformatf("filter %0d: IRQ_STATUS 0x%02x after the snapshot", filter,
                                                  irq_status[7:0]));
  reg_write(MASTER, REG_IRQ_STATUS, 32'h18);
  reg_write(MASTER, REG_COEF_ADDR, 32'd0);
  for (int k = 0; k < 96; k++) begin
    reg_read(MASTER, REG_COEF_DATA, data);
    check(data[31:16] == 16'h0, $sformatf("filter %0d word %0d: bits 31:16 read 0x%04x", filter, k, data[31:16]));
    words[k] = int'($signed(data[15:0]));
  end
  reg_read(MASTER, REG_BANK_VALID, valid_after);
  check(valid_after == valid_before, $sformatf("filter %0d: BANK_VALID 0x%06x before the snapshot, 0x%06x after",
                                               filter, valid_before[23:0], valid_after[23:0]));
  first = snap_first;

  // Check the transfer clocks and the adaptation in them
  check(snap_clocks == `ALP_GROUPS && snap_select_wrong == 0,
        $sformatf("filter %0d: %0d snapshot clocks, %0d of them out of order or with another bank selected", filter,
                  snap_clocks, snap_select_wrong));
  check(snap_adapt_low == 0,
        $sformatf("filter %0d: adaptation low in %0d of the snapshot clocks", filter, snap_adapt_low));
  check(snap_groups == `ALP_GROUPS && snap_group_wrong == 0,
        $sformatf("filter %0d: %0d captured groups, %0d with another group than grp_phase", filter, snap_groups,
                  snap_group_wrong));
  for (int g = 0; g < `ALP_GROUPS; g++) begin
    check(snap_capture_clock[g] > first && snap_capture_clock[g] <= first + `ALP_GROUPS,
          $sformatf("filter %0d: group %0d captured at clock %0d, snapshot from clock %0d", filter, g,
                    snap_capture_clock[g], first));
  end

  // Compare each word read back with its lane on the capture bus
  mismatches = 0;
  for (int k = 0; k < 96; k++) begin
    if (k < taps ? words[k] != snap_capture_word[k%`ALP_GROUPS][k/`ALP_GROUPS] : words[k] != 0) begin
      if (mismatches == 0) begin
        $display("FAIL: filter %0d word %0d reads %0d, expected %0d", filter, k, words[k],
                 k < taps ? snap_capture_word[k%`ALP_GROUPS][k/`ALP_GROUPS] : 0);
      end
      mismatches++;
    end
  end
  check(mismatches == 0, $sformatf("filter %0d: %0d words read back differ from the capture bus", filter, mismatches));

  // Recompute the first echo estimate that uses the bank with the last slot written
  if (echo) begin
    check(snap_estimate_seen, $sformatf("filter %0d: no estimate recorded after the snapshot", filter));
    for (int s = 0; s < 2 && snap_estimate_seen; s++) begin
      estimate = snap_echo_estimate(words, snap_line, s);
      check(estimate == snap_estimate[s],
            $sformatf("filter %0d: %s estimate %0d in clock %0d, the words read back give %0d", filter,
                      s == 0 ? "even" : "odd", snap_estimate[s], first + SNAP_EST_CLOCK, estimate));
    end
  end
  $display("%s: filter %0d (pair %0d) snapshot from clock %0d in state %0d gear %0d, %0d taps read back equal the capture bus, adaptation high in %0d of %0d snapshot clocks, canceller error nonzero in %0d of 8 symbols%s",
           test_name, filter, SNAP_PAIR, first, state_before, gear_before, taps - mismatches,
           snap_clocks - snap_adapt_low, snap_clocks, snap_error_nonzero,
           echo ? $sformatf(", echo estimate [%0d, %0d] of clock %0d equal to its sum over the words read back",
                            snap_estimate[0], snap_estimate[1], first + SNAP_EST_CLOCK) : "");
  alp_probe_pkg::write_words(MASTER, TAG_READBACK + filter, int'(first), words, 96);
endtask

task automatic test_echo_snapshot();
  int filters[2] = '{SNAP_ECHO, SNAP_NEXT};
  int offsets[3] = '{1024, 4096, 12288};
  int previous[2][96];
  int words[96];
  int changed;
  longint first;
  longint start;
  bit reached;

  power_up();
  require_probe();
  if (errors != 0) begin
    return;
  end
  snap_sel_index = snap_control("op_sel");
  snap_op_index = snap_control("op_snapshot");
  check(snap_sel_index >= 0 && snap_op_index >= 0 && snap_control("ec_adapt") >= 0 && snap_control("next_adapt") >= 0,
        "the probe names no op_sel, op_snapshot, ec_adapt or next_adapt control");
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
  $display("%s: master in forced W3 at clock %0d, snapshots of filters %0d and %0d of pair %0d", test_name,
           snap_clock(), SNAP_ECHO, SNAP_NEXT, SNAP_PAIR);
  snap_watch = 1'b1;

  // Take each bank twice in a row at every time, so that the second shows it adapting on
  for (int i = 0; i < 3; i++) begin
    while (cycles[MASTER] - start < offsets[i]) begin
      wait_clocks(MASTER, 64);
    end
    for (int j = 0; j < 4; j++) begin
      snap_take(filters[j%2], words, first);
      if (j >= 2) begin
        changed = 0;
        for (int k = 0; k < 96; k++) begin
          changed += words[k] != previous[j%2][k];
        end
        $display("%s: filter %0d, %0d taps changed between its snapshots", test_name, filters[j%2], changed);
        check(changed > 0, $sformatf("filter %0d did not change between two snapshots", filters[j%2]));
      end
      previous[j%2] = words;
    end
  end
  snap_watch = 1'b0;
endtask
