// DFE coefficient format

`ifndef ALP_DFE_TAPER_VH
`define ALP_DFE_TAPER_VH

// Coefficient bits below the quarter slicer unit of the DFE input, so the LSB is 1/64 slicer unit
`define ALP_DFE_C_FRAC       4

// Used coefficient bits of the taps of each lane, 8 bits per entry with lane 0 (taps 0 to 3)
// lowest. Every tap keeps the LSB of the format, so a narrow lane has a smaller range.
`define ALP_DFE_SEG_WIDTHS   {8'd12, 8'd12, 8'd12, 8'd16}

`endif
