// PCS symbol source

`include "alp_defines.vh"

module alp_pcs_source #(
    parameter int SEED = 1
) (
    input  wire                                clk,
    input  wire                                s_pcs_tx_ready,
    output logic [`ALP_PAIRS*2*`ALP_SYM_W-1:0] s_pcs_tx_symbol,
    output logic                               s_pcs_tx_valid
);

  localparam int SYMBOLS = `ALP_PAIRS * 2;

  bit enable;
  int stall_permille;
  int illegal_permille;
  int max_level;
  longint transfers;
  longint illegal_sent;
  int unsigned state;

  initial begin
    enable = 1'b0;
    stall_permille = 0;
    illegal_permille = 0;
    max_level = 2;
    transfers = 0;
    illegal_sent = 0;
    state = SEED;
    s_pcs_tx_symbol = '0;
    s_pcs_tx_valid = 1'b0;
  end

  // Draw the next number of the source's own generator
  function automatic int unsigned draw(input int unsigned range);
    state = state * 1664525 + 1013904223;
    return (state >> 8) % range;
  endfunction

  // Offer new symbols after every edge, whatever ready was
  always @(posedge clk) begin
    logic [`ALP_PAIRS*2*`ALP_SYM_W-1:0] symbols;
    int value;

    if (s_pcs_tx_valid && s_pcs_tx_ready) begin
      transfers++;
      for (int i = 0; i < SYMBOLS; i++) begin
        value = int'($signed(s_pcs_tx_symbol[i*`ALP_SYM_W+:`ALP_SYM_W]));
        if (value < -2 || value > 2) begin
          illegal_sent++;
        end
      end
    end

    for (int i = 0; i < SYMBOLS; i++) begin
      value = int'(draw(2 * max_level + 1)) - max_level;
      if (illegal_permille > 0 && draw(1000) < illegal_permille) begin
        value = (draw(3) == 0) ? 3 : -3 - int'(draw(2));
      end
      symbols[i*`ALP_SYM_W+:`ALP_SYM_W] = value[`ALP_SYM_W-1:0];
    end
    s_pcs_tx_symbol <= symbols;
    s_pcs_tx_valid  <= enable && (draw(1000) >= stall_permille);
  end

endmodule
