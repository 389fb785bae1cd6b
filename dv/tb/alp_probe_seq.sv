// Probe of the sequencer status of one end

module alp_probe_seq (
    input wire       clk,
    input wire [4:0] state,
    input wire [1:0] gear,
    input wire [3:0] reason,
    input wire       link_up,
    input wire [1:0] tx_mode
);

  import alp_probe_pkg::*;

  int end_index;

  initial begin
    end_index = end_of_path($sformatf("%m"));
  end

  // Take the values of the clock that ends at this edge
  always @(posedge clk) begin
    if (end_index >= 0) begin
      end_value[end_index][E_STATE] = int'(state);
      end_value[end_index][E_GEAR] = int'(gear);
      end_value[end_index][E_REASON] = int'(reason);
      end_value[end_index][E_LINK_UP] = int'(link_up);
      end_value[end_index][E_TX_MODE] = int'(tx_mode);
      end_value[end_index][E_SEEN] |= SEEN_SEQ;
    end
  end

endmodule
