// Probe of the timing unit ports of one end

`include "alp_defines.vh"

module alp_probe_timing (
    input wire                                clk,
    input wire                                cfg_role_master,
    input wire                                cfg_mode_100tx,
    input wire [                         1:0] cfg_rx_pair,
    input wire [  `ALP_PAIRS*`ALP_TILT_W-1:0] ffe_tilt,
    input wire [               `ALP_MU_W-1:0] kp,
    input wire [               `ALP_MU_W-1:0] ki,
    input wire [               `ALP_MU_W-1:0] ko,
    input wire [               `ALP_MU_W-1:0] ka,
    input wire                                loop_run,
    input wire                                loop_hold,
    input wire [              `ALP_PAIRS-1:0] common_mask,
    input wire [              `ALP_PAIRS-1:0] offset_run,
    input wire [              `ALP_PAIRS-1:0] pair_start,
    input wire [              `ALP_PAIRS-1:0] pair_retry,
    input wire [              `ALP_PAIRS-1:0] cursor_hold,
    input wire [              `ALP_PAIRS-1:0] energy_det,
    input wire                                loop_clear,
    input wire                                held_load,
    input wire [ `ALP_PAIRS*`ALP_PHASE_W-1:0] held_phase,
    input wire [             `ALP_FREQ_W-1:0] held_freq,
    input wire [ `ALP_PAIRS*`ALP_PHASE_W-1:0] phase_code,
    input wire [              `ALP_PAIRS-1:0] code_walking,
    input wire [             `ALP_FREQ_W-1:0] loop_freq,
    input wire                                sat_event
);

  import alp_probe_pkg::*;

  int end_index;

  initial begin
    end_index = end_of_path($sformatf("%m"));
  end

  // Take the values of the clock that ends at this edge
  always @(posedge clk) begin
    if (end_index >= 0) begin
      timing_value[end_index][T_ROLE_MASTER] = int'(cfg_role_master);
      timing_value[end_index][T_MODE_100TX] = int'(cfg_mode_100tx);
      timing_value[end_index][T_RX_PAIR] = int'(cfg_rx_pair);
      for (int p = 0; p < `ALP_PAIRS; p++) begin
        timing_value[end_index][T_TILT+p] = int'($signed(ffe_tilt[p*`ALP_TILT_W+:`ALP_TILT_W]));
      end
      timing_value[end_index][T_KP] = int'(kp);
      timing_value[end_index][T_KI] = int'(ki);
      timing_value[end_index][T_KO] = int'(ko);
      timing_value[end_index][T_KA] = int'(ka);
      timing_value[end_index][T_LOOP_RUN] = int'(loop_run);
      timing_value[end_index][T_LOOP_HOLD] = int'(loop_hold);
      timing_value[end_index][T_COMMON_MASK] = int'(common_mask);
      timing_value[end_index][T_OFFSET_RUN] = int'(offset_run);
      timing_value[end_index][T_PAIR_START] = int'(pair_start);
      timing_value[end_index][T_PAIR_RETRY] = int'(pair_retry);
      timing_value[end_index][T_ENERGY_DET] = int'(energy_det);
      timing_value[end_index][T_HELD_LOAD] = int'(held_load);
      timing_value[end_index][T_HELD_PHASE] = int'(held_phase);
      timing_value[end_index][T_HELD_FREQ] = int'($signed(held_freq));
      timing_value[end_index][T_PHASE_CODE] = int'(phase_code);
      timing_value[end_index][T_CODE_WALKING] = int'(code_walking);
      timing_value[end_index][T_LOOP_FREQ] = int'($signed(loop_freq));
      timing_value[end_index][T_SAT_EVENT] = int'(sat_event);
      timing_value[end_index][T_LOOP_CLEAR] = int'(loop_clear);
      timing_value[end_index][T_CURSOR_HOLD] = int'(cursor_hold);
      timing_value[end_index][T_SEEN] |= SEEN_TIMING;
    end
  end

endmodule
