// Near-end digital loopback

// Clocks from a PCS transfer to its symbols on the receive output in loopback: DAC codes two
// clocks after the transfer, three clocks of converter control, three of FFE, one more for the
// cursor at FFE tap 2 (FFE_INIT.CURSOR), three of DFE and slicer, and one of deskew at offset 0
localparam int LOOPBACK_LATENCY = 13;
localparam int LOOPBACK_SEARCH = 40;
localparam int LOOPBACK_SEARCH_CLOCKS = 64;
localparam int LOOPBACK_SETTLE = 16384;
localparam int LOOPBACK_CLOCKS = 32768;
localparam int LOOPBACK_VALID_WAIT = 8192;
// FFE cursor gains that bring a looped-back level of 72 ADC LSB per symbol unit (twice the DAC
// code of the default taps) to one level step at the slicer: 128 at five levels, 256 for the
// -1 to +1 levels of 100BASE-TX on the three-level slicer
localparam logic [31:0] LOOPBACK_FFE_INIT = 32'h00020E39;
localparam logic [31:0] LOOPBACK_FFE_INIT_100TX = 32'h00021C72;

// One symbol of a pair from a two-symbol bus, as the transmitter sends it
function automatic int line_symbol(input logic [SYM_BUS_W-1:0] bus, input int pair, input int slot,
                                   input int max_level);
  int value;
  value = int'($signed(bus[(2*pair+slot)*`ALP_SYM_W+:`ALP_SYM_W]));
  return (value < -max_level || value > max_level) ? 0 : value;
endfunction

task automatic test_loopback(input bit mode_100tx);
  logic [31:0] data;
  logic [31:0] control;
  logic [SYM_BUS_W-1:0] sent[longint];
  bit reached;
  int pairs;
  int max_level;
  int hits[LOOPBACK_SEARCH];
  int best;
  int dac_nonzero;
  longint link_clock;
  longint first_valid;
  longint now;
  longint valid_clocks;
  longint compared;
  longint symbol_errors;
  longint settle_errors;
  longint missing;

  power_up();
  pairs = mode_100tx ? 1 : `ALP_PAIRS;
  max_level = mode_100tx ? 1 : 2;
  reg_read(MASTER, REG_BUILD, data);
  if (mode_100tx && !data[0]) begin
    check(1'b0, "100BASE-TX loopback needs build T, build with dv/tb/run.sh probe_t");
    return;
  end
  $display("%s: build %s, %s loopback", test_name, data[0] ? "T" : "G",
           mode_100tx ? "100BASE-TX" : "gigabit");

  // Offer PCS symbols with stalls, loop the DAC codes back and hold the sequencer in link
  g_end[MASTER].u_pcs_source.max_level = max_level;
  g_end[MASTER].u_pcs_source.stall_permille = 100;
  g_end[MASTER].u_pcs_source.enable = 1'b1;
  control = 32'h103;
  if (mode_100tx) begin
    control |= 32'h20;
  end else begin
    control |= 32'h40;
  end
  reg_write(MASTER, REG_T_QUIET, 32'd64);
  reg_write(MASTER, REG_FFE_INIT, mode_100tx ? LOOPBACK_FFE_INIT_100TX : LOOPBACK_FFE_INIT);
  reg_write(MASTER, REG_FORCE, 32'h51);
  reg_write(MASTER, REG_CTRL, control);
  wait_state(MASTER, STATE_LINK, 4000, reached);
  check(reached, "forced link not reached within 4000 clocks");
  if (!reached) begin
    return;
  end
  link_clock = cycles[MASTER];
  $display("%s: forced link at clock %0d with CTRL 0x%03x", test_name, link_clock, control);

  // Record what is sent and compare what comes back, first searching the latency. The line was
  // silent before the link entry.
  for (int k = 0; k <= 2 * LOOPBACK_SEARCH; k++) begin
    sent[link_clock-k] = '0;
  end
  foreach (hits[i]) begin
    hits[i] = 0;
  end
  first_valid = -1;
  valid_clocks = 0;
  compared = 0;
  symbol_errors = 0;
  settle_errors = 0;
  missing = 0;
  dac_nonzero = 0;
  while (1) begin
    @(negedge clk[MASTER]);
    now = cycles[MASTER];
    sent[now] = (s_pcs_tx_ready[MASTER] && s_pcs_tx_valid[MASTER]) ? s_pcs_tx_symbol[MASTER] : '0;
    if (sent.exists(now - 2 * LOOPBACK_SEARCH)) begin
      sent.delete(now - 2 * LOOPBACK_SEARCH);
    end
    if (mode_100tx && afe_dac_code[MASTER][DAC_BUS_W-1:2*`ALP_DAC_W] != '0) begin
      dac_nonzero++;
    end
    if (m_pcs_rx_valid[MASTER]) begin
      if (first_valid < 0) begin
        first_valid = now;
        $display("%s: receive valid rose %0d clocks after the link entry", test_name, now - link_clock);
      end
      valid_clocks++;
      if (now - first_valid < LOOPBACK_SEARCH_CLOCKS) begin
        for (int latency = 0; latency < LOOPBACK_SEARCH; latency++) begin
          if (sent.exists(now - latency)) begin
            reached = 1'b1;
            for (int p = 0; p < pairs; p++) begin
              for (int s = 0; s < 2; s++) begin
                if (line_symbol(m_pcs_rx_symbol[MASTER], p, s, 2) !=
                    line_symbol(sent[now-latency], p, s, max_level)) begin
                  reached = 1'b0;
                end
              end
            end
            hits[latency] += int'(reached);
          end
        end
      end
      if (!sent.exists(now - LOOPBACK_LATENCY)) begin
        missing++;
      end else begin
        for (int p = 0; p < pairs; p++) begin
          for (int s = 0; s < 2; s++) begin
            if (line_symbol(m_pcs_rx_symbol[MASTER], p, s, 2) !=
                line_symbol(sent[now-LOOPBACK_LATENCY], p, s, max_level)) begin
              if (now - first_valid < LOOPBACK_SETTLE) begin
                settle_errors++;
              end else begin
                if (symbol_errors < 8) begin
                  $display("%s: clock %0d pair %0d slot %0d received %0d, sent %0d", test_name, now, p, s,
                           line_symbol(m_pcs_rx_symbol[MASTER], p, s, 2),
                           line_symbol(sent[now-LOOPBACK_LATENCY], p, s, max_level));
                end
                symbol_errors++;
              end
            end
            if (now - first_valid >= LOOPBACK_SETTLE) begin
              compared++;
            end
          end
        end
      end
      if ((now - first_valid) % 8192 == 8191) begin
        $display("%s: %0d clocks of valid output, %0d symbol errors while settling, %0d after", test_name,
                 now - first_valid + 1, settle_errors, symbol_errors);
      end
    end
    if (first_valid < 0 && now - link_clock > LOOPBACK_VALID_WAIT) begin
      break;
    end
    if (first_valid >= 0 && now - first_valid >= LOOPBACK_SETTLE + LOOPBACK_CLOCKS) begin
      break;
    end
  end

  // Report the latency found against the specified one
  check(first_valid >= 0, $sformatf("receive valid never rose within %0d clocks of the forced link",
                                    LOOPBACK_VALID_WAIT));
  if (first_valid < 0) begin
    reg_read(MASTER, REG_STATUS, data);
    $display("%s: STATUS 0x%08x", test_name, data);
    reg_read(MASTER, REG_PAIR_STATUS, data);
    $display("%s: PAIR_STATUS 0x%08x", test_name, data);
    return;
  end
  best = 0;
  for (int latency = 1; latency < LOOPBACK_SEARCH; latency++) begin
    if (hits[latency] > hits[best]) begin
      best = latency;
    end
  end
  $display("%s: best latency over the first %0d valid clocks %0d clocks (%0d matching clocks), specified %0d",
           test_name, LOOPBACK_SEARCH_CLOCKS, best, hits[best], LOOPBACK_LATENCY);
  $display("%s: %0d valid clocks, %0d symbols compared after %0d clocks of settling, %0d symbol errors",
           test_name, valid_clocks, compared, LOOPBACK_SETTLE, symbol_errors);
  check(valid_clocks == now - first_valid + 1,
        $sformatf("receive valid low in %0d clocks after it rose", now - first_valid + 1 - valid_clocks));
  check(missing == 0, $sformatf("%0d valid clocks without a recorded line clock", missing));
  check(compared >= 65536 * pairs, "fewer than 2^16 symbols per pair compared");
  check(symbol_errors == 0, $sformatf("%0d symbol errors in loopback after settling", symbol_errors));
  if (mode_100tx) begin
    check(dac_nonzero == 0, $sformatf("%0d clocks with DAC codes on pairs B to D in 100BASE-TX mode",
                                      dac_nonzero));
  end
  reg_write(MASTER, REG_CTRL, 32'h40);
endtask
