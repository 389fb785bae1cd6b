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
    input wire                   pga_manual_en,
    input wire [ `ALP_PGA_W-1:0] pga_manual,
    input wire [ `ALP_PGA_W-1:0] pga_code,
    input wire [`ALP_FINE_W-1:0] fine_gain
);

  // Hold from the first canceller training clock until gain_hold falls at the next quiet or idle entry.
  // The flag is registered because the AGC's own code of a clock follows gain_hold of the clock before.
  logic holding_reg;
  logic holding_next;

  always @(*) begin
    if (!rst_n || agc_clear || held_load || (!gain_hold && !ec_adapt && !next_adapt)) begin
      holding_next = 1'b0;
    end else begin
      holding_next = holding_reg || ec_adapt || next_adapt;
    end
  end

  always @(posedge clk) begin
    holding_reg <= holding_next;
  end

  // Keep the AGC's own code, seen in the last clock without a manual code in this hold
  logic                  agc_known_reg;
  logic [`ALP_PGA_W-1:0] agc_code_reg;

  always @(posedge clk) begin
    agc_known_reg <= holding_next && (agc_known_reg || !pga_manual_en);
    if (!pga_manual_en) begin
      agc_code_reg <= pga_code;
    end
  end

  // A manual code overrides the held code at once, and the held code returns when it is cleared
  property gain_frozen;
    @(posedge clk) disable iff (!rst_n) holding_reg && !agc_clear && !held_load |-> $stable(
        fine_gain
    ) && (pga_manual_en ? pga_code == pga_manual : !agc_known_reg || pga_code == agc_code_reg);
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
    .clk          (clk),
    .rst_n        (rst_n),
    .ec_adapt     (ec_adapt),
    .next_adapt   (next_adapt),
    .agc_clear    (agc_clear),
    .gain_hold    (gain_hold),
    .held_load    (held_load),
    .pga_manual_en(cfg_pga_manual_en),
    .pga_manual   (cfg_pga_manual),
    .pga_code     (pga_code),
    .fine_gain    (fine_gain)
);
