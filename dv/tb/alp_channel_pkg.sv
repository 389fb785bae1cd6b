// Channel DPI imports

package alp_channel_pkg;

  localparam int GRID_PER_SYMBOL = 128;
  localparam longint GRID_FS = 62500;
  localparam longint CLOCK_FS = 16000000;
  localparam int PROBE_OFF = 0;
  localparam int PROBE_TIME = 1;
  localparam int PROBE_CONSTANT = 2;

  import "DPI-C" function int alp_channel_open(
    input string folder,
    input int seed,
    input real noise_scale
  );

  import "DPI-C" function void alp_channel_probe(
    input int  mode,
    input real value
  );

  import "DPI-C" function void alp_channel_dac(
    input int end_index,
    input int pair,
    input longint grid,
    input int code
  );

  import "DPI-C" function void alp_channel_last_dac(
    input int end_index,
    input int pair,
    output longint grid,
    output int code
  );

  import "DPI-C" function real alp_channel_sample(
    input int end_index,
    input int pair,
    input longint grid
  );

  import "DPI-C" function int alp_channel_best_phase(
    input int end_index,
    input int pair
  );

  import "DPI-C" function void alp_channel_delay(
    input int pair,
    input int symbols
  );

  import "DPI-C" function void alp_channel_delay_grid(
    input int pair,
    input int grid
  );

  import "DPI-C" function int alp_channel_switch(input string folder);

  import "DPI-C" function void alp_channel_cut(
    input int cut,
    input longint grid
  );

  import "DPI-C" function longint alp_channel_peak(
    input int end_index,
    input int pair
  );

  // Round a time in femtoseconds to the channel grid
  function automatic longint grid_of(input longint time_fs);
    return (time_fs + GRID_FS / 2) / GRID_FS;
  endfunction

endpackage
