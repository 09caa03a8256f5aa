// Window statistics: Ss and Sss of every candidate window and Sk, Skk of the kernel
//
// The unit listens to the same loads as its pst_corr and sums each line while its words arrive,
// one word a cycle, so a line is finished a few cycles after its last word. The per-line sums
// accumulate over the lines of a point. A finished point moves into the drain buffer as soon as
// that buffer is empty, and the buffer then shifts on corr_wstat_shift in step with the corr
// drain. At full size this is well before the corr_wstat_capture of the point. At the smallest
// sizes it can come one cycle after it, which is still a cycle ahead of the first shift.
module pst_wstat
  import pst_pkg::AXI_DATA_W, pst_pkg::SAMPLE_W, pst_pkg::WORD_SAMPLES, pst_pkg::NORM_LANES,
      pst_pkg::SUM_W, pst_pkg::SQUARE_SUM_W, pst_pkg::pst_line_t, pst_pkg::pst_wstat_beat_t;
#(
    parameter int unsigned ARRAY_ROWS = pst_pkg::ARRAY_ROWS,
    parameter int unsigned ARRAY_COLS = pst_pkg::ARRAY_COLS,
    parameter int unsigned KERNEL_SAMPLES = pst_pkg::KERNEL_SAMPLES,
    // The lines of a point are marked by the band's first and last flags
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned KERNEL_LINES = pst_pkg::KERNEL_LINES,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned SEG_WORDS = pst_pkg::segment_words(KERNEL_SAMPLES, ARRAY_COLS),
    localparam int unsigned KERN_WORDS = pst_pkg::kernel_words(KERNEL_SAMPLES),
    localparam int unsigned SEG_INDEX_W = (SEG_WORDS > 1) ? $clog2(SEG_WORDS) : 1,
    localparam int unsigned KERN_INDEX_W = (KERN_WORDS > 1) ? $clog2(KERN_WORDS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Array loads, shared with pst_corr. The beat and the point descriptor are not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                         band_corr_beat,
    input logic                                         band_corr_line_valid,
    input pst_line_t                                    band_corr_line,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                         band_corr_seg_valid,
    input logic      [ SEG_INDEX_W-1:0]                 band_corr_seg_index,
    input logic      [  ARRAY_ROWS-1:0][AXI_DATA_W-1:0] band_corr_seg_word,
    input logic                                         band_corr_kern_valid,
    input logic      [KERN_INDEX_W-1:0]                 band_corr_kern_index,
    // Bits 15:12 of each sample are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      [  AXI_DATA_W-1:0]                 band_corr_kern_word,
    /* verilator lint_on UNUSEDSIGNAL */

    // Drain. The buffer is loaded without the capture, see above.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            corr_wstat_capture,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            corr_wstat_shift,
    output pst_wstat_beat_t wstat_norm_beat
);

  localparam int unsigned LEVELS = $clog2(WORD_SAMPLES);
  localparam int unsigned SEG_SKIP = pst_pkg::segment_skip(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int unsigned KERN_SKIP = pst_pkg::kernel_skip(KERNEL_SAMPLES);
  localparam int unsigned SQUARE_W = 2 * SAMPLE_W - 1;
  localparam int unsigned SQUARE_SPLIT = SAMPLE_W - 1;
  localparam int unsigned PART_W = SQUARE_W - SQUARE_SPLIT;
  localparam int unsigned PARTS = 2;
  localparam int unsigned PART_SUM_W = SQUARE_SUM_W - SQUARE_SPLIT;
  localparam int unsigned CANDIDATES = ARRAY_ROWS * ARRAY_COLS;
  localparam int unsigned DRAIN_CYCLES = (CANDIDATES + NORM_LANES - 1) / NORM_LANES;
  localparam int unsigned DRAIN_ENTRIES = DRAIN_CYCLES * NORM_LANES;
  localparam int unsigned DRAIN_W = (DRAIN_CYCLES > 1) ? $clog2(DRAIN_CYCLES) : 1;
  localparam logic [DRAIN_W-1:0] LAST_DRAIN = DRAIN_W'(DRAIN_CYCLES - 1);
  localparam int unsigned SEG_STAGES = LEVELS + 4;
  localparam int unsigned PREFIX_STAGE = LEVELS + 2;
  localparam int unsigned DELAYED_STAGE = LEVELS + 3;
  localparam int unsigned KERN_STAGE = LEVELS + 2;
  localparam int unsigned POS_W = KERN_INDEX_W + LEVELS + 1;
  localparam int unsigned HALF_W = SAMPLE_W / 2;
  localparam int unsigned HIGH_SQUARE_W = 2 * (SAMPLE_W - HALF_W) - 1;
  localparam int unsigned CROSS_TERM_W = SAMPLE_W;
  localparam int unsigned LOW_SQUARE_W = 2 * HALF_W;

  typedef struct packed {
    logic [HIGH_SQUARE_W-1:0] high_square;
    logic [CROSS_TERM_W-1:0]  cross_term;
    logic [LOW_SQUARE_W-1:0]  low_square;
  } partial_t;

  // Line flags of the words in flight
  logic load_first_q;
  logic load_last_q;
  logic word_first;
  logic word_last;

  // Segment pipeline control
  logic [SEG_STAGES-1:0] seg_valid_q;
  logic [SEG_STAGES-1:0][SEG_INDEX_W-1:0] seg_word_q;
  logic [SEG_STAGES-1:0] seg_first_q;
  logic [SEG_STAGES-1:0] seg_last_q;
  logic [ARRAY_COLS-1:0] subtract_next;
  logic [ARRAY_COLS-1:0] add_next;
  logic [ARRAY_COLS-1:0] restart_next;
  logic first_word_next;
  logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] wstat_row_subtract_q;
  logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] wstat_row_add_q;
  logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] wstat_row_restart_q;
  logic [ARRAY_ROWS-1:0] wstat_row_first_word_q;

  // Row sums
  logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0][SUM_W-1:0] row_wstat_sum;
  logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0][PARTS-1:0][PART_SUM_W-1:0] row_wstat_square_sum;
  logic [DRAIN_ENTRIES-1:0][SUM_W-1:0] array_sum;
  logic [DRAIN_ENTRIES-1:0][SQUARE_SUM_W-1:0] array_square_sum;

  // Kernel pipeline
  logic [WORD_SAMPLES-1:0] kern_lane_mask;
  logic [WORD_SAMPLES-1:0][SAMPLE_W-1:0] kern_sample_q;
  logic [WORD_SAMPLES-1:0][SAMPLE_W-1:0] kern_partial_sample_q;
  partial_t [WORD_SAMPLES-1:0] kern_partial_q;
  logic [KERN_STAGE:0] kern_valid_q;
  logic [KERN_STAGE:0][KERN_INDEX_W-1:0] kern_word_q;
  logic [KERN_STAGE:0] kern_first_q;
  logic [KERN_STAGE:0] kern_last_q;
  logic [SUM_W-1:0] kern_sum_q;
  logic [PARTS-1:0][PART_SUM_W-1:0] kern_square_q;
  logic kern_restart_q;

  // Point completion and drain buffer
  logic seg_done_q;
  logic kern_done_q;
  logic transfer;
  logic buffer_busy_q;
  logic [DRAIN_W-1:0] shift_count_q;
  logic [DRAIN_ENTRIES-1:0][SUM_W-1:0] buffer_sum_q;
  logic [DRAIN_ENTRIES-1:0][SQUARE_SUM_W-1:0] buffer_square_q;
  logic [SUM_W-1:0] buffer_kern_sum_q;
  logic [SQUARE_SUM_W-1:0] buffer_kern_square_q;

  // Line flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_first_q <= 1'b0;
      load_last_q  <= 1'b0;
    end else if (band_corr_line_valid) begin
      load_first_q <= band_corr_line.first;
      load_last_q  <= band_corr_line.last;
    end
  end

  assign word_first = band_corr_line_valid ? band_corr_line.first : load_first_q;
  assign word_last  = band_corr_line_valid ? band_corr_line.last : load_last_q;

  // Segment pipeline control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_valid_q <= '0;
      seg_word_q  <= '0;
      seg_first_q <= '0;
      seg_last_q  <= '0;
    end else begin
      seg_valid_q <= {seg_valid_q[SEG_STAGES-2:0], band_corr_seg_valid};
      seg_word_q  <= {seg_word_q[SEG_STAGES-2:0], band_corr_seg_index};
      seg_first_q <= {seg_first_q[SEG_STAGES-2:0], word_first};
      seg_last_q  <= {seg_last_q[SEG_STAGES-2:0], word_last};
    end
  end

  // Window updates and the first word of a line
  // The flags are decoded a stage early and registered, because each one reaches the
  // accumulators of a column or the running prefix of a row, and its buffer tree would otherwise
  // sit in front of their adders. Every row has its own copy of the registers, so that one copy
  // drives a single row. The copies must be kept, or synthesis joins them again.
  assign first_word_next = seg_word_q[LEVELS-1] == '0;

  for (genvar col = 0; col < ARRAY_COLS; col++) begin : g_event
    localparam int START_POS = col + SEG_SKIP - 1;
    localparam int END_POS = col + SEG_SKIP + KERNEL_SAMPLES - 1;
    localparam logic [SEG_INDEX_W-1:0] START_WORD = (START_POS < 0) ? '0 :
        SEG_INDEX_W'(START_POS / WORD_SAMPLES);
    localparam logic [SEG_INDEX_W-1:0] END_WORD = SEG_INDEX_W'(END_POS / WORD_SAMPLES);

    if (START_POS < 0) begin : g_no_start
      assign subtract_next[col] = 1'b0;
      assign restart_next[col]  = add_next[col] && seg_first_q[DELAYED_STAGE-1];
    end else begin : g_start
      assign subtract_next[col] = seg_valid_q[PREFIX_STAGE-1]
          && seg_word_q[PREFIX_STAGE-1] == START_WORD;
      assign restart_next[col] = subtract_next[col] && seg_first_q[PREFIX_STAGE-1];
    end

    assign add_next[col] = seg_valid_q[DELAYED_STAGE-1] && seg_word_q[DELAYED_STAGE-1] == END_WORD;
  end

  // Rows
  for (genvar row = 0; row < ARRAY_ROWS; row++) begin : g_row
    (* keep *)
    logic [ARRAY_COLS-1:0] subtract_q;
    (* keep *)
    logic [ARRAY_COLS-1:0] add_q;
    (* keep *)
    logic [ARRAY_COLS-1:0] restart_q;
    (* keep *)
    logic                  first_word_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        subtract_q   <= '0;
        add_q        <= '0;
        restart_q    <= '0;
        first_word_q <= 1'b0;
      end else begin
        subtract_q   <= subtract_next;
        add_q        <= add_next;
        restart_q    <= restart_next;
        first_word_q <= first_word_next;
      end
    end

    assign wstat_row_subtract_q[row]   = subtract_q;
    assign wstat_row_add_q[row]        = add_q;
    assign wstat_row_restart_q[row]    = restart_q;
    assign wstat_row_first_word_q[row] = first_word_q;

    pst_wstat_row #(
        .ARRAY_COLS    (ARRAY_COLS),
        .KERNEL_SAMPLES(KERNEL_SAMPLES)
    ) u_row (
        .clk                  (clk),
        .band_corr_seg_valid  (band_corr_seg_valid),
        .band_corr_seg_word   (band_corr_seg_word[row]),
        .wstat_row_stage_valid(seg_valid_q[PREFIX_STAGE:0]),
        .wstat_row_first_word (wstat_row_first_word_q[row]),
        .wstat_row_subtract   (wstat_row_subtract_q[row]),
        .wstat_row_add        (wstat_row_add_q[row]),
        .wstat_row_restart    (wstat_row_restart_q[row]),
        .row_wstat_sum        (row_wstat_sum[row]),
        .row_wstat_square_sum (row_wstat_square_sum[row])
    );

    assign array_sum[row*ARRAY_COLS+:ARRAY_COLS] = row_wstat_sum[row];

    for (genvar col = 0; col < ARRAY_COLS; col++) begin : g_col
      assign array_square_sum[row*ARRAY_COLS+col] = square_join(row_wstat_square_sum[row][col]);
    end
  end

  if (DRAIN_ENTRIES > CANDIDATES) begin : g_pad
    assign array_sum[DRAIN_ENTRIES-1:CANDIDATES]        = '0;
    assign array_square_sum[DRAIN_ENTRIES-1:CANDIDATES] = '0;
  end

  // Kernel lanes inside the kernel line
  always_comb begin
    for (int lane = 0; lane < WORD_SAMPLES; lane++) begin
      logic [POS_W-1:0] pos;
      pos = {1'b0, band_corr_kern_index, LEVELS'(lane)};
      kern_lane_mask[lane] = pos >= POS_W'(KERN_SKIP) && pos < POS_W'(KERN_SKIP + KERNEL_SAMPLES);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kern_valid_q <= '0;
      kern_word_q  <= '0;
      kern_first_q <= '0;
      kern_last_q  <= '0;
    end else begin
      kern_valid_q <= {kern_valid_q[KERN_STAGE-1:0], band_corr_kern_valid};
      kern_word_q  <= {kern_word_q[KERN_STAGE-1:0], band_corr_kern_index};
      kern_first_q <= {kern_first_q[KERN_STAGE-1:0], word_first};
      kern_last_q  <= {kern_last_q[KERN_STAGE-1:0], word_last};
    end
  end

  // The restart is decoded a stage early, so its fan-out stays out of the accumulator adders
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kern_restart_q <= 1'b0;
    end else begin
      kern_restart_q <= kern_first_q[KERN_STAGE-1] && kern_word_q[KERN_STAGE-1] == '0;
    end
  end

  // Kernel samples, registered before the partial products of their squares
  always_ff @(posedge clk) begin
    if (band_corr_kern_valid) begin
      for (int lane = 0; lane < WORD_SAMPLES; lane++) begin
        kern_sample_q[lane] <= kern_lane_mask[lane] ? band_corr_kern_word[16*lane+:SAMPLE_W] : '0;
      end
    end
  end

  // The kernel takes one stage more than the rows for its squares. It still finishes before the
  // segment, which has two more stages after its tree.
  always_ff @(posedge clk) begin
    if (kern_valid_q[0]) begin
      for (int lane = 0; lane < WORD_SAMPLES; lane++) begin
        kern_partial_sample_q[lane] <= kern_sample_q[lane];
        kern_partial_q[lane] <= square_partials(kern_sample_q[lane]);
      end
    end
  end

  // Kernel word sums, one tree level per stage
  for (genvar level = 0; level <= LEVELS; level++) begin : g_kern_level
    localparam int unsigned LANES = WORD_SAMPLES >> level;
    localparam int unsigned LEVEL_SUM_W = SAMPLE_W + level;
    localparam int unsigned LEVEL_PART_W = PART_W + level;

    logic [LANES-1:0][LEVEL_SUM_W-1:0] sum_q;
    logic [LANES-1:0][PARTS-1:0][LEVEL_PART_W-1:0] square_q;

    if (level == 0) begin : g_square
      always_ff @(posedge clk) begin
        if (kern_valid_q[1]) begin
          for (int lane = 0; lane < WORD_SAMPLES; lane++) begin
            sum_q[lane] <= kern_partial_sample_q[lane];
            square_q[lane] <= kernel_square_parts(kern_partial_q[lane]);
          end
        end
      end
    end else begin : g_tree
      logic [2*LANES-1:0][LEVEL_SUM_W-2:0] lower_sum;
      logic [2*LANES-1:0][PARTS-1:0][LEVEL_PART_W-2:0] lower_square;

      assign lower_sum    = g_kern_level[level-1].sum_q;
      assign lower_square = g_kern_level[level-1].square_q;

      always_ff @(posedge clk) begin
        if (kern_valid_q[level+1]) begin
          for (int lane = 0; lane < LANES; lane++) begin
            sum_q[lane] <= LEVEL_SUM_W'($signed(
                lower_sum[2*lane]
            )) + LEVEL_SUM_W'($signed(
                lower_sum[2*lane+1]
            ));
            for (int part = 0; part < PARTS; part++) begin
              square_q[lane][part] <= LEVEL_PART_W'(lower_square[2*lane][part])
                  + LEVEL_PART_W'(lower_square[2*lane+1][part]);
            end
          end
        end
      end
    end
  end

  // Kernel accumulators
  always_ff @(posedge clk) begin
    if (kern_valid_q[KERN_STAGE]) begin
      if (kern_restart_q) begin
        kern_sum_q <= SUM_W'($signed(g_kern_level[LEVELS].sum_q[0]));
      end else begin
        kern_sum_q <= kern_sum_q + SUM_W'($signed(g_kern_level[LEVELS].sum_q[0]));
      end
      for (int part = 0; part < PARTS; part++) begin
        if (kern_restart_q) begin
          kern_square_q[part] <= PART_SUM_W'(g_kern_level[LEVELS].square_q[0][part]);
        end else begin
          kern_square_q[part] <= kern_square_q[part]
              + PART_SUM_W'(g_kern_level[LEVELS].square_q[0][part]);
        end
      end
    end
  end

  // Point completion
  assign transfer = seg_done_q && kern_done_q && !buffer_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_done_q  <= 1'b0;
      kern_done_q <= 1'b0;
    end else begin
      if (seg_valid_q[DELAYED_STAGE] && seg_last_q[DELAYED_STAGE]
          && seg_word_q[DELAYED_STAGE] == SEG_INDEX_W'(SEG_WORDS - 1)) begin
        seg_done_q <= 1'b1;
      end else if (transfer) begin
        seg_done_q <= 1'b0;
      end
      if (kern_valid_q[KERN_STAGE] && kern_last_q[KERN_STAGE]
          && kern_word_q[KERN_STAGE] == KERN_INDEX_W'(KERN_WORDS - 1)) begin
        kern_done_q <= 1'b1;
      end else if (transfer) begin
        kern_done_q <= 1'b0;
      end
    end
  end

  // Drain buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_busy_q <= 1'b0;
      shift_count_q <= '0;
    end else if (transfer) begin
      buffer_busy_q <= 1'b1;
      shift_count_q <= '0;
    end else if (corr_wstat_shift) begin
      buffer_busy_q <= shift_count_q != LAST_DRAIN;
      shift_count_q <= shift_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (transfer) begin
      buffer_sum_q         <= array_sum;
      buffer_square_q      <= array_square_sum;
      buffer_kern_sum_q    <= kern_sum_q;
      buffer_kern_square_q <= square_join(kern_square_q);
    end else if (corr_wstat_shift) begin
      buffer_sum_q    <= buffer_sum_q >> (NORM_LANES * SUM_W);
      buffer_square_q <= buffer_square_q >> (NORM_LANES * SQUARE_SUM_W);
    end
  end

  always_comb begin
    wstat_norm_beat.ss  = buffer_sum_q[NORM_LANES-1:0];
    wstat_norm_beat.sss = buffer_square_q[NORM_LANES-1:0];
    wstat_norm_beat.sk  = buffer_kern_sum_q;
    wstat_norm_beat.skk = buffer_kern_square_q;
  end

  // Kernel squares are split into partial products and travel as a low and a high part, as in
  // the rows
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

  function automatic logic [PARTS-1:0][PART_W-1:0] kernel_square_parts(input partial_t partial);
    logic [SQUARE_W-1:0] product;
    product = (SQUARE_W'(partial.high_square) << (2 * HALF_W))
        + (SQUARE_W'($signed(partial.cross_term)) << (HALF_W + 1))
        + SQUARE_W'(partial.low_square);
    return {PART_W'(product[SQUARE_W-1:SQUARE_SPLIT]), PART_W'(product[SQUARE_SPLIT-1:0])};
  endfunction

  function automatic logic [SQUARE_SUM_W-1:0] square_join(
      input logic [PARTS-1:0][PART_SUM_W-1:0] parts);
    return SQUARE_SUM_W'(parts[0]) + (SQUARE_SUM_W'(parts[1]) << SQUARE_SPLIT);
  endfunction

endmodule
