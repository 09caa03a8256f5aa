// Correlator array: Sks of every candidate of a point, then a drain of four candidates a cycle
//
// A line loaded during one beat is computed in the next. On band_corr_beat the loaded kernel line
// and segments move into the compute registers, and for KERNEL_SAMPLES cycles every row
// multiplies one broadcast kernel sample by its shifting segment. The accumulators restart on the
// first line of a point and, after the last product of its last line, hand their sums to a
// flip-flop drain buffer that shifts out four candidates a cycle once norm can take the point.
module pst_corr
  import pst_pkg::AXI_DATA_W, pst_pkg::SAMPLE_W, pst_pkg::WORD_SAMPLES, pst_pkg::NORM_LANES,
      pst_pkg::SKS_W, pst_pkg::pst_line_t, pst_pkg::pst_point_t, pst_pkg::pst_corr_beat_t;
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

    // Array loads
    input  logic                                         band_corr_beat,
    input  logic                                         band_corr_line_valid,
    input  pst_line_t                                    band_corr_line,
    input  logic                                         band_corr_seg_valid,
    input  logic      [ SEG_INDEX_W-1:0]                 band_corr_seg_index,
    input  logic      [  ARRAY_ROWS-1:0][AXI_DATA_W-1:0] band_corr_seg_word,
    input  logic                                         band_corr_kern_valid,
    input  logic      [KERN_INDEX_W-1:0]                 band_corr_kern_index,
    // Bits 15:12 of each sample and the samples outside the kernel are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [  AXI_DATA_W-1:0]                 band_corr_kern_word,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                         corr_band_ready,

    // Drain
    output logic           corr_wstat_capture,
    output logic           corr_wstat_shift,
    output logic           corr_norm_valid,
    output pst_corr_beat_t corr_norm_beat,
    input  logic           norm_corr_ready,

    output logic corr_csr_idle
);

  localparam int unsigned KERN_SKIP = pst_pkg::kernel_skip(KERNEL_SAMPLES);
  localparam int unsigned CANDIDATES = ARRAY_ROWS * ARRAY_COLS;
  localparam int unsigned DRAIN_CYCLES = (CANDIDATES + NORM_LANES - 1) / NORM_LANES;
  localparam int unsigned DRAIN_ENTRIES = DRAIN_CYCLES * NORM_LANES;
  localparam int unsigned LAST_LANES = CANDIDATES - NORM_LANES * (DRAIN_CYCLES - 1);
  localparam logic [NORM_LANES-1:0] FULL_MASK = '1;
  localparam logic [NORM_LANES-1:0] LAST_MASK = FULL_MASK >> (NORM_LANES - LAST_LANES);
  localparam int unsigned TAP_W = (KERNEL_SAMPLES > 1) ? $clog2(KERNEL_SAMPLES) : 1;
  localparam int unsigned DRAIN_W = (DRAIN_CYCLES > 1) ? $clog2(DRAIN_CYCLES) : 1;
  localparam logic [TAP_W-1:0] LAST_TAP = TAP_W'(KERNEL_SAMPLES - 1);
  localparam logic [DRAIN_W-1:0] LAST_DRAIN = DRAIN_W'(DRAIN_CYCLES - 1);

  // Line in load and line in compute
  logic shadow_valid_q;
  pst_line_t shadow_line_q;
  logic line_start;
  logic active_first_q;
  logic active_last_q;
  pst_point_t active_point_q;

  // Kernel line buffers
  // At reduced sizes some samples of a load word lie outside the window and are never used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WORD_SAMPLES-1:0][SAMPLE_W-1:0] kern_word_sample;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [KERNEL_SAMPLES-1:0][SAMPLE_W-1:0] kern_shadow_q;
  logic [KERNEL_SAMPLES-1:0][SAMPLE_W-1:0] kern_active_q;
  logic signed [SAMPLE_W-1:0] corr_row_kern_sample;
  logic corr_row_kern_load;

  // Compute pipeline control
  logic tap_valid_q;
  logic [TAP_W-1:0] tap_count_q;
  logic tap_restart;
  logic tap_last;
  logic valid_s1;
  logic restart_s1;
  logic last_s1;
  logic valid_s2;
  logic restart_s2;
  logic last_s2;

  // Accumulators
  logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0][SKS_W-1:0] row_corr_sum;
  logic [DRAIN_ENTRIES-1:0][SKS_W-1:0] array_sum;
  logic acc_done_q;
  logic acc_done_d;
  pst_point_t acc_point_q;

  // Drain buffer
  logic capture_q;
  logic capture_d;
  logic drain_full_q;
  logic drain_full_d;
  logic drain_active_q;
  logic drain_start;
  logic drain_end;
  logic [DRAIN_W-1:0] drain_count_q;
  logic [DRAIN_ENTRIES-1:0][SKS_W-1:0] drain_sks_q;
  pst_point_t drain_point_q;
  logic beat_first_q;
  logic beat_last_q;
  logic [NORM_LANES-1:0] beat_mask_q;

  // Flow control
  logic load_open_q;
  logic load_open_d;
  logic ready_q;
  logic [1:0] compute_count_q;
  logic [1:0] compute_count_d;
  logic [1:0] point_count_q;
  logic [1:0] point_count_d;
  logic idle_q;

  // Line announcements
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= 1'b0;
    end else if (band_corr_line_valid) begin
      shadow_valid_q <= 1'b1;
    end else if (band_corr_beat) begin
      shadow_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (band_corr_line_valid) begin
      shadow_line_q <= band_corr_line;
    end
  end

  // No load word arrives in the beat cycle, because the band's reads reach the array
  // LOAD_LATENCY cycles later, so the copy on line_start always sees a complete line
  assign line_start = band_corr_beat && shadow_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_first_q <= 1'b0;
      active_last_q  <= 1'b0;
    end else if (line_start) begin
      active_first_q <= shadow_line_q.first;
      active_last_q  <= shadow_line_q.last;
    end
  end

  always_ff @(posedge clk) begin
    if (line_start && shadow_line_q.first) begin
      active_point_q <= shadow_line_q.point;
    end
  end

  // Kernel load
  always_comb begin
    for (int lane = 0; lane < WORD_SAMPLES; lane++) begin
      kern_word_sample[lane] = band_corr_kern_word[16*lane+:SAMPLE_W];
    end
  end

  for (genvar word = 0; word < KERN_WORDS; word++) begin : g_kern_shadow
    localparam int FIRST_POS = (word * WORD_SAMPLES > KERN_SKIP) ? word * WORD_SAMPLES : KERN_SKIP;
    localparam int LAST_POS = ((word + 1) * WORD_SAMPLES < KERN_SKIP + KERNEL_SAMPLES) ?
        (word + 1) * WORD_SAMPLES - 1 : KERN_SKIP + KERNEL_SAMPLES - 1;
    localparam int COUNT = LAST_POS - FIRST_POS + 1;

    always_ff @(posedge clk) begin
      if (band_corr_kern_valid && band_corr_kern_index == KERN_INDEX_W'(word)) begin
        kern_shadow_q[FIRST_POS-KERN_SKIP+:COUNT] <=
            kern_word_sample[FIRST_POS-word*WORD_SAMPLES+:COUNT];
      end
    end
  end

  // Kernel broadcast
  always_ff @(posedge clk) begin
    if (line_start) begin
      kern_active_q <= kern_shadow_q >> SAMPLE_W;
    end else if (tap_valid_q) begin
      kern_active_q <= kern_active_q >> SAMPLE_W;
    end
  end

  assign corr_row_kern_sample = line_start ? kern_shadow_q[0] : kern_active_q[0];
  assign corr_row_kern_load   = line_start || tap_valid_q;

  // Tap counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_valid_q <= 1'b0;
      tap_count_q <= '0;
    end else if (line_start) begin
      tap_valid_q <= 1'b1;
      tap_count_q <= '0;
    end else if (tap_valid_q) begin
      tap_valid_q <= tap_count_q != LAST_TAP;
      tap_count_q <= tap_count_q + 1'b1;
    end
  end

  assign tap_restart = tap_valid_q && active_first_q && tap_count_q == '0;
  assign tap_last    = tap_valid_q && active_last_q && tap_count_q == LAST_TAP;

  // Multiply and accumulate stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1   <= 1'b0;
      restart_s1 <= 1'b0;
      last_s1    <= 1'b0;
      valid_s2   <= 1'b0;
      restart_s2 <= 1'b0;
      last_s2    <= 1'b0;
    end else begin
      valid_s1   <= tap_valid_q;
      restart_s1 <= tap_restart;
      last_s1    <= tap_last;
      valid_s2   <= valid_s1;
      restart_s2 <= restart_s1;
      last_s2    <= last_s1;
    end
  end

  // Rows
  for (genvar row = 0; row < ARRAY_ROWS; row++) begin : g_row
    pst_corr_row #(
        .ARRAY_COLS    (ARRAY_COLS),
        .KERNEL_SAMPLES(KERNEL_SAMPLES)
    ) u_row (
        .clk                 (clk),
        .rst_n               (rst_n),
        .band_corr_seg_valid (band_corr_seg_valid),
        .band_corr_seg_index (band_corr_seg_index),
        .band_corr_seg_word  (band_corr_seg_word[row]),
        .corr_row_line_start (line_start),
        .corr_row_tap_valid  (tap_valid_q),
        .corr_row_kern_sample(corr_row_kern_sample),
        .corr_row_kern_load  (corr_row_kern_load),
        .corr_row_valid_s1   (valid_s1),
        .corr_row_valid_s2   (valid_s2),
        .corr_row_restart_s1 (restart_s1),
        .row_corr_sum        (row_corr_sum[row])
    );

    assign array_sum[row*ARRAY_COLS+:ARRAY_COLS] = row_corr_sum[row];
  end

  if (DRAIN_ENTRIES > CANDIDATES) begin : g_pad
    assign array_sum[DRAIN_ENTRIES-1:CANDIDATES] = '0;
  end

  // Finished point
  assign acc_done_d = (acc_done_q && !capture_q) || (valid_s2 && last_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_done_q <= 1'b0;
    end else begin
      acc_done_q <= acc_done_d;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2 && restart_s2) begin
      acc_point_q <= active_point_q;
    end
  end

  // Drain buffer control
  assign drain_start  = drain_full_q && !drain_active_q && norm_corr_ready;
  assign drain_end    = drain_active_q && drain_count_q == LAST_DRAIN;
  assign drain_full_d = (drain_full_q && !drain_end) || capture_q;
  assign capture_d    = acc_done_d && !drain_full_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q      <= 1'b0;
      drain_full_q   <= 1'b0;
      drain_active_q <= 1'b0;
      drain_count_q  <= '0;
    end else begin
      capture_q    <= capture_d;
      drain_full_q <= drain_full_d;
      if (drain_start) begin
        drain_active_q <= 1'b1;
        drain_count_q  <= '0;
      end else if (drain_active_q) begin
        drain_active_q <= !drain_end;
        drain_count_q  <= drain_count_q + 1'b1;
      end
    end
  end

  // Drain buffer contents
  always_ff @(posedge clk) begin
    if (capture_q) begin
      drain_sks_q   <= array_sum;
      drain_point_q <= acc_point_q;
    end else if (drain_active_q) begin
      drain_sks_q <= drain_sks_q >> (NORM_LANES * SKS_W);
    end
  end

  // Drain beat flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_first_q <= 1'b0;
      beat_last_q  <= 1'b0;
      beat_mask_q  <= '0;
    end else if (drain_start) begin
      beat_first_q <= 1'b1;
      beat_last_q  <= DRAIN_CYCLES == 1;
      beat_mask_q  <= (DRAIN_CYCLES == 1) ? LAST_MASK : FULL_MASK;
    end else if (drain_active_q) begin
      beat_first_q <= 1'b0;
      beat_last_q  <= drain_count_q + 1'b1 == LAST_DRAIN;
      beat_mask_q  <= (drain_count_q + 1'b1 == LAST_DRAIN) ? LAST_MASK : FULL_MASK;
    end
  end

  always_comb begin
    corr_norm_beat.first = beat_first_q;
    corr_norm_beat.last  = beat_last_q;
    corr_norm_beat.valid = beat_mask_q;
    corr_norm_beat.sks   = drain_sks_q[NORM_LANES-1:0];
    corr_norm_beat.point = drain_point_q;
  end

  assign corr_wstat_capture = capture_q;
  assign corr_wstat_shift   = drain_active_q;
  assign corr_norm_valid    = drain_active_q;

  // A point is open from its first line announcement until its last
  always_comb begin
    load_open_d = load_open_q;
    if (band_corr_line_valid) begin
      load_open_d = !band_corr_line.last;
    end
  end

  // Points announced and not yet captured, and points anywhere in the unit
  always_comb begin
    compute_count_d = compute_count_q;
    if (band_corr_line_valid && band_corr_line.first) begin
      compute_count_d = compute_count_d + 1'b1;
    end
    if (capture_q) begin
      compute_count_d = compute_count_d - 1'b1;
    end
  end

  always_comb begin
    point_count_d = point_count_q;
    if (band_corr_line_valid && band_corr_line.first) begin
      point_count_d = point_count_d + 1'b1;
    end
    if (drain_end) begin
      point_count_d = point_count_d - 1'b1;
    end
  end

  // Ready is only looked at on band_corr_beat, so it is computed for the next cycle. A second
  // point short of its capture keeps ready low even when the drain buffer is empty in that
  // cycle, because the first one is about to fill it and the second could then not hand over
  // its sums before a new point restarts the accumulators.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_open_q     <= 1'b0;
      ready_q         <= 1'b0;
      compute_count_q <= '0;
      point_count_q   <= '0;
      idle_q          <= 1'b1;
    end else begin
      load_open_q     <= load_open_d;
      ready_q         <= !load_open_d && compute_count_d <= 2'd1 && !drain_full_d;
      compute_count_q <= compute_count_d;
      point_count_q   <= point_count_d;
      idle_q          <= point_count_d == '0;
    end
  end

  assign corr_band_ready = ready_q;
  assign corr_csr_idle   = idle_q;

endmodule
