// Assertions for pst_bf_dist: the lanes see what was sent a cycle before, and the group ready
// Reset is sampled by the clocked assertions as well as used by the history flops
/* verilator lint_off SYNCASYNCNET */
module pst_bf_top_dist_checker
  import pst_bf_pkg::*;
#(
    parameter int unsigned GROUP = 0,
    parameter int unsigned ELEMENTS = pst_bf_pkg::ELEMENTS,
    parameter int unsigned LANES = pst_bf_pkg::DIST_GROUP_LANES,
    localparam int unsigned ELEMENT_W = (ELEMENTS > 1) ? $clog2(ELEMENTS) : 1
) (
    input logic                             clk,
    input logic                             rst_n,
    // Only the fields that the lanes read are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input bf_job_t                          csr_unit_job,
    input bf_job_t                          dist_lane_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             csr_unit_start,
    input logic                             dist_lane_start,
    input logic                             seed_lane_seed_valid,
    input logic           [  ELEMENT_W-1:0] seed_lane_seed_element,
    input bf_seed_t       [GROUP_LINES-1:0] seed_lane_seed,
    input logic                             dist_lane_seed_valid,
    input logic           [  ELEMENT_W-1:0] dist_lane_seed_element,
    input bf_seed_t       [GROUP_LINES-1:0] dist_lane_seed,
    input logic                             seq_lane_next_valid,
    input bf_lane_group_t                   seq_lane_next,
    input bf_token_t                        seq_lane_token,
    input logic                             dist_lane_next_valid,
    input bf_lane_group_t                   dist_lane_next,
    input bf_token_t                        dist_lane_token,
    input logic           [      LANES-1:0] lane_dist_ready,
    input logic                             dist_seq_ready
);

  logic                             started_q;
  logic                             seed_mine;
  logic                             start_q;
  logic                             seed_valid_q;
  logic           [  ELEMENT_W-1:0] seed_element_q;
  bf_seed_t       [GROUP_LINES-1:0] seed_q;
  logic                             next_valid_q;
  bf_lane_group_t                   next_q;
  bf_token_t                        token_q;
  logic                             ready_q;

  assign seed_mine = seed_lane_seed_valid && int'(seed_lane_seed_element) / LANES == int'(GROUP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q    <= 1'b0;
      start_q      <= 1'b0;
      seed_valid_q <= 1'b0;
      next_valid_q <= 1'b0;
      token_q      <= '0;
      ready_q      <= 1'b0;
    end else begin
      started_q      <= started_q || csr_unit_start;
      start_q        <= csr_unit_start;
      seed_valid_q   <= seed_mine;
      seed_element_q <= seed_lane_seed_element;
      seed_q         <= seed_lane_seed;
      next_valid_q   <= seq_lane_next_valid;
      next_q         <= seq_lane_next;
      token_q        <= seq_lane_token;
      ready_q        <= &lane_dist_ready;
    end
  end

  a_start_delayed :
  assert property (@(posedge clk) disable iff (!rst_n) dist_lane_start == start_q)
  else $error("pst_bf_dist: start pulse not one cycle behind");

  a_job_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    started_q && !csr_unit_start |->
      dist_lane_job.window == csr_unit_job.window
      && dist_lane_job.weight_table == csr_unit_job.weight_table)
  else $error("pst_bf_dist: job copy differs from the running job");

  a_seed_delayed :
  assert property (@(posedge clk) disable iff (!rst_n)
    dist_lane_seed_valid == seed_valid_q
    && (!seed_valid_q || (dist_lane_seed_element == seed_element_q && dist_lane_seed == seed_q)))
  else $error("pst_bf_dist: seed of group %0d not one cycle behind", GROUP);

  a_next_delayed :
  assert property (@(posedge clk) disable iff (!rst_n)
    dist_lane_next_valid == next_valid_q && (!next_valid_q || dist_lane_next == next_q))
  else $error("pst_bf_dist: next group not one cycle behind");

  a_token_delayed :
  assert property (@(posedge clk) disable iff (!rst_n)
    dist_lane_token.valid == token_q.valid && (!token_q.valid || dist_lane_token == token_q))
  else $error("pst_bf_dist: token not one cycle behind");

  a_ready_reduced :
  assert property (@(posedge clk) disable iff (!rst_n) dist_seq_ready == ready_q)
  else $error("pst_bf_dist: group ready is not the AND of its lanes a cycle before");

endmodule
/* verilator lint_on SYNCASYNCNET */
