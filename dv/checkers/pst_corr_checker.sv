// Assertions for pst_corr: load protocol, accumulator hand-over, drain stream and exact sums
// Reset is sampled by the clocked assertions as well as used by the model flops
/* verilator lint_off SYNCASYNCNET */
module pst_corr_checker #(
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
    input logic corr_band_ready,
    input logic corr_wstat_capture,
    input logic corr_wstat_shift,
    input logic corr_norm_valid,
    input pst_pkg::pst_corr_beat_t corr_norm_beat,
    input logic norm_corr_ready,
    input logic corr_csr_idle,

    // Internal state
    input logic acc_done_q,
    input logic drain_full_q,
    input logic valid_s2,
    input logic restart_s2,
    input logic last_s2
);

  import pst_pkg::SAMPLE_W;
  import pst_pkg::SKS_W;
  import pst_pkg::NORM_LANES;
  import pst_pkg::WORD_SAMPLES;

  localparam int unsigned SEG_SAMPLES = pst_pkg::segment_samples(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int unsigned SEG_SKIP = pst_pkg::segment_skip(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int unsigned KERN_SKIP = pst_pkg::kernel_skip(KERNEL_SAMPLES);
  localparam int unsigned CANDIDATES = ARRAY_ROWS * ARRAY_COLS;
  localparam int unsigned DRAIN_CYCLES = (CANDIDATES + NORM_LANES - 1) / NORM_LANES;
  localparam int unsigned SLOTS = 4;

  typedef logic signed [SKS_W-1:0] sks_t;

  // Protocol bookkeeping
  logic ready_at_beat_q;
  logic line_pending_q;
  logic open_q;
  int unsigned seg_words_q;
  int unsigned kern_words_q;
  int unsigned drain_index_q;
  int unsigned inside_q;
  logic [NORM_LANES-1:0] lane_mask;

  // Reference model: samples as loaded, then the direct sums of each point
  int model_seg_q[ARRAY_ROWS][SEG_SAMPLES];
  int model_kern_q[KERNEL_SAMPLES];
  int store_seg_q[KERNEL_LINES][ARRAY_ROWS][SEG_SAMPLES];
  int store_kern_q[KERNEL_LINES][KERNEL_SAMPLES];
  logic model_first_q;
  logic model_last_q;
  int unsigned model_line_q;
  sks_t expected_q[SLOTS][CANDIDATES];
  pst_pkg::pst_point_t expected_point_q[SLOTS];
  pst_pkg::pst_point_t model_point_q;
  int unsigned head_q;
  int unsigned count_q;
  logic sks_match;

  function automatic int sample_of(logic [pst_pkg::AXI_DATA_W-1:0] word, int lane);
    return int'($signed(word[16*lane+:SAMPLE_W]));
  endfunction

  // Direct sum of one candidate, the last line taken from the loaded samples
  function automatic sks_t direct_sum(int row, int col);
    longint sum;
    sum = 0;
    for (int line = 0; line < KERNEL_LINES; line++) begin
      for (int t = 0; t < KERNEL_SAMPLES; t++) begin
        if (line == KERNEL_LINES - 1) begin
          sum += longint'(model_kern_q[t]) * model_seg_q[row][t+col];
        end else begin
          sum += longint'(store_kern_q[line][t]) * store_seg_q[line][row][t+col];
        end
      end
    end
    return sks_t'(sum);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_at_beat_q <= 1'b0;
      line_pending_q  <= 1'b0;
      open_q          <= 1'b0;
      seg_words_q     <= 0;
      kern_words_q    <= 0;
      drain_index_q   <= 0;
      inside_q        <= 0;
      model_line_q    <= 0;
      head_q          <= 0;
      count_q         <= 0;
    end else begin
      if (band_corr_beat) begin
        ready_at_beat_q <= corr_band_ready;
        seg_words_q     <= 0;
        kern_words_q    <= 0;
      end
      if (band_corr_seg_valid) begin
        seg_words_q <= seg_words_q + 1;
      end
      if (band_corr_kern_valid) begin
        kern_words_q <= kern_words_q + 1;
      end
      if (band_corr_line_valid) begin
        line_pending_q <= 1'b1;
        open_q         <= !band_corr_line.last;
      end else if (band_corr_beat) begin
        line_pending_q <= 1'b0;
      end
      if (corr_norm_valid) begin
        drain_index_q <= (drain_index_q == DRAIN_CYCLES - 1) ? 0 : drain_index_q + 1;
      end
      inside_q <= inside_q + 32'(band_corr_line_valid && band_corr_line.first)
          - 32'(corr_norm_valid && corr_norm_beat.last);

      // Model: a loaded line joins its point at the beat that starts its compute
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
              expected_q[slot][row*ARRAY_COLS+col] <= direct_sum(row, col);
            end
          end
          expected_point_q[slot] <= model_point_q;
        end
      end
      count_q <= count_q + 32'(band_corr_beat && line_pending_q && model_last_q)
          - 32'(corr_norm_valid && drain_index_q == DRAIN_CYCLES - 1);
      if (corr_norm_valid && drain_index_q == DRAIN_CYCLES - 1) begin
        head_q <= (head_q + 1) % SLOTS;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (band_corr_line_valid) begin
      model_first_q <= band_corr_line.first;
      model_last_q  <= band_corr_line.last;
      if (band_corr_line.first) begin
        model_point_q <= band_corr_line.point;
      end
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
    sks_match = count_q != 0 && corr_norm_beat.point == expected_point_q[head_q];
    for (int lane = 0; lane < NORM_LANES; lane++) begin
      int c;
      c = NORM_LANES * drain_index_q + lane;
      lane_mask[lane] = c < CANDIDATES;
      if (c < CANDIDATES && corr_norm_beat.sks[lane] != expected_q[head_q][c]) begin
        sks_match = 1'b0;
      end
    end
  end

  // Loads
  assert property (@(posedge clk) disable iff (!rst_n)
      band_corr_beat |-> !band_corr_seg_valid && !band_corr_kern_valid && !band_corr_line_valid)
  else $error("pst_corr: load in the cycle of band_corr_beat");

  assert property (@(posedge clk) disable iff (!rst_n)
      band_corr_seg_valid |-> 32'(band_corr_seg_index) < SEG_WORDS)
  else $error("pst_corr: segment word index out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
      band_corr_kern_valid |-> 32'(band_corr_kern_index) < KERN_WORDS)
  else $error("pst_corr: kernel word index out of range");

  assert property (@(posedge clk) disable iff (!rst_n) band_corr_line_valid |-> !line_pending_q)
  else $error("pst_corr: two lines announced in one beat");

  assert property (@(posedge clk) disable iff (!rst_n)
      band_corr_beat && line_pending_q |-> seg_words_q == SEG_WORDS && kern_words_q == KERN_WORDS)
  else
    $error(
        "pst_corr: line incomplete at the beat, %0d segment and %0d kernel words",
        seg_words_q,
        kern_words_q
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      (band_corr_seg_valid || band_corr_kern_valid) |-> band_corr_line_valid || line_pending_q)
  else $error("pst_corr: load word without a line announcement");

  assert property (@(posedge clk) disable iff (!rst_n)
      band_corr_line_valid |-> band_corr_line.first == !open_q)
  else $error("pst_corr: line out of order within its point");

  assert property (@(posedge clk) disable iff (!rst_n)
      band_corr_line_valid && band_corr_line.first |-> ready_at_beat_q)
  else $error("pst_corr: point dispatched while ready was low");

  // Accumulators hand over before they restart
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_wstat_capture |-> acc_done_q && !drain_full_q && !corr_norm_valid)
  else $error("pst_corr: capture without a finished point or into a full buffer");

  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s2 && restart_s2 |-> !acc_done_q || corr_wstat_capture)
  else $error("pst_corr: accumulators restarted over a point not yet captured");

  assert property (@(posedge clk) disable iff (!rst_n) valid_s2 && last_s2 |-> !acc_done_q)
  else $error("pst_corr: point finished while the previous one is still held");

  // Drain stream
  assert property (@(posedge clk) disable iff (!rst_n) corr_wstat_shift == corr_norm_valid)
  else $error("pst_corr: shift and valid differ");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      corr_norm_valid
  ) |-> $past(
      norm_corr_ready
  ) && $past(
      drain_full_q
  ))
  else $error("pst_corr: drain started without norm ready");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      corr_norm_valid
  ) |-> corr_norm_valid [* DRAIN_CYCLES] ##1 !corr_norm_valid)
  else $error("pst_corr: drain is not %0d cycles without a stall", DRAIN_CYCLES);

  assert property (@(posedge clk) disable iff (!rst_n)
      corr_norm_valid |-> corr_norm_beat.first == (drain_index_q == 0)
      && corr_norm_beat.last == (drain_index_q == DRAIN_CYCLES - 1)
      && corr_norm_beat.valid == lane_mask)
  else $error("pst_corr: first, last or lane mask wrong in drain cycle %0d", drain_index_q);

  // Every drained Sks equals the direct sum over its point, and the descriptor is the point's
  assert property (@(posedge clk) disable iff (!rst_n) corr_norm_valid |-> sks_match)
  else
    $error(
        "pst_corr: Sks or descriptor differs from the direct sum in drain cycle %0d", drain_index_q
    );

  // Idle
  assert property (@(posedge clk) disable iff (!rst_n) corr_csr_idle == (inside_q == 0))
  else $error("pst_corr: idle %b with %0d points inside", corr_csr_idle, inside_q);

  assert property (@(posedge clk) !rst_n |-> !corr_band_ready && !corr_norm_valid
      && !corr_wstat_capture)
  else $error("pst_corr: ready, valid or capture high in reset");

endmodule
