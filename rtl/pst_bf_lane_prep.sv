// Preparation of a lane's next group
//
// We hold the next group's seeds and, once its bank is free, take the group descriptor into that
// bank. The first depth's delay of each line is then formed one line per cycle, with the line's
// operands registered before the add, and the lowest clamped word index over the unmasked lines
// becomes the bank's first word. The lane is ready when the first three words are present and the
// group's weight and growth jobs are done.
module pst_bf_lane_prep
  import pst_bf_pkg::*;
#(
    parameter int unsigned ELEMENTS = pst_bf_pkg::ELEMENTS,
    parameter int unsigned WINDOW_WORDS = pst_bf_pkg::WINDOW_WORDS,
    localparam int unsigned ELEMENT_W = $clog2(ELEMENTS),
    localparam int unsigned WORDS_W = $clog2(WINDOW_WORDS + 1),
    localparam int unsigned BANKS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [ELEMENT_W-1:0] top_lane_element,
    input logic csr_unit_start,
    input logic [WORDS_W-1:0] job_word_top,

    // Seeds and descriptor
    input logic seed_lane_seed_valid,
    input logic [ELEMENT_W-1:0] seed_lane_seed_element,
    input bf_seed_t [GROUP_LINES-1:0] seed_lane_seed,
    input logic seq_lane_next_valid,
    // The reciprocal goes to the weight jobs
    /* verilator lint_off UNUSEDSIGNAL */
    input bf_lane_group_t seq_lane_next,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic lane_seq_ready,

    // Banks
    input logic token_lane_start,
    input logic token_lane_bank_next,
    input logic [BANKS-1:0] token_lane_bank_active,
    input logic token_prep_first_in_flight,
    output logic signed [BANKS-1:0][INDEX_W-1:0] prep_token_window,
    output logic [BANKS-1:0][GROUP_LINES-1:0] prep_token_mask,
    output logic [BANKS-1:0] prep_words_half,

    // Seeds held for the walk and the weight jobs
    output logic [GROUP_LINES-1:0][RX_W-1:0] prep_lane_seed_rx,
    output logic [GROUP_LINES-1:0][STEP_W-1:0] prep_lane_seed_step,
    output logic [GROUP_LINES-1:0][RESIDUAL_W-1:0] prep_walk_seed_residual,
    output logic [GROUP_LINES-1:0][APERTURE_W-1:0] prep_weight_seed_aperture,
    output logic prep_weight_start,
    input logic weight_prep_busy,

    // First words
    output logic prep_words_search,
    output logic prep_words_found,
    output logic [WORD_INDEX_W-1:0] prep_words_first,
    output logic prep_words_fetch,
    input logic words_prep_busy,
    input logic words_prep_fetched
);

  localparam int unsigned LINES = GROUP_LINES;
  localparam int unsigned INDEX_FULL_W = DELAY_W - 6;
  localparam int unsigned REL_W = INDEX_FULL_W + 1;
  localparam int unsigned WORD_W = WORD_INDEX_W;
  localparam int unsigned PREP_STEPS = LINES + 4;
  localparam int unsigned STEP_COUNT_W = $clog2(PREP_STEPS + 1);

  typedef enum logic [1:0] {
    PREP_IDLE  = 2'd0,
    PREP_MIN   = 2'd1,
    PREP_FETCH = 2'd2,
    PREP_READY = 2'd3
  } prep_e;

  // Seeds
  logic                           seed_take;
  logic                           seed_held_q;

  // Search of the first word
  prep_e                          prep_q;
  logic                           prep_go;
  logic        [STEP_COUNT_W-1:0] prep_count_q;
  logic signed [     DELAY_W-1:0] prep_tx_q;
  logic        [        RX_W-1:0] prep_rx_q;
  logic        [      STEP_W-1:0] prep_step_q;
  logic        [             1:0] prep_operand_line_q;
  logic                           prep_operand_valid_q;
  logic signed [     DELAY_W-1:0] prep_term_tx_q;
  logic signed [     DELAY_W-1:0] prep_term_receive_q;
  logic        [             1:0] prep_term_line_q;
  logic                           prep_term_valid_q;
  logic signed [     DELAY_W-1:0] prep_delay_q;
  logic        [             1:0] prep_delay_line_q;
  logic                           prep_delay_valid_q;
  logic signed [       REL_W-1:0] prep_rel_q;
  logic        [             1:0] prep_rel_line_q;
  logic                           prep_rel_valid_q;
  logic signed [     INDEX_W-1:0] prep_window_q;
  logic        [ GROUP_LINES-1:0] prep_mask_q;
  logic        [      WORD_W-1:0] prep_min_q;
  logic                           ready_q;

  function automatic logic [WORD_W-1:0] clamp_word(input logic signed [REL_W-1:0] rel,
                                                   input logic [WORDS_W-1:0] top);
    logic signed [REL_W-5:0] index;
    index = (REL_W - 4)'(rel >>> 4);
    if (index < 0) return '0;
    if (index > (REL_W - 4)'($signed({1'b0, top}))) return WORD_W'(top);
    return WORD_W'(index);
  endfunction

  // Sample index of a Q6 delay, one bit wider than the shift leaves. The sign is copied by hand
  // because Verilator filled the extra bit with 0 for a narrowing cast of a negative delay >>> 6.
  function automatic logic signed [REL_W-1:0] sample_of(input logic signed [DELAY_W-1:0] delay);
    return $signed({delay[DELAY_W-1], delay[DELAY_W-1:6]});
  endfunction

  // Seeds
  assign seed_take = seed_lane_seed_valid && (seed_lane_seed_element == top_lane_element);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_held_q <= 1'b0;
    end else if (csr_unit_start || token_lane_start) begin
      seed_held_q <= 1'b0;
    end else if (seed_take) begin
      seed_held_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int line = 0; line < LINES; line++) begin
      if (seed_take) begin
        prep_lane_seed_rx[line]         <= seed_lane_seed[line].rx;
        prep_lane_seed_step[line]       <= seed_lane_seed[line].step;
        prep_walk_seed_residual[line]   <= seed_lane_seed[line].residual;
        prep_weight_seed_aperture[line] <= seed_lane_seed[line].aperture;
      end
    end
  end

  // Group fields
  assign prep_go = prep_q == PREP_IDLE && seed_held_q && seq_lane_next_valid && !token_lane_start
      && !token_prep_first_in_flight && !token_lane_bank_active[token_lane_bank_next]
      && !words_prep_busy;

  always_ff @(posedge clk) begin
    if (prep_go) begin
      prep_token_window[token_lane_bank_next] <= seq_lane_next.window_start;
      prep_token_mask[token_lane_bank_next]   <= seq_lane_next.line_mask;
      prep_words_half[token_lane_bank_next]   <= seq_lane_next.half;
    end
  end

  // Preparation steps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_q <= PREP_IDLE;
      prep_count_q <= '0;
      prep_operand_valid_q <= 1'b0;
      prep_term_valid_q <= 1'b0;
      prep_delay_valid_q <= 1'b0;
      prep_rel_valid_q <= 1'b0;
      ready_q <= 1'b0;
    end else if (csr_unit_start || token_lane_start) begin
      prep_q <= PREP_IDLE;
      prep_count_q <= '0;
      prep_operand_valid_q <= 1'b0;
      prep_term_valid_q <= 1'b0;
      prep_delay_valid_q <= 1'b0;
      prep_rel_valid_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      prep_operand_valid_q <= prep_q == PREP_MIN && prep_count_q < STEP_COUNT_W'(LINES);
      prep_term_valid_q    <= prep_operand_valid_q;
      prep_delay_valid_q   <= prep_term_valid_q;
      prep_rel_valid_q     <= prep_delay_valid_q;
      case (prep_q)
        PREP_IDLE: begin
          if (prep_go) begin
            prep_q <= PREP_MIN;
            prep_count_q <= '0;
          end
        end
        PREP_MIN: begin
          prep_count_q <= prep_count_q + 1'b1;
          if (prep_count_q == STEP_COUNT_W'(PREP_STEPS)) prep_q <= PREP_FETCH;
        end
        PREP_FETCH: begin
          if (words_prep_fetched && !weight_prep_busy) begin
            prep_q  <= PREP_READY;
            ready_q <= 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // First-depth delays, one line per cycle
  // The line's operands are registered first, then its receive distance at the first depth (the
  // seed's distance less its step, with the delay's rounding 2), then the delay. The search keeps
  // its own copy of the window start and mask, the same as the bank's, so the bank choice stays
  // out of its adds.
  always_ff @(posedge clk) begin
    if (prep_go) begin
      prep_window_q <= seq_lane_next.window_start;
      prep_mask_q   <= seq_lane_next.line_mask;
      prep_min_q    <= WORD_W'(job_word_top);
    end
    if (prep_q == PREP_MIN && prep_count_q < STEP_COUNT_W'(LINES)) begin
      prep_tx_q           <= seq_lane_next.tx_first[prep_count_q[1:0]];
      prep_rx_q           <= prep_lane_seed_rx[prep_count_q[1:0]];
      prep_step_q         <= prep_lane_seed_step[prep_count_q[1:0]];
      prep_operand_line_q <= prep_count_q[1:0];
    end
    if (prep_operand_valid_q) begin
      prep_term_tx_q      <= prep_tx_q;
      prep_term_receive_q <= DELAY_W'(prep_rx_q) - DELAY_W'(prep_step_q) + DELAY_W'(2);
      prep_term_line_q    <= prep_operand_line_q;
    end
    if (prep_term_valid_q) begin
      prep_delay_q      <= prep_term_tx_q + prep_term_receive_q;
      prep_delay_line_q <= prep_term_line_q;
    end
    if (prep_delay_valid_q) begin
      prep_rel_q <= sample_of(prep_delay_q) - REL_W'(prep_window_q);
      prep_rel_line_q <= prep_delay_line_q;
    end
    if (prep_rel_valid_q && prep_mask_q[prep_rel_line_q]) begin
      if (clamp_word(prep_rel_q, job_word_top) < prep_min_q) begin
        prep_min_q <= clamp_word(prep_rel_q, job_word_top);
      end
    end
  end

  // First words
  assign prep_weight_start = prep_go;
  assign prep_words_search = prep_q == PREP_MIN;
  assign prep_words_found  = prep_q == PREP_MIN && prep_count_q == STEP_COUNT_W'(PREP_STEPS);
  assign prep_words_first  = prep_min_q;
  assign prep_words_fetch  = prep_q == PREP_FETCH;
  assign lane_seq_ready    = ready_q;

endmodule
