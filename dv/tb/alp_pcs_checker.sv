// PCS symbol checker

`include "alp_defines.vh"

module alp_pcs_checker #(
    parameter string NAME = "pcs",
    parameter int MATCH_SYMBOLS = 64,
    parameter int SEARCH_LIMIT = 8192
) (
    input wire                               tx_clk,
    input wire [`ALP_PAIRS*2*`ALP_SYM_W-1:0] tx_symbol,
    input wire                               tx_valid,
    input wire                               tx_ready,
    input wire                               rx_clk,
    input wire [`ALP_PAIRS*2*`ALP_SYM_W-1:0] rx_symbol,
    input wire                               rx_valid
);

  localparam int WORD_W = `ALP_PAIRS * `ALP_SYM_W;

  // One word holds the four pairs' symbols of one symbol period
  logic [WORD_W-1:0] sent[$];
  logic [WORD_W-1:0] received[$];
  longint sent_base;
  longint aligned_index;
  bit aligned;
  longint compared;
  longint symbol_errors;
  longint skipped;
  int alignments;
  bit rx_valid_previous;

  // Set by a test while the far end is reset in link; cleared when this end leaves the link
  bit suspend;

  initial begin
    sent_base = 0;
    aligned = 1'b0;
    compared = 0;
    symbol_errors = 0;
    skipped = 0;
    alignments = 0;
    rx_valid_previous = 1'b0;
    suspend = 1'b0;
  end

  // Pick one symbol period out of a two-symbol bus, illegal codes sent as 0
  function automatic logic [WORD_W-1:0] period_word(input logic [`ALP_PAIRS*2*`ALP_SYM_W-1:0] bus,
                                                    input int slot, input bit legalize);
    logic [WORD_W-1:0] word;
    logic signed [`ALP_SYM_W-1:0] value;
    for (int p = 0; p < `ALP_PAIRS; p++) begin
      value = bus[(2*p+slot)*`ALP_SYM_W+:`ALP_SYM_W];
      if (legalize && (value < -2 || value > 2)) begin
        value = '0;
      end
      word[p*`ALP_SYM_W+:`ALP_SYM_W] = value;
    end
    return word;
  endfunction

  // Record what went on the line in every clock with ready high
  always @(posedge tx_clk) begin
    if (tx_ready) begin
      for (int s = 0; s < 2; s++) begin
        sent.push_back(tx_valid ? period_word(tx_symbol, s, 1'b1) : '0);
      end
    end
    while (sent.size() > SEARCH_LIMIT && (!aligned || aligned_index > sent_base + 64)) begin
      void'(sent.pop_front());
      sent_base++;
    end
  end

  // Find the alignment once, then compare every symbol
  always @(posedge rx_clk) begin
    logic [WORD_W-1:0] expected;
    bit match;

    if (!rx_valid && rx_valid_previous) begin
      aligned = 1'b0;
      received.delete();
    end
    rx_valid_previous = rx_valid;

    // Skip what this end decides from a far end that has gone silent, until it drops the link
    if (!rx_valid) begin
      suspend = 1'b0;
    end

    if (rx_valid && !suspend) begin
      for (int s = 0; s < 2; s++) begin
        if (aligned) begin
          if (aligned_index - sent_base >= sent.size()) begin
            $display("FAIL: %s received a symbol before it was sent", NAME);
            symbol_errors++;
          end else begin
            expected = sent[aligned_index-sent_base];
            if (period_word(rx_symbol, s, 1'b0) != expected) begin
              if (symbol_errors < 10) begin
                $display("%s: symbol error at %0d, received 0x%03x, sent 0x%03x", NAME, compared,
                         period_word(rx_symbol, s, 1'b0), expected);
              end
              symbol_errors++;
            end
          end
          aligned_index++;
          compared++;
        end else begin
          received.push_back(period_word(rx_symbol, s, 1'b0));
        end
      end
    end

    if (!aligned && received.size() >= MATCH_SYMBOLS) begin
      for (int offset = 0; offset + received.size() <= sent.size() && !aligned; offset++) begin
        match = 1'b1;
        for (int i = 0; i < received.size() && match; i++) begin
          match = (sent[offset+i] == received[i]);
        end
        if (match) begin
          aligned = 1'b1;
          alignments++;
          aligned_index = sent_base + offset + received.size();
          compared += received.size();
          $display("%s: aligned at sent symbol %0d after %0d skipped symbols", NAME,
                   sent_base + offset, skipped);
          received.delete();
        end
      end
      if (!aligned) begin
        void'(received.pop_front());
        skipped++;
      end
    end
  end

endmodule
