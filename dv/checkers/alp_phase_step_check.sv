// Phase code step checker

`include "alp_defines.vh"

module alp_phase_step_check #(
    parameter bit REPORT = 1'b1
) (
    input wire                                clk,
    input wire                                core_rst_n,
    input wire                                apb_rst_n,
    input wire [`ALP_PAIRS*`ALP_PHASE_W-1:0] afe_phase_code
);

  int violations = 0;

  // At most one step per clock on every pair, a wrap and a core reset included. Only a reset of both
  // domains at once, as at power-up, returns the codes to their reset value in one clock.
  wire  full_reset = !core_rst_n && !apb_rst_n;
  logic full_reset_previous;

  always @(posedge clk) begin
    full_reset_previous <= full_reset;
  end

  for (genvar p = 0; p < `ALP_PAIRS; p++) begin : g_pair
    wire [`ALP_PHASE_W-1:0] code = afe_phase_code[p*`ALP_PHASE_W+:`ALP_PHASE_W];
    logic [`ALP_PHASE_W-1:0] code_previous;
    wire [`ALP_PHASE_W-1:0] forward = code - code_previous;
    wire one_step = (forward == 0) || (forward == 1) || (forward == {`ALP_PHASE_W{1'b1}});

    always @(posedge clk) begin
      code_previous <= code;
    end

    assert property (@(posedge clk) !full_reset && !full_reset_previous |-> one_step)
    else begin
      violations++;
      if (REPORT) begin
        $error("phase_step_check: pair %0d code moved from %0d to %0d in one clock", p, code_previous, code);
      end
    end

    cover property (@(posedge clk) core_rst_n && !full_reset_previous && code_previous == 7'd127 && code == 7'd0);
    cover property (@(posedge clk) core_rst_n && !full_reset_previous && code_previous == 7'd0 && code == 7'd127);
  end

endmodule
