// 100BASE-TX far-end transmitter

module alp_fx_source
  import alp_channel_pkg::*;
#(
    parameter int END_INDEX = 1,
    parameter int PAIR = 0,
    parameter longint START_FS = 6300000,
    parameter int LEVEL_CODE = 64
) (
    input  wire  run,
    input  int   offset_ppb,
    output logic clk,
    output int   level_even,
    output int   level_odd,
    output logic valid
);

  localparam longint PPB_SCALE = 1000000000;
  localparam int GROUP_BITS = 5;
  localparam int MIN_GAP_GROUPS = 24;
  localparam int PREAMBLE_NIBBLES = 14;
  localparam int MAX_FRAME_BYTES = 1518;
  localparam int MIN_FRAME_BYTES = 64;

  // Code groups of the 4B5B code, written first bit to last
  localparam logic [4:0] GROUP_I = 5'b11111;
  localparam logic [4:0] GROUP_J = 5'b11000;
  localparam logic [4:0] GROUP_K = 5'b10001;
  localparam logic [4:0] GROUP_T = 5'b01101;
  localparam logic [4:0] GROUP_R = 5'b00111;
  localparam logic [4:0] DATA_GROUP[16] = '{
      5'b11110,
      5'b01001,
      5'b10100,
      5'b10101,
      5'b01010,
      5'b01011,
      5'b01110,
      5'b01111,
      5'b10010,
      5'b10011,
      5'b10110,
      5'b10111,
      5'b11010,
      5'b11011,
      5'b11100,
      5'b11101
  };

  // Frame phases
  typedef enum int {
    PHASE_IDLE,
    PHASE_START,
    PHASE_PREAMBLE,
    PHASE_DATA,
    PHASE_END
  } phase_t;

  // Knobs set by the test
  bit stress;
  int gap_groups_max;
  int unsigned state;

  // Line state
  logic [10:0] scrambler;
  int mlt_state;
  logic [4:0] group_bits;
  int group_left;
  phase_t phase;
  int phase_count;
  int frame_nibbles;
  int dc_sign;
  longint ppb_remainder;

  // Statistics
  longint symbols;
  longint frames;
  longint level_sum;
  longint level_sum_max;
  int run_level;
  int run_length;
  int longest_run;
  int longest_level;

  initial begin
    stress = 1'b0;
    gap_groups_max = 200;
    state = 32'h1234_5678;
    scrambler = 11'h5A5;
    mlt_state = 0;
    group_left = 0;
    phase = PHASE_IDLE;
    phase_count = MIN_GAP_GROUPS;
    frame_nibbles = 0;
    dc_sign = 1;
    ppb_remainder = 0;
    symbols = 0;
    frames = 0;
    level_sum = 0;
    level_sum_max = 0;
    run_level = 0;
    run_length = 0;
    longest_run = 0;
    longest_level = 0;
  end

  // Draw from the model's own generator
  function automatic int unsigned draw(input int unsigned range);
    state = state * 1664525 + 1013904223;
    return (state >> 8) % range;
  endfunction

  // MLT-3 level of a state: 0, +1, 0, -1
  function automatic int mlt_level(input int index);
    return (index == 1) ? 1 : ((index == 3) ? -1 : 0);
  endfunction

  // Advance the X^11 + X^9 + 1 scrambler and return its key bit
  function automatic logic scramble_key(inout logic [10:0] register);
    logic key;
    key = register[10] ^ register[8];
    register = {register[9:0], key};
    return key;
  endfunction

  // Score the DC of two data code groups sent from a copy of the line state
  function automatic int stress_score(input int first, input int second, input logic [10:0] register,
                                      input int index);
    logic [9:0] bits;
    int score;
    bits  = {DATA_GROUP[first], DATA_GROUP[second]};
    score = 0;
    for (int b = 9; b >= 0; b--) begin
      if (bits[b] ^ scramble_key(register)) begin
        index = (index + 1) % 4;
      end
      score += dc_sign * mlt_level(index);
    end
    return score;
  endfunction

  // Pick the data nibble that holds the line longest at the level of dc_sign, two groups ahead
  function automatic int stress_nibble();
    int best;
    int best_score;
    int score;
    best = 0;
    best_score = -1000;
    for (int first = 0; first < 16; first++) begin
      for (int second = 0; second < 16; second++) begin
        score = stress_score(first, second, scrambler, mlt_state);
        if (score > best_score) begin
          best_score = score;
          best = first;
        end
      end
    end
    return best;
  endfunction

  // Choose the next code group of idle, delimiters, preamble and frame data
  function automatic logic [4:0] next_group();
    logic [4:0] group;
    int nibble;
    case (phase)
      PHASE_IDLE: begin
        group = GROUP_I;
        phase_count--;
        if (phase_count <= 0) begin
          phase = PHASE_START;
          phase_count = 2;
        end
      end
      PHASE_START: begin
        group = (phase_count == 2) ? GROUP_J : GROUP_K;
        phase_count--;
        if (phase_count == 0) begin
          phase = PHASE_PREAMBLE;
          phase_count = PREAMBLE_NIBBLES;
        end
      end
      PHASE_PREAMBLE: begin
        // Send 0x55 six times and the SFD 0xD5, low nibble first
        group = (phase_count == 1) ? DATA_GROUP[13] : DATA_GROUP[5];
        phase_count--;
        if (phase_count == 0) begin
          phase = PHASE_DATA;
          frame_nibbles = 2 * (stress ? MAX_FRAME_BYTES :
              MIN_FRAME_BYTES + int'(draw(MAX_FRAME_BYTES - MIN_FRAME_BYTES + 1)));
          phase_count = frame_nibbles;
        end
      end
      PHASE_DATA: begin
        nibble = stress ? stress_nibble() : int'(draw(16));
        group = DATA_GROUP[nibble];
        phase_count--;
        if (phase_count == 0) begin
          phase = PHASE_END;
          phase_count = 2;
        end
      end
      default: begin
        group = (phase_count == 2) ? GROUP_T : GROUP_R;
        phase_count--;
        if (phase_count == 0) begin
          frames++;
          dc_sign = -dc_sign;
          phase = PHASE_IDLE;
          phase_count = stress ? MIN_GAP_GROUPS :
              MIN_GAP_GROUPS + int'(draw(gap_groups_max - MIN_GAP_GROUPS + 1));
        end
      end
    endcase
    return group;
  endfunction

  // Send one bit: scramble it and step the MLT-3 state on a one
  function automatic int next_level();
    logic bit_value;
    int level;
    if (group_left == 0) begin
      group_bits = next_group();
      group_left = GROUP_BITS;
    end
    group_left--;
    bit_value = group_bits[group_left] ^ scramble_key(scrambler);
    if (bit_value) begin
      mlt_state = (mlt_state + 1) % 4;
    end
    level = mlt_level(mlt_state);

    // Count runs of one non-zero level and the running sum
    symbols++;
    level_sum += level;
    if ((level_sum < 0 ? -level_sum : level_sum) > level_sum_max) begin
      level_sum_max = level_sum < 0 ? -level_sum : level_sum;
    end
    if (level != 0 && level == run_level) begin
      run_length++;
    end else begin
      run_level  = level;
      run_length = 1;
    end
    if (level != 0 && run_length > longest_run) begin
      longest_run   = run_length;
      longest_level = level;
    end
    return level;
  endfunction

  // Advance the free-running period by the frequency offset
  function automatic longint next_period();
    longint delta;
    ppb_remainder += CLOCK_FS * longint'(offset_ppb);
    delta = ppb_remainder / PPB_SCALE;
    ppb_remainder -= delta * PPB_SCALE;
    return CLOCK_FS - delta;
  endfunction

  // Print what the line carried so far
  function automatic void report(input string name);
    $display("%s: far end sent %0d symbols in %0d frames, longest run %0d at level %0d, largest running sum %0d",
             name, symbols, frames, longest_run, longest_level, level_sum_max);
  endfunction

  // Send two symbols per clock of the far end's own clock
  initial begin
    longint edge_fs;
    longint period_fs;
    longint half_fs;
    int levels[2];

    clk = 1'b0;
    level_even = 0;
    level_odd = 0;
    valid = 1'b0;
    #(START_FS);
    forever begin
      edge_fs   = $time;
      period_fs = next_period();
      half_fs   = period_fs / 2;
      // Leave the channel line alone while stopped, because the end's own AFE model may drive it
      for (int s = 0; s < 2; s++) begin
        levels[s] = 0;
        if (run) begin
          levels[s] = next_level();
          alp_channel_dac(END_INDEX, PAIR, grid_of(edge_fs + s * half_fs), levels[s] * LEVEL_CODE);
        end
      end
      clk = 1'b1;
      level_even <= levels[0];
      level_odd <= levels[1];
      valid <= run;
      #(half_fs);
      clk = 1'b0;
      #(period_fs - half_fs);
    end
  end

endmodule
