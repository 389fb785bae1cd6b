// Probe log storage and writer

package alp_probe_pkg;

  localparam int ENDS = 2;
  localparam int PAIRS = 4;
  localparam int MAX_CONTROLS = 64;
  localparam int RECORD_MAX = 256;
  localparam int VERSION = 1;
  localparam real PAM5_POWER = 32768.0;
  localparam int STATE_W3 = 5;
  localparam int STATE_LINK = 8;

  // Record kinds
  localparam int REC_TEXT = 1;
  localparam int REC_CLOCK = 2;
  localparam int REC_CONTROL = 3;
  localparam int REC_CAPTURE = 4;
  localparam int REC_APB = 5;
  localparam int REC_WORDS = 6;
  localparam int REC_PRELOAD = 7;
  localparam int REC_TIMING = 8;

  // Fields of one pair in a clock record, each an even and odd value where two are named
  localparam int F_ADC = 0;
  localparam int F_LINE = 2;
  localparam int F_FFE_X = 4;
  localparam int F_Y = 6;
  localparam int F_EC_EST = 8;
  localparam int F_NEXT_EST = 10;
  localparam int F_DEC_SYM = 12;
  localparam int F_DEC_SOFT = 14;
  localparam int F_EQ_ERR = 16;
  localparam int F_CANC_ERR = 18;
  localparam int F_PGA = 20;
  localparam int F_FINE = 21;
  localparam int F_PHASE = 22;
  localparam int F_SEEN = 23;
  localparam int PAIR_FIELDS = 24;
  localparam string PAIR_FIELD_NAMES = {
    "adc_even adc_odd line_even line_odd ffe_x_even ffe_x_odd y_even y_odd ",
    "ec_est_even ec_est_odd next_est_even next_est_odd dec_sym_even dec_sym_odd ",
    "dec_soft_even dec_soft_odd eq_err_even eq_err_odd canc_err_even canc_err_odd ",
    "pga fine phase seen"
  };

  // Fields of one end in a clock record
  localparam int E_CORE_RST_N = 0;
  localparam int E_STATE = 1;
  localparam int E_GEAR = 2;
  localparam int E_REASON = 3;
  localparam int E_LINK_UP = 4;
  localparam int E_TX_MODE = 5;
  localparam int E_RX_VALID = 6;
  localparam int E_SEEN = 7;
  localparam int E_GRP_PHASE = 8;
  localparam int END_FIELDS = 9;
  localparam string END_FIELD_NAMES =
      "core_rst_n state gear reason link_up tx_mode rx_valid seen grp_phase";

  // Fields of one end in a timing record: the ports of alp_timing and the acquisition settings
  localparam int T_SEEN = 0;
  localparam int T_ROLE_MASTER = 1;
  localparam int T_MODE_100TX = 2;
  localparam int T_RX_PAIR = 3;
  localparam int T_TILT = 4;
  localparam int T_KP = 8;
  localparam int T_KI = 9;
  localparam int T_KO = 10;
  localparam int T_KA = 11;
  localparam int T_LOOP_RUN = 12;
  localparam int T_LOOP_HOLD = 13;
  localparam int T_COMMON_MASK = 14;
  localparam int T_OFFSET_RUN = 15;
  localparam int T_PAIR_START = 16;
  localparam int T_PAIR_RETRY = 17;
  localparam int T_ENERGY_DET = 18;
  localparam int T_HELD_LOAD = 19;
  localparam int T_HELD_PHASE = 20;
  localparam int T_HELD_FREQ = 21;
  localparam int T_PHASE_CODE = 22;
  localparam int T_CODE_WALKING = 23;
  localparam int T_LOOP_FREQ = 24;
  localparam int T_SAT_EVENT = 25;
  localparam int T_ACQ_STATUS = 26;
  localparam int T_ACQ_LOG2 = 27;
  localparam int T_ACQ_ZERO_BAND = 28;
  localparam int T_ACQ_RETRIES = 29;
  localparam int T_ACQ_DD_WINDOWS = 30;
  localparam int T_ACQ_CHECK = 31;
  localparam int T_GEAR_KO = 32;
  localparam int T_GEAR_MANUAL = 33;
  localparam int T_GEAR_FORCE = 34;
  localparam int T_ERR_SHIFT_GEAR = 35;
  localparam int T_GEAR_WORD = 36;
  localparam int T_T_ACQ = 40;
  localparam int T_LOOP_CLEAR = 41;
  localparam int T_CURSOR_HOLD = 42;
  localparam int TIMING_FIELDS = 43;
  localparam string TIMING_FIELD_NAMES = {
    "seen role_master mode_100tx rx_pair tilt_a tilt_b tilt_c tilt_d kp ki ko ka ",
    "loop_run loop_hold common_mask offset_run pair_start pair_retry energy_det ",
    "held_load held_phase held_freq phase_code code_walking loop_freq sat_event ",
    "acq_status acq_log2 acq_zero_band acq_retries acq_dd_windows acq_check ",
    "gear_ko gear_manual gear_force err_shift_gear gear_0 gear_1 gear_2 gear_3 t_acq loop_clear cursor_hold"
  };
  localparam int SEEN_TIMING = 1;
  localparam int SEEN_ACQ = 2;

  // Bits of the seen field: which probe points delivered a value in this build
  localparam int SEEN_SLICE = 1;
  localparam int SEEN_FFE = 2;
  localparam int SEEN_EC = 4;
  localparam int SEEN_NEXT = 8;
  localparam int SEEN_DFE = 16;
  localparam int SEEN_CANC_ERR = 32;
  localparam int SEEN_SEQ = 1;

  import "DPI-C" function int alp_probe_open(input string path);
  import "DPI-C" function void alp_probe_close();
  import "DPI-C" function void alp_probe_record(
    input int kind,
    input int end_index,
    input int count,
    input int values[RECORD_MAX]
  );
  import "DPI-C" function void alp_probe_text(
    input int end_index,
    input string text
  );

  bit enabled;
  bit bound;
  int pair_value[ENDS][PAIRS][PAIR_FIELDS];
  int end_value[ENDS][END_FIELDS];
  int timing_value[ENDS][TIMING_FIELDS];
  int control_value[ENDS][PAIRS][MAX_CONTROLS];
  int control_count[ENDS][PAIRS];
  bit control_dirty[ENDS][PAIRS];
  string control_names[ENDS][PAIRS];
  string slice_path[ENDS][PAIRS];
  int field_width[ENDS][PAIRS][PAIR_FIELDS];
  bit capture_valid[ENDS][PAIRS];
  int capture_group[ENDS][PAIRS];
  int capture_word[ENDS][PAIRS][24];
  bit preload_valid[ENDS][PAIRS];
  int preload_select[ENDS][PAIRS];
  int preload_group[ENDS][PAIRS];
  int preload_word[ENDS][PAIRS][24];

  // Running statistics that the tests read and clear
  longint stat_clocks[ENDS];
  longint stat_err_square[ENDS][PAIRS];
  longint stat_err_count[ENDS][PAIRS];
  longint stat_adc_clip[ENDS][PAIRS];
  longint stat_ffe_x_full[ENDS][PAIRS];
  longint stat_adc_clip_late[ENDS][PAIRS];
  longint stat_ffe_x_full_link[ENDS][PAIRS];
  longint state_entry[ENDS][32];
  longint first_entry[ENDS][32];
  int last_state[ENDS];

  // End index of a hierarchical path inside the testbench
  function automatic int end_of_path(input string path);
    for (int i = 0; i + 7 < path.len(); i++) begin
      if (path.substr(i, i + 5) == "g_end[") begin
        return path.getc(i + 6) - "0";
      end
    end
    return -1;
  endfunction

  // Path of the instance that holds a probe
  function automatic string parent_path(input string path);
    for (int i = path.len() - 1; i > 0; i--) begin
      if (path.getc(i) == ".") begin
        return path.substr(0, i - 1);
      end
    end
    return path;
  endfunction

  // Pair of a unit probe, from the slice that holds it
  function automatic int pair_of_path(input int end_index, input string path);
    string prefix;
    for (int p = 0; p < PAIRS; p++) begin
      prefix = {slice_path[end_index][p], "."};
      if (slice_path[end_index][p].len() > 0 && path.len() > prefix.len() && path.substr(
              0, prefix.len() - 1
          ) == prefix) begin
        return p;
      end
    end
    return -1;
  endfunction

  // Clear the running statistics of one end
  function automatic void clear_stats(input int end_index);
    stat_clocks[end_index] = 0;
    for (int p = 0; p < PAIRS; p++) begin
      stat_err_square[end_index][p] = 0;
      stat_err_count[end_index][p] = 0;
      stat_adc_clip[end_index][p] = 0;
      stat_ffe_x_full[end_index][p] = 0;
      stat_adc_clip_late[end_index][p] = 0;
      stat_ffe_x_full_link[end_index][p] = 0;
    end
  endfunction

  // Slicer SNR of one pair over the statistics window, in dB against the PAM-5 power
  function automatic real snr_db(input int end_index, input int pair);
    real mse;
    if (stat_err_count[end_index][pair] == 0) begin
      return 0.0;
    end
    mse = real'(stat_err_square[end_index][pair]) / real'(stat_err_count[end_index][pair]);
    if (mse <= 0.0) begin
      return 99.0;
    end
    return 10.0 * $log10(PAM5_POWER / mse);
  endfunction

  // Write a block of words that a test wants next to the clocks (preload sets, snapshots)
  function automatic void write_words(input int end_index, input int tag, input int clock,
                                      input int words[96], input int count);
    int values[RECORD_MAX];
    if (!enabled) begin
      return;
    end
    values[0] = clock;
    values[1] = tag;
    for (int i = 0; i < count && i < 96; i++) begin
      values[i+2] = words[i];
    end
    alp_probe_record(REC_WORDS, end_index, count + 2, values);
  endfunction

endpackage
