// Token pipeline of a lane, from the depth token to the weighted products
//
// Every token runs the same 11 stages: transmit delay and walk, delay, sample index, clamped word
// index per line, the group's lowest word, window test, sample pair, interpolation as carry-save
// rows and their add with the weight choice, then the weighted product as carry-save rows and
// their add into the output register. The group's bank fields and weights are read up to stage
// 9 and the later stages carry their own copies, so a bank is released when its last token leaves
// stage 9.
module pst_bf_lane_token
  import pst_bf_pkg::*;
#(
    parameter int unsigned WINDOW_WORDS = pst_bf_pkg::WINDOW_WORDS,
    localparam int unsigned WORDS_W = $clog2(WINDOW_WORDS + 1),
    localparam int unsigned BANKS = 2,
    localparam int unsigned SLOTS = LANE_WORDS
) (
    input logic clk,
    input logic rst_n,
    input logic csr_unit_start,
    input logic [WORDS_W-1:0] job_word_top,
    // The reciprocal goes to the weight jobs
    /* verilator lint_off UNUSEDSIGNAL */
    input bf_token_t seq_lane_token,
    /* verilator lint_on UNUSEDSIGNAL */

    // Banks
    output logic token_lane_start,
    output logic token_lane_bank_next,
    output logic [BANKS-1:0] token_lane_bank_active,
    output logic token_lane_release,
    output logic token_lane_release_bank,
    output logic token_prep_first_in_flight,
    input logic signed [BANKS-1:0][INDEX_W-1:0] prep_token_window,
    input logic [BANKS-1:0][GROUP_LINES-1:0] prep_token_mask,

    // Walk
    output logic token_lane_load,
    output logic token_walk_advance,
    output logic token_walk_second,
    output logic [T_STEP_W-1:0] token_walk_t_step_s1,
    input logic [GROUP_LINES-1:0][RX_W-1:0] walk_token_rx_s2,

    // Words
    output logic token_words_advance,
    output logic token_words_advance_bank,
    output logic token_words_advance_last,
    output logic [WORD_INDEX_W-1:0] token_words_advance_word,
    input logic [BANKS-1:0][WORD_INDEX_W-1:0] words_token_word,
    input logic [BANKS-1:0][1:0] words_token_slot,
    input logic [BANKS-1:0][SLOTS-1:0][WORD_SAMPLES-1:0][SAMPLE_W-1:0] words_token_samples,

    // Weights
    output logic token_weight_segment,
    input logic [GROUP_LINES-1:0][WEIGHT_W-1:0] weight_token_group,
    input logic [GROUP_LINES-1:0][WEIGHT_W-1:0] weight_token_segment,

    output logic signed [GROUP_LINES-1:0][PRODUCT_W-1:0] lane_sum_product,
    output logic [GROUP_LINES-1:0] lane_sum_overflow
);

  localparam int unsigned LINES = GROUP_LINES;
  localparam int unsigned STAGES = LANE_LATENCY - 1;
  localparam int unsigned RELEASE_STAGE = 9;
  localparam int unsigned INDEX_FULL_W = DELAY_W - 6;
  localparam int unsigned REL_W = INDEX_FULL_W + 1;
  localparam int unsigned WORD_W = WORD_INDEX_W;
  localparam int unsigned SPAN_W = 7;
  localparam int unsigned PAIR_SAMPLES = 2 * WORD_SAMPLES;
  localparam int unsigned OFFSET_W = $clog2(PAIR_SAMPLES);
  localparam int unsigned FRACTION_W = 4;
  localparam int unsigned BLEND_W = SAMPLE_W + FRACTION_W;

  if (STAGES != 11) begin : g_latency_check
    $error("pst_bf_lane_token: the pipeline has 11 stages, LANE_LATENCY must be 12");
  end

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic segment_first;
    logic bank;
  } stage_t;

  // Group start and banks
  logic                                        bank_q;
  logic                                        walk_load_q;
  logic                                        walk_advance_q;
  logic                                        first_in_flight_q;
  logic        [     BANKS-1:0]                bank_active_q;
  stage_t                                      stage_q           [1:STAGES];

  // Delay and word index
  logic                                        second_q;
  logic signed [   DELAY_W-1:0]                tx_s1             [   LINES];
  logic        [  T_STEP_W-1:0]                t_step_s1;
  logic signed [   DELAY_W-1:0]                tx_s2             [   LINES];
  logic signed [   DELAY_W-1:0]                delay_s3          [   LINES];
  logic signed [   INDEX_W-1:0]                window_s3;
  logic signed [     REL_W-1:0]                rel_s4            [   LINES];
  logic        [FRACTION_W-1:0]                fraction_s4       [   LINES];
  logic        [    WORD_W-1:0]                clamp_s5          [   LINES];
  logic signed [    SPAN_W-1:0]                span_s5           [   LINES];
  logic        [           3:0]                low_s5            [   LINES];
  logic        [FRACTION_W-1:0]                fraction_s5       [   LINES];
  logic        [    WORD_W-1:0]                word_s6;
  logic signed [    SPAN_W-1:0]                span_s6           [   LINES];
  logic        [           3:0]                low_s6            [   LINES];
  logic        [FRACTION_W-1:0]                fraction_s6       [   LINES];

  // Samples and interpolation
  logic        [           1:0]                slot_low_next;
  logic        [     BANKS-1:0][    SLOTS-1:0] select_low_s7;
  logic        [     BANKS-1:0][    SLOTS-1:0] select_high_s7;
  logic        [     LINES-1:0]                inside_s7;
  logic        [  OFFSET_W-1:0]                offset_s7         [   LINES];
  logic        [FRACTION_W-1:0]                fraction_s7       [   LINES];
  logic        [     LINES-1:0]                inside_s8;
  logic signed [  SAMPLE_W-1:0]                sample_s8         [   LINES];
  logic signed [  SAMPLE_W-1:0]                following_s8      [   LINES];
  logic        [FRACTION_W-1:0]                fraction_s8       [   LINES];
  logic        [   BLEND_W-1:0]                blend_slope       [   LINES];
  logic        [           1:0][  BLEND_W-1:0] blend_rows        [   LINES];
  logic        [     LINES-1:0]                inside_s9;
  logic        [           1:0][  BLEND_W-1:0] blend_s9          [   LINES];

  // Weights and products
  logic        [  WEIGHT_W-1:0]                weight_use        [   LINES];
  logic        [     LINES-1:0]                inside_s10;
  logic        [     LINES-1:0]                used_s10;
  logic signed [  SAMPLE_W-1:0]                value_s10         [   LINES];
  logic        [  WEIGHT_W-1:0]                weight_s10        [   LINES];
  logic        [ PRODUCT_W-1:0]                value_wide        [   LINES];
  logic        [           1:0][PRODUCT_W-1:0] product_rows      [   LINES];
  logic        [     LINES-1:0]                used_s11;
  logic        [     LINES-1:0]                overflow_s11;
  logic        [           1:0][PRODUCT_W-1:0] product_s11       [   LINES];

  function automatic logic [1:0] slot_after(input logic [1:0] slot, input logic [1:0] count);
    logic [2:0] sum;
    sum = 3'(slot) + 3'(count);
    return (sum >= 3'(SLOTS)) ? 2'(sum - 3'(SLOTS)) : 2'(sum);
  endfunction

  // Slot 3 does not exist, so it selects slot 0 rather than none
  function automatic logic [BANKS-1:0][SLOTS-1:0] word_select(input logic bank,
                                                              input logic [1:0] slot);
    logic [BANKS-1:0][SLOTS-1:0] select;
    select = '0;
    case (slot)
      2'd1: select[bank][1] = 1'b1;
      2'd2: select[bank][2] = 1'b1;
      default: select[bank][0] = 1'b1;
    endcase
    return select;
  endfunction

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

  // Group start and banks
  assign token_lane_start = seq_lane_token.valid && seq_lane_token.first;
  assign token_lane_bank_next = !bank_q;
  assign token_lane_release = stage_q[RELEASE_STAGE].valid && stage_q[RELEASE_STAGE].last;
  assign token_lane_release_bank = stage_q[RELEASE_STAGE].bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q <= 1'b0;
    end else if (token_lane_start) begin
      bank_q <= token_lane_bank_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_active_q <= '0;
    end else if (csr_unit_start) begin
      bank_active_q <= '0;
    end else begin
      if (token_lane_release) bank_active_q[token_lane_release_bank] <= 1'b0;
      if (token_lane_start) bank_active_q[token_lane_bank_next] <= 1'b1;
    end
  end

  assign token_lane_bank_active = bank_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= STAGES; stage++) stage_q[stage] <= '0;
    end else if (csr_unit_start) begin
      for (int stage = 1; stage <= STAGES; stage++) stage_q[stage] <= '0;
    end else begin
      stage_q[1].valid         <= seq_lane_token.valid;
      stage_q[1].first         <= seq_lane_token.valid && seq_lane_token.first;
      stage_q[1].last          <= seq_lane_token.valid && seq_lane_token.last;
      stage_q[1].segment_first <= seq_lane_token.valid && seq_lane_token.segment_first;
      stage_q[1].bank          <= token_lane_start ? token_lane_bank_next : bank_q;
      for (int stage = 2; stage <= STAGES; stage++) stage_q[stage] <= stage_q[stage-1];
    end
  end

  // The group's first depth takes its seeds at stage 1 and its weights at stage 9. Whether it is
  // in one of those stages is registered from the token and the stages before.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_in_flight_q <= 1'b0;
    end else begin
      logic first_next;
      first_next = token_lane_start;
      for (int stage = 1; stage < RELEASE_STAGE; stage++) begin
        first_next = first_next || (stage_q[stage].valid && stage_q[stage].first);
      end
      first_in_flight_q <= !csr_unit_start && first_next;
    end
  end

  assign token_prep_first_in_flight = first_in_flight_q;

  // The walk's load and advance have flops of their own, apart from stage 1, because they enable
  // every register of the four walks.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_load_q    <= 1'b0;
      walk_advance_q <= 1'b0;
    end else if (csr_unit_start) begin
      walk_load_q    <= 1'b0;
      walk_advance_q <= 1'b0;
    end else begin
      walk_load_q    <= seq_lane_token.valid && seq_lane_token.first;
      walk_advance_q <= seq_lane_token.valid && !seq_lane_token.first;
    end
  end

  // Second depth of a group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q <= 1'b0;
    end else if (stage_q[1].valid) begin
      second_q <= stage_q[1].first;
    end
  end

  // Stage 1, distance walk
  always_ff @(posedge clk) begin
    if (seq_lane_token.valid) begin
      for (int line = 0; line < LINES; line++) tx_s1[line] <= seq_lane_token.tx[line];
      t_step_s1 <= seq_lane_token.t_step;
    end
  end

  assign token_lane_load      = walk_load_q;
  assign token_walk_advance   = walk_advance_q;
  assign token_walk_second    = second_q;
  assign token_walk_t_step_s1 = t_step_s1;

  always_ff @(posedge clk) begin
    if (stage_q[1].valid) begin
      for (int line = 0; line < LINES; line++) tx_s2[line] <= tx_s1[line] + DELAY_W'(2);
    end
  end

  // Stage 2, delay
  // The bank's window start does not change while the bank has tokens in flight, so it is taken
  // a stage early to keep the bank choice out of the subtraction.
  always_ff @(posedge clk) begin
    if (stage_q[2].valid) begin
      for (int line = 0; line < LINES; line++) begin
        delay_s3[line] <= tx_s2[line] + DELAY_W'(walk_token_rx_s2[line]);
      end
      window_s3 <= prep_token_window[stage_q[2].bank];
    end
  end

  // Stage 3, sample index against the window start
  always_ff @(posedge clk) begin
    if (stage_q[3].valid) begin
      for (int line = 0; line < LINES; line++) begin
        rel_s4[line] <= sample_of(delay_s3[line]) - REL_W'(window_s3);
        fraction_s4[line] <= delay_s3[line][5:2];
      end
    end
  end

  // Stage 4, clamped word index per line
  // Clamping before the minimum gives the same word, and a masked line takes the top word so it
  // never wins the minimum.
  always_ff @(posedge clk) begin
    if (stage_q[4].valid) begin
      for (int line = 0; line < LINES; line++) begin
        logic signed [REL_W-5:0] index;
        index = (REL_W - 4)'(rel_s4[line] >>> 4);
        clamp_s5[line] <= prep_token_mask[stage_q[4].bank][line] ? clamp_word(
            rel_s4[line], job_word_top
        ) : WORD_W'(job_word_top);
        if (index < -1) span_s5[line] <= -SPAN_W'(1);
        else if (index > 32) span_s5[line] <= SPAN_W'(32);
        else span_s5[line] <= SPAN_W'(index);
        low_s5[line]      <= rel_s4[line][3:0];
        fraction_s5[line] <= fraction_s4[line];
      end
    end
  end

  // Stage 5, word index of the token
  always_ff @(posedge clk) begin
    if (stage_q[5].valid) begin
      logic [WORD_W-1:0] lower[2];
      lower[0] = (clamp_s5[1] < clamp_s5[0]) ? clamp_s5[1] : clamp_s5[0];
      lower[1] = (clamp_s5[3] < clamp_s5[2]) ? clamp_s5[3] : clamp_s5[2];
      word_s6 <= (lower[1] < lower[0]) ? lower[1] : lower[0];
      span_s6 <= span_s5;
      low_s6 <= low_s5;
      fraction_s6 <= fraction_s5;
    end
  end

  // Stage 6, window test against the held pair
  assign token_words_advance = stage_q[6].valid && word_s6 != words_token_word[stage_q[6].bank];
  assign token_words_advance_bank = stage_q[6].bank;
  assign token_words_advance_last = stage_q[6].last;
  assign token_words_advance_word = word_s6;

  // The pair's slots as stage 7 will see them, after this token's own word change
  assign slot_low_next = token_words_advance ? slot_after(
      words_token_slot[stage_q[6].bank], 2'd1
  ) : words_token_slot[stage_q[6].bank];

  always_ff @(posedge clk) begin
    if (stage_q[6].valid) begin
      select_low_s7  <= word_select(stage_q[6].bank, slot_low_next);
      select_high_s7 <= word_select(stage_q[6].bank, slot_after(slot_low_next, 2'd1));
      for (int line = 0; line < LINES; line++) begin
        logic lower_word;
        logic upper_word;
        lower_word = span_s6[line] == SPAN_W'(word_s6);
        upper_word = span_s6[line] == SPAN_W'(word_s6) + SPAN_W'(1);
        inside_s7[line]   <= lower_word || (upper_word && low_s6[line] != 4'hf);
        offset_s7[line]   <= {upper_word, low_s6[line]};
        fraction_s7[line] <= fraction_s6[line];
      end
    end
  end

  // Stage 7, sample pair from the two held words
  always_ff @(posedge clk) begin
    if (stage_q[7].valid) begin
      logic signed [SAMPLE_W-1:0] pair[PAIR_SAMPLES];
      for (int sample = 0; sample < WORD_SAMPLES; sample ++) begin
        pair[sample] = '0;
        pair[WORD_SAMPLES+sample] = '0;
        for (int bank = 0; bank < BANKS; bank++) begin
          for (int slot = 0; slot < SLOTS; slot++) begin
            pair[sample] = pair[sample]
                | ({SAMPLE_W{select_low_s7[bank][slot]}} & words_token_samples[bank][slot][sample]);
            pair[WORD_SAMPLES+sample] = pair[WORD_SAMPLES+sample]
                | ({SAMPLE_W{select_high_s7[bank][slot]}} & words_token_samples[bank][slot][sample]);
          end
        end
      end
      for (int line = 0; line < LINES; line++) begin
        logic signed [SAMPLE_W-1:0] current;
        logic signed [SAMPLE_W-1:0] following;
        current   = pair[offset_s7[line]];
        following = pair[OFFSET_W'(offset_s7[line]+1'b1)];
        sample_s8[line] <= current;
        following_s8[line] <= following;
        fraction_s8[line] <= fraction_s7[line];
      end
      inside_s8 <= inside_s7;
    end
  end

  // Stage 8, slope and interpolation rows
  // The sample joins as 16 times itself with the rounding 8 below it, so the sum of the rows
  // shifted right by 4 is the sample plus the rounded slope times the fraction.
  for (genvar line = 0; line < LINES; line++) begin : g_blend
    assign blend_slope[line] = {{FRACTION_W{following_s8[line][SAMPLE_W-1]}}, following_s8[line]}
        - {{FRACTION_W{sample_s8[line][SAMPLE_W-1]}}, sample_s8[line]};

    pst_bf_lane_product #(
        .WIDTH       (BLEND_W),
        .MULTIPLIER_W(FRACTION_W),
        .ADDENDS     (1)
    ) u_blend (
        .product_multiplicand(blend_slope[line]),
        .product_multiplier  (fraction_s8[line]),
        .product_addend      ({sample_s8[line], 4'b1000}),
        .product_rows        (blend_rows[line])
    );
  end

  always_ff @(posedge clk) begin
    if (stage_q[8].valid) begin
      for (int line = 0; line < LINES; line++) blend_s9[line] <= blend_rows[line];
      inside_s9 <= inside_s8;
    end
  end

  // Stage 9, interpolation add and weight choice
  always_comb begin
    for (int line = 0; line < LINES; line++) begin
      if (stage_q[9].first) weight_use[line] = weight_token_group[line];
      else if (stage_q[9].segment_first) weight_use[line] = weight_token_segment[line];
      else weight_use[line] = weight_s10[line];
    end
  end

  assign token_weight_segment = stage_q[9].valid && stage_q[9].segment_first;

  always_ff @(posedge clk) begin
    if (stage_q[9].valid) begin
      for (int line = 0; line < LINES; line++) begin
        value_s10[line] <= inside_s9[line]
            ? SAMPLE_W'((blend_s9[line][0] + blend_s9[line][1]) >> FRACTION_W) : '0;
        weight_s10[line] <= weight_use[line];
        used_s10[line] <= prep_token_mask[stage_q[9].bank][line];
      end
      inside_s10 <= inside_s9;
    end
  end

  // Stage 10, product rows
  for (genvar line = 0; line < LINES; line++) begin : g_weighted
    assign value_wide[line] = {
      {(PRODUCT_W - SAMPLE_W) {value_s10[line][SAMPLE_W-1]}}, value_s10[line]
    };

    pst_bf_lane_product #(
        .WIDTH       (PRODUCT_W),
        .MULTIPLIER_W(WEIGHT_W)
    ) u_weighted (
        .product_multiplicand(value_wide[line]),
        .product_multiplier  (weight_s10[line]),
        .product_addend      ('0),
        .product_rows        (product_rows[line])
    );
  end

  always_ff @(posedge clk) begin
    if (stage_q[10].valid) begin
      for (int line = 0; line < LINES; line++) begin
        product_s11[line]  <= product_rows[line];
        used_s11[line]     <= used_s10[line];
        overflow_s11[line] <= used_s10[line] && weight_s10[line] != '0 && !inside_s10[line];
      end
    end
  end

  // Stage 11, product add and the output gate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_sum_product  <= '0;
      lane_sum_overflow <= '0;
    end else begin
      for (int line = 0; line < LINES; line++) begin
        logic used;
        used = stage_q[11].valid && used_s11[line];
        lane_sum_product[line]  <= used ? product_s11[line][0] + product_s11[line][1] : '0;
        lane_sum_overflow[line] <= stage_q[11].valid && overflow_s11[line];
      end
    end
  end

endmodule
