// Delay-and-weight lane of one element for the four lines of a group
//
// The lane wires five units. pst_bf_lane_prep takes the next group's seeds and descriptor and
// finds its first word, pst_bf_lane_words holds the window words and requests them, a
// pst_bf_lane_walk per line keeps the receive distance, pst_bf_lane_weight runs the weight and
// growth jobs on the shared multiplier, and pst_bf_lane_token takes every depth token through the
// fixed pipeline to the weighted products. Word storage and group fields live in two banks chosen
// by the group's parity, so the next group is prepared while the current one drains.
module pst_bf_lane #(
    parameter int unsigned ELEMENTS = pst_bf_pkg::ELEMENTS,
    parameter int unsigned WINDOW_WORDS = pst_bf_pkg::WINDOW_WORDS,
    localparam int unsigned ELEMENT_W = $clog2(ELEMENTS)
) (
    input logic clk,
    input logic rst_n,
    // Tied off by the instance, so every lane is one module
    input logic [ELEMENT_W-1:0] top_lane_element,
    // Only the window length and the weight table are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input pst_bf_pkg::bf_job_t csr_unit_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic csr_unit_start,
    input logic seed_lane_seed_valid,
    input logic [ELEMENT_W-1:0] seed_lane_seed_element,
    input pst_bf_pkg::bf_seed_t [pst_bf_pkg::GROUP_LINES-1:0] seed_lane_seed,
    input logic seq_lane_next_valid,
    input pst_bf_pkg::bf_lane_group_t seq_lane_next,
    output logic lane_seq_ready,
    input pst_bf_pkg::bf_token_t seq_lane_token,
    output logic lane_chbuf_req_valid,
    output logic lane_chbuf_req_half,
    output logic [pst_bf_pkg::WORD_INDEX_W-1:0] lane_chbuf_req_word,
    input logic chbuf_lane_req_ready,
    input logic chbuf_lane_rsp_valid,
    input logic [pst_bf_pkg::CHBUF_WORD_W-1:0] chbuf_lane_rsp_data,
    output logic signed [pst_bf_pkg::GROUP_LINES-1:0][pst_bf_pkg::PRODUCT_W-1:0] lane_sum_product,
    output logic [pst_bf_pkg::GROUP_LINES-1:0] lane_sum_overflow
);

  import pst_bf_pkg::*;

  localparam int unsigned LINES = GROUP_LINES;
  localparam int unsigned BANKS = 2;
  localparam int unsigned SLOTS = LANE_WORDS;
  localparam int unsigned KEEP_W = 26;
  localparam int unsigned GROWTH_W = 28;
  localparam int unsigned WORDS_W = $clog2(WINDOW_WORDS + 1);

  // Job fields
  logic [WORDS_W-1:0] window_words;
  logic [WORDS_W-1:0] word_top;

  // Banks
  logic token_lane_start;
  logic token_lane_bank_next;
  logic [BANKS-1:0] token_lane_bank_active;
  logic token_lane_release;
  logic token_lane_release_bank;
  logic token_prep_first_in_flight;
  logic signed [BANKS-1:0][INDEX_W-1:0] prep_token_window;
  logic [BANKS-1:0][LINES-1:0] prep_token_mask;
  logic [BANKS-1:0] prep_words_half;

  // Seeds and the next group's jobs
  logic [LINES-1:0][RX_W-1:0] prep_lane_seed_rx;
  logic [LINES-1:0][STEP_W-1:0] prep_lane_seed_step;
  logic [LINES-1:0][RESIDUAL_W-1:0] prep_walk_seed_residual;
  logic [LINES-1:0][APERTURE_W-1:0] prep_weight_seed_aperture;
  logic prep_weight_start;
  logic weight_prep_busy;
  logic [LINES-1:0][GROWTH_W-1:0] weight_walk_growth;

  // First words
  logic prep_words_search;
  logic prep_words_found;
  logic [WORD_INDEX_W-1:0] prep_words_first;
  logic prep_words_fetch;
  logic words_prep_busy;
  logic words_prep_fetched;

  // Walk
  logic token_lane_load;
  logic token_walk_advance;
  logic token_walk_second;
  logic [T_STEP_W-1:0] token_walk_t_step_s1;
  logic [RX_W-1:0] rx_s2[LINES];
  logic [LINES-1:0][RX_W-1:0] walk_token_rx_s2;

  // Words of the running group
  logic token_words_advance;
  logic token_words_advance_bank;
  logic token_words_advance_last;
  logic [WORD_INDEX_W-1:0] token_words_advance_word;
  logic [BANKS-1:0][WORD_INDEX_W-1:0] words_token_word;
  logic [BANKS-1:0][1:0] words_token_slot;
  logic [BANKS-1:0][SLOTS-1:0][WORD_SAMPLES-1:0][SAMPLE_W-1:0] words_token_samples;

  // Weights of the running group
  logic token_weight_segment;
  logic [LINES-1:0][WEIGHT_W-1:0] weight_token_group;
  logic [LINES-1:0][WEIGHT_W-1:0] weight_token_segment;

  // Job fields
  assign window_words = WORDS_W'(csr_unit_job.window[WINDOW_W-1:4]);
  assign word_top     = window_words - WORDS_W'(2);

  // Next group
  pst_bf_lane_prep #(
      .ELEMENTS    (ELEMENTS),
      .WINDOW_WORDS(WINDOW_WORDS)
  ) u_prep (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .top_lane_element          (top_lane_element),
      .csr_unit_start            (csr_unit_start),
      .job_word_top              (word_top),
      .seed_lane_seed_valid      (seed_lane_seed_valid),
      .seed_lane_seed_element    (seed_lane_seed_element),
      .seed_lane_seed            (seed_lane_seed),
      .seq_lane_next_valid       (seq_lane_next_valid),
      .seq_lane_next             (seq_lane_next),
      .lane_seq_ready            (lane_seq_ready),
      .token_lane_start          (token_lane_start),
      .token_lane_bank_next      (token_lane_bank_next),
      .token_lane_bank_active    (token_lane_bank_active),
      .token_prep_first_in_flight(token_prep_first_in_flight),
      .prep_token_window         (prep_token_window),
      .prep_token_mask           (prep_token_mask),
      .prep_words_half           (prep_words_half),
      .prep_lane_seed_rx         (prep_lane_seed_rx),
      .prep_lane_seed_step       (prep_lane_seed_step),
      .prep_walk_seed_residual   (prep_walk_seed_residual),
      .prep_weight_seed_aperture (prep_weight_seed_aperture),
      .prep_weight_start         (prep_weight_start),
      .weight_prep_busy          (weight_prep_busy),
      .prep_words_search         (prep_words_search),
      .prep_words_found          (prep_words_found),
      .prep_words_first          (prep_words_first),
      .prep_words_fetch          (prep_words_fetch),
      .words_prep_busy           (words_prep_busy),
      .words_prep_fetched        (words_prep_fetched)
  );

  // Window words
  pst_bf_lane_words #(
      .WINDOW_WORDS(WINDOW_WORDS)
  ) u_words (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .csr_unit_start          (csr_unit_start),
      .job_window_words        (window_words),
      .seq_lane_next_valid     (seq_lane_next_valid),
      .token_lane_start        (token_lane_start),
      .token_lane_bank_next    (token_lane_bank_next),
      .token_lane_bank_active  (token_lane_bank_active),
      .token_lane_release      (token_lane_release),
      .token_lane_release_bank (token_lane_release_bank),
      .prep_words_search       (prep_words_search),
      .prep_words_found        (prep_words_found),
      .prep_words_first        (prep_words_first),
      .prep_words_fetch        (prep_words_fetch),
      .prep_words_half         (prep_words_half),
      .words_prep_busy         (words_prep_busy),
      .words_prep_fetched      (words_prep_fetched),
      .token_words_advance     (token_words_advance),
      .token_words_advance_bank(token_words_advance_bank),
      .token_words_advance_last(token_words_advance_last),
      .token_words_advance_word(token_words_advance_word),
      .words_token_word        (words_token_word),
      .words_token_slot        (words_token_slot),
      .words_token_samples     (words_token_samples),
      .lane_chbuf_req_valid    (lane_chbuf_req_valid),
      .lane_chbuf_req_half     (lane_chbuf_req_half),
      .lane_chbuf_req_word     (lane_chbuf_req_word),
      .chbuf_lane_req_ready    (chbuf_lane_req_ready),
      .chbuf_lane_rsp_valid    (chbuf_lane_rsp_valid),
      .chbuf_lane_rsp_data     (chbuf_lane_rsp_data)
  );

  // Receive distance of each line
  for (genvar line = 0; line < LINES; line++) begin : g_walk
    pst_bf_lane_walk #(
        .KEEP_W  (KEEP_W),
        .GROWTH_W(GROWTH_W)
    ) u_walk (
        .clk               (clk),
        .lane_walk_load    (token_lane_load),
        .lane_walk_rx      (prep_lane_seed_rx[line]),
        .lane_walk_step    (prep_lane_seed_step[line]),
        .lane_walk_residual(prep_walk_seed_residual[line]),
        .lane_walk_growth  (weight_walk_growth[line]),
        .lane_walk_advance (token_walk_advance),
        .lane_walk_second  (token_walk_second),
        .lane_walk_t_step  (token_walk_t_step_s1),
        .walk_lane_rx_s2   (rx_s2[line])
    );

    assign walk_token_rx_s2[line] = rx_s2[line];
  end

  // Weight and growth jobs
  pst_bf_lane_weight #(
      .GROWTH_W(GROWTH_W)
  ) u_weight (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .csr_unit_start           (csr_unit_start),
      .csr_weight_table         (csr_unit_job.weight_table),
      .prep_weight_start        (prep_weight_start),
      .seq_weight_recip_first   (seq_lane_next.recip_first),
      .prep_lane_seed_rx        (prep_lane_seed_rx),
      .prep_lane_seed_step      (prep_lane_seed_step),
      .prep_weight_seed_aperture(prep_weight_seed_aperture),
      .weight_prep_busy         (weight_prep_busy),
      .weight_walk_growth       (weight_walk_growth),
      .seq_weight_segment_valid (seq_lane_token.valid && seq_lane_token.segment_first),
      .seq_weight_recip_next    (seq_lane_token.recip_next),
      .token_lane_load          (token_lane_load),
      .token_weight_segment     (token_weight_segment),
      .weight_token_group       (weight_token_group),
      .weight_token_segment     (weight_token_segment)
  );

  // Depth tokens
  pst_bf_lane_token #(
      .WINDOW_WORDS(WINDOW_WORDS)
  ) u_token (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .csr_unit_start            (csr_unit_start),
      .job_word_top              (word_top),
      .seq_lane_token            (seq_lane_token),
      .token_lane_start          (token_lane_start),
      .token_lane_bank_next      (token_lane_bank_next),
      .token_lane_bank_active    (token_lane_bank_active),
      .token_lane_release        (token_lane_release),
      .token_lane_release_bank   (token_lane_release_bank),
      .token_prep_first_in_flight(token_prep_first_in_flight),
      .prep_token_window         (prep_token_window),
      .prep_token_mask           (prep_token_mask),
      .token_lane_load           (token_lane_load),
      .token_walk_advance        (token_walk_advance),
      .token_walk_second         (token_walk_second),
      .token_walk_t_step_s1      (token_walk_t_step_s1),
      .walk_token_rx_s2          (walk_token_rx_s2),
      .token_words_advance       (token_words_advance),
      .token_words_advance_bank  (token_words_advance_bank),
      .token_words_advance_last  (token_words_advance_last),
      .token_words_advance_word  (token_words_advance_word),
      .words_token_word          (words_token_word),
      .words_token_slot          (words_token_slot),
      .words_token_samples       (words_token_samples),
      .token_weight_segment      (token_weight_segment),
      .weight_token_group        (weight_token_group),
      .weight_token_segment      (weight_token_segment),
      .lane_sum_product          (lane_sum_product),
      .lane_sum_overflow         (lane_sum_overflow)
  );

endmodule
