// Assertions for pst_bf_seq
module pst_bf_seq_checker
  import pst_bf_pkg::*;
#(
    parameter int unsigned BAND_LENGTH = pst_bf_pkg::BAND_SAMPLES
) (
    input logic clk,
    input logic rst_n,

    // Only the frame sizes and the token fields that the checks name are read
    /* verilator lint_off UNUSEDSIGNAL */
    input bf_job_t       csr_unit_job,
    input bf_token_t     seq_lane_token,
    input bf_sum_token_t seq_sum_token,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic      csr_unit_start,
    input logic      seq_unit_abort,
    input logic      seq_csr_done,
    input logic      seq_rdma_load_valid,
    input logic      rdma_seq_load_ready,
    input bf_load_t  seq_rdma_load,
    input logic      rdma_seq_load_done,
    input logic      rdma_seq_idle,
    input logic      seq_seed_group_valid,
    input logic      seed_seq_group_ready,
    input bf_group_t seq_seed_group,
    input logic      seed_seq_idle,
    input logic      seq_lane_next_valid,
    input logic      sum_seq_idle,
    input logic      wdma_seq_credit,
    input logic      wdma_seq_idle
);

  // Both carry the lanes' distribution stage
  localparam int unsigned HALF_RELEASE = 16 + DIST_LATENCY;
  localparam int unsigned QUIET_CYCLES = 16 + DIST_LATENCY;

  logic [31:0]       cycle_q;
  logic              job_running_q;
  logic              in_group_q;
  logic [15:0]       token_count_q;
  logic [31:0]       pair_q;
  logic [31:0]       loads_done_q;
  logic [ 1:0]       half_in_use_q;
  logic [ 1:0]       half_used_q;
  logic [ 1:0][31:0] half_last_token_q;
  logic [31:0]       angle_first_cycle_q;
  logic              angle_first_seen_q;
  logic [31:0]       last_token_cycle_q;
  logic [31:0]       last_next_cycle_q;
  logic              next_seen_q;
  int                credit_q;
  logic [31:0]       commands_q;
  logic [31:0]       starts_q;
  logic              tokens_out_q;
  logic              written_seen_q;
  logic              written_clean_q;
  int                band_length;
  int                frame_bands;
  int                group_count;
  logic              token_first;
  logic              token_last;
  logic              pair_last;
  logic              load_take;
  logic              band_last;
  logic              job_last;
  logic              written;

  assign token_first = seq_lane_token.valid && seq_lane_token.first;
  assign token_last  = seq_lane_token.valid && seq_lane_token.last;
  assign load_take   = seq_rdma_load_valid && rdma_seq_load_ready;
  assign group_count = (int'(csr_unit_job.lines) + GROUP_LINES - 1) / GROUP_LINES;
  assign pair_last   = token_last && int'(seq_sum_token.group) == group_count - 1;

  // Last token of the job, and its last write response taken as the sequencer's inputs show it
  assign frame_bands = (int'(csr_unit_job.samples) + BAND_LENGTH - 1) / BAND_LENGTH;
  assign band_last   = int'(seq_sum_token.band) == frame_bands - 1;
  assign job_last    = pair_last && seq_sum_token.acc_output && band_last;
  assign written     = tokens_out_q && sum_seq_idle && wdma_seq_idle;

  always_comb begin
    band_length = int'(csr_unit_job.samples) - int'(seq_sum_token.band) * int'(BAND_LENGTH);
    if (band_length > int'(BAND_LENGTH)) begin
      band_length = int'(BAND_LENGTH);
    end
  end

  // Bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q             <= '0;
      job_running_q       <= 1'b0;
      in_group_q          <= 1'b0;
      token_count_q       <= '0;
      pair_q              <= '0;
      loads_done_q        <= '0;
      half_in_use_q       <= '0;
      half_used_q         <= '0;
      half_last_token_q   <= '0;
      angle_first_cycle_q <= '0;
      angle_first_seen_q  <= 1'b0;
      last_token_cycle_q  <= '0;
      last_next_cycle_q   <= '0;
      next_seen_q         <= 1'b0;
      credit_q            <= 0;
      commands_q          <= '0;
      starts_q            <= '0;
      tokens_out_q        <= 1'b0;
      written_seen_q      <= 1'b0;
      written_clean_q     <= 1'b0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (csr_unit_start || seq_csr_done) begin
        job_running_q <= csr_unit_start;
      end
      if (csr_unit_start) begin
        in_group_q         <= 1'b0;
        token_count_q      <= '0;
        pair_q             <= '0;
        loads_done_q       <= '0;
        half_in_use_q      <= '0;
        half_used_q        <= '0;
        angle_first_seen_q <= 1'b0;
        next_seen_q        <= 1'b0;
        credit_q           <= 2;
        commands_q         <= '0;
        starts_q           <= '0;
        tokens_out_q       <= 1'b0;
        written_seen_q     <= 1'b0;
        written_clean_q    <= 1'b0;
      end else begin
        if (seq_lane_token.valid) begin
          in_group_q         <= !seq_lane_token.last;
          token_count_q      <= seq_lane_token.first ? 16'd1 : token_count_q + 1'b1;
          last_token_cycle_q <= cycle_q;
        end
        if (token_first) begin
          starts_q <= starts_q + 1'b1;
        end
        if (seq_lane_next_valid) begin
          last_next_cycle_q <= cycle_q;
          next_seen_q       <= 1'b1;
        end
        if (token_first && seq_sum_token.group == '0) begin
          angle_first_cycle_q <= cycle_q;
          angle_first_seen_q  <= 1'b1;
        end
        if (pair_last) begin
          pair_q                       <= pair_q + 1'b1;
          half_last_token_q[pair_q[0]] <= cycle_q;
          half_used_q[pair_q[0]]       <= 1'b1;
        end
        if (rdma_seq_load_done) begin
          loads_done_q <= loads_done_q + 1'b1;
        end
        for (int half = 0; half < 2; half++) begin
          if (load_take && seq_rdma_load.half == 1'(half)) begin
            half_in_use_q[half] <= 1'b1;
          end else if (pair_last && pair_q[0] == 1'(half)) begin
            half_in_use_q[half] <= 1'b0;
          end
        end
        credit_q <= credit_q + int'(wdma_seq_credit)
                  - int'(token_first && seq_sum_token.acc_output);
        if (seq_seed_group_valid && seed_seq_group_ready) begin
          commands_q <= commands_q + 1'b1;
        end
        if (job_last) begin
          tokens_out_q <= 1'b1;
        end
        if (written && !written_seen_q) begin
          written_seen_q  <= 1'b1;
          written_clean_q <= !seq_unit_abort;
        end
      end
    end
  end

  // The assertions sample rst_n for disable iff, which the unit also uses as its asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // Tokens
  a_tokens_together :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_lane_token.valid == seq_sum_token.valid
    && (!seq_lane_token.valid || seq_lane_token.last == seq_sum_token.group_last))
  else $error("pst_bf_seq: lane and sum tokens disagree");

  a_tokens_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_lane_token.valid && !seq_lane_token.last && !csr_unit_start
    |=> seq_lane_token.valid && !seq_lane_token.first)
  else $error("pst_bf_seq: gap or new group inside a group");

  a_one_group :
  assert property (@(posedge clk) disable iff (!rst_n) token_first |-> !in_group_q)
  else $error("pst_bf_seq: group started while another is in flight");

  a_token_continues :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_lane_token.valid && !seq_lane_token.first |-> in_group_q)
  else $error("pst_bf_seq: token outside a group");

  a_depth_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_sum_token.valid |-> 16'(seq_sum_token.depth) == (seq_lane_token.first ? 16'd0 : token_count_q))
  else $error("pst_bf_seq: depth %0d out of order", seq_sum_token.depth);

  a_group_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    token_last |-> int'(seq_sum_token.depth) + 1 == band_length)
  else
    $error(
        "pst_bf_seq: group of %0d tokens in a band of %0d", seq_sum_token.depth + 1, band_length
    );

  // Channel buffer halves
  a_load_released :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_rdma_load_valid |-> !half_in_use_q[seq_rdma_load.half]
    && (!half_used_q[seq_rdma_load.half]
     || cycle_q - half_last_token_q[seq_rdma_load.half] >= 32'(HALF_RELEASE)))
  else $error("pst_bf_seq: load into half %0d before its release", seq_rdma_load.half);

  a_group_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) token_first |-> loads_done_q > pair_q)
  else $error("pst_bf_seq: group started before its window was loaded");

  a_load_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_rdma_load_valid && !rdma_seq_load_ready |=> seq_unit_abort
    || (seq_rdma_load_valid && $stable(
      seq_rdma_load
  )))
  else $error("pst_bf_seq: load request changed before it was taken");

  // The read side takes no new load once the job stops, so a waiting load is withdrawn
  a_load_withdrawn_at_abort :
  assert property (@(posedge clk) disable iff (!rst_n) seq_unit_abort |-> !seq_rdma_load_valid)
  else $error("pst_bf_seq: load offered while the job stops");

  // Group commands
  a_command_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_seed_group_valid |-> commands_q == starts_q + 32'(token_first))
  else $error("pst_bf_seq: group command before the previous group started");

  a_command_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_seed_group_valid && !seed_seq_group_ready |=> seq_unit_abort
    || (seq_seed_group_valid && $stable(
      seq_seed_group
  )))
  else $error("pst_bf_seq: group command changed before it was taken");

  // Interlocks
  a_angle_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    token_first && seq_sum_token.group == '0 && seq_sum_token.acc_read
    |-> angle_first_seen_q && cycle_q - angle_first_cycle_q >= 32'(ANGLE_MIN_CYCLES))
  else
    $error(
        "pst_bf_seq: angle started %0d cycles after the previous one", cycle_q - angle_first_cycle_q
    );

  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    token_first && seq_sum_token.acc_output |-> credit_q > 0)
  else $error("pst_bf_seq: output group started without a transpose credit");

  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit_q >= 0)
  else $error("pst_bf_seq: credits negative");

  // Abort and completion
  a_no_start_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) token_first |-> !$past(seq_unit_abort))
  else $error("pst_bf_seq: group started during an abort");

  a_no_next_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_unit_abort |-> !seq_lane_next_valid && !seq_seed_group_valid && !seq_rdma_load_valid)
  else $error("pst_bf_seq: new work offered during an abort");

  // A group held when a job stopped belongs to that job alone
  a_no_work_between_jobs :
  assert property (@(posedge clk) disable iff (!rst_n)
    !job_running_q |-> !seq_lane_next_valid && !seq_seed_group_valid && !seq_rdma_load_valid)
  else $error("pst_bf_seq: work offered while no job runs");

  a_abort_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_unit_abort && !seq_csr_done |=> seq_unit_abort)
  else $error("pst_bf_seq: abort dropped before the completion");

  a_abort_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) seq_csr_done |=> !seq_unit_abort)
  else $error("pst_bf_seq: abort held after the completion");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seq_csr_done |=> !seq_csr_done)
  else $error("pst_bf_seq: done longer than one cycle");

  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_csr_done |-> $past(
      sum_seq_idle && wdma_seq_idle && rdma_seq_idle && seed_seq_idle
  ) && !in_group_q && cycle_q - last_token_cycle_q > 32'(QUIET_CYCLES))
  else $error("pst_bf_seq: completion before every unit was idle");

  // The lanes fetch a group's first words while it is offered, also when an abort withdraws it
  a_done_after_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_csr_done |-> !next_seen_q || cycle_q - last_next_cycle_q > 32'(QUIET_CYCLES))
  else
    $error(
        "pst_bf_seq: completion %0d cycles after a group was last offered to the lanes",
        cycle_q - last_next_cycle_q
    );

  // The completion status is not a checker port, so it is read from the bound unit by name
  a_abort_after_last_response :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_csr_done && written_clean_q |-> pst_bf_seq.seq_csr_status != STATUS_ABORTED)
  else $error("pst_bf_seq: abort after the job's last write response changed its status");

  /* verilator lint_on SYNCASYNCNET */

endmodule
