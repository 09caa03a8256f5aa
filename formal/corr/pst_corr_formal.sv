// Proof harness for pst_corr: every drained Sks equals the direct sum over its point
//
// A small band model drives the array as the specification's band does, with free sample words,
// free dispatch decisions and a free norm ready. It records the samples of each point, forms the
// direct sums once the last line is loaded and compares them with every drain beat.
//
// A solver cannot follow a 12 x 12 multiplier, so the samples are limited. With SIGN_SAMPLES
// clear, kernel samples are 0 or 1 and segment samples 0 to 3, which keeps the proof short enough
// to reach a held point and a second drain. With SIGN_SAMPLES set, both take 0, 1, -2047 and
// -2048, which brings in the sign rows and the top product bits, over the first point only.
// Every pairing of kernel and segment samples and every accumulation is checked either way, and
// the unit testbench runs the multiplier through all operand pairs.
module pst_corr_formal #(
    parameter int unsigned ARRAY_ROWS = 2,
    parameter int unsigned ARRAY_COLS = 3,
    parameter int unsigned KERNEL_SAMPLES = 3,
    parameter int unsigned KERNEL_LINES = 2,
    parameter bit SIGN_SAMPLES = 1'b0,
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
    input logic any_norm_ready
);

  import pst_pkg::SAMPLE_W;
  import pst_pkg::SKS_W;
  import pst_pkg::NORM_LANES;
  import pst_pkg::WORD_SAMPLES;

  localparam int unsigned SEG_SAMPLES = pst_pkg::segment_samples(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int unsigned SEG_SKIP = pst_pkg::segment_skip(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int unsigned KERN_SKIP = pst_pkg::kernel_skip(KERNEL_SAMPLES);
  localparam int unsigned BEAT_CYCLES = pst_pkg::beat_cycles(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int unsigned LOAD_START = pst_pkg::LOAD_LATENCY;
  localparam int unsigned CANDIDATES = ARRAY_ROWS * ARRAY_COLS;
  localparam int unsigned DRAIN_CYCLES = (CANDIDATES + NORM_LANES - 1) / NORM_LANES;
  localparam int unsigned PHASE_W = $clog2(BEAT_CYCLES);
  localparam int unsigned LINE_W = (KERNEL_LINES > 1) ? $clog2(KERNEL_LINES) : 1;
  localparam int unsigned DRAIN_W = (DRAIN_CYCLES > 1) ? $clog2(DRAIN_CYCLES) : 1;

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
  logic [pst_pkg::AXI_DATA_W-1:0] kern_word;
  logic [ARRAY_ROWS-1:0][pst_pkg::AXI_DATA_W-1:0] seg_word;
  logic corr_band_ready;

  // Array outputs
  logic corr_wstat_capture;
  logic corr_wstat_shift;
  logic corr_norm_valid;
  pst_pkg::pst_corr_beat_t corr_norm_beat;
  logic corr_csr_idle;

  // Band state
  logic [PHASE_W-1:0] phase_q;
  logic line_in_beat_q;
  logic [LINE_W-1:0] line_q;
  logic point_open_q;
  logic [LINE_W-1:0] next_line_q;
  logic [SEG_INDEX_W-1:0] seg_slot;
  logic [KERN_INDEX_W-1:0] kern_slot;
  logic last_loaded_q;

  // Recorded samples and expected sums
  logic signed [SAMPLE_W-1:0] kern_q[KERNEL_LINES][KERNEL_SAMPLES];
  logic signed [SAMPLE_W-1:0] seg_q[KERNEL_LINES][ARRAY_ROWS][SEG_SAMPLES];
  pst_pkg::pst_point_t point_q;
  logic signed [SKS_W-1:0] direct_sum[CANDIDATES];
  logic signed [SKS_W-1:0] expected_q[2][CANDIDATES];
  pst_pkg::pst_point_t expected_point_q[2];
  logic head_q;
  logic [1:0] count_q;
  logic [DRAIN_W-1:0] drain_index_q;
  logic push;
  logic pop;

  assign rst_n = started_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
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
      .band_corr_seg_word  (seg_word),
      .band_corr_kern_valid(band_corr_kern_valid),
      .band_corr_kern_index(band_corr_kern_index),
      .band_corr_kern_word (kern_word),
      .corr_band_ready     (corr_band_ready),
      .corr_wstat_capture  (corr_wstat_capture),
      .corr_wstat_shift    (corr_wstat_shift),
      .corr_norm_valid     (corr_norm_valid),
      .corr_norm_beat      (corr_norm_beat),
      .norm_corr_ready     (any_norm_ready),
      .corr_csr_idle       (corr_csr_idle)
  );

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

  // Slots of array 0
  assign seg_slot = SEG_INDEX_W'(phase_q - PHASE_W'(LOAD_START));
  assign kern_slot = KERN_INDEX_W'(phase_q - PHASE_W'(LOAD_START));
  assign band_corr_seg_valid = line_in_beat_q && phase_q >= PHASE_W'(LOAD_START)
      && phase_q < PHASE_W'(LOAD_START + SEG_WORDS);
  assign band_corr_kern_valid = line_in_beat_q && phase_q >= PHASE_W'(LOAD_START)
      && phase_q < PHASE_W'(LOAD_START + KERN_WORDS);
  assign band_corr_line_valid = line_in_beat_q && phase_q == PHASE_W'(LOAD_START);
  assign band_corr_seg_index = band_corr_seg_valid ? seg_slot : any_seg_index;
  assign band_corr_kern_index = band_corr_kern_valid ? kern_slot : any_kern_index;

  always_comb begin
    band_corr_line = any_line;
    if (band_corr_line_valid) begin
      band_corr_line.first = line_q == '0;
      band_corr_line.last  = line_q == LINE_W'(KERNEL_LINES - 1);
    end
  end

  // Samples of the point being loaded
  always_ff @(posedge clk) begin
    if (band_corr_line_valid && band_corr_line.first) begin
      point_q <= band_corr_line.point;
    end
    for (int lane = 0; lane < WORD_SAMPLES; lane++) begin
      for (int row = 0; row < ARRAY_ROWS; row++) begin
        if (band_corr_seg_valid && int'(seg_slot) * WORD_SAMPLES + lane >= SEG_SKIP
            && int'(seg_slot) * WORD_SAMPLES + lane < SEG_SKIP + SEG_SAMPLES) begin
          seg_q[line_q][row][int'(seg_slot)*WORD_SAMPLES+lane-SEG_SKIP] <=
              seg_word[row][16*lane+:SAMPLE_W];
        end
      end
      if (band_corr_kern_valid && int'(kern_slot) * WORD_SAMPLES + lane >= KERN_SKIP
          && int'(kern_slot) * WORD_SAMPLES + lane < KERN_SKIP + KERNEL_SAMPLES) begin
        kern_q[line_q][int'(kern_slot)*WORD_SAMPLES+lane-KERN_SKIP] <= kern_word[16*lane+:SAMPLE_W];
      end
    end
  end

  // Samples limited as described above, bits 15:12 left free
  always_comb begin
    seg_word  = any_seg_word;
    kern_word = any_kern_word;
    for (int lane = 0; lane < WORD_SAMPLES; lane++) begin
      for (int row = 0; row < ARRAY_ROWS; row++) begin
        if (SIGN_SAMPLES) begin
          seg_word[row][16*lane+1+:SAMPLE_W-2] = '0;
        end else begin
          seg_word[row][16*lane+2+:SAMPLE_W-2] = '0;
        end
      end
      if (SIGN_SAMPLES) begin
        kern_word[16*lane+1+:SAMPLE_W-2] = '0;
      end else begin
        kern_word[16*lane+1+:SAMPLE_W-1] = '0;
      end
    end
  end

  // Direct sums over the recorded point
  always_comb begin
    for (int row = 0; row < ARRAY_ROWS; row++) begin
      for (int col = 0; col < ARRAY_COLS; col++) begin
        logic signed [SKS_W-1:0] sum;
        sum = '0;
        for (int line = 0; line < KERNEL_LINES; line++) begin
          for (int t = 0; t < KERNEL_SAMPLES; t++) begin
            logic signed [2*SAMPLE_W-1:0] product;
            product = kern_q[line][t] * seg_q[line][row][t+col];
            sum = sum + SKS_W'(product);
          end
        end
        direct_sum[row*ARRAY_COLS+col] = sum;
      end
    end
  end

  // Expected points, pushed when the last line starts its compute
  assign push = band_corr_beat && last_loaded_q;
  assign pop  = corr_norm_valid && drain_index_q == DRAIN_W'(DRAIN_CYCLES - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_loaded_q <= 1'b0;
      head_q        <= 1'b0;
      count_q       <= '0;
      drain_index_q <= '0;
    end else begin
      if (band_corr_beat) begin
        last_loaded_q <= 1'b0;
      end else if (band_corr_line_valid && band_corr_line.last) begin
        last_loaded_q <= 1'b1;
      end
      count_q <= count_q + 2'(push) - 2'(pop);
      if (pop) begin
        head_q <= !head_q;
      end
      if (corr_norm_valid) begin
        drain_index_q <= pop ? '0 : drain_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      expected_q[head_q^count_q[0]]       <= direct_sum;
      expected_point_q[head_q^count_q[0]] <= point_q;
    end
  end

  // Properties
  always_comb begin
    if (rst_n && corr_norm_valid) begin
      assert (count_q != '0);
      assert (corr_norm_beat.point == expected_point_q[head_q]);
      assert (corr_norm_beat.first == (drain_index_q == '0));
      assert (corr_norm_beat.last == (drain_index_q == DRAIN_W'(DRAIN_CYCLES - 1)));
      for (int lane = 0; lane < NORM_LANES; lane++) begin
        if (int'(drain_index_q) * NORM_LANES + lane < CANDIDATES) begin
          assert (corr_norm_beat.valid[lane]);
          assert (corr_norm_beat.sks[lane]
                  == expected_q[head_q][int'(drain_index_q)*NORM_LANES+lane]);
        end else begin
          assert (!corr_norm_beat.valid[lane]);
        end
      end
    end
    if (rst_n) begin
      assert (count_q <= 2'd2);
      assert (!(push && count_q == 2'd2));
      assert (corr_wstat_shift == corr_norm_valid);
    end
  end

  // Reachability of a hold and of a second drained point
  always_comb begin
    if (rst_n) begin
      cover (u_corr.acc_done_q && u_corr.drain_full_q);
      cover (pop && count_q == 2'd2);
    end
  end

endmodule
