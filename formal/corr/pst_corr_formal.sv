// Proof harness for pst_corr, one part of the array sum per task
//
// A small band model drives the array as the specification's band does, with free sample words,
// free dispatch decisions, a free slot position and a free norm ready. The harness keeps its own
// tap schedule from the beats and checks the array against it in three parts, chosen by PART:
// operand routing into the PEs, accumulation and drain of the products, and the fixed latencies
// of capture and drain. The accumulation part takes the stages and the hand-over as given, and the
// other two parts prove them. The .sby cuts every PE's product register loose, so no part reasons
// about a multiplier. pst_corr_pe_formal ties the product register to a free-running PE, and the
// unit test runs that PE through every operand pair.
//
// The routing and accumulation parts track one PE, chosen by free constants, so each proof holds
// for every PE without the harness keeping a copy of the whole array.
module pst_corr_formal #(
    parameter int unsigned ARRAY_ROWS = 2,
    parameter int unsigned ARRAY_COLS = 3,
    parameter int unsigned KERNEL_SAMPLES = 3,
    parameter int unsigned KERNEL_LINES = 2,
    parameter int unsigned PART = 0,
    localparam int unsigned SEG_WORDS = pst_pkg::segment_words(KERNEL_SAMPLES, ARRAY_COLS),
    localparam int unsigned KERN_WORDS = pst_pkg::kernel_words(KERNEL_SAMPLES),
    localparam int unsigned SEG_INDEX_W = (SEG_WORDS > 1) ? $clog2(SEG_WORDS) : 1,
    localparam int unsigned KERN_INDEX_W = (KERN_WORDS > 1) ? $clog2(KERN_WORDS) : 1
) (
    input logic clk,

    // Free inputs
    input logic [ARRAY_ROWS-1:0][pst_pkg::AXI_DATA_W-1:0] any_seg_word,
    input logic [pst_pkg::AXI_DATA_W-1:0] any_kern_word,
    input logic [SEG_INDEX_W-1:0] any_seg_index,
    input logic [KERN_INDEX_W-1:0] any_kern_index,
    input pst_pkg::pst_line_t any_line,
    input logic any_dispatch,
    input logic any_norm_ready,
    input logic any_array_one,
    input logic [((ARRAY_ROWS > 1) ? $clog2(ARRAY_ROWS) : 1)-1:0] any_track_row,
    input logic [((ARRAY_COLS > 1) ? $clog2(ARRAY_COLS) : 1)-1:0] any_track_col,
    input logic [((KERNEL_SAMPLES > 1) ? $clog2(KERNEL_SAMPLES) : 1)-1:0] any_track_tap
);

  import pst_pkg::SAMPLE_W;
  import pst_pkg::PRODUCT_W;
  import pst_pkg::SKS_W;
  import pst_pkg::NORM_LANES;
  import pst_pkg::WORD_SAMPLES;

  localparam int unsigned PART_ROUTING = 0;
  localparam int unsigned PART_ACCUMULATION = 1;
  localparam int unsigned PART_LATENCY = 2;

  localparam int unsigned SEG_SKIP = pst_pkg::segment_skip(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int unsigned KERN_SKIP = pst_pkg::kernel_skip(KERNEL_SAMPLES);
  localparam int unsigned BEAT_CYCLES = pst_pkg::beat_cycles(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int unsigned LOAD_START = pst_pkg::LOAD_LATENCY;
  localparam int unsigned CANDIDATES = ARRAY_ROWS * ARRAY_COLS;
  localparam int unsigned DRAIN_CYCLES = (CANDIDATES + NORM_LANES - 1) / NORM_LANES;
  localparam int unsigned PHASE_W = $clog2(BEAT_CYCLES);
  localparam int unsigned LINE_W = (KERNEL_LINES > 1) ? $clog2(KERNEL_LINES) : 1;
  localparam int unsigned TAP_W = (KERNEL_SAMPLES > 1) ? $clog2(KERNEL_SAMPLES) : 1;
  localparam int unsigned ROW_W = (ARRAY_ROWS > 1) ? $clog2(ARRAY_ROWS) : 1;
  localparam int unsigned COL_W = (ARRAY_COLS > 1) ? $clog2(ARRAY_COLS) : 1;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  logic rst_n;
  logic started_q = 1'b0;

  // Band outputs
  logic band_corr_beat;
  logic band_corr_line_valid;
  pst_pkg::pst_line_t band_corr_line;
  logic band_corr_seg_valid;
  logic [SEG_INDEX_W-1:0] band_corr_seg_index;
  logic band_corr_kern_valid;
  logic [KERN_INDEX_W-1:0] band_corr_kern_index;
  logic corr_band_ready;

  // Array outputs
  logic corr_wstat_capture;
  logic corr_wstat_shift;
  logic corr_norm_valid;
  pst_pkg::pst_corr_beat_t corr_norm_beat;
  logic corr_csr_idle;

  // Band state
  logic array_one;
  logic [PHASE_W-1:0] phase_q;
  logic [PHASE_W-1:0] load_base;
  logic [PHASE_W-1:0] slot;
  logic line_in_beat_q;
  logic [LINE_W-1:0] line_q;
  logic point_open_q;
  logic [LINE_W-1:0] next_line_q;

  // Tracked PE and tap
  logic [ROW_W-1:0] track_row;
  logic [COL_W-1:0] track_col;
  logic [TAP_W-1:0] track_tap;
  int unsigned track_candidate;

  // Tap schedule of the line in compute, as the band's beats give it
  logic load_pending_q;
  logic load_first_q;
  logic load_last_q;
  pst_pkg::pst_point_t load_point_q;
  logic compute_start;
  logic tap_valid_q;
  logic [TAP_W-1:0] tap_q;
  logic compute_first_q;
  logic compute_last_q;
  pst_pkg::pst_point_t compute_point_q;
  logic valid_s1_q;
  logic restart_s1_q;
  logic last_s1_q;
  logic valid_s2_q;
  logic restart_s2_q;
  logic last_s2_q;
  logic finish;

  // Hand-over and drain, as the interface gives them
  logic done_q;
  logic full_q;
  logic start_q;
  logic [DRAIN_W-1:0] left_q;
  logic stages_ok;
  logic handover_ok;

  // PE signals seen through the hierarchy
  logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0][SAMPLE_W-1:0] pe_kern;
  logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0][SAMPLE_W-1:0] pe_seg;
  logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] pe_valid_s0;
  logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] pe_valid_s1;
  logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] pe_valid_s2;
  logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] pe_restart_s2;
  logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0][PRODUCT_W-1:0] pe_product;
  logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0][SKS_W-1:0] pe_sum;

  assign rst_n = started_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Free constants, taken in the reset cycle
  always_ff @(posedge clk) begin
    if (!started_q) begin
      array_one <= any_array_one;
      track_row <= any_track_row;
      track_col <= any_track_col;
      track_tap <= any_track_tap;
    end
  end

  pst_corr #(
      .ARRAY_ROWS    (ARRAY_ROWS),
      .ARRAY_COLS    (ARRAY_COLS),
      .KERNEL_SAMPLES(KERNEL_SAMPLES),
      .KERNEL_LINES  (KERNEL_LINES)
  ) u_corr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .band_corr_beat      (band_corr_beat),
      .band_corr_line_valid(band_corr_line_valid),
      .band_corr_line      (band_corr_line),
      .band_corr_seg_valid (band_corr_seg_valid),
      .band_corr_seg_index (band_corr_seg_index),
      .band_corr_seg_word  (any_seg_word),
      .band_corr_kern_valid(band_corr_kern_valid),
      .band_corr_kern_index(band_corr_kern_index),
      .band_corr_kern_word (any_kern_word),
      .corr_band_ready     (corr_band_ready),
      .corr_wstat_capture  (corr_wstat_capture),
      .corr_wstat_shift    (corr_wstat_shift),
      .corr_norm_valid     (corr_norm_valid),
      .corr_norm_beat      (corr_norm_beat),
      .norm_corr_ready     (any_norm_ready),
      .corr_csr_idle       (corr_csr_idle)
  );

  for (genvar row = 0; row < ARRAY_ROWS; row++) begin : g_row
    for (genvar col = 0; col < ARRAY_COLS; col++) begin : g_col
      assign pe_kern[row][col]     = u_corr.g_row[row].u_row.g_pe[col].u_pe.corr_pe_kern_sample;
      assign pe_seg[row][col]      = u_corr.g_row[row].u_row.g_pe[col].u_pe.corr_pe_seg_sample;
      assign pe_valid_s0[row][col] = u_corr.g_row[row].u_row.g_pe[col].u_pe.corr_pe_valid_s0;
      assign pe_valid_s1[row][col] = u_corr.g_row[row].u_row.g_pe[col].u_pe.corr_pe_valid_s1;
      assign pe_valid_s2[row][col] = u_corr.g_row[row].u_row.g_pe[col].u_pe.corr_pe_valid_s2;
      assign pe_restart_s2[row][col] = u_corr.g_row[row].u_row.g_pe[col].u_pe.corr_pe_restart_s2;
      assign pe_product[row][col]  = u_corr.g_row[row].u_row.g_pe[col].u_pe.product_s2;
      assign pe_sum[row][col]      = u_corr.g_row[row].u_row.g_pe[col].u_pe.pe_corr_sum;
    end
  end

  // Beat, with the line of each beat chosen in its first cycle
  assign band_corr_beat = rst_n && phase_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q        <= '0;
      line_in_beat_q <= 1'b0;
      line_q         <= '0;
      point_open_q   <= 1'b0;
      next_line_q    <= '0;
    end else begin
      phase_q <= (phase_q == PHASE_W'(BEAT_CYCLES - 1)) ? '0 : phase_q + 1'b1;
      if (band_corr_beat) begin
        line_in_beat_q <= 1'b0;
        if (point_open_q) begin
          line_in_beat_q <= 1'b1;
          line_q         <= next_line_q;
          next_line_q    <= next_line_q + 1'b1;
          point_open_q   <= next_line_q != LINE_W'(KERNEL_LINES - 1);
        end else if (corr_band_ready && any_dispatch) begin
          line_in_beat_q <= 1'b1;
          line_q         <= '0;
          next_line_q    <= LINE_W'(1);
          point_open_q   <= KERNEL_LINES > 1;
        end
      end
    end
  end

  // Load slots of array 0, or of array 1 after the segment slots of array 0
  assign load_base = PHASE_W'(LOAD_START) + (array_one ? PHASE_W'(SEG_WORDS) : '0);
  assign slot = phase_q - load_base;
  assign band_corr_seg_valid = line_in_beat_q && phase_q >= load_base
      && slot < PHASE_W'(SEG_WORDS);
  assign band_corr_kern_valid = line_in_beat_q && phase_q >= load_base
      && slot < PHASE_W'(KERN_WORDS);
  assign band_corr_line_valid = line_in_beat_q && phase_q == load_base;
  assign band_corr_seg_index = band_corr_seg_valid ? SEG_INDEX_W'(slot) : any_seg_index;
  assign band_corr_kern_index = band_corr_kern_valid ? KERN_INDEX_W'(slot) : any_kern_index;

  always_comb begin
    band_corr_line = any_line;
    if (band_corr_line_valid) begin
      band_corr_line.first = line_q == '0;
      band_corr_line.last  = line_q == LINE_W'(KERNEL_LINES - 1);
    end
  end

  // Tap schedule: a line loaded during one beat is computed in the next, tap t in cycle t + 1
  // after that beat, and its product reaches the accumulator two cycles later
  assign compute_start = band_corr_beat && load_pending_q;
  assign finish = valid_s2_q && last_s2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_pending_q  <= 1'b0;
      tap_valid_q     <= 1'b0;
      tap_q           <= '0;
      compute_first_q <= 1'b0;
      compute_last_q  <= 1'b0;
      valid_s1_q      <= 1'b0;
      restart_s1_q    <= 1'b0;
      last_s1_q       <= 1'b0;
      valid_s2_q      <= 1'b0;
      restart_s2_q    <= 1'b0;
      last_s2_q       <= 1'b0;
    end else begin
      if (band_corr_line_valid) begin
        load_pending_q <= 1'b1;
      end else if (band_corr_beat) begin
        load_pending_q <= 1'b0;
      end
      if (compute_start) begin
        tap_valid_q     <= 1'b1;
        tap_q           <= '0;
        compute_first_q <= load_first_q;
        compute_last_q  <= load_last_q;
      end else if (tap_valid_q) begin
        tap_valid_q <= tap_q != TAP_W'(KERNEL_SAMPLES - 1);
        tap_q       <= tap_q + 1'b1;
      end
      valid_s1_q   <= tap_valid_q;
      restart_s1_q <= tap_valid_q && compute_first_q && tap_q == '0;
      last_s1_q    <= tap_valid_q && compute_last_q && tap_q == TAP_W'(KERNEL_SAMPLES - 1);
      valid_s2_q   <= valid_s1_q;
      restart_s2_q <= restart_s1_q;
      last_s2_q    <= last_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (band_corr_line_valid) begin
      load_first_q <= band_corr_line.first;
      load_last_q  <= band_corr_line.last;
      if (band_corr_line.first) begin
        load_point_q <= band_corr_line.point;
      end
    end
    if (compute_start && load_first_q) begin
      compute_point_q <= load_point_q;
    end
  end

  // Tracked PE and tap
  assign track_candidate = int'(track_row) * ARRAY_COLS + int'(track_col);

  always_comb begin
    if (rst_n) begin
      assume (int'(track_row) < ARRAY_ROWS);
      assume (int'(track_col) < ARRAY_COLS);
      assume (int'(track_tap) < KERNEL_SAMPLES);
    end
  end

  // Hand-over of a finished point: it waits for the drain buffer, and the buffer for norm ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q  <= 1'b0;
      full_q  <= 1'b0;
      start_q <= 1'b0;
      left_q  <= '0;
    end else begin
      done_q  <= (done_q && !corr_wstat_capture) || finish;
      full_q  <= corr_wstat_capture || (full_q && !(corr_norm_valid && corr_norm_beat.last));
      start_q <= full_q && !corr_norm_valid && any_norm_ready;
      if (start_q) begin
        left_q <= DRAIN_W'(DRAIN_CYCLES - 1);
      end else if (left_q != '0) begin
        left_q <= left_q - 1'b1;
      end
    end
  end

  // Stages: every PE's valids and restart follow the tap schedule
  always_comb begin
    stages_ok = 1'b1;
    for (int row = 0; row < ARRAY_ROWS; row++) begin
      for (int col = 0; col < ARRAY_COLS; col++) begin
        stages_ok &= pe_valid_s0[row][col] == tap_valid_q;
        stages_ok &= pe_valid_s1[row][col] == valid_s1_q;
        stages_ok &= pe_valid_s2[row][col] == valid_s2_q;
        stages_ok &= pe_restart_s2[row][col] == restart_s2_q;
      end
    end
  end

  // Hand-over: the capture comes K + 3 cycles after the last line's beat when the buffer is free,
  // else as soon as it frees, and never while the accumulators restart over a point not yet
  // captured. The first drain beat follows the cycle in which the buffer is full and norm is
  // ready, and the drain runs DRAIN_CYCLES cycles without a gap.
  always_comb begin
    handover_ok = 1'b1;
    handover_ok &= corr_wstat_capture == (done_q && !full_q);
    handover_ok &= !(valid_s2_q && restart_s2_q && done_q && !corr_wstat_capture);
    handover_ok &= !(finish && done_q);
    handover_ok &= corr_norm_valid == (start_q || left_q != '0);
    handover_ok &= corr_wstat_shift == corr_norm_valid;
    if (corr_norm_valid) begin
      handover_ok &= corr_norm_beat.first == start_q;
      handover_ok &= corr_norm_beat.last == (start_q ? DRAIN_CYCLES == 1 : left_q == DRAIN_W'(1));
    end
  end

  // The routing part proves the stages and the latency part the hand-over, and the accumulation
  // part takes both as given
  if (PART == PART_ACCUMULATION) begin : g_control_assumed
    always_comb begin
      if (rst_n) begin
        assume (stages_ok);
        assume (handover_ok);
      end
    end
  end

  if (PART == PART_LATENCY) begin : g_latency
    always_comb begin
      if (rst_n) begin
        assert (handover_ok);
      end
    end
  end

  if (PART == PART_ROUTING) begin : g_routing
    logic [SAMPLE_W-1:0] load_kern_q;
    logic [SAMPLE_W-1:0] load_seg_q;
    logic [SAMPLE_W-1:0] compute_kern_q;
    logic [SAMPLE_W-1:0] compute_seg_q;

    // The tracked samples of the line in load, then of the line in compute
    always_ff @(posedge clk) begin
      for (int tap = 0; tap < KERNEL_SAMPLES; tap++) begin
        if (band_corr_kern_valid && tap == int'(track_tap)
            && int'(band_corr_kern_index) == (KERN_SKIP + tap) / WORD_SAMPLES) begin
          load_kern_q <= any_kern_word[16*((KERN_SKIP+tap)%WORD_SAMPLES)+:SAMPLE_W];
        end
        for (int col = 0; col < ARRAY_COLS; col++) begin
          if (band_corr_seg_valid && tap == int'(track_tap) && col == int'(track_col)
              && int'(band_corr_seg_index) == (SEG_SKIP + tap + col) / WORD_SAMPLES) begin
            load_seg_q <= any_seg_word[track_row][16*((SEG_SKIP+tap+col)%WORD_SAMPLES)+:SAMPLE_W];
          end
        end
      end
      if (compute_start) begin
        compute_kern_q <= load_kern_q;
        compute_seg_q  <= load_seg_q;
      end
    end

    // In the tracked tap the tracked PE multiplies kernel sample t by segment sample t + col
    always_comb begin
      if (rst_n) begin
        assert (stages_ok);
      end
      if (rst_n && tap_valid_q && tap_q == track_tap) begin
        assert (pe_kern[track_row][track_col] == compute_kern_q);
        assert (pe_seg[track_row][track_col] == compute_seg_q);
      end
    end
  end

  if (PART == PART_ACCUMULATION) begin : g_accumulation
    logic [PRODUCT_W-1:0] product;
    logic signed [SKS_W-1:0] sum_q;
    logic sum_valid_q;
    logic signed [SKS_W-1:0] expected_q[2];
    pst_pkg::pst_point_t expected_point_q[2];
    logic head_q;
    logic [1:0] count_q;
    logic [DRAIN_W-1:0] drain_index_q;
    logic pop;

    // Sum of the tracked PE's products over the taps of a point
    assign product = pe_product[track_row][track_col];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sum_valid_q <= 1'b0;
      end else if (valid_s2_q && restart_s2_q) begin
        sum_valid_q <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (valid_s2_q) begin
        sum_q <= (restart_s2_q ? '0 : sum_q) + SKS_W'($signed(product));
      end
    end

    // Finished points in order, pushed after their last product and popped by their last beat
    assign pop = corr_norm_valid && drain_index_q == DRAIN_W'(DRAIN_CYCLES - 1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q        <= 1'b0;
        count_q       <= '0;
        drain_index_q <= '0;
      end else begin
        count_q <= count_q + 2'(finish) - 2'(pop);
        if (pop) begin
          head_q <= !head_q;
        end
        if (corr_norm_valid) begin
          drain_index_q <= pop ? '0 : drain_index_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (finish) begin
        expected_q[head_q^count_q[0]] <= (restart_s2_q ? '0 : sum_q) + SKS_W'($signed(product));
        expected_point_q[head_q^count_q[0]] <= compute_point_q;
      end
    end

    // Where the tracked sum and the descriptor wait, as invariants for the induction
    logic seen_q;
    logic acc_current_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seen_q        <= 1'b0;
        acc_current_q <= 1'b0;
      end else begin
        if (compute_start && load_first_q) begin
          seen_q <= 1'b1;
        end
        if (valid_s2_q && restart_s2_q) begin
          acc_current_q <= 1'b1;
        end else if (compute_start && load_first_q) begin
          acc_current_q <= 1'b0;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        // Band model and tap schedule
        assert (load_pending_q == (line_in_beat_q && (phase_q > load_base || phase_q == '0)));
        if (load_pending_q) begin
          assert (load_first_q == (line_q == '0));
          assert (load_last_q == (line_q == LINE_W'(KERNEL_LINES - 1)));
        end
        if (point_open_q) begin
          assert (line_in_beat_q && next_line_q == line_q + 1'b1);
          assert (line_q != LINE_W'(KERNEL_LINES - 1));
        end
        if (line_in_beat_q && line_q != '0 && phase_q != '0) begin
          assert (seen_q && compute_first_q == (line_q == LINE_W'(1)) && !compute_last_q);
        end
        if (tap_valid_q) begin
          assert (int'(tap_q) < KERNEL_SAMPLES && phase_q == PHASE_W'(tap_q) + 1'b1);
        end
        if (valid_s1_q) begin
          assert (phase_q >= PHASE_W'(2) && phase_q <= PHASE_W'(KERNEL_SAMPLES + 1));
        end
        if (valid_s2_q) begin
          assert (phase_q >= PHASE_W'(3) && phase_q <= PHASE_W'(KERNEL_SAMPLES + 2));
        end
        if (restart_s1_q) begin
          assert (valid_s1_q && phase_q == PHASE_W'(2) && compute_first_q);
        end
        if (restart_s2_q) begin
          assert (valid_s2_q && phase_q == PHASE_W'(3) && compute_first_q);
        end
        if (last_s1_q) begin
          assert (valid_s1_q && phase_q == PHASE_W'(KERNEL_SAMPLES + 1) && compute_last_q);
        end
        if (last_s2_q) begin
          assert (valid_s2_q && phase_q == PHASE_W'(KERNEL_SAMPLES + 2) && compute_last_q);
        end
        if (!seen_q) begin
          assert (!tap_valid_q && !valid_s1_q && !valid_s2_q);
        end else if (!acc_current_q) begin
          assert (compute_first_q && phase_q >= PHASE_W'(1) && phase_q <= PHASE_W'(3));
        end

        // Array state that carries the descriptor and the tracked sum
        assert (load_pending_q == u_corr.shadow_valid_q);
        if (load_pending_q) begin
          assert (u_corr.shadow_line_q.first == load_first_q);
          assert (u_corr.shadow_line_q.last == load_last_q);
          if (load_first_q) begin
            assert (u_corr.shadow_line_q.point == load_point_q);
          end
        end
        if (seen_q) begin
          assert (u_corr.active_point_q == compute_point_q);
        end
        if (acc_current_q) begin
          assert (u_corr.acc_point_q == compute_point_q);
        end
        if (finish) begin
          assert (acc_current_q || restart_s2_q);
        end
        assert (count_q == 2'(done_q) + 2'(full_q));
        assert ((start_q || left_q != '0) == corr_norm_valid);
        if (corr_norm_valid) begin
          assert (full_q);
          assert (drain_index_q == (start_q ? '0 : DRAIN_W'(DRAIN_CYCLES) - left_q));
        end else begin
          assert (drain_index_q == '0);
        end
        if (done_q) begin
          assert (sum_valid_q);
          assert (sum_q == expected_q[head_q^full_q]);
          assert (u_corr.acc_point_q == expected_point_q[head_q^full_q]);
        end
        if (full_q) begin
          assert (u_corr.drain_point_q == expected_point_q[head_q]);
          for (int shift = 0; shift < DRAIN_CYCLES; shift++) begin
            if (int'(drain_index_q) == shift && track_candidate >= shift * NORM_LANES) begin
              assert (u_corr.drain_sks_q[track_candidate-shift*NORM_LANES] == expected_q[head_q]);
            end
          end
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        // The accumulator holds the running sum, and no finished point is overwritten
        if (sum_valid_q) begin
          assert (pe_sum[track_row][track_col] == sum_q);
        end
        assert (count_q <= 2'd2);
        assert (!(finish && count_q == 2'd2));

        cover (pop && count_q == 2'd2 && track_candidate == CANDIDATES - 1);

        // Drain beats carry the points in order and the candidates in order
        if (corr_norm_valid) begin
          assert (count_q != '0);
          assert (corr_norm_beat.point == expected_point_q[head_q]);
          assert (corr_norm_beat.first == (drain_index_q == '0));
          assert (corr_norm_beat.last == (drain_index_q == DRAIN_W'(DRAIN_CYCLES - 1)));
          for (int lane = 0; lane < NORM_LANES; lane++) begin
            assert (corr_norm_beat.valid[lane]
                    == (int'(drain_index_q) * NORM_LANES + lane < CANDIDATES));
          end
          for (int beat = 0; beat < DRAIN_CYCLES; beat++) begin
            for (int lane = 0; lane < NORM_LANES; lane++) begin
              if (int'(drain_index_q) == beat && beat * NORM_LANES + lane == track_candidate) begin
                assert (corr_norm_beat.sks[lane] == expected_q[head_q]);
              end
            end
          end
        end
      end
    end
  end

  // Reachability of a held point, a drain that waits for norm and back-to-back points
  always_comb begin
    if (rst_n) begin
      cover (u_corr.acc_done_q && u_corr.drain_full_q);
      cover (start_q && done_q);
      cover (corr_norm_valid && corr_norm_beat.last && finish);
      cover (corr_wstat_capture && array_one);
    end
  end

endmodule
