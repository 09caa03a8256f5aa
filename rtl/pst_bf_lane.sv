// Delay-and-weight lane of one element for the four lines of a group
//
// Before a group starts the lane takes its seeds and the group descriptor, finds the first word
// index from the first depth's delays, fetches three window words and computes the first
// segment's weights and the walk's starting growth on its one shared multiplier. During the group
// each token runs a fixed 10-stage pipeline: distance walk, delay, word index, sample selection,
// interpolation and weight product. Word storage, word index and group fields live in two banks
// selected by the group's parity, so the next group is prepared while the last tokens of the
// current one drain.
module pst_bf_lane #(
    parameter int unsigned ELEMENT = 0,
    parameter int unsigned ELEMENTS = pst_bf_pkg::ELEMENTS,
    parameter int unsigned WINDOW_WORDS = pst_bf_pkg::WINDOW_WORDS,
    localparam int unsigned ELEMENT_W = $clog2(ELEMENTS)
) (
    input logic clk,
    input logic rst_n,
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
  localparam int unsigned STAGES = LANE_LATENCY - 1;
  localparam int unsigned BANKS = 2;
  localparam int unsigned SLOTS = LANE_WORDS;
  localparam int unsigned KEEP_W = 26;
  localparam int unsigned GROWTH_W = 28;
  localparam int unsigned INDEX_FULL_W = DELAY_W - 6;
  localparam int unsigned REL_W = INDEX_FULL_W + 1;
  localparam int unsigned WORD_W = WORD_INDEX_W;
  localparam int unsigned WORDS_W = $clog2(WINDOW_WORDS + 1);
  localparam int unsigned SPAN_W = 7;
  localparam int unsigned PAIR_SAMPLES = 2 * WORD_SAMPLES;
  localparam int unsigned OFFSET_W = $clog2(PAIR_SAMPLES);
  localparam int unsigned SAMPLE_INDEX_W = $clog2(WORD_SAMPLES);
  localparam int unsigned MUL_A_W = APERTURE_W;
  localparam int unsigned MUL_B_W = RECIP_W;
  localparam int unsigned MUL_SPLIT = 8;
  localparam int unsigned MUL_P_W = MUL_A_W + MUL_B_W;
  localparam int unsigned FLIGHT = CHBUF_READ_LATENCY;
  localparam int unsigned PREP_STEPS = LINES + 2;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic segment_first;
    logic bank;
  } stage_t;

  typedef enum logic [1:0] {
    PREP_IDLE  = 2'd0,
    PREP_MIN   = 2'd1,
    PREP_FETCH = 2'd2,
    PREP_READY = 2'd3
  } prep_e;

  typedef enum logic [1:0] {
    JOB_SEGMENT = 2'd0,
    JOB_FIRST   = 2'd1,
    JOB_GROWTH  = 2'd2
  } job_e;

  typedef enum logic {
    SOURCE_PREFETCH = 1'b0,
    SOURCE_NEXT     = 1'b1
  } source_e;

  typedef struct packed {
    logic       valid;
    logic       bank;
    logic [1:0] slot;
  } flight_t;

  // Job fields
  logic        [          WORDS_W-1:0] window_words;
  logic        [          WORDS_W-1:0] word_top;

  // Group start and banks
  logic                                token_start;
  logic                                bank_q;
  logic                                bank_next;
  logic        [            BANKS-1:0] bank_active_q;
  stage_t                              stage_q               [1:STAGES];
  logic                                first_in_flight;

  // Next group's seeds
  logic                                seed_take;
  logic                                seed_held_q;
  logic        [             RX_W-1:0] seed_rx_q             [   LINES];
  logic        [           STEP_W-1:0] seed_step_q           [   LINES];
  logic        [       RESIDUAL_W-1:0] seed_residual_q       [   LINES];
  logic        [         GROWTH_W-1:0] seed_growth_q         [   LINES];
  logic        [       APERTURE_W-1:0] seed_aperture_q       [   LINES];
  logic        [       APERTURE_W-1:0] aperture_q            [   LINES];

  // Banked group fields and words
  logic signed [          INDEX_W-1:0] bank_window_q         [   BANKS];
  logic        [            LINES-1:0] bank_mask_q           [   BANKS];
  logic        [            BANKS-1:0] bank_half_q;
  logic        [           WORD_W-1:0] bank_word_q           [   BANKS];
  logic        [                  1:0] bank_slot_q           [   BANKS];
  logic        [            SLOTS-1:0] bank_present_q        [   BANKS];
  logic        [         SAMPLE_W-1:0] words_q               [   BANKS] [SLOTS][WORD_SAMPLES];

  // Preparation of the next group
  prep_e                               prep_q;
  logic                                prep_go;
  logic        [                  2:0] prep_count_q;
  logic        [          RECIP_W-1:0] prep_recip_q;
  logic signed [          DELAY_W-1:0] prep_delay_q;
  logic        [                  1:0] prep_delay_line_q;
  logic                                prep_delay_valid_q;
  logic signed [            REL_W-1:0] prep_rel_q;
  logic        [                  1:0] prep_rel_line_q;
  logic                                prep_rel_valid_q;
  logic        [           WORD_W-1:0] prep_min_q;
  logic        [                  1:0] prep_fetch_q;
  logic        [          WORDS_W-1:0] prep_fetch_word;
  logic                                prep_fetch_needed;
  logic                                prep_jobs_busy;
  logic                                ready_q;

  // Word requests
  logic                                prefetch_q;
  logic                                prefetch_set;
  logic                                prefetch_taken;
  logic                                prefetch_bank_q;
  logic        [           WORD_W-1:0] prefetch_word_q;
  logic        [                  1:0] prefetch_slot_q;
  logic                                req_valid_q;
  logic                                req_half_q;
  logic        [           WORD_W-1:0] req_word_q;
  logic                                req_bank_q;
  logic        [                  1:0] req_slot_q;
  source_e                             req_source_q;
  logic                                req_take;
  logic                                prefetch_want;
  logic        [                  1:0] fetch_after;
  logic        [          WORDS_W-1:0] fetch_word_after;
  logic                                fetch_want;
  flight_t                             flight_q              [  FLIGHT];
  logic                                flight_to_next;

  // Token pipeline
  logic                                second_q;
  logic signed [          DELAY_W-1:0] tx_s1                 [   LINES];
  logic        [         T_STEP_W-1:0] t_step_s1;
  logic signed [          DELAY_W-1:0] tx_s2                 [   LINES];
  logic        [             RX_W-1:0] rx_s2                 [   LINES];
  logic signed [          DELAY_W-1:0] delay_s3              [   LINES];
  logic signed [            REL_W-1:0] rel_s4                [   LINES];
  logic        [                  3:0] fraction_s4           [   LINES];
  logic        [           WORD_W-1:0] clamp_s5              [   LINES];
  logic signed [           SPAN_W-1:0] span_s5               [   LINES];
  logic        [                  3:0] low_s5                [   LINES];
  logic        [                  3:0] fraction_s5           [   LINES];
  logic        [           WORD_W-1:0] word_s6;
  logic signed [           SPAN_W-1:0] span_s6               [   LINES];
  logic        [                  3:0] low_s6                [   LINES];
  logic        [                  3:0] fraction_s6           [   LINES];
  logic        [            LINES-1:0] inside_s7;
  logic        [         OFFSET_W-1:0] offset_s7             [   LINES];
  logic        [                  3:0] fraction_s7           [   LINES];
  logic        [            LINES-1:0] inside_s8;
  logic signed [         SAMPLE_W-1:0] sample_s8             [   LINES];
  logic signed [           SAMPLE_W:0] slope_s8              [   LINES];
  logic        [                  3:0] fraction_s8           [   LINES];
  logic        [            LINES-1:0] inside_s9;
  logic signed [         SAMPLE_W-1:0] value_s9              [   LINES];
  logic                                advance;
  logic        [                  1:0] advance_slot;
  logic        [          WORDS_W-1:0] advance_prefetch_word;

  // Weights and the shared multiplier
  logic        [         WEIGHT_W-1:0] weight_q              [   LINES];
  logic        [         WEIGHT_W-1:0] segment_weight_q      [   LINES];
  logic        [         WEIGHT_W-1:0] group_weight_q        [   LINES];
  logic        [         WEIGHT_W-1:0] weight_use            [   LINES];
  logic        [          RECIP_W-1:0] segment_recip_q;
  logic        [            LINES-1:0] segment_pending_q;
  logic        [            LINES-1:0] first_pending_q;
  logic        [            LINES-1:0] growth_pending_q;
  logic                                job_issue;
  job_e                                job_kind;
  logic        [                  1:0] job_line;
  logic        [          MUL_A_W-1:0] job_a;
  logic        [          MUL_B_W-1:0] job_b;
  logic        [                  3:1] mul_valid_q;
  job_e                                mul_kind_q            [     1:3];
  logic        [                  1:0] mul_line_q            [     1:3];
  logic        [          MUL_A_W-1:0] mul_a_q;
  logic        [          MUL_B_W-1:0] mul_b_q;
  logic        [MUL_A_W+MUL_SPLIT-1:0] mul_low_q;
  logic        [MUL_P_W-MUL_SPLIT-1:0] mul_high_q;
  logic        [          MUL_P_W-1:0] mul_product_q;
  logic        [         WEIGHT_W-1:0] mul_weight;
  logic        [         GROWTH_W-1:0] mul_growth;
  logic        [         GROWTH_W-1:0] mul_step_square;

  function automatic logic [1:0] slot_of(input logic [WORD_W-1:0] word);
    return 2'(word % SLOTS);
  endfunction

  function automatic logic [1:0] slot_after(input logic [1:0] slot, input logic [1:0] count);
    logic [2:0] sum;
    sum = 3'(slot) + 3'(count);
    return (sum >= 3'(SLOTS)) ? 2'(sum - 3'(SLOTS)) : 2'(sum);
  endfunction

  // Slot 3 does not exist, so it reads slot 0 rather than past the array
  function automatic logic [SAMPLE_W-1:0] held_sample(input logic bank, input logic [1:0] slot,
                                                      input logic [SAMPLE_INDEX_W-1:0] sample);
    case (slot)
      2'd1: return words_q[bank][1][sample];
      2'd2: return words_q[bank][2][sample];
      default: return words_q[bank][0][sample];
    endcase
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

  assign window_words = WORDS_W'(csr_unit_job.window[WINDOW_W-1:4]);
  assign word_top     = window_words - WORDS_W'(2);

  // Group start and banks
  assign token_start  = seq_lane_token.valid && seq_lane_token.first;
  assign bank_next    = !bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q <= 1'b0;
    end else if (token_start) begin
      bank_q <= bank_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_active_q <= '0;
    end else if (csr_unit_start) begin
      bank_active_q <= '0;
    end else begin
      if (stage_q[STAGES].valid && stage_q[STAGES].last) begin
        bank_active_q[stage_q[STAGES].bank] <= 1'b0;
      end
      if (token_start) bank_active_q[bank_next] <= 1'b1;
    end
  end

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
      stage_q[1].bank          <= token_start ? bank_next : bank_q;
      for (int stage = 2; stage <= STAGES; stage++) stage_q[stage] <= stage_q[stage-1];
    end
  end

  always_comb begin
    first_in_flight = 1'b0;
    for (int stage = 1; stage <= STAGES; stage++) begin
      first_in_flight = first_in_flight || (stage_q[stage].valid && stage_q[stage].first);
    end
  end

  // Next group's seeds
  assign seed_take = seed_lane_seed_valid && (seed_lane_seed_element == ELEMENT_W'(ELEMENT));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_held_q <= 1'b0;
    end else if (csr_unit_start || token_start) begin
      seed_held_q <= 1'b0;
    end else if (seed_take) begin
      seed_held_q <= 1'b1;
    end
  end

  // The walk's first load wants the growth less 8 step^2
  always_ff @(posedge clk) begin
    for (int line = 0; line < LINES; line++) begin
      if (seed_take) begin
        seed_rx_q[line]       <= seed_lane_seed[line].rx;
        seed_step_q[line]     <= seed_lane_seed[line].step;
        seed_residual_q[line] <= seed_lane_seed[line].residual;
        seed_aperture_q[line] <= seed_lane_seed[line].aperture;
      end
      if (mul_valid_q[3] && mul_kind_q[3] == JOB_GROWTH && mul_line_q[3] == 2'(line)) begin
        seed_growth_q[line] <= mul_growth - mul_step_square;
      end
      if (stage_q[1].valid && stage_q[1].first) aperture_q[line] <= seed_aperture_q[line];
    end
  end

  // Preparation of the next group
  assign prep_go = prep_q == PREP_IDLE && seed_held_q && seq_lane_next_valid && !token_start
      && !first_in_flight && !bank_active_q[bank_next] && !flight_to_next
      && !(req_valid_q && req_bank_q == bank_next);

  assign prep_fetch_word = WORDS_W'(bank_word_q[bank_next]) + WORDS_W'(prep_fetch_q);
  assign prep_fetch_needed = prep_fetch_q < 2'(SLOTS) && prep_fetch_word < window_words;
  assign prep_jobs_busy = (first_pending_q != '0) || (growth_pending_q != '0)
      || (mul_valid_q[1] && mul_kind_q[1] != JOB_SEGMENT)
      || (mul_valid_q[2] && mul_kind_q[2] != JOB_SEGMENT)
      || (mul_valid_q[3] && mul_kind_q[3] != JOB_SEGMENT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_q <= PREP_IDLE;
      prep_count_q <= '0;
      prep_delay_valid_q <= 1'b0;
      prep_rel_valid_q <= 1'b0;
      ready_q <= 1'b0;
    end else if (csr_unit_start || token_start) begin
      prep_q <= PREP_IDLE;
      prep_count_q <= '0;
      prep_delay_valid_q <= 1'b0;
      prep_rel_valid_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      prep_delay_valid_q <= prep_q == PREP_MIN && prep_count_q < 3'(LINES);
      prep_rel_valid_q   <= prep_delay_valid_q;
      case (prep_q)
        PREP_IDLE: begin
          if (prep_go) begin
            prep_q <= PREP_MIN;
            prep_count_q <= '0;
          end
        end
        PREP_MIN: begin
          prep_count_q <= prep_count_q + 1'b1;
          if (prep_count_q == 3'(PREP_STEPS)) prep_q <= PREP_FETCH;
        end
        PREP_FETCH: begin
          if (!prep_fetch_needed && bank_present_q[bank_next] == '1 && !prep_jobs_busy) begin
            prep_q  <= PREP_READY;
            ready_q <= 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // Serial first-depth delays, one line per cycle
  always_ff @(posedge clk) begin
    if (prep_go) begin
      prep_recip_q <= seq_lane_next.recip_first;
      prep_min_q   <= WORD_W'(word_top);
    end
    if (prep_q == PREP_MIN && prep_count_q < 3'(LINES)) begin
      prep_delay_q <= seq_lane_next.tx_first[prep_count_q[1:0]]
          + DELAY_W'(seed_rx_q[prep_count_q[1:0]]) - DELAY_W'(seed_step_q[prep_count_q[1:0]])
          + DELAY_W'(2);
      prep_delay_line_q <= prep_count_q[1:0];
    end
    if (prep_delay_valid_q) begin
      prep_rel_q <= sample_of(prep_delay_q) - REL_W'(bank_window_q[bank_next]);
      prep_rel_line_q <= prep_delay_line_q;
    end
    if (prep_rel_valid_q && bank_mask_q[bank_next][prep_rel_line_q]) begin
      if (clamp_word(prep_rel_q, word_top) < prep_min_q) begin
        prep_min_q <= clamp_word(prep_rel_q, word_top);
      end
    end
  end

  // Request choice, re-made every cycle so a prefetch overtakes a waiting fetch
  // The request flop trails the prefetch by a cycle. When the new group's first word change
  // replaces a prefetch of the group before, the slot may still take the old one, so only a take
  // of the same bank and word retires the prefetch.
  assign req_take = req_valid_q && chbuf_lane_req_ready;
  assign prefetch_taken = req_take && req_source_q == SOURCE_PREFETCH
      && req_bank_q == prefetch_bank_q && req_word_q == prefetch_word_q;
  assign prefetch_want = prefetch_q && bank_active_q[prefetch_bank_q]
      && !(stage_q[STAGES].valid && stage_q[STAGES].last && stage_q[STAGES].bank == prefetch_bank_q)
      && !prefetch_taken;
  assign fetch_after = prep_fetch_q + 2'(req_take && req_source_q == SOURCE_NEXT);
  assign fetch_word_after = WORDS_W'(bank_word_q[bank_next]) + WORDS_W'(fetch_after);
  assign fetch_want = prep_q == PREP_FETCH && seq_lane_next_valid && !token_start
      && fetch_after < 2'(SLOTS) && fetch_word_after < window_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (csr_unit_start) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= prefetch_want || fetch_want;
    end
  end

  always_ff @(posedge clk) begin
    if (prefetch_want) begin
      req_half_q   <= bank_half_q[prefetch_bank_q];
      req_word_q   <= prefetch_word_q;
      req_bank_q   <= prefetch_bank_q;
      req_slot_q   <= prefetch_slot_q;
      req_source_q <= SOURCE_PREFETCH;
    end else if (fetch_want) begin
      req_half_q   <= bank_half_q[bank_next];
      req_word_q   <= WORD_W'(fetch_word_after);
      req_bank_q   <= bank_next;
      req_slot_q   <= slot_after(bank_slot_q[bank_next], fetch_after);
      req_source_q <= SOURCE_NEXT;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_fetch_q <= '0;
    end else if (prep_q == PREP_MIN) begin
      prep_fetch_q <= '0;
    end else if (req_take && req_source_q == SOURCE_NEXT) begin
      prep_fetch_q <= prep_fetch_q + 1'b1;
    end
  end

  // Prefetch of the word after the held pair
  assign prefetch_set = advance && !stage_q[6].last && advance_prefetch_word < window_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_q <= 1'b0;
    end else if (csr_unit_start) begin
      prefetch_q <= 1'b0;
    end else if (prefetch_set) begin
      prefetch_q <= 1'b1;
    end else if (prefetch_taken || !bank_active_q[prefetch_bank_q]) begin
      prefetch_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (prefetch_set) begin
      prefetch_bank_q <= stage_q[6].bank;
      prefetch_word_q <= WORD_W'(advance_prefetch_word);
      prefetch_slot_q <= advance_slot;
    end
  end

  // Words in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < FLIGHT; index++) flight_q[index] <= '0;
    end else if (csr_unit_start) begin
      for (int index = 0; index < FLIGHT; index++) flight_q[index] <= '0;
    end else begin
      flight_q[0] <= '{valid: req_take, bank: req_bank_q, slot: req_slot_q};
      for (int index = 1; index < FLIGHT; index++) flight_q[index] <= flight_q[index-1];
    end
  end

  always_comb begin
    flight_to_next = 1'b0;
    for (int index = 0; index < FLIGHT; index++) begin
      flight_to_next = flight_to_next || (flight_q[index].valid && flight_q[index].bank == bank_next);
    end
  end

  // Banked group fields
  always_ff @(posedge clk) begin
    if (prep_go) begin
      bank_window_q[bank_next] <= seq_lane_next.window_start;
      bank_mask_q[bank_next]   <= seq_lane_next.line_mask;
      bank_half_q[bank_next]   <= seq_lane_next.half;
    end
  end

  assign advance = stage_q[6].valid && word_s6 != bank_word_q[stage_q[6].bank];
  assign advance_slot = bank_slot_q[stage_q[6].bank];
  assign advance_prefetch_word = WORDS_W'(word_s6) + WORDS_W'(2);

  always_ff @(posedge clk) begin
    if (prep_q == PREP_MIN && prep_count_q == 3'(PREP_STEPS)) begin
      bank_word_q[bank_next] <= prep_min_q;
      bank_slot_q[bank_next] <= slot_of(prep_min_q);
    end
    if (advance) begin
      bank_word_q[stage_q[6].bank] <= word_s6;
      bank_slot_q[stage_q[6].bank] <= slot_after(advance_slot, 2'd1);
    end
  end

  // A slot whose word lies past the window is never read, so it counts as present
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_present_q <= '{default: '0};
    end else if (csr_unit_start) begin
      bank_present_q <= '{default: '0};
    end else begin
      if (prep_q == PREP_MIN && prep_count_q == 3'(PREP_STEPS)) begin
        bank_present_q[bank_next] <= '0;
        if (WORDS_W'(prep_min_q) + WORDS_W'(2) >= window_words) begin
          bank_present_q[bank_next][slot_after(slot_of(prep_min_q), 2'd2)] <= 1'b1;
        end
      end
      if (advance) begin
        bank_present_q[stage_q[6].bank][advance_slot] <= stage_q[6].last
            || advance_prefetch_word >= window_words;
      end
      if (chbuf_lane_rsp_valid && flight_q[FLIGHT-1].valid) begin
        bank_present_q[flight_q[FLIGHT-1].bank][flight_q[FLIGHT-1].slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (chbuf_lane_rsp_valid && flight_q[FLIGHT-1].valid) begin
      for (int sample = 0; sample < WORD_SAMPLES; sample ++) begin
        words_q[flight_q[FLIGHT-1].bank][flight_q[FLIGHT-1].slot][sample] <=
            chbuf_lane_rsp_data[SAMPLE_BITS*sample+:SAMPLE_W];
      end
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

  for (genvar line = 0; line < LINES; line++) begin : g_walk
    pst_bf_lane_walk #(
        .KEEP_W  (KEEP_W),
        .GROWTH_W(GROWTH_W)
    ) u_walk (
        .clk               (clk),
        .lane_walk_load    (stage_q[1].valid && stage_q[1].first),
        .lane_walk_rx      (seed_rx_q[line]),
        .lane_walk_step    (seed_step_q[line]),
        .lane_walk_residual(seed_residual_q[line]),
        .lane_walk_growth  (seed_growth_q[line]),
        .lane_walk_advance (stage_q[1].valid && !stage_q[1].first),
        .lane_walk_second  (second_q),
        .lane_walk_t_step  (t_step_s1),
        .walk_lane_rx_s2   (rx_s2[line])
    );
  end

  always_ff @(posedge clk) begin
    if (stage_q[1].valid) begin
      for (int line = 0; line < LINES; line++) tx_s2[line] <= tx_s1[line] + DELAY_W'(2);
    end
  end

  // Stage 2, delay
  always_ff @(posedge clk) begin
    if (stage_q[2].valid) begin
      for (int line = 0; line < LINES; line++) begin
        delay_s3[line] <= tx_s2[line] + DELAY_W'(rx_s2[line]);
      end
    end
  end

  // Stage 3, sample index against the window start
  always_ff @(posedge clk) begin
    if (stage_q[3].valid) begin
      for (int line = 0; line < LINES; line++) begin
        rel_s4[line] <= sample_of(delay_s3[line]) - REL_W'(bank_window_q[stage_q[3].bank]);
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
        clamp_s5[line] <= bank_mask_q[stage_q[4].bank][line] ? clamp_word(
            rel_s4[line], word_top
        ) : WORD_W'(word_top);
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
  always_ff @(posedge clk) begin
    if (stage_q[6].valid) begin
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
      logic [1:0] slot_low;
      logic [1:0] slot_high;
      logic signed [SAMPLE_W-1:0] pair[PAIR_SAMPLES];
      slot_low  = bank_slot_q[stage_q[7].bank];
      slot_high = slot_after(slot_low, 2'd1);
      for (int sample = 0; sample < WORD_SAMPLES; sample ++) begin
        pair[sample] = held_sample(stage_q[7].bank, slot_low, SAMPLE_INDEX_W'(sample));
        pair[WORD_SAMPLES+sample] =
            held_sample(stage_q[7].bank, slot_high, SAMPLE_INDEX_W'(sample));
      end
      for (int line = 0; line < LINES; line++) begin
        logic signed [SAMPLE_W-1:0] current;
        logic signed [SAMPLE_W-1:0] following;
        current   = pair[offset_s7[line]];
        following = pair[OFFSET_W'(offset_s7[line]+1'b1)];
        sample_s8[line] <= current;
        slope_s8[line] <= (SAMPLE_W + 1)'(following) - (SAMPLE_W + 1)'(current);
        fraction_s8[line] <= fraction_s7[line];
      end
      inside_s8 <= inside_s7;
    end
  end

  // Stage 8, interpolation
  always_ff @(posedge clk) begin
    if (stage_q[8].valid) begin
      for (int line = 0; line < LINES; line++) begin
        logic signed [SAMPLE_W+5:0] scaled;
        scaled = (SAMPLE_W + 6)'(slope_s8[line]) * $signed({2'b00, fraction_s8[line]}) +
            (SAMPLE_W + 6)'(8);
        value_s9[line] <= inside_s8[line] ? sample_s8[line] + SAMPLE_W'(scaled >>> 4) : '0;
      end
      inside_s9 <= inside_s8;
    end
  end

  // Stage 9, weight product
  always_comb begin
    for (int line = 0; line < LINES; line++) begin
      if (stage_q[9].first) weight_use[line] = group_weight_q[line];
      else if (stage_q[9].segment_first) weight_use[line] = segment_weight_q[line];
      else weight_use[line] = weight_q[line];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_q[9].valid) begin
      for (int line = 0; line < LINES; line++) weight_q[line] <= weight_use[line];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_sum_product  <= '0;
      lane_sum_overflow <= '0;
    end else begin
      for (int line = 0; line < LINES; line++) begin
        logic used;
        used = stage_q[9].valid && bank_mask_q[stage_q[9].bank][line];
        lane_sum_product[line] <= used ? PRODUCT_W'(value_s9[line]) * PRODUCT_W'($signed(
            {1'b0, weight_use[line]}
        )) : '0;
        lane_sum_overflow[line] <= used && weight_use[line] != '0 && !inside_s9[line];
      end
    end
  end

  // Segment weights are launched when the segment's first token takes the current ones
  always_ff @(posedge clk) begin
    if (seq_lane_token.valid && seq_lane_token.segment_first) begin
      segment_recip_q <= seq_lane_token.recip_next;
    end
  end

  // Multiplier jobs, segment weights first
  always_comb begin
    job_issue = 1'b0;
    job_kind  = JOB_SEGMENT;
    job_line  = '0;
    for (int line = LINES - 1; line >= 0; line--) begin
      if (growth_pending_q[line]) begin
        job_issue = 1'b1;
        job_kind  = JOB_GROWTH;
        job_line  = 2'(line);
      end
    end
    for (int line = LINES - 1; line >= 0; line--) begin
      if (first_pending_q[line]) begin
        job_issue = 1'b1;
        job_kind  = JOB_FIRST;
        job_line  = 2'(line);
      end
    end
    for (int line = LINES - 1; line >= 0; line--) begin
      if (segment_pending_q[line]) begin
        job_issue = 1'b1;
        job_kind  = JOB_SEGMENT;
        job_line  = 2'(line);
      end
    end
  end

  // Growth of the walk's first kept step, 4 step (2 rx + 3 step - 1)
  always_comb begin
    case (job_kind)
      JOB_SEGMENT: begin
        job_a = aperture_q[job_line];
        job_b = segment_recip_q;
      end
      JOB_FIRST: begin
        job_a = seed_aperture_q[job_line];
        job_b = prep_recip_q;
      end
      default: begin
        job_a = MUL_A_W'({seed_rx_q[job_line], 1'b0}) + MUL_A_W'(seed_step_q[job_line]) * 3
            - MUL_A_W'(1);
        job_b = MUL_B_W'(seed_step_q[job_line]);
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segment_pending_q <= '0;
      first_pending_q   <= '0;
      growth_pending_q  <= '0;
      mul_valid_q       <= '0;
    end else if (csr_unit_start) begin
      segment_pending_q <= '0;
      first_pending_q   <= '0;
      growth_pending_q  <= '0;
      mul_valid_q       <= '0;
    end else begin
      if (job_issue) begin
        case (job_kind)
          JOB_SEGMENT: segment_pending_q[job_line] <= 1'b0;
          JOB_FIRST:   first_pending_q[job_line] <= 1'b0;
          default:     growth_pending_q[job_line] <= 1'b0;
        endcase
      end
      if (stage_q[9].valid && stage_q[9].segment_first) segment_pending_q <= '1;
      if (prep_go) begin
        first_pending_q  <= '1;
        growth_pending_q <= '1;
      end
      mul_valid_q <= {mul_valid_q[2:1], job_issue};
    end
  end

  always_ff @(posedge clk) begin
    if (job_issue) begin
      mul_a_q       <= job_a;
      mul_b_q       <= job_b;
      mul_kind_q[1] <= job_kind;
      mul_line_q[1] <= job_line;
    end
    if (mul_valid_q[1]) begin
      mul_low_q     <= mul_a_q * mul_b_q[MUL_SPLIT-1:0];
      mul_high_q    <= mul_a_q * mul_b_q[MUL_B_W-1:MUL_SPLIT];
      mul_kind_q[2] <= mul_kind_q[1];
      mul_line_q[2] <= mul_line_q[1];
    end
    if (mul_valid_q[2]) begin
      mul_product_q <= MUL_P_W'(mul_low_q) + {mul_high_q, MUL_SPLIT'(0)};
      mul_kind_q[3] <= mul_kind_q[2];
      mul_line_q[3] <= mul_line_q[2];
    end
  end

  // Weight lookup and the growth results
  assign mul_weight = (mul_product_q[MUL_P_W-1:RECIP_SHIFT+WEIGHT_INDEX_W] != '0) ? '0
      : csr_unit_job.weight_table[mul_product_q[RECIP_SHIFT+:WEIGHT_INDEX_W]];
  assign mul_growth = GROWTH_W'({mul_product_q, 2'b00});
  assign mul_step_square = GROWTH_W'({seed_step_q[mul_line_q[3]], 3'b000})
      * GROWTH_W'(seed_step_q[mul_line_q[3]]);

  always_ff @(posedge clk) begin
    if (mul_valid_q[3]) begin
      if (mul_kind_q[3] == JOB_SEGMENT) segment_weight_q[mul_line_q[3]] <= mul_weight;
      if (mul_kind_q[3] == JOB_FIRST) group_weight_q[mul_line_q[3]] <= mul_weight;
    end
  end

  // Outputs
  assign lane_seq_ready       = ready_q;
  assign lane_chbuf_req_valid = req_valid_q;
  assign lane_chbuf_req_half  = req_half_q;
  assign lane_chbuf_req_word  = req_word_q;

endmodule
