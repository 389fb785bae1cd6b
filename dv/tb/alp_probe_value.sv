// Probe of one two-symbol unit output

module alp_probe_value #(
    parameter int FIELD = 0,
    parameter int W = 12,
    parameter int SEEN_BIT = 0
) (
    input wire           clk,
    input wire [2*W-1:0] value
);

  import alp_probe_pkg::*;

  string path;
  int end_index;
  int pair;

  initial begin
    path = $sformatf("%m");
    end_index = end_of_path(path);
    pair = -1;
  end

  // Take the values of the clock that ends at this edge
  always @(posedge clk) begin
    if (end_index >= 0 && pair < 0) begin
      pair = pair_of_path(end_index, path);
      if (pair >= 0) begin
        field_width[end_index][pair][FIELD] = W;
      end
    end
    if (pair >= 0) begin
      pair_value[end_index][pair][FIELD]   = int'($signed(value[W-1:0]));
      pair_value[end_index][pair][FIELD+1] = int'($signed(value[2*W-1:W]));
      pair_value[end_index][pair][F_SEEN] |= SEEN_BIT;
    end
  end

endmodule
