// Three-level symbol comparison by correlation

module alp_fx_compare #(
    parameter string NAME = "fx",
    parameter int WINDOW = 512,
    parameter int HISTORY = 8192,
    parameter real MIN_CORRELATION = 0.9
) (
    input wire       tx_clk,
    input int        tx_even,
    input int        tx_odd,
    input wire       tx_valid,
    input wire       rx_clk,
    input wire [2:0] rx_even,
    input wire [2:0] rx_odd,
    input wire       rx_valid
);

  // Set by the test once the receiver is in link
  bit armed;

  int sent[$];
  int received[$];
  longint sent_base;
  longint aligned_index;
  bit aligned;
  int polarity;
  int lag;
  real correlation;
  longint compared;
  longint symbol_errors;
  longint skipped;
  longint valid_drops;
  bit rx_valid_previous;

  initial begin
    armed = 1'b0;
    sent_base = 0;
    aligned = 1'b0;
    polarity = 1;
    lag = -1;
    correlation = 0.0;
    compared = 0;
    symbol_errors = 0;
    skipped = 0;
    valid_drops = 0;
    rx_valid_previous = 1'b0;
  end

  // Keep the history of sent symbols, trimmed behind the compare point
  always @(posedge tx_clk) begin
    if (tx_valid) begin
      sent.push_back(tx_even);
      sent.push_back(tx_odd);
    end
    while (sent.size() > HISTORY && (!aligned || aligned_index > sent_base + 64)) begin
      void'(sent.pop_front());
      sent_base++;
    end
  end

  // Find the lag of largest correlation over one window of received symbols
  function automatic void align();
    longint sum;
    longint best_sum;
    int best_lag;
    real energy_rx;
    real energy_tx;
    best_sum = 0;
    best_lag = -1;
    for (int offset = 0; offset + WINDOW <= sent.size(); offset++) begin
      sum = 0;
      for (int i = 0; i < WINDOW; i++) begin
        sum += received[i] * sent[offset+i];
      end
      if ((sum < 0 ? -sum : sum) > (best_sum < 0 ? -best_sum : best_sum)) begin
        best_sum = sum;
        best_lag = offset;
      end
    end
    if (best_lag < 0) begin
      return;
    end
    energy_rx = 0.0;
    energy_tx = 0.0;
    for (int i = 0; i < WINDOW; i++) begin
      energy_rx += received[i] * received[i];
      energy_tx += sent[best_lag+i] * sent[best_lag+i];
    end
    if (energy_rx == 0.0 || energy_tx == 0.0) begin
      return;
    end
    correlation = real'(best_sum) / $sqrt(energy_rx * energy_tx);
    if ((correlation < 0.0 ? -correlation : correlation) < MIN_CORRELATION) begin
      return;
    end

    // Compare the window itself at the lag found
    aligned  = 1'b1;
    lag      = best_lag;
    polarity = (correlation < 0.0) ? -1 : 1;
    for (int i = 0; i < WINDOW; i++) begin
      if (received[i] != polarity * sent[best_lag+i]) begin
        symbol_errors++;
      end
    end
    compared += WINDOW;
    aligned_index = sent_base + best_lag + WINDOW;
    $display("%s: aligned after %0d skipped symbols, correlation %.3f, polarity %0d, %0d symbols behind the newest sent",
             NAME, skipped, correlation, polarity, sent.size() - best_lag - WINDOW);
    received.delete();
  endfunction

  // Compare every received symbol once aligned
  always @(posedge rx_clk) begin
    int symbol[2];
    if (armed && rx_valid_previous && !rx_valid) begin
      valid_drops++;
    end
    rx_valid_previous = rx_valid;
    if (armed && rx_valid) begin
      symbol[0] = int'($signed(rx_even));
      symbol[1] = int'($signed(rx_odd));
      for (int s = 0; s < 2; s++) begin
        if (!aligned) begin
          received.push_back(symbol[s]);
        end else if (aligned_index - sent_base >= sent.size()) begin
          $display("FAIL: %s received a symbol before it was sent", NAME);
          symbol_errors++;
          compared++;
        end else begin
          if (symbol[s] != polarity * sent[aligned_index-sent_base]) begin
            if (symbol_errors < 10) begin
              $display("%s: symbol error at %0d, received %0d, sent %0d", NAME, compared, symbol[s],
                       polarity * sent[aligned_index-sent_base]);
            end
            symbol_errors++;
          end
          aligned_index++;
          compared++;
        end
      end
      if (!aligned && received.size() >= WINDOW) begin
        align();
        if (!aligned) begin
          for (int i = 0; i < WINDOW / 2; i++) begin
            void'(received.pop_front());
          end
          skipped += WINDOW / 2;
        end
      end
    end
  end

endmodule
