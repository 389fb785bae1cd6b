// Canceller tap taper

`ifndef ALP_CANC_TAPER_VH
`define ALP_CANC_TAPER_VH

// Taps per taper segment
`define ALP_CANC_SEG_TAPS    8

// Used coefficient bits per segment, 8 bits per entry with taps 0 to 7 lowest. Each state
// keeps 16 bits at the LSB of its segment, so a segment's range is that of its used bits.
`define ALP_EC_SEG_WIDTHS    {8'd5, 8'd5, 8'd5, 8'd5, 8'd5, 8'd6, 8'd6, 8'd6, 8'd7, 8'd10, 8'd10, 8'd13}
`define ALP_NEXT_SEG_WIDTHS  {8'd5, 8'd5, 8'd6, 8'd6, 8'd7}

// State bits below the used LSB that the echo canceller's filter also reads. The estimate
// sum keeps them and drops them with rounding at its register.
`define ALP_EC_FINE          1

// Update shift: one unit of error times symbol moves a used value by 2^(mu - 14)
`define ALP_CANC_STEP_SHIFT  14

`endif
