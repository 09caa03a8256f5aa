// Window statistics row: running sums of one row's segment and the per-candidate accumulators
//
// As the segment words of a line arrive, the row registers their samples with the partial
// products of their squares, adds those into the squares, then forms prefix sums of the samples
// and of their squares, eight positions a word, in a log-depth tree followed by a running carry.
// The sum over a candidate window is the prefix at its end minus the prefix just before its start,
// so each accumulator subtracts one prefix and later adds another. The accumulators wrap modulo
// their width, which leaves the final sums exact.
module pst_wstat_row
  import pst_pkg::AXI_DATA_W, pst_pkg::SAMPLE_W, pst_pkg::WORD_SAMPLES, pst_pkg::SUM_W,
      pst_pkg::SQUARE_SUM_W;
#(
    parameter int unsigned ARRAY_COLS = pst_pkg::ARRAY_COLS,
    parameter int unsigned KERNEL_SAMPLES = pst_pkg::KERNEL_SAMPLES,
    localparam int unsigned LEVELS = $clog2(WORD_SAMPLES),
    localparam int unsigned SQUARE_SPLIT = SAMPLE_W - 1,
    localparam int unsigned PARTS = 2,
    localparam int unsigned PART_SUM_W = SQUARE_SUM_W - SQUARE_SPLIT
) (
    input logic clk,

    input logic                  band_corr_seg_valid,
    // Bits 15:12 of each sample are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [AXI_DATA_W-1:0] band_corr_seg_word,
    /* verilator lint_on UNUSEDSIGNAL */

    // Pipeline control
    input logic [    LEVELS+2:0] wstat_row_stage_valid,
    input logic                  wstat_row_first_word,
    input logic [ARRAY_COLS-1:0] wstat_row_subtract,
    input logic [ARRAY_COLS-1:0] wstat_row_add,
    input logic [ARRAY_COLS-1:0] wstat_row_restart,

    output logic [ARRAY_COLS-1:0][SUM_W-1:0]                 row_wstat_sum,
    output logic [ARRAY_COLS-1:0][PARTS-1:0][PART_SUM_W-1:0] row_wstat_square_sum
);

  localparam int unsigned SEG_SKIP = pst_pkg::segment_skip(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int unsigned SQUARE_W = 2 * SAMPLE_W - 1;
  localparam int unsigned PART_W = SQUARE_W - SQUARE_SPLIT;

  localparam int unsigned HALF_W = SAMPLE_W / 2;
  localparam int unsigned HIGH_SQUARE_W = 2 * (SAMPLE_W - HALF_W) - 1;
  localparam int unsigned CROSS_TERM_W = SAMPLE_W;
  localparam int unsigned LOW_SQUARE_W = 2 * HALF_W;

  typedef struct packed {
    logic [HIGH_SQUARE_W-1:0] high_square;
    logic [CROSS_TERM_W-1:0]  cross_term;
    logic [LOW_SQUARE_W-1:0]  low_square;
  } partial_t;

  logic [WORD_SAMPLES-1:0][SAMPLE_W-1:0] sample_q;
  partial_t [WORD_SAMPLES-1:0] partial_q;
  logic [WORD_SAMPLES-1:0][SUM_W-1:0] prefix_sum_q;
  logic [WORD_SAMPLES-1:0][PARTS-1:0][PART_SUM_W-1:0] prefix_square_q;
  logic [WORD_SAMPLES-1:0][SUM_W-1:0] delayed_sum_q;
  logic [WORD_SAMPLES-1:0][PARTS-1:0][PART_SUM_W-1:0] delayed_square_q;

  // A 12-bit square in one stage missed the clock, so the square is split at the middle of the
  // sample into three partial products, registered, and summed in the next stage. The high half
  // is signed and the low half is not, so the cross term is signed.
  function automatic partial_t square_partials(input logic [SAMPLE_W-1:0] sample);
    logic signed [SAMPLE_W-HALF_W-1:0] high;
    logic [HALF_W-1:0] low;
    // The square of the signed high half is at most 2^10, so its top bit is never set
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [HIGH_SQUARE_W:0] high_square;
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [CROSS_TERM_W-1:0] cross_term;
    partial_t partial;
    high = sample[SAMPLE_W-1:HALF_W];
    low = sample[HALF_W-1:0];
    high_square = high * high;
    cross_term = high * $signed({1'b0, low});
    partial.high_square = HIGH_SQUARE_W'(high_square);
    partial.cross_term = cross_term;
    partial.low_square = low * low;
    return partial;
  endfunction

  // A square goes on as its low SQUARE_SPLIT bits and the rest, each summed on its own, so the
  // square adders are no longer than those of the sums. The parts are joined when the point is
  // handed to the drain buffer.
  function automatic logic [PARTS-1:0][PART_W-1:0] square_parts(input partial_t partial);
    logic [SQUARE_W-1:0] product;
    product = (SQUARE_W'(partial.high_square) << (2 * HALF_W))
        + (SQUARE_W'($signed(partial.cross_term)) << (HALF_W + 1))
        + SQUARE_W'(partial.low_square);
    return {PART_W'(product[SQUARE_W-1:SQUARE_SPLIT]), PART_W'(product[SQUARE_SPLIT-1:0])};
  endfunction

  // Samples
  always_ff @(posedge clk) begin
    if (band_corr_seg_valid) begin
      for (int lane = 0; lane < WORD_SAMPLES; lane++) begin
        sample_q[lane] <= band_corr_seg_word[16*lane+:SAMPLE_W];
      end
    end
  end

  // Partial products of the squares
  // The band's word registers also drive the other array and both corr units, so only the 6-bit
  // partial products follow them. These registers load in every cycle, because level 0 reads them
  // only in the cycle after a valid word, and an enable would put the valid's fan-out in front.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < WORD_SAMPLES; lane++) begin
      partial_q[lane] <= square_partials(band_corr_seg_word[16*lane+:SAMPLE_W]);
    end
  end

  // Samples and squares, then one tree level per stage up to the last one
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned LEVEL_SUM_W = SAMPLE_W + level;
    localparam int unsigned LEVEL_PART_W = PART_W + level;

    logic [WORD_SAMPLES-1:0][LEVEL_SUM_W-1:0] sum_q;
    logic [WORD_SAMPLES-1:0][PARTS-1:0][LEVEL_PART_W-1:0] square_q;

    if (level == 0) begin : g_square
      always_ff @(posedge clk) begin
        if (wstat_row_stage_valid[0]) begin
          for (int lane = 0; lane < WORD_SAMPLES; lane++) begin
            sum_q[lane] <= sample_q[lane];
            square_q[lane] <= square_parts(partial_q[lane]);
          end
        end
      end
    end else begin : g_prefix
      localparam int unsigned SPAN = 1 << (level - 1);

      logic [WORD_SAMPLES-1:0][LEVEL_SUM_W-2:0] lower_sum;
      logic [WORD_SAMPLES-1:0][PARTS-1:0][LEVEL_PART_W-2:0] lower_square;

      assign lower_sum    = g_level[level-1].sum_q;
      assign lower_square = g_level[level-1].square_q;

      always_ff @(posedge clk) begin
        if (wstat_row_stage_valid[level]) begin
          for (int lane = 0; lane < WORD_SAMPLES; lane++) begin
            if (lane >= SPAN) begin
              sum_q[lane] <= LEVEL_SUM_W'($signed(
                  lower_sum[lane]
              )) + LEVEL_SUM_W'($signed(
                  lower_sum[lane-SPAN]
              ));
              for (int part = 0; part < PARTS; part++) begin
                square_q[lane][part] <= LEVEL_PART_W'(lower_square[lane][part])
                    + LEVEL_PART_W'(lower_square[lane-SPAN][part]);
              end
            end else begin
              sum_q[lane] <= LEVEL_SUM_W'($signed(lower_sum[lane]));
              for (int part = 0; part < PARTS; part++) begin
                square_q[lane][part] <= LEVEL_PART_W'(lower_square[lane][part]);
              end
            end
          end
        end
      end
    end
  end

  // Running prefix over the line, in carry-save rows
  // The last tree level and the prefix carried from the words before are added as carry-save
  // rows, so the loop that carries the prefix from word to word is two levels of 3:2 adders. Lane
  // 7 holds the prefix of the whole word, which is the next word's carry. The first word of a
  // line clears the carry, so its flag drives only the carried rows. The rows are added in the
  // next stage, straight from their registers.
  localparam int unsigned SPAN = 1 << (LEVELS - 1);
  localparam int unsigned TREE_SUM_W = SAMPLE_W + LEVELS - 1;
  localparam int unsigned TREE_PART_W = PART_W + LEVELS - 1;

  logic [WORD_SAMPLES-1:0][TREE_SUM_W-1:0] tree_sum;
  logic [WORD_SAMPLES-1:0][PARTS-1:0][TREE_PART_W-1:0] tree_square;
  logic [1:0][SUM_W-1:0] carried_sum;
  logic [PARTS-1:0][1:0][PART_SUM_W-1:0] carried_square;
  logic [WORD_SAMPLES-1:0][1:0][SUM_W-1:0] prefix_sum_row_q;
  logic [WORD_SAMPLES-1:0][PARTS-1:0][1:0][PART_SUM_W-1:0] prefix_square_row_q;

  assign tree_sum    = g_level[LEVELS-1].sum_q;
  assign tree_square = g_level[LEVELS-1].square_q;

  assign carried_sum    = wstat_row_first_word ? '0 : prefix_sum_row_q[WORD_SAMPLES-1];
  assign carried_square = wstat_row_first_word ? '0 : prefix_square_row_q[WORD_SAMPLES-1];

  always_ff @(posedge clk) begin
    if (wstat_row_stage_valid[LEVELS]) begin
      for (int lane = 0; lane < WORD_SAMPLES; lane++) begin
        logic [SUM_W-1:0] lower_sum;
        lower_sum = (lane >= SPAN) ? SUM_W'($signed(tree_sum[lane-SPAN])) : '0;
        prefix_sum_row_q[lane] <= sum_rows(carried_sum[0], carried_sum[1],
                                           SUM_W'($signed(tree_sum[lane])), lower_sum);
        for (int part = 0; part < PARTS; part++) begin
          logic [PART_SUM_W-1:0] lower_square;
          lower_square = (lane >= SPAN) ? PART_SUM_W'(tree_square[lane-SPAN][part]) : '0;
          prefix_square_row_q[lane][part] <= square_rows(
              carried_square[part][0], carried_square[part][1],
              PART_SUM_W'(tree_square[lane][part]), lower_square);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wstat_row_stage_valid[LEVELS+1]) begin
      for (int lane = 0; lane < WORD_SAMPLES; lane++) begin
        prefix_sum_q[lane] <= prefix_sum_row_q[lane][0] + prefix_sum_row_q[lane][1];
        for (int part = 0; part < PARTS; part++) begin
          prefix_square_q[lane][part] <= prefix_square_row_q[lane][part][0]
              + prefix_square_row_q[lane][part][1];
        end
      end
    end
  end

  // The end prefix is added one stage later than the start prefix is subtracted, so a window
  // that starts and ends in the same word still sees one update per cycle.
  always_ff @(posedge clk) begin
    if (wstat_row_stage_valid[LEVELS+2]) begin
      delayed_sum_q    <= prefix_sum_q;
      delayed_square_q <= prefix_square_q;
    end
  end

  // Candidate accumulators
  localparam int unsigned SUM_LOW_W = (SUM_W + 1) / 2;
  localparam int unsigned SUM_HIGH_W = SUM_W - SUM_LOW_W;
  localparam int unsigned PART_LOW_W = (PART_SUM_W + 1) / 2;
  localparam int unsigned PART_HIGH_W = PART_SUM_W - PART_LOW_W;

  // Each accumulator is split into a low and a high half. The carry out of the low half is
  // registered and goes into the high half with the next update, as in the correlator, so each
  // adder in the loop is only half as long. The sum they stand for is the high half plus that
  // carry, over the low half, which is what the row presents.
  for (genvar col = 0; col < ARRAY_COLS; col++) begin : g_col
    localparam int START_POS = col + SEG_SKIP - 1;
    localparam int END_POS = col + SEG_SKIP + KERNEL_SAMPLES - 1;
    localparam int START_LANE = (START_POS < 0) ? 0 : START_POS % WORD_SAMPLES;
    localparam int END_LANE = END_POS % WORD_SAMPLES;
    localparam bit HAS_START = START_POS >= 0;

    logic [SUM_W-1:0] sum_operand;
    logic [PARTS-1:0][PART_SUM_W-1:0] square_operand;
    logic carry;
    logic update;
    logic [SUM_LOW_W-1:0] sum_low_q;
    logic [SUM_HIGH_W-1:0] sum_high_q;
    logic sum_carry_q;
    logic [SUM_LOW_W:0] sum_low_next;
    logic [SUM_W-1:0] sum;
    logic [PARTS-1:0][PART_SUM_W-1:0] square;

    // A start prefix is subtracted as its complement, and the missing one comes with the end
    // prefix of the same line. A restart then only loads the operand, which keeps it out of the
    // adder's path.
    assign sum_operand = wstat_row_add[col] ? delayed_sum_q[END_LANE] : ~prefix_sum_q[START_LANE];
    assign square_operand = wstat_row_add[col] ?
        delayed_square_q[END_LANE] : ~prefix_square_q[START_LANE];
    assign carry = HAS_START && wstat_row_add[col];

    assign update = wstat_row_add[col] || wstat_row_subtract[col];

    // Sum
    assign sum_low_next = {1'b0, sum_low_q} + (SUM_LOW_W + 1)'(sum_operand[SUM_LOW_W-1:0])
        + (SUM_LOW_W + 1)'(carry);

    always_ff @(posedge clk) begin
      if (update) begin
        if (wstat_row_restart[col]) begin
          sum_low_q   <= sum_operand[SUM_LOW_W-1:0];
          sum_high_q  <= sum_operand[SUM_W-1:SUM_LOW_W];
          sum_carry_q <= 1'b0;
        end else begin
          sum_low_q   <= sum_low_next[SUM_LOW_W-1:0];
          sum_high_q  <= sum_high_q + sum_operand[SUM_W-1:SUM_LOW_W] + SUM_HIGH_W'(sum_carry_q);
          sum_carry_q <= sum_low_next[SUM_LOW_W];
        end
      end
    end

    assign sum = {sum_high_q + SUM_HIGH_W'(sum_carry_q), sum_low_q};

    // Squares, each part on its own
    for (genvar part = 0; part < PARTS; part++) begin : g_part
      logic [PART_LOW_W-1:0] low_q;
      logic [PART_HIGH_W-1:0] high_q;
      logic carry_q;
      logic [PART_LOW_W:0] low_next;

      assign low_next = {1'b0, low_q} + (PART_LOW_W + 1)'(square_operand[part][PART_LOW_W-1:0])
          + (PART_LOW_W + 1)'(carry);

      always_ff @(posedge clk) begin
        if (update) begin
          if (wstat_row_restart[col]) begin
            low_q   <= square_operand[part][PART_LOW_W-1:0];
            high_q  <= square_operand[part][PART_SUM_W-1:PART_LOW_W];
            carry_q <= 1'b0;
          end else begin
            low_q   <= low_next[PART_LOW_W-1:0];
            high_q  <= high_q + square_operand[part][PART_SUM_W-1:PART_LOW_W]
                + PART_HIGH_W'(carry_q);
            carry_q <= low_next[PART_LOW_W];
          end
        end
      end

      assign square[part] = {high_q + PART_HIGH_W'(carry_q), low_q};
    end

    assign row_wstat_sum[col]        = sum;
    assign row_wstat_square_sum[col] = square;
  end

  // Three rows to two carry-save rows, and a fourth row added into them
  function automatic logic [1:0][SUM_W-1:0] sum_rows(
      input logic [SUM_W-1:0] first, input logic [SUM_W-1:0] second,
      input logic [SUM_W-1:0] third, input logic [SUM_W-1:0] fourth);
    logic [SUM_W-1:0] partial;
    logic [SUM_W-1:0] carry;
    partial = first ^ second ^ third;
    carry = SUM_W'({(first & second) | (first & third) | (second & third), 1'b0});
    return {SUM_W'({(partial & carry) | (partial & fourth) | (carry & fourth), 1'b0}),
            partial ^ carry ^ fourth};
  endfunction

  function automatic logic [1:0][PART_SUM_W-1:0] square_rows(
      input logic [PART_SUM_W-1:0] first, input logic [PART_SUM_W-1:0] second,
      input logic [PART_SUM_W-1:0] third, input logic [PART_SUM_W-1:0] fourth);
    logic [PART_SUM_W-1:0] partial;
    logic [PART_SUM_W-1:0] carry;
    partial = first ^ second ^ third;
    carry = PART_SUM_W'({(first & second) | (first & third) | (second & third), 1'b0});
    return {PART_SUM_W'({(partial & carry) | (partial & fourth) | (carry & fourth), 1'b0}),
            partial ^ carry ^ fourth};
  endfunction

endmodule
