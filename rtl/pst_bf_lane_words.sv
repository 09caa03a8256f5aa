// Window words of a lane and their requests to the channel buffer
//
// Each bank holds three consecutive window words in a ring of slots, with the index of the lowest
// word the running depth reads and the slot it sits in. When a depth moves to the next word, the
// slot of the word left behind is refilled with the word after the held pair, and the next
// group's first three words are fetched into the other bank once its first word is known. One
// request flop serves both, re-chosen every cycle so that a prefetch overtakes a waiting fetch.
module pst_bf_lane_words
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
    input logic [WORDS_W-1:0] job_window_words,
    input logic seq_lane_next_valid,

    // Banks
    input logic token_lane_start,
    input logic token_lane_bank_next,
    input logic [BANKS-1:0] token_lane_bank_active,
    input logic token_lane_release,
    input logic token_lane_release_bank,

    // Next group's first words
    input logic prep_words_search,
    input logic prep_words_found,
    input logic [WORD_INDEX_W-1:0] prep_words_first,
    input logic prep_words_fetch,
    input logic [BANKS-1:0] prep_words_half,
    output logic words_prep_busy,
    output logic words_prep_fetched,

    // Running group
    input logic token_words_advance,
    input logic token_words_advance_bank,
    input logic token_words_advance_last,
    input logic [WORD_INDEX_W-1:0] token_words_advance_word,
    output logic [BANKS-1:0][WORD_INDEX_W-1:0] words_token_word,
    output logic [BANKS-1:0][1:0] words_token_slot,
    output logic [BANKS-1:0][SLOTS-1:0][WORD_SAMPLES-1:0][SAMPLE_W-1:0] words_token_samples,

    // Channel buffer
    output logic lane_chbuf_req_valid,
    output logic lane_chbuf_req_half,
    output logic [WORD_INDEX_W-1:0] lane_chbuf_req_word,
    input logic chbuf_lane_req_ready,
    input logic chbuf_lane_rsp_valid,
    // Only the low SAMPLE_W bits of each sample field are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [CHBUF_WORD_W-1:0] chbuf_lane_rsp_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned WORD_W = WORD_INDEX_W;
  localparam int unsigned FLIGHT = CHBUF_READ_LATENCY;

  typedef enum logic {
    SOURCE_PREFETCH = 1'b0,
    SOURCE_NEXT     = 1'b1
  } source_e;

  typedef struct packed {
    logic       valid;
    logic       bank;
    logic [1:0] slot;
  } flight_t;

  // Held words
  logic    [ WORD_W-1:0] bank_word_q           [ BANKS];
  logic    [        1:0] bank_slot_q           [ BANKS];
  logic    [  SLOTS-1:0] bank_present_q        [ BANKS];
  logic    [        1:0] advance_slot;
  logic    [WORDS_W-1:0] advance_prefetch_word;

  // Next group's fetches
  logic    [        1:0] prep_fetch_q;
  logic    [WORDS_W-1:0] prep_fetch_word;
  logic                  prep_fetch_needed;
  logic    [        1:0] fetch_after;
  logic    [WORDS_W-1:0] fetch_word_after;
  logic                  fetch_want;

  // Prefetch and the request
  logic                  prefetch_q;
  logic                  prefetch_set;
  logic                  prefetch_taken;
  logic                  prefetch_want;
  logic                  prefetch_bank_q;
  logic    [ WORD_W-1:0] prefetch_word_q;
  logic    [        1:0] prefetch_slot_q;
  logic                  req_valid_q;
  logic                  req_half_q;
  logic    [ WORD_W-1:0] req_word_q;
  logic                  req_bank_q;
  logic    [        1:0] req_slot_q;
  source_e               req_source_q;
  logic                  req_take;
  flight_t               flight_q              [FLIGHT];
  logic                  flight_to_next;

  function automatic logic [1:0] slot_of(input logic [WORD_W-1:0] word);
    return 2'(word % SLOTS);
  endfunction

  function automatic logic [1:0] slot_after(input logic [1:0] slot, input logic [1:0] count);
    logic [2:0] sum;
    sum = 3'(slot) + 3'(count);
    return (sum >= 3'(SLOTS)) ? 2'(sum - 3'(SLOTS)) : 2'(sum);
  endfunction

  // Held words
  assign advance_slot = bank_slot_q[token_words_advance_bank];
  assign advance_prefetch_word = WORDS_W'(token_words_advance_word) + WORDS_W'(2);

  always_ff @(posedge clk) begin
    if (prep_words_found) begin
      bank_word_q[token_lane_bank_next] <= prep_words_first;
      bank_slot_q[token_lane_bank_next] <= slot_of(prep_words_first);
    end
    if (token_words_advance) begin
      bank_word_q[token_words_advance_bank] <= token_words_advance_word;
      bank_slot_q[token_words_advance_bank] <= slot_after(advance_slot, 2'd1);
    end
  end

  // A slot whose word lies past the window is never read, so it counts as present
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_present_q <= '{default: '0};
    end else if (csr_unit_start) begin
      bank_present_q <= '{default: '0};
    end else begin
      if (prep_words_found) begin
        bank_present_q[token_lane_bank_next] <= '0;
        if (WORDS_W'(prep_words_first) + WORDS_W'(2) >= job_window_words) begin
          bank_present_q[token_lane_bank_next][slot_after(slot_of(prep_words_first), 2'd2)] <= 1'b1;
        end
      end
      if (token_words_advance) begin
        bank_present_q[token_words_advance_bank][advance_slot] <= token_words_advance_last
            || advance_prefetch_word >= job_window_words;
      end
      if (chbuf_lane_rsp_valid && flight_q[FLIGHT-1].valid) begin
        bank_present_q[flight_q[FLIGHT-1].bank][flight_q[FLIGHT-1].slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (chbuf_lane_rsp_valid && flight_q[FLIGHT-1].valid) begin
      for (int sample = 0; sample < WORD_SAMPLES; sample ++) begin
        words_token_samples[flight_q[FLIGHT-1].bank][flight_q[FLIGHT-1].slot][sample] <=
            chbuf_lane_rsp_data[SAMPLE_BITS*sample+:SAMPLE_W];
      end
    end
  end

  // Next group's fetches
  assign prep_fetch_word = WORDS_W'(bank_word_q[token_lane_bank_next]) + WORDS_W'(prep_fetch_q);
  assign prep_fetch_needed = prep_fetch_q < 2'(SLOTS) && prep_fetch_word < job_window_words;
  assign fetch_after = prep_fetch_q + 2'(req_take && req_source_q == SOURCE_NEXT);
  assign fetch_word_after = WORDS_W'(bank_word_q[token_lane_bank_next]) + WORDS_W'(fetch_after);
  assign fetch_want = prep_words_fetch && seq_lane_next_valid && !token_lane_start
      && fetch_after < 2'(SLOTS) && fetch_word_after < job_window_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_fetch_q <= '0;
    end else if (prep_words_search) begin
      prep_fetch_q <= '0;
    end else if (req_take && req_source_q == SOURCE_NEXT) begin
      prep_fetch_q <= prep_fetch_q + 1'b1;
    end
  end

  // Prefetch of the word after the held pair
  assign prefetch_set = token_words_advance && !token_words_advance_last
      && advance_prefetch_word < job_window_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_q <= 1'b0;
    end else if (csr_unit_start) begin
      prefetch_q <= 1'b0;
    end else if (prefetch_set) begin
      prefetch_q <= 1'b1;
    end else if (prefetch_taken || !token_lane_bank_active[prefetch_bank_q]) begin
      prefetch_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (prefetch_set) begin
      prefetch_bank_q <= token_words_advance_bank;
      prefetch_word_q <= WORD_W'(advance_prefetch_word);
      prefetch_slot_q <= advance_slot;
    end
  end

  // Request choice, re-made every cycle so a prefetch overtakes a waiting fetch
  // The request flop trails the prefetch by a cycle. When the new group's first word change
  // replaces a prefetch of the group before, the slot may still take the old one, so only a take
  // of the same bank and word retires the prefetch.
  assign req_take = req_valid_q && chbuf_lane_req_ready;
  assign prefetch_taken = req_take && req_source_q == SOURCE_PREFETCH
      && req_bank_q == prefetch_bank_q && req_word_q == prefetch_word_q;
  assign prefetch_want = prefetch_q && token_lane_bank_active[prefetch_bank_q]
      && !(token_lane_release && token_lane_release_bank == prefetch_bank_q) && !prefetch_taken;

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
      req_half_q   <= prep_words_half[prefetch_bank_q];
      req_word_q   <= prefetch_word_q;
      req_bank_q   <= prefetch_bank_q;
      req_slot_q   <= prefetch_slot_q;
      req_source_q <= SOURCE_PREFETCH;
    end else if (fetch_want) begin
      req_half_q   <= prep_words_half[token_lane_bank_next];
      req_word_q   <= WORD_W'(fetch_word_after);
      req_bank_q   <= token_lane_bank_next;
      req_slot_q   <= slot_after(bank_slot_q[token_lane_bank_next], fetch_after);
      req_source_q <= SOURCE_NEXT;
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
      flight_to_next = flight_to_next
          || (flight_q[index].valid && flight_q[index].bank == token_lane_bank_next);
    end
  end

  // Next group's state
  assign words_prep_busy = flight_to_next || (req_valid_q && req_bank_q == token_lane_bank_next);
  assign words_prep_fetched = !prep_fetch_needed && bank_present_q[token_lane_bank_next] == '1;

  // Held words
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      words_token_word[bank] = bank_word_q[bank];
      words_token_slot[bank] = bank_slot_q[bank];
    end
  end

  // Outputs
  assign lane_chbuf_req_valid = req_valid_q;
  assign lane_chbuf_req_half  = req_half_q;
  assign lane_chbuf_req_word  = req_word_q;

endmodule
