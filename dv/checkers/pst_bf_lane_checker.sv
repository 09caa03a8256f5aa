// Assertions for pst_bf_lane: group start, word supply, requests, seeds, weights and outputs
/* verilator lint_off SYNCASYNCNET */
module pst_bf_lane_checker #(
    parameter int unsigned WORDS_W = 6
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                csr_unit_start,
    input logic                                seq_lane_next_valid,
    input logic                                lane_seq_ready,
    input logic                                token_valid,
    input logic                                token_first,
    input logic                                token_segment_first,
    input logic                                lane_chbuf_req_valid,
    input logic [pst_bf_pkg::WORD_INDEX_W-1:0] lane_chbuf_req_word,
    input logic                                chbuf_lane_rsp_valid,
    input logic                                output_active,
    input logic                                output_stage_valid,
    input logic [                 WORDS_W-1:0] window_words,
    input logic                                seed_take,
    input logic                                seed_held,
    input logic [                         1:0] bank_active,
    input logic                                flight_valid,
    input logic                                word_valid,
    input logic                                word_first,
    input logic                                word_bank,
    input logic [pst_bf_pkg::WORD_INDEX_W-1:0] word_index,
    input logic [pst_bf_pkg::WORD_INDEX_W-1:0] held_word_0,
    input logic [pst_bf_pkg::WORD_INDEX_W-1:0] held_word_1,
    input logic                                pair_valid,
    input logic                                pair_bank,
    input logic [                         1:0] pair_slot_0,
    input logic [                         1:0] pair_slot_1,
    input logic [                         2:0] present_0,
    input logic [                         2:0] present_1,
    input logic                                advance,
    input logic                                prefetch_pending,
    input logic                                prefetch_bank,
    input logic                                prefetch_taken,
    input logic                                weight_valid,
    input logic                                weight_first,
    input logic                                weight_segment_first,
    input logic [ pst_bf_pkg::GROUP_LINES-1:0] segment_pending,
    input logic [                         5:1] multiplier_segment
);

  logic [pst_bf_pkg::WORD_INDEX_W-1:0] held_word;
  logic [1:0] pair_slot;
  logic [1:0] pair_slot_next;
  logic [2:0] pair_present;
  logic [pst_bf_pkg::LANE_LATENCY-1:0] token_history_q;
  logic [pst_bf_pkg::LANE_LATENCY-2:0] kept_history_q;

  assign held_word = word_bank ? held_word_1 : held_word_0;
  assign pair_slot = pair_bank ? pair_slot_1 : pair_slot_0;
  assign pair_slot_next = (pair_slot == 2'd2) ? 2'd0 : pair_slot + 2'd1;
  assign pair_present = pair_bank ? present_1 : present_0;

  // Group start
  assert property (@(posedge clk) disable iff (!rst_n) token_valid && token_first |-> lane_seq_ready)
  else $error("pst_bf_lane: group started before the lane was ready");

  assert property (@(posedge clk) disable iff (!rst_n) token_valid && token_first
      |-> token_segment_first)
  else $error("pst_bf_lane: first token without segment_first");

  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      lane_seq_ready
  ) |-> $past(
      token_valid && token_first
  ) || $past(
      csr_unit_start
  ))
  else $error("pst_bf_lane: ready dropped before the group started");

  assert property (@(posedge clk) disable iff (!rst_n) seed_take |-> !seed_held)
  else $error("pst_bf_lane: seeds arrived while the last ones were still held");

  // The walk loads its seeds one cycle after the group's first token
  assert property (@(posedge clk) disable iff (!rst_n) seed_take |-> !(token_valid && token_first))
  else $error("pst_bf_lane: seeds of the next group arrived with the first token");

  // Word supply
  assert property (@(posedge clk) disable iff (!rst_n) word_valid && word_first
      |-> word_index == held_word)
  else
    $error(
        "pst_bf_lane: first depth's word %0d differs from the prepared %0d", word_index, held_word
    );

  assert property (@(posedge clk) disable iff (!rst_n) word_valid
      |-> word_index == held_word || word_index == held_word + 1'b1)
  else $error("pst_bf_lane: word index moved from %0d to %0d", held_word, word_index);

  assert property (@(posedge clk) disable iff (!rst_n) pair_valid
      |-> pair_present[pair_slot] && pair_present[pair_slot_next])
  else $error("pst_bf_lane: a needed window word is not present");

  // A prefetch of the group before is never needed once the next group advances
  assert property (@(posedge clk) disable iff (!rst_n) advance && prefetch_pending
      && prefetch_bank == word_bank |-> prefetch_taken)
  else $error("pst_bf_lane: prefetch overwritten before it was taken");

  // Requests and responses
  // The request is a flop, so it may outlive a descriptor withdrawn by an abort for one cycle
  assert property (@(posedge clk) disable iff (!rst_n) lane_chbuf_req_valid
      |-> bank_active != '0 || seq_lane_next_valid || $past(
      seq_lane_next_valid
  ))
  else $error("pst_bf_lane: request while no group runs");

  assert property (@(posedge clk) disable iff (!rst_n) lane_chbuf_req_valid
      |-> WORDS_W'(lane_chbuf_req_word) < window_words)
  else $error("pst_bf_lane: request of word %0d outside the window", lane_chbuf_req_word);

  assert property (@(posedge clk) disable iff (!rst_n) flight_valid == chbuf_lane_rsp_valid)
  else
    $error(
        "pst_bf_lane: response does not match a request taken %0d cycles before",
        pst_bf_pkg::CHBUF_READ_LATENCY
    );

  // Outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_history_q <= '0;
    end else begin
      token_history_q <= {token_history_q[pst_bf_pkg::LANE_LATENCY-2:0], token_valid};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) output_active
      |-> token_history_q[pst_bf_pkg::LANE_LATENCY-1])
  else
    $error(
        "pst_bf_lane: product or overflow with no token %0d cycles before", pst_bf_pkg::LANE_LATENCY
    );

  // A job start drops the tokens in flight, so this history is cleared with it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_history_q <= '0;
    end else if (csr_unit_start) begin
      kept_history_q <= '0;
    end else begin
      kept_history_q <= {kept_history_q[pst_bf_pkg::LANE_LATENCY-3:0], token_valid};
    end
  end

  a_token_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_stage_valid == kept_history_q[pst_bf_pkg::LANE_LATENCY-2])
  else
    $error(
        "pst_bf_lane: output stage does not hold the token of %0d cycles before",
        pst_bf_pkg::LANE_LATENCY - 1
    );

  // Weight jobs of a segment follow that segment's first depth and nothing else
  assert property (@(posedge clk) disable iff (!rst_n) (segment_pending & ~$past(
      segment_pending
  )) != '0 |-> $past(
      weight_valid && weight_segment_first
  ))
  else $error("pst_bf_lane: segment weight job with no segment start");

  // Segment weights are ready when their segment starts
  assert property (@(posedge clk) disable iff (!rst_n) weight_valid && weight_segment_first
      && !weight_first |-> segment_pending == '0 && multiplier_segment == '0)
  else $error("pst_bf_lane: next segment's weights not ready");

endmodule
