// Assertions for pst_corr: load protocol, operand routing, products, accumulation, drain and sums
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
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);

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

  // Tap schedule of the line in compute, as the beats give it
  logic compute_start;
  logic tap_valid_q;
  int unsigned tap_q;
  logic compute_first_q;
  logic compute_last_q;
  int compute_kern_q[KERNEL_SAMPLES];
  int compute_seg_q[ARRAY_ROWS][SEG_SAMPLES];
  logic valid_s1_q;
  logic restart_s1_q;
  logic last_s1_q;
  logic valid_s2_q;
  logic restart_s2_q;
  logic last_s2_q;
  logic finish;

  // PE signals
  logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0][SAMPLE_W-1:0] pe_kern;
  logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0][SAMPLE_W-1:0] pe_seg;
  logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] pe_valid_s0;
  logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] pe_valid_s1;
  logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] pe_valid_s2;
  logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] pe_restart_s2;
  logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0][pst_pkg::PRODUCT_W-1:0] pe_product;
  logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0][pst_pkg::PRODUCT_W-1:0] pe_operand_product;
  logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0][SKS_W-1:0] pe_sum;
  logic stages_match;
  logic operands_match;

  // Sums of each PE's products, and the finished points waiting for their drain
  sks_t product_sum_q[CANDIDATES];
  logic product_sum_valid_q;
  sks_t product_sum_next[CANDIDATES];
  sks_t finished_q[SLOTS][CANDIDATES];
  int unsigned finished_head_q;
  int unsigned finished_count_q;
  logic accumulators_match;
  logic finished_match;

  // Hand-over and drain, as the interface gives them
  logic done_q;
  logic full_q;
  logic start_q;
  int unsigned left_q;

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

  // PEs, seen from the array
  for (genvar row = 0; row < ARRAY_ROWS; row++) begin : g_row
    for (genvar col = 0; col < ARRAY_COLS; col++) begin : g_col
      assign pe_kern[row][col]       = pst_corr.g_row[row].u_row.g_pe[col].u_pe.corr_pe_kern_sample;
      assign pe_seg[row][col]        = pst_corr.g_row[row].u_row.g_pe[col].u_pe.corr_pe_seg_sample;
      assign pe_valid_s0[row][col]   = pst_corr.g_row[row].u_row.g_pe[col].u_pe.corr_pe_valid_s0;
      assign pe_valid_s1[row][col]   = pst_corr.g_row[row].u_row.g_pe[col].u_pe.corr_pe_valid_s1;
      assign pe_valid_s2[row][col]   = pst_corr.g_row[row].u_row.g_pe[col].u_pe.corr_pe_valid_s2;
      assign pe_restart_s2[row][col] = pst_corr.g_row[row].u_row.g_pe[col].u_pe.corr_pe_restart_s2;
      assign pe_product[row][col]    = pst_corr.g_row[row].u_row.g_pe[col].u_pe.product_s2;
      assign pe_sum[row][col]        = pst_corr.g_row[row].u_row.g_pe[col].u_pe.pe_corr_sum;

      assign pe_operand_product[row][col] =
          $signed({{SAMPLE_W{pe_kern[row][col][SAMPLE_W-1]}}, pe_kern[row][col]})
          * $signed({{SAMPLE_W{pe_seg[row][col][SAMPLE_W-1]}}, pe_seg[row][col]});

      // The product of the two samples taken two cycles before
      assert property (@(posedge clk) disable iff (!rst_n)
          pe_valid_s0[row][col] ##1 pe_valid_s1[row][col] |=> pe_product[row][col]
          == $past(pe_operand_product[row][col], 2))
      else
        $error(
            "pst_corr: PE row %0d column %0d product %0d, expected %0d x %0d",
            row,
            col,
            int'($signed(pe_product[row][col])),
            int'($signed($past(pe_kern[row][col], 2))),
            int'($signed($past(pe_seg[row][col], 2)))
        );
    end
  end

  // Tap schedule: a line loaded during one beat is computed in the next, tap t in cycle t + 1
  // after that beat, and its product reaches the accumulator two cycles later
  assign compute_start = band_corr_beat && line_pending_q;
  assign finish = valid_s2_q && last_s2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_valid_q     <= 1'b0;
      tap_q           <= 0;
      compute_first_q <= 1'b0;
      compute_last_q  <= 1'b0;
      valid_s1_q      <= 1'b0;
      restart_s1_q    <= 1'b0;
      last_s1_q       <= 1'b0;
      valid_s2_q      <= 1'b0;
      restart_s2_q    <= 1'b0;
      last_s2_q       <= 1'b0;
    end else begin
      if (compute_start) begin
        tap_valid_q     <= 1'b1;
        tap_q           <= 0;
        compute_first_q <= model_first_q;
        compute_last_q  <= model_last_q;
      end else if (tap_valid_q) begin
        tap_valid_q <= tap_q != KERNEL_SAMPLES - 1;
        tap_q       <= tap_q + 1;
      end
      valid_s1_q   <= tap_valid_q;
      restart_s1_q <= tap_valid_q && compute_first_q && tap_q == 0;
      last_s1_q    <= tap_valid_q && compute_last_q && tap_q == KERNEL_SAMPLES - 1;
      valid_s2_q   <= valid_s1_q;
      restart_s2_q <= restart_s1_q;
      last_s2_q    <= last_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (compute_start) begin
      compute_kern_q <= model_kern_q;
      compute_seg_q  <= model_seg_q;
    end
  end

  always_comb begin
    stages_match = 1'b1;
    operands_match = 1'b1;
    for (int row = 0; row < ARRAY_ROWS; row++) begin
      for (int col = 0; col < ARRAY_COLS; col++) begin
        stages_match &= pe_valid_s0[row][col] == tap_valid_q;
        stages_match &= pe_valid_s1[row][col] == valid_s1_q;
        stages_match &= pe_valid_s2[row][col] == valid_s2_q;
        stages_match &= pe_restart_s2[row][col] == restart_s2_q;
        if (tap_valid_q && tap_q < KERNEL_SAMPLES) begin
          operands_match &= int'($signed(pe_kern[row][col])) == compute_kern_q[tap_q];
          operands_match &= int'($signed(pe_seg[row][col])) == compute_seg_q[row][tap_q+col];
        end
      end
    end
  end

  // Product sums: every accumulator against the sum of its own PE's products
  always_comb begin
    for (int row = 0; row < ARRAY_ROWS; row++) begin
      for (int col = 0; col < ARRAY_COLS; col++) begin
        product_sum_next[row*ARRAY_COLS+col] = (restart_s2_q ? '0 : product_sum_q[row*ARRAY_COLS+col])
            + SKS_W'($signed(pe_product[row][col]));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_sum_valid_q <= 1'b0;
      finished_head_q     <= 0;
      finished_count_q    <= 0;
    end else begin
      if (valid_s2_q && restart_s2_q) begin
        product_sum_valid_q <= 1'b1;
      end
      if (valid_s2_q) begin
        product_sum_q <= product_sum_next;
      end
      if (finish) begin
        finished_q[(finished_head_q+finished_count_q)%SLOTS] <= product_sum_next;
      end
      finished_count_q <= finished_count_q + 32'(finish)
          - 32'(corr_norm_valid && drain_index_q == DRAIN_CYCLES - 1);
      if (corr_norm_valid && drain_index_q == DRAIN_CYCLES - 1) begin
        finished_head_q <= (finished_head_q + 1) % SLOTS;
      end
    end
  end

  always_comb begin
    accumulators_match = 1'b1;
    for (int row = 0; row < ARRAY_ROWS; row++) begin
      for (int col = 0; col < ARRAY_COLS; col++) begin
        accumulators_match &= pe_sum[row][col] == product_sum_q[row*ARRAY_COLS+col];
      end
    end
    finished_match = finished_count_q != 0;
    for (int lane = 0; lane < NORM_LANES; lane++) begin
      int c;
      c = NORM_LANES * drain_index_q + lane;
      if (c < CANDIDATES && corr_norm_beat.sks[lane] != finished_q[finished_head_q][c]) begin
        finished_match = 1'b0;
      end
    end
  end

  // Hand-over: a finished point waits for the drain buffer, and the buffer for norm ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q  <= 1'b0;
      full_q  <= 1'b0;
      start_q <= 1'b0;
      left_q  <= 0;
    end else begin
      done_q  <= (done_q && !corr_wstat_capture) || finish;
      full_q  <= corr_wstat_capture || (full_q && !(corr_norm_valid && corr_norm_beat.last));
      start_q <= full_q && !corr_norm_valid && norm_corr_ready;
      if (start_q) begin
        left_q <= DRAIN_CYCLES - 1;
      end else if (left_q != 0) begin
        left_q <= left_q - 1;
      end
    end
  end

  // Operand routing
  assert property (@(posedge clk) disable iff (!rst_n) stages_match)
  else $error("pst_corr: PE stage valid or restart off the tap schedule");

  assert property (@(posedge clk) disable iff (!rst_n) tap_valid_q |-> operands_match)
  else $error("pst_corr: a PE operand in tap %0d is not the sample the direct sum pairs", tap_q);

  // Accumulation and drain of the products
  assert property (@(posedge clk) disable iff (!rst_n) product_sum_valid_q |-> accumulators_match)
  else $error("pst_corr: an accumulator differs from the sum of its PE's products");

  assert property (@(posedge clk) disable iff (!rst_n) corr_norm_valid |-> finished_match)
  else $error("pst_corr: drained Sks differs from the product sums in drain cycle %0d", drain_index_q);

  assert property (@(posedge clk) disable iff (!rst_n) finish |-> !done_q && finished_count_q < 2)
  else $error("pst_corr: a point finished over one still held");

  // Latencies: capture K + 3 cycles after the last line's beat when the buffer is free, else as
  // soon as it frees, then the first drain beat after a cycle with the buffer full and norm ready
  assert property (@(posedge clk) disable iff (!rst_n) corr_wstat_capture == (done_q && !full_q))
  else $error("pst_corr: capture %b with finished %b and buffer full %b", corr_wstat_capture, done_q,
              full_q);

  assert property (@(posedge clk) disable iff (!rst_n) corr_norm_valid == (start_q || left_q != 0))
  else $error("pst_corr: drain valid %b off the drain schedule", corr_norm_valid);

  assert property (@(posedge clk) disable iff (!rst_n)
      corr_norm_valid |-> corr_norm_beat.first == start_q
      && corr_norm_beat.last == (start_q ? DRAIN_CYCLES == 1 : left_q == 1))
  else $error("pst_corr: first or last flag off the drain schedule");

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
