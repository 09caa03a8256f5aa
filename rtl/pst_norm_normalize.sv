// Left-justifies a value by its leading-zero count, one power-of-two step per level
module pst_norm_normalize #(
    parameter int unsigned WIDTH   = 36,
    parameter int unsigned COUNT_W = 6
) (
    input  logic [  WIDTH-1:0] lane_normalize_value,
    output logic [  WIDTH-1:0] normalize_lane_value,
    output logic [COUNT_W-1:0] normalize_lane_count
);

  logic [WIDTH-1:0] level_value[COUNT_W+1];

  assign level_value[0] = lane_normalize_value;

  for (genvar level = 0; level < COUNT_W; level++) begin : g_level
    localparam int unsigned STEP = 1 << (COUNT_W - 1 - level);
    logic top_zero;

    assign top_zero = level_value[level][WIDTH-1-:STEP] == '0;
    assign level_value[level+1] = top_zero ? level_value[level] << STEP : level_value[level];
    assign normalize_lane_count[COUNT_W-1-level] = top_zero;
  end

  assign normalize_lane_value = level_value[COUNT_W];

endmodule
