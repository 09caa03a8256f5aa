// Proof harness of pst_bf_lane: fixed latency from a depth token to its weighted products
//
// Every input of the lane is free, because the latency must not depend on the seeds, the
// descriptors, the channel buffer or the job. A token's flags must stand in stage k of the token
// pipeline exactly k cycles after it, the walk must load or step the cycle after it, its bank must
// be released from stage 9 if it is the group's last, and no product or overflow bit may leave
// except exactly LANE_LATENCY cycles after a token. A job start drops the tokens in flight.
module formal_bf_lane
  import pst_bf_pkg::CHBUF_WORD_W;
  import pst_bf_pkg::GROUP_LINES;
  import pst_bf_pkg::LANE_LATENCY;
  import pst_bf_pkg::PRODUCT_W;
  import pst_bf_pkg::WORD_INDEX_W;
  import pst_bf_pkg::bf_job_t;
  import pst_bf_pkg::bf_lane_group_t;
  import pst_bf_pkg::bf_seed_t;
  import pst_bf_pkg::bf_token_t;
#(
    parameter int unsigned ELEMENTS = 16,
    parameter int unsigned WINDOW_WORDS = 4,
    parameter int unsigned RELEASE_STAGE = 9,
    localparam int unsigned ELEMENT_W = $clog2(ELEMENTS)
) (
    input logic                                 clk,
    input logic [ELEMENT_W-1:0]                 any_element,
    input bf_job_t                              any_job,
    input logic                                 any_start,
    input logic                                 any_seed_valid,
    input logic [ELEMENT_W-1:0]                 any_seed_element,
    input bf_seed_t [GROUP_LINES-1:0]           any_seed,
    input logic                                 any_next_valid,
    input bf_lane_group_t                       any_next,
    input bf_token_t                            any_token,
    input logic                                 any_req_ready,
    input logic                                 any_rsp_valid,
    input logic [CHBUF_WORD_W-1:0]              any_rsp_data
);

  localparam int unsigned STAGES = LANE_LATENCY - 1;

  logic                                              rst_n;
  logic                                              csr_unit_start;
  logic                                              lane_seq_ready;
  logic                                              lane_chbuf_req_valid;
  logic                                              lane_chbuf_req_half;
  logic [WORD_INDEX_W-1:0]                           lane_chbuf_req_word;
  logic signed [GROUP_LINES-1:0][PRODUCT_W-1:0]      lane_sum_product;
  logic [GROUP_LINES-1:0]                            lane_sum_overflow;

  pst_bf_lane #(
      .ELEMENTS    (ELEMENTS),
      .WINDOW_WORDS(WINDOW_WORDS)
  ) u_lane (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .top_lane_element      (any_element),
      .csr_unit_job          (any_job),
      .csr_unit_start        (csr_unit_start),
      .seed_lane_seed_valid  (any_seed_valid),
      .seed_lane_seed_element(any_seed_element),
      .seed_lane_seed        (any_seed),
      .seq_lane_next_valid   (any_next_valid),
      .seq_lane_next         (any_next),
      .lane_seq_ready        (lane_seq_ready),
      .seq_lane_token        (any_token),
      .lane_chbuf_req_valid  (lane_chbuf_req_valid),
      .lane_chbuf_req_half   (lane_chbuf_req_half),
      .lane_chbuf_req_word   (lane_chbuf_req_word),
      .chbuf_lane_req_ready  (any_req_ready),
      .chbuf_lane_rsp_valid  (any_rsp_valid),
      .chbuf_lane_rsp_data   (any_rsp_data),
      .lane_sum_product      (lane_sum_product),
      .lane_sum_overflow     (lane_sum_overflow)
  );

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  assign csr_unit_start = !init_q && any_start;

  // Token history: every token, and the tokens a job start has not dropped
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic segment_first;
  } flags_t;

  flags_t                    token_flags;
  flags_t [LANE_LATENCY:1]   sent_q;
  flags_t [LANE_LATENCY:1]   kept_q;

  assign token_flags = '{
          valid: any_token.valid,
          first: any_token.valid && any_token.first,
          last: any_token.valid && any_token.last,
          segment_first: any_token.valid && any_token.segment_first
      };

  always_ff @(posedge clk) begin
    if (init_q) begin
      sent_q <= '0;
      kept_q <= '0;
    end else begin
      sent_q <= {sent_q[LANE_LATENCY-1:1], token_flags};
      kept_q <= csr_unit_start ? '0 : {kept_q[LANE_LATENCY-1:1], token_flags};
    end
  end

  // Properties
  logic output_active;

  assign output_active = lane_sum_product != '0 || lane_sum_overflow != '0;

  always_comb begin
    if (rst_n) begin
      // a token's flags in stage k, k cycles after it
      for (int stage = 1; stage <= STAGES; stage++) begin
        assert (u_lane.u_token.stage_q[stage].valid == kept_q[stage].valid
                && u_lane.u_token.stage_q[stage].first == kept_q[stage].first
                && u_lane.u_token.stage_q[stage].last == kept_q[stage].last
                && u_lane.u_token.stage_q[stage].segment_first == kept_q[stage].segment_first);
      end
      // the walk loads or steps in the cycle after
      assert (u_lane.token_lane_load == (kept_q[1].valid && kept_q[1].first));
      assert (u_lane.token_walk_advance == (kept_q[1].valid && !kept_q[1].first));
      // the bank of a group's last token is released from the release stage
      assert (u_lane.token_lane_release == kept_q[RELEASE_STAGE].last);
      // products and overflow bits only LANE_LATENCY cycles after a token
      if (output_active) begin
        assert (sent_q[LANE_LATENCY].valid);
      end
      // helper: a kept token was sent
      for (int stage = 1; stage <= LANE_LATENCY; stage++) begin
        assert (!kept_q[stage].valid || sent_q[stage] == kept_q[stage]);
      end
    end
  end

endmodule
