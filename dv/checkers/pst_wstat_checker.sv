// Assertions for pst_wstat: word order, accumulator hand-over, lockstep drain and exact sums
// Reset is sampled by the clocked assertions as well as used by the model flops
/* verilator lint_off SYNCASYNCNET */
module pst_wstat_checker #(
    parameter int unsigned ARRAY_ROWS = 7,
    parameter int unsigned ARRAY_COLS = 31,
    parameter int unsigned KERNEL_SAMPLES = 24,
    parameter int unsigned KERNEL_LINES = 5,
    localparam int unsigned SEG_WORDS = pst_pkg::segment_words(KERNEL_SAMPLES, ARRAY_COLS),
    localparam int unsigned KERN_WORDS = pst_pkg::kernel_words(KERNEL_SAMPLES),
    localparam int unsigned SEG_INDEX_W = (SEG_WORDS > 1) ? $clog2(SEG_WORDS) : 1,
    localparam int unsigned KERN_INDEX_W = (KERN_WORDS > 1) ? $clog2(KERN_WORDS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic band_corr_beat,
    input logic band_corr_line_valid,
    input pst_pkg::pst_line_t band_corr_line,
    input logic band_corr_seg_valid,
    input logic [SEG_INDEX_W-1:0] band_corr_seg_index,
    input logic [ARRAY_ROWS-1:0][pst_pkg::AXI_DATA_W-1:0] band_corr_seg_word,
    input logic band_corr_kern_valid,
    input logic [KERN_INDEX_W-1:0] band_corr_kern_index,
    input logic [pst_pkg::AXI_DATA_W-1:0] band_corr_kern_word,
    input logic corr_wstat_capture,
    input logic corr_wstat_shift,
    input pst_pkg::pst_wstat_beat_t wstat_norm_beat,

    // Internal state
    input logic                  seg_done_q,
    input logic                  kern_done_q,
    input logic                  transfer,
    input logic                  buffer_busy_q,
    input logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] wstat_row_subtract,
    input logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] wstat_row_add,
    input logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] wstat_row_restart,
    input logic [ARRAY_ROWS-1:0]                 wstat_row_first_word,
    input logic                  kern_restart_valid
);

  import pst_pkg::SAMPLE_W;
  import pst_pkg::SUM_W;
  import pst_pkg::SQUARE_SUM_W;
  import pst_pkg::NORM_LANES;
  import pst_pkg::WORD_SAMPLES;

  localparam int unsigned SEG_SAMPLES = pst_pkg::segment_samples(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int unsigned SEG_SKIP = pst_pkg::segment_skip(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int unsigned KERN_SKIP = pst_pkg::kernel_skip(KERNEL_SAMPLES);
  localparam int unsigned CANDIDATES = ARRAY_ROWS * ARRAY_COLS;
  localparam int unsigned DRAIN_CYCLES = (CANDIDATES + NORM_LANES - 1) / NORM_LANES;
  localparam int unsigned SLOTS = 4;

  typedef struct packed {
    logic [SUM_W-1:0]        sum;
    logic [SQUARE_SUM_W-1:0] square;
  } stat_t;

  // Protocol bookkeeping
  logic line_pending_q;
  int unsigned next_seg_index_q;
  int unsigned next_kern_index_q;
  logic captured_q;
  int unsigned drain_index_q;

  // Reference model
  int model_seg_q[ARRAY_ROWS][SEG_SAMPLES];
  int model_kern_q[KERNEL_SAMPLES];
  int store_seg_q[KERNEL_LINES][ARRAY_ROWS][SEG_SAMPLES];
  int store_kern_q[KERNEL_LINES][KERNEL_SAMPLES];
  logic model_first_q;
  logic model_last_q;
  int unsigned model_line_q;
  stat_t expected_q[SLOTS][CANDIDATES];
  stat_t expected_kern_q[SLOTS];
  int unsigned head_q;
  int unsigned count_q;
  logic stats_match;

  function automatic int sample_of(logic [pst_pkg::AXI_DATA_W-1:0] word, int lane);
    return int'($signed(word[16*lane+:SAMPLE_W]));
  endfunction

  function automatic int seg_sample(int line, int row, int pos);
    return (line == KERNEL_LINES - 1) ? model_seg_q[row][pos] : store_seg_q[line][row][pos];
  endfunction

  function automatic int kern_sample(int line, int t);
    return (line == KERNEL_LINES - 1) ? model_kern_q[t] : store_kern_q[line][t];
  endfunction

  // Direct sums of one candidate window, the last line taken from the loaded samples
  function automatic stat_t window_stats(int row, int col);
    longint sum;
    longint square;
    sum = 0;
    square = 0;
    for (int line = 0; line < KERNEL_LINES; line++) begin
      for (int t = 0; t < KERNEL_SAMPLES; t++) begin
        longint s;
        s = longint'(seg_sample(line, row, t + col));
        sum += s;
        square += s * s;
      end
    end
    return '{sum: SUM_W'(sum), square: SQUARE_SUM_W'(square)};
  endfunction

  function automatic stat_t kernel_stats();
    longint sum;
    longint square;
    sum = 0;
    square = 0;
    for (int line = 0; line < KERNEL_LINES; line++) begin
      for (int t = 0; t < KERNEL_SAMPLES; t++) begin
        longint k;
        k = longint'(kern_sample(line, t));
        sum += k;
        square += k * k;
      end
    end
    return '{sum: SUM_W'(sum), square: SQUARE_SUM_W'(square)};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_pending_q    <= 1'b0;
      next_seg_index_q  <= 0;
      next_kern_index_q <= 0;
      captured_q        <= 1'b0;
      drain_index_q     <= 0;
      model_line_q      <= 0;
      head_q            <= 0;
      count_q           <= 0;
    end else begin
      if (band_corr_line_valid) begin
        line_pending_q <= 1'b1;
      end else if (band_corr_beat) begin
        line_pending_q <= 1'b0;
      end
      if (band_corr_seg_valid) begin
        next_seg_index_q <= 32'(band_corr_seg_index) + 1;
      end
      if (band_corr_kern_valid) begin
        next_kern_index_q <= 32'(band_corr_kern_index) + 1;
      end
      if (corr_wstat_capture) begin
        captured_q <= 1'b1;
      end else if (corr_wstat_shift && drain_index_q == DRAIN_CYCLES - 1) begin
        captured_q <= 1'b0;
      end
      if (corr_wstat_shift) begin
        drain_index_q <= (drain_index_q == DRAIN_CYCLES - 1) ? 0 : drain_index_q + 1;
      end

      // Model
      if (band_corr_beat && line_pending_q) begin
        int unsigned line;
        line = model_first_q ? 0 : model_line_q + 1;
        model_line_q <= line;
        if (line < KERNEL_LINES) begin
          store_kern_q[line] <= model_kern_q;
          store_seg_q[line]  <= model_seg_q;
        end
        if (model_last_q) begin
          int unsigned slot;
          slot = (head_q + count_q) % SLOTS;
          for (int row = 0; row < ARRAY_ROWS; row++) begin
            for (int col = 0; col < ARRAY_COLS; col++) begin
              expected_q[slot][row*ARRAY_COLS+col] <= window_stats(row, col);
            end
          end
          expected_kern_q[slot] <= kernel_stats();
        end
      end
      count_q <= count_q + 32'(band_corr_beat && line_pending_q && model_last_q)
          - 32'(corr_wstat_shift && drain_index_q == DRAIN_CYCLES - 1);
      if (corr_wstat_shift && drain_index_q == DRAIN_CYCLES - 1) begin
        head_q <= (head_q + 1) % SLOTS;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (band_corr_line_valid) begin
      model_first_q <= band_corr_line.first;
      model_last_q  <= band_corr_line.last;
    end
    if (band_corr_seg_valid) begin
      for (int row = 0; row < ARRAY_ROWS; row++) begin
        for (int lane = 0; lane < WORD_SAMPLES; lane++) begin
          int pos;
          pos = int'(band_corr_seg_index) * WORD_SAMPLES + lane - SEG_SKIP;
          if (pos >= 0 && pos < SEG_SAMPLES) begin
            model_seg_q[row][pos] <= sample_of(band_corr_seg_word[row], lane);
          end
        end
      end
    end
    if (band_corr_kern_valid) begin
      for (int lane = 0; lane < WORD_SAMPLES; lane++) begin
        int pos;
        pos = int'(band_corr_kern_index) * WORD_SAMPLES + lane - KERN_SKIP;
        if (pos >= 0 && pos < KERNEL_SAMPLES) begin
          model_kern_q[pos] <= sample_of(band_corr_kern_word, lane);
        end
      end
    end
  end

  always_comb begin
    stats_match = count_q != 0 && wstat_norm_beat.sk == expected_kern_q[head_q].sum
        && wstat_norm_beat.skk == expected_kern_q[head_q].square;
    for (int lane = 0; lane < NORM_LANES; lane++) begin
      int c;
      c = NORM_LANES * drain_index_q + lane;
      if (c < CANDIDATES && (wstat_norm_beat.ss[lane] != expected_q[head_q][c].sum
          || wstat_norm_beat.sss[lane] != expected_q[head_q][c].square)) begin
        stats_match = 1'b0;
      end
    end
  end

  // Words of a line arrive in index order, which the running sums rely on
  assert property (@(posedge clk) disable iff (!rst_n) band_corr_seg_valid
      |-> 32'(band_corr_seg_index) == (band_corr_line_valid ? 0 : next_seg_index_q))
  else $error("pst_wstat: segment word %0d out of order", band_corr_seg_index);

  assert property (@(posedge clk) disable iff (!rst_n) band_corr_kern_valid
      |-> 32'(band_corr_kern_index) == (band_corr_line_valid ? 0 : next_kern_index_q))
  else $error("pst_wstat: kernel word %0d out of order", band_corr_kern_index);

  assert property (@(posedge clk) disable iff (!rst_n) (wstat_row_subtract & wstat_row_add) == '0)
  else $error("pst_wstat: start and end prefix of one window in the same cycle");

  // Every row's copy of the update flags holds the same value. The first-word flag is decoded from
  // the word index whether a word is valid or not, so it is unknown where the load leaves the index
  // unknown, and the copies are compared including unknown bits.
  for (genvar row = 1; row < ARRAY_ROWS; row++) begin : g_copy
    assert property (@(posedge clk) disable iff (!rst_n)
        wstat_row_subtract[row] === wstat_row_subtract[0]
        && wstat_row_add[row] === wstat_row_add[0]
        && wstat_row_restart[row] === wstat_row_restart[0]
        && wstat_row_first_word[row] === wstat_row_first_word[0])
    else $error("pst_wstat: the update flags of row %0d differ from those of row 0", row);
  end

  // Accumulators hand over before they restart
  assert property (@(posedge clk) disable iff (!rst_n)
      wstat_row_restart != '0 |-> !seg_done_q || transfer)
  else $error("pst_wstat: window accumulators restarted over a finished point");

  assert property (@(posedge clk) disable iff (!rst_n)
      kern_restart_valid |-> !kern_done_q || transfer)
  else $error("pst_wstat: kernel accumulators restarted over a finished point");

  // At the smallest sizes the last line can finish one cycle after the capture, which is still
  // a cycle before the first shift
  assert property (@(posedge clk) disable iff (!rst_n) corr_wstat_capture
      && !(buffer_busy_q && !captured_q) && !transfer |=> transfer)
  else $error("pst_wstat: capture finds no finished point");

  assert property (@(posedge clk) disable iff (!rst_n)
      corr_wstat_shift |-> buffer_busy_q && captured_q)
  else $error("pst_wstat: shift without a captured point");

  // Lockstep with the corr drain: every beat carries the direct sums of its candidates
  assert property (@(posedge clk) disable iff (!rst_n) corr_wstat_shift |-> stats_match)
  else
    $error("pst_wstat: statistics differ from the direct sums in drain cycle %0d", drain_index_q);

endmodule
