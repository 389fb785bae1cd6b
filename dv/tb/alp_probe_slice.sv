// Probe of one pair slice: converter side, line head, controls and capture bus

`include "alp_defines.vh"

module alp_probe_slice #(
    parameter int PAIR = 0,
    parameter int X_W = 10,
    parameter int CONTROLS = 1,
    parameter string CONTROL_NAMES = ""
) (
    input wire                    clk,
    input wire [2*`ALP_ADC_W-1:0] adc_sample,
    input wire [2*`ALP_SYM_W-1:0] line_head,
    input wire [       2*X_W-1:0] ffe_x,
    input wire [  `ALP_PGA_W-1:0] pga_code,
    input wire [ `ALP_FINE_W-1:0] fine_gain,
    input wire [ 16*CONTROLS-1:0] controls,
    input wire [             5:0] op_sel,
    input wire                    op_preload,
    input wire [`ALP_GROUP_W-1:0] grp_phase,
    input wire [ `ALP_XFER_W-1:0] pre_data,
    input wire                    cap_valid,
    input wire [`ALP_GROUP_W-1:0] cap_group,
    input wire [ `ALP_XFER_W-1:0] cap_data
);

  import alp_probe_pkg::*;

  string path;
  int end_index;
  int value;

  initial begin
    path = $sformatf("%m");
    end_index = end_of_path(path);
    if (end_index >= 0) begin
      slice_path[end_index][PAIR] = parent_path(path);
      field_width[end_index][PAIR][F_FFE_X] = X_W;
      control_count[end_index][PAIR] = CONTROLS;
      control_names[end_index][PAIR] = CONTROL_NAMES;
      bound = 1'b1;
    end
  end

  // Take the values of the clock that ends at this edge
  always @(posedge clk) begin
    if (end_index >= 0) begin
      pair_value[end_index][PAIR][F_ADC] = int'($signed(adc_sample[`ALP_ADC_W-1:0]));
      pair_value[end_index][PAIR][F_ADC+1] = int'($signed(adc_sample[2*`ALP_ADC_W-1:`ALP_ADC_W]));
      pair_value[end_index][PAIR][F_LINE] = int'($signed(line_head[2*`ALP_SYM_W-1:`ALP_SYM_W]));
      pair_value[end_index][PAIR][F_LINE+1] = int'($signed(line_head[`ALP_SYM_W-1:0]));
      pair_value[end_index][PAIR][F_FFE_X] = int'($signed(ffe_x[X_W-1:0]));
      pair_value[end_index][PAIR][F_FFE_X+1] = int'($signed(ffe_x[2*X_W-1:X_W]));
      pair_value[end_index][PAIR][F_PGA] = int'(pga_code);
      pair_value[end_index][PAIR][F_FINE] = int'(fine_gain);
      pair_value[end_index][PAIR][F_SEEN] |= SEEN_SLICE;
      end_value[end_index][E_GRP_PHASE] = int'(grp_phase);

      // Mark the controls when one changed; the first named control is the top field
      for (int i = 0; i < CONTROLS && i < MAX_CONTROLS; i++) begin
        value = int'(controls[16*(CONTROLS-1-i)+:16]);
        if (value != control_value[end_index][PAIR][i]) begin
          control_value[end_index][PAIR][i] = value;
          control_dirty[end_index][PAIR] = 1'b1;
        end
      end

      // Keep the preload words for the record of this clock
      preload_valid[end_index][PAIR] = op_preload && op_sel != '0;
      if (op_preload && op_sel != '0) begin
        preload_select[end_index][PAIR] = int'(op_sel);
        preload_group[end_index][PAIR]  = int'(grp_phase);
        for (int l = 0; l < `ALP_XFER_LANES; l++) begin
          preload_word[end_index][PAIR][l] = int'($signed(pre_data[16*l+:16]));
        end
      end

      // Keep the capture words for the record of this clock
      capture_valid[end_index][PAIR] = cap_valid;
      if (cap_valid) begin
        capture_group[end_index][PAIR] = int'(cap_group);
        for (int l = 0; l < `ALP_XFER_LANES; l++) begin
          capture_word[end_index][PAIR][l] = int'($signed(cap_data[16*l+:16]));
        end
      end
    end
  end

endmodule
