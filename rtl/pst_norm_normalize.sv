// Leading-zero count of a value, found by a tree of blocks that double per level
module pst_norm_normalize #(
    parameter int unsigned WIDTH   = 36,
    parameter int unsigned COUNT_W = 6
) (
    input  logic [  WIDTH-1:0] lane_normalize_value,
    output logic [COUNT_W-1:0] normalize_lane_count
);

  localparam int unsigned PADDED_W = 1 << COUNT_W;

  logic [PADDED_W-1:0] padded;

  assign padded = {lane_normalize_value, (PADDED_W - WIDTH)'(0)};

  // Zero flag and leading zeros of each block, blocks doubling per level
  for (genvar level = 0; level <= COUNT_W; level++) begin : g_level
    localparam int unsigned BLOCKS = PADDED_W >> level;

    // The zero flag of the whole value has no reader
    /* verilator lint_off UNUSEDSIGNAL */
    logic [BLOCKS-1:0] zero;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [BLOCKS-1:0][COUNT_W-1:0] count;

    if (level == 0) begin : g_bit
      assign zero  = ~padded;
      assign count = '0;
    end else begin : g_join
      for (genvar block = 0; block < BLOCKS; block++) begin : g_block
        logic high_zero;

        assign high_zero = g_level[level-1].zero[2*block+1];
        assign zero[block] = high_zero && g_level[level-1].zero[2*block];
        assign count[block] = high_zero ?
            g_level[level-1].count[2*block] | COUNT_W'(1 << (level - 1)) :
            g_level[level-1].count[2*block+1];
      end
    end
  end

  // A zero value gives a count of all ones, as a serial normalization would
  assign normalize_lane_count = g_level[COUNT_W].count[0];

endmodule
