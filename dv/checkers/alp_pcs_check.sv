// PCS and reset port checker

`include "alp_defines.vh"

module alp_pcs_check (
    input wire                               clk,
    input wire                               core_rst_n,
    input wire                               apb_rst_n,
    input wire [`ALP_PAIRS*2*`ALP_SYM_W-1:0] s_pcs_tx_symbol,
    input wire                               s_pcs_tx_valid,
    input wire                               s_pcs_tx_ready,
    input wire [`ALP_PAIRS*2*`ALP_SYM_W-1:0] m_pcs_rx_symbol,
    input wire                               m_pcs_rx_valid,
    input wire                               link_up,
    input wire [`ALP_PAIRS*2*`ALP_DAC_W-1:0] afe_dac_code,
    input wire [  `ALP_PAIRS*`ALP_PGA_W-1:0] afe_pga_code,
    input wire [`ALP_PAIRS*`ALP_PHASE_W-1:0] afe_phase_code
);

  localparam int SYMBOLS = `ALP_PAIRS * 2;

  // Report whether every symbol on a bus is -2 to +2
  function automatic bit symbols_legal(input logic [`ALP_PAIRS*2*`ALP_SYM_W-1:0] bus);
    logic signed [`ALP_SYM_W-1:0] value;
    for (int i = 0; i < SYMBOLS; i++) begin
      value = bus[i*`ALP_SYM_W+:`ALP_SYM_W];
      if (value < -2 || value > 2) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // No transfer while the core is in reset
  property ready_low_in_reset;
    @(posedge clk) !core_rst_n |-> !s_pcs_tx_ready;
  endproperty

  // Outputs at their reset values after a reset edge. The phase codes walk there through a core reset, and
  // only a reset of both domains sets them at once.
  property outputs_reset;
    @(posedge clk) !core_rst_n |=> !m_pcs_rx_valid && !link_up && afe_dac_code == '0
        && afe_pga_code == {`ALP_PAIRS{`ALP_PGA_RESET}};
  endproperty

  property codes_reset;
    @(posedge clk) !core_rst_n && !apb_rst_n |=> afe_phase_code == '0;
  endproperty

  // Received symbols are legal
  property received_legal;
    @(posedge clk) disable iff (!core_rst_n) m_pcs_rx_valid |-> symbols_legal(
        m_pcs_rx_symbol
    );
  endproperty

  assert property (ready_low_in_reset)
  else $error("pcs_check: s_pcs_tx_ready high while core_rst_n is low");
  assert property (outputs_reset)
  else $error("pcs_check: an output is not at its reset value after a core reset edge");
  assert property (codes_reset)
  else $error("pcs_check: a phase code is not 0 after a reset edge of both domains");
  assert property (received_legal)
  else $error("pcs_check: illegal received symbol 0x%06x", m_pcs_rx_symbol);

  cover property (@(posedge clk) s_pcs_tx_valid && s_pcs_tx_ready);
  cover property (@(posedge clk) !s_pcs_tx_valid && s_pcs_tx_ready);
  cover property (@(posedge clk) $fell(s_pcs_tx_ready) && core_rst_n);
  cover property (@(posedge clk) $rose(m_pcs_rx_valid));

endmodule
