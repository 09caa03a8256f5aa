// Correlator row: segment buffers and one multiply-accumulate per candidate column
//
// The row keeps the segment being loaded beside the one being computed. On a line start the
// loaded segment moves into a shift register that advances one sample per compute cycle, so
// column c always sees segment sample t + c next to kernel sample t. Each column multiplies in
// two stages and accumulates in a third.
module pst_corr_row
  import pst_pkg::AXI_DATA_W, pst_pkg::SAMPLE_W, pst_pkg::WORD_SAMPLES, pst_pkg::SKS_W;
#(
    parameter int unsigned ARRAY_COLS = pst_pkg::ARRAY_COLS,
    parameter int unsigned KERNEL_SAMPLES = pst_pkg::KERNEL_SAMPLES,
    localparam int unsigned SEG_SAMPLES = pst_pkg::segment_samples(KERNEL_SAMPLES, ARRAY_COLS),
    localparam int unsigned SEG_SKIP = pst_pkg::segment_skip(KERNEL_SAMPLES, ARRAY_COLS),
    localparam int unsigned SEG_WORDS = pst_pkg::segment_words(KERNEL_SAMPLES, ARRAY_COLS),
    localparam int unsigned SEG_INDEX_W = (SEG_WORDS > 1) ? $clog2(SEG_WORDS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Segment load
    input logic                   band_corr_seg_valid,
    input logic [SEG_INDEX_W-1:0] band_corr_seg_index,
    // Bits 15:12 of each sample and the samples outside the segment are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ AXI_DATA_W-1:0] band_corr_seg_word,
    /* verilator lint_on UNUSEDSIGNAL */

    // Compute control
    input logic                       corr_row_line_start,
    input logic                       corr_row_tap_valid,
    input logic signed [SAMPLE_W-1:0] corr_row_kern_sample,
    input logic                       corr_row_kern_load,
    input logic                       corr_row_valid_s1,
    input logic                       corr_row_valid_s2,
    input logic                       corr_row_restart_s1,

    output logic [ARRAY_COLS-1:0][SKS_W-1:0] row_corr_sum
);

  // At reduced sizes some samples of a load word lie outside the window and are never used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WORD_SAMPLES-1:0][SAMPLE_W-1:0] seg_word_sample;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ SEG_SAMPLES-1:0][SAMPLE_W-1:0] seg_shadow_q;
  logic [ SEG_SAMPLES-1:0][SAMPLE_W-1:0] seg_tap_q;

  always_comb begin
    for (int lane = 0; lane < WORD_SAMPLES; lane++) begin
      seg_word_sample[lane] = band_corr_seg_word[16*lane+:SAMPLE_W];
    end
  end

  // Loaded segment, written word by word
  for (genvar word = 0; word < SEG_WORDS; word++) begin : g_shadow
    localparam int FIRST_POS = (word * WORD_SAMPLES > SEG_SKIP) ? word * WORD_SAMPLES : SEG_SKIP;
    localparam int LAST_POS = ((word + 1) * WORD_SAMPLES < SEG_SKIP + SEG_SAMPLES) ?
        (word + 1) * WORD_SAMPLES - 1 : SEG_SKIP + SEG_SAMPLES - 1;
    localparam int COUNT = LAST_POS - FIRST_POS + 1;

    always_ff @(posedge clk) begin
      if (band_corr_seg_valid && band_corr_seg_index == SEG_INDEX_W'(word)) begin
        seg_shadow_q[FIRST_POS-SEG_SKIP+:COUNT] <= seg_word_sample[FIRST_POS-word*WORD_SAMPLES+:COUNT];
      end
    end
  end

  // Computed segment, one sample per compute cycle
  always_ff @(posedge clk) begin
    if (corr_row_line_start) begin
      seg_tap_q <= seg_shadow_q;
    end else if (corr_row_tap_valid) begin
      seg_tap_q <= seg_tap_q >> SAMPLE_W;
    end
  end

  // Every column keeps its own copy of the kernel sample, so that one register drives one
  // multiplier, and the row keeps its own restart. Shared registers left nets of several hundred
  // loads that synthesis did not buffer in time. Synthesis must not merge the copies.
  (* keep *)
  logic [ARRAY_COLS-1:0][SAMPLE_W-1:0] kern_sample_q;
  (* keep *)
  logic restart_s2_q;

  always_ff @(posedge clk) begin
    if (corr_row_kern_load) begin
      kern_sample_q <= {ARRAY_COLS{corr_row_kern_sample}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_s2_q <= 1'b0;
    end else begin
      restart_s2_q <= corr_row_restart_s1;
    end
  end

  // Processing elements
  for (genvar col = 0; col < ARRAY_COLS; col++) begin : g_pe
    pst_corr_pe u_pe (
        .clk                (clk),
        .corr_pe_kern_sample(kern_sample_q[col]),
        .corr_pe_seg_sample (seg_tap_q[col]),
        .corr_pe_valid_s0   (corr_row_tap_valid),
        .corr_pe_valid_s1   (corr_row_valid_s1),
        .corr_pe_valid_s2   (corr_row_valid_s2),
        .corr_pe_restart_s2 (restart_s2_q),
        .pe_corr_sum        (row_corr_sum[col])
    );
  end

endmodule
