// Pixel sums, band accumulator and output rounding
//
// The sequencer's token is delayed by the array latency to meet its products. Each group of lanes
// has the first compressor levels and overflow counts of its own, and four carry-save trees over
// the groups' rows give the pixel sums P of a depth. The token's own flags then read A, add P to
// it, write the result back or round and saturate it for the write manager, so every angle of a
// band passes through the same pipeline. Overflow bits and saturated samples are counted for the completion.
module pst_bf_sum
  import pst_bf_pkg::*;
#(
    parameter int unsigned ELEMENTS = pst_bf_pkg::ELEMENTS,
    parameter int unsigned BAND_SAMPLES = pst_bf_pkg::BAND_SAMPLES,
    parameter int unsigned MAX_LINES = pst_bf_pkg::MAX_LINES
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    // Only the output shift is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  bf_job_t                                                      csr_unit_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                         csr_unit_start,
    input  bf_sum_token_t                                                seq_sum_token,
    input  logic          [ELEMENTS-1:0][GROUP_LINES-1:0][PRODUCT_W-1:0] lane_sum_product,
    input  logic          [ELEMENTS-1:0][GROUP_LINES-1:0]                lane_sum_overflow,
    output bf_out_t                                                      sum_wdma_out,
    output logic                                                         sum_seq_idle,
    output logic          [ COUNT_W-1:0]                                 sum_csr_overflow_count,
    output logic          [ COUNT_W-1:0]                                 sum_csr_saturated_count
);


  // Lane groups
  localparam int unsigned GROUP_LANES = (ELEMENTS < DIST_GROUP_LANES) ? ELEMENTS : DIST_GROUP_LANES;
  localparam int unsigned GROUPS = (ELEMENTS + GROUP_LANES - 1) / GROUP_LANES;
  localparam int unsigned GROUP_ROWS = (GROUP_LANES / 4 > 2) ? GROUP_LANES / 4 : 2;
  localparam int unsigned CHUNK_BITS = 32;
  localparam int unsigned GROUP_CHUNKS = (GROUP_LANES * GROUP_LINES + CHUNK_BITS - 1) / CHUNK_BITS;

  // Pipeline stages, counted from the token's arrival
  localparam int unsigned TREE_STAGES = 2;
  localparam int unsigned STAGE_PRODUCT = ARRAY_LATENCY;
  localparam int unsigned STAGE_GROUP = STAGE_PRODUCT + 1;
  localparam int unsigned STAGE_PIXEL = STAGE_GROUP + TREE_STAGES + 1;
  localparam int unsigned STAGE_READ = STAGE_PIXEL - 2;
  localparam int unsigned STAGE_SUM = STAGE_PIXEL + 1;
  localparam int unsigned STAGE_SHIFT = STAGE_SUM + 1;
  localparam int unsigned STAGE_OUT = STAGE_SHIFT + 1;
  localparam int unsigned STAGE_OVERFLOW_TOTAL = STAGE_GROUP + 1;

  localparam int unsigned OVERFLOW_BITS = ELEMENTS * GROUP_LINES;
  localparam int unsigned CHUNKS = GROUPS * GROUP_CHUNKS;
  localparam int unsigned CHUNK_COUNT_W = $clog2(CHUNK_BITS + 1);
  localparam int unsigned OVERFLOW_TOTAL_W = $clog2(OVERFLOW_BITS + 1);
  localparam int unsigned SATURATED_W = $clog2(GROUP_LINES + 1);
  localparam int unsigned SUM_INDEX_W = $clog2(COMPOUND_W);
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic signed [COMPOUND_W:0] OUT_MAX = (COMPOUND_W + 1)'((1 << (OUT_W - 1)) - 1);
  localparam logic signed [COMPOUND_W:0] OUT_MIN = -(COMPOUND_W + 1)'(1 << (OUT_W - 1));

  function automatic logic [COUNT_W-1:0] count_add(logic [COUNT_W-1:0] count,
                                                   logic [COUNT_W-1:0] amount);
    logic [COUNT_W:0] total;
    total = (COUNT_W + 1)'(count) + (COUNT_W + 1)'(amount);
    return total[COUNT_W] ? COUNT_MAX : total[COUNT_W-1:0];
  endfunction

  // Token pipeline
  logic          [STAGE_OUT:0] token_valid_q;
  bf_sum_token_t               token_q       [STAGE_OUT+1];

  assign token_valid_q[0] = seq_sum_token.valid;
  assign token_q[0] = seq_sum_token;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid_q[STAGE_OUT:1] <= '0;
    end else if (csr_unit_start) begin
      token_valid_q[STAGE_OUT:1] <= '0;
    end else begin
      token_valid_q[STAGE_OUT:1] <= token_valid_q[STAGE_OUT-1:0];
    end
  end

  for (genvar stage = 1; stage <= STAGE_OUT; stage++) begin : g_token
    always_ff @(posedge clk) begin
      if (token_valid_q[stage-1]) begin
        token_q[stage] <= token_q[stage-1];
      end
    end
  end

  // Group stages
  logic [GROUPS-1:0][ GROUP_LINES-1:0][   GROUP_ROWS-1:0][PIXEL_SUM_W-1:0] group_rows_q;
  logic [GROUPS-1:0][GROUP_CHUNKS-1:0][CHUNK_COUNT_W-1:0]                  group_overflow_q;

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    pst_bf_sum_group #(
        .LANES     (GROUP_LANES),
        .WIDTH     (PIXEL_SUM_W),
        .CHUNK_BITS(CHUNK_BITS)
    ) u_group (
        .clk                     (clk),
        .sum_group_enable        (token_valid_q[STAGE_PRODUCT]),
        .sum_group_product       (lane_sum_product[group*GROUP_LANES+:GROUP_LANES]),
        .sum_group_overflow      (lane_sum_overflow[group*GROUP_LANES+:GROUP_LANES]),
        .group_sum_rows          (group_rows_q[group]),
        .group_sum_overflow_count(group_overflow_q[group])
    );
  end

  // Adder trees over the groups' rows
  logic [GROUP_LINES-1:0][PIXEL_SUM_W-1:0] pixel_q;

  for (genvar line = 0; line < GROUP_LINES; line++) begin : g_tree
    logic [GROUPS*GROUP_ROWS-1:0][PIXEL_SUM_W-1:0] rows;

    for (genvar group = 0; group < GROUPS; group++) begin : g_group_rows
      assign rows[group*GROUP_ROWS+:GROUP_ROWS] = group_rows_q[group][line];
    end

    pst_bf_sum_tree #(
        .INPUTS (GROUPS * GROUP_ROWS),
        .INPUT_W(PIXEL_SUM_W),
        .WIDTH  (PIXEL_SUM_W),
        .STAGES (TREE_STAGES)
    ) u_tree (
        .clk             (clk),
        .sum_tree_enable (token_valid_q[STAGE_PIXEL-1:STAGE_GROUP]),
        .sum_tree_product(rows),
        .tree_sum_pixel  (pixel_q[line])
    );
  end

  // Band accumulator
  logic [GROUP_LINES-1:0]                 acc_read_valid;
  logic [GROUP_LINES-1:0]                 acc_write_valid;
  logic [GROUP_LINES-1:0][COMPOUND_W-1:0] acc_value;
  logic [GROUP_LINES-1:0][COMPOUND_W-1:0] sum_q;

  assign acc_read_valid = token_valid_q[STAGE_READ-1] && token_q[STAGE_READ-1].acc_read ?
      token_q[STAGE_READ-1].line_mask : '0;
  assign acc_write_valid = token_valid_q[STAGE_SUM-1] && token_q[STAGE_SUM-1].acc_write ?
      token_q[STAGE_SUM-1].line_mask : '0;

  pst_bf_sum_acc #(
      .BAND_SAMPLES(BAND_SAMPLES),
      .MAX_LINES   (MAX_LINES)
  ) u_acc (
      .clk                (clk),
      .rst_n              (rst_n),
      .sum_acc_clear      (csr_unit_start),
      .sum_acc_read_valid (acc_read_valid),
      .sum_acc_read_group (token_q[STAGE_READ-1].group),
      .sum_acc_read_depth (token_q[STAGE_READ-1].depth),
      .sum_acc_advance    (token_valid_q[STAGE_PIXEL-1]),
      .acc_sum_value      (acc_value),
      .sum_acc_write_valid(acc_write_valid),
      .sum_acc_write_group(token_q[STAGE_SUM-1].group),
      .sum_acc_write_depth(token_q[STAGE_SUM-1].depth),
      .sum_acc_write_data (sum_q)
  );

  // Compound sum
  logic sum_enable;

  assign sum_enable = token_valid_q[STAGE_PIXEL] &&
      (token_q[STAGE_PIXEL].acc_write || token_q[STAGE_PIXEL].acc_output);

  always_ff @(posedge clk) begin
    if (sum_enable) begin
      for (int line = 0; line < GROUP_LINES; line++) begin
        sum_q[line] <= acc_value[line] + COMPOUND_W'(signed'(pixel_q[line]));
      end
    end
  end

  // Shift, keeping the rounding bit
  logic [    SHIFT_W-1:0]                 shift;
  logic [    SHIFT_W-1:0]                 round_index;
  logic [GROUP_LINES-1:0][COMPOUND_W-1:0] shifted_q;
  logic [GROUP_LINES-1:0]                 round_q;

  assign shift = csr_unit_job.shift;
  assign round_index = shift - SHIFT_W'(1);

  always_ff @(posedge clk) begin
    if (token_valid_q[STAGE_SUM] && token_q[STAGE_SUM].acc_output) begin
      for (int line = 0; line < GROUP_LINES; line++) begin
        shifted_q[line] <= $signed(sum_q[line]) >>> shift;
        round_q[line]   <= shift != 0 && sum_q[line][SUM_INDEX_W'(round_index)];
      end
    end
  end

  // Round and saturate
  logic                                        out_valid_q;
  logic        [GROUP_LINES-1:0][   OUT_W-1:0] out_sample_q;
  logic        [GROUP_LINES-1:0]               out_saturated_q;
  logic signed [GROUP_LINES-1:0][COMPOUND_W:0] rounded;

  always_comb begin
    for (int line = 0; line < GROUP_LINES; line++) begin
      rounded[line] = (COMPOUND_W + 1)'(signed'(shifted_q[line])) + (COMPOUND_W + 1)'(round_q[line]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (csr_unit_start) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= token_valid_q[STAGE_SHIFT] && token_q[STAGE_SHIFT].acc_output;
    end
  end

  always_ff @(posedge clk) begin
    if (token_valid_q[STAGE_SHIFT] && token_q[STAGE_SHIFT].acc_output) begin
      for (int line = 0; line < GROUP_LINES; line++) begin
        if (!token_q[STAGE_SHIFT].line_mask[line]) begin
          out_sample_q[line]    <= '0;
          out_saturated_q[line] <= 1'b0;
        end else if ($signed(rounded[line]) > OUT_MAX) begin
          out_sample_q[line]    <= OUT_W'(OUT_MAX);
          out_saturated_q[line] <= 1'b1;
        end else if ($signed(rounded[line]) < OUT_MIN) begin
          out_sample_q[line]    <= OUT_W'(OUT_MIN);
          out_saturated_q[line] <= 1'b1;
        end else begin
          out_sample_q[line]    <= OUT_W'(rounded[line]);
          out_saturated_q[line] <= 1'b0;
        end
      end
    end
  end

  assign sum_wdma_out = '{
          valid: out_valid_q,
          line_mask: token_q[STAGE_OUT].line_mask,
          depth: token_q[STAGE_OUT].depth,
          first_line: token_q[STAGE_OUT].first_line,
          band: token_q[STAGE_OUT].band,
          group_last: token_q[STAGE_OUT].group_last,
          sample : out_sample_q
      };

  // Saturated count
  logic [SATURATED_W-1:0] saturated_lines;

  always_comb begin
    saturated_lines = '0;
    for (int line = 0; line < GROUP_LINES; line++) begin
      saturated_lines += SATURATED_W'(out_saturated_q[line]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_csr_saturated_count <= '0;
    end else if (csr_unit_start) begin
      sum_csr_saturated_count <= '0;
    end else if (out_valid_q) begin
      sum_csr_saturated_count <= count_add(sum_csr_saturated_count, COUNT_W'(saturated_lines));
    end
  end

  // Overflow count
  logic [          CHUNKS-1:0][CHUNK_COUNT_W-1:0] overflow_chunks;
  logic [OVERFLOW_TOTAL_W-1:0]                    overflow_total;
  logic [OVERFLOW_TOTAL_W-1:0]                    overflow_total_q;

  assign overflow_chunks = group_overflow_q;

  always_comb begin
    overflow_total = '0;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      overflow_total += OVERFLOW_TOTAL_W'(overflow_chunks[chunk]);
    end
  end

  always_ff @(posedge clk) begin
    if (token_valid_q[STAGE_OVERFLOW_TOTAL-1]) begin
      overflow_total_q <= overflow_total;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_csr_overflow_count <= '0;
    end else if (csr_unit_start) begin
      sum_csr_overflow_count <= '0;
    end else if (token_valid_q[STAGE_OVERFLOW_TOTAL]) begin
      sum_csr_overflow_count <= count_add(sum_csr_overflow_count, COUNT_W'(overflow_total_q));
    end
  end

  // Idle when no token is in flight. The flop looks one cycle ahead, so it also covers the last
  // count update.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_seq_idle <= 1'b1;
    end else begin
      sum_seq_idle <= !(seq_sum_token.valid ||
          (!csr_unit_start && (|token_valid_q[STAGE_OUT-1:1])));
    end
  end

endmodule
