// Gain hold checker of one pair slice

`include "alp_defines.vh"

module alp_gain_hold_check (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   ec_adapt,
    input wire                   next_adapt,
    input wire                   agc_clear,
    input wire                   gain_hold,
    input wire                   held_load,
    input wire [ `ALP_PGA_W-1:0] pga_code,
    input wire [`ALP_FINE_W-1:0] fine_gain
);

  // Hold from the first canceller training clock until gain_hold falls at the next quiet or idle entry
  logic holding_reg;

  always @(posedge clk) begin
    if (!rst_n || agc_clear || held_load || (!gain_hold && !ec_adapt && !next_adapt)) begin
      holding_reg <= 1'b0;
    end else if (ec_adapt || next_adapt) begin
      holding_reg <= 1'b1;
    end
  end

  property gain_frozen;
    @(posedge clk) disable iff (!rst_n) holding_reg && !agc_clear && !held_load |-> $stable(
        pga_code
    ) && $stable(
        fine_gain
    );
  endproperty

  assert property (gain_frozen)
  else
    $error(
        "gain_hold_check: PGA code %0d or fine gain %0d moved after canceller training began",
        pga_code,
        fine_gain
    );

  cover property (@(posedge clk) holding_reg && agc_clear);

endmodule

bind alp_pair_slice alp_gain_hold_check u_gain_hold_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .ec_adapt  (ec_adapt),
    .next_adapt(next_adapt),
    .agc_clear (agc_clear),
    .gain_hold (gain_hold),
    .held_load (held_load),
    .pga_code  (pga_code),
    .fine_gain (fine_gain)
);
