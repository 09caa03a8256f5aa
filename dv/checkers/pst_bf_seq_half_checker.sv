// Channel buffer half ownership at the ports of pst_bf_seq
module pst_bf_seq_half_checker
  import pst_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only the half fields and the token flags are read
    /* verilator lint_off UNUSEDSIGNAL */
    input bf_load_t       seq_rdma_load,
    input bf_lane_group_t seq_lane_next,
    input bf_token_t      seq_lane_token,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic csr_unit_start,
    input logic seq_rdma_load_valid,
    input logic rdma_seq_load_ready,
    input logic rdma_seq_load_done,
    input logic seq_lane_next_valid
);

  // A lane's last word request of a group is bounded by the last stage of its token pipeline,
  // LANE_LATENCY - 1 stages after the distribution stage, and the read takes CHBUF_READ_LATENCY.
  // The counters take their widths from these, so a longer lane cannot wrap the window to zero.
  localparam int unsigned HALF_RELEASE = 16 + DIST_LATENCY;
  localparam int unsigned LANE_TAIL = DIST_LATENCY + LANE_LATENCY - 1 + CHBUF_READ_LATENCY;
  localparam int unsigned READER_W = $clog2(LANE_TAIL + 1);
  localparam int unsigned AGE_W = $clog2(HALF_RELEASE + 1);

  logic                     load_take;
  logic                     done_half_q;
  logic [1:0]               fill_q;
  logic                     descriptor_half_q;
  logic                     token_half_q;
  logic                     group_half;
  logic [1:0]               lane_use;
  logic [1:0][READER_W-1:0] reader_q;
  logic [1:0]               token_seen_q;
  logic [1:0][   AGE_W-1:0] token_age_q;

  assign load_take  = seq_rdma_load_valid && rdma_seq_load_ready;
  assign group_half = seq_lane_token.first ? descriptor_half_q : token_half_q;

  // Fills, from the load handshake to its done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_half_q <= 1'b0;
      fill_q      <= '0;
    end else if (csr_unit_start) begin
      done_half_q <= 1'b0;
      fill_q      <= '0;
    end else begin
      if (rdma_seq_load_done) begin
        done_half_q         <= !done_half_q;
        fill_q[done_half_q] <= 1'b0;
      end
      if (load_take) begin
        fill_q[seq_rdma_load.half] <= 1'b1;
      end
    end
  end

  // Halves the lanes read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      descriptor_half_q <= 1'b0;
      token_half_q      <= 1'b0;
    end else begin
      if (seq_lane_next_valid) begin
        descriptor_half_q <= seq_lane_next.half;
      end
      if (seq_lane_token.valid) begin
        token_half_q <= group_half;
      end
    end
  end

  for (genvar half = 0; half < 2; half++) begin : g_half
    assign lane_use[half] = (seq_lane_next_valid && seq_lane_next.half == 1'(half))
                         || (seq_lane_token.valid && group_half == 1'(half));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reader_q[half]     <= '0;
        token_seen_q[half] <= 1'b0;
        token_age_q[half]  <= '0;
      end else if (csr_unit_start) begin
        reader_q[half]     <= '0;
        token_seen_q[half] <= 1'b0;
        token_age_q[half]  <= '0;
      end else begin
        if (lane_use[half]) begin
          reader_q[half] <= READER_W'(LANE_TAIL);
        end else if (reader_q[half] != '0) begin
          reader_q[half] <= reader_q[half] - 1'b1;
        end
        if (seq_lane_token.valid && group_half == 1'(half)) begin
          token_seen_q[half] <= 1'b1;
          token_age_q[half]  <= AGE_W'(1);
        end else if (token_age_q[half] != '1) begin
          token_age_q[half] <= token_age_q[half] + 1'b1;
        end
      end
    end

    // The assertions sample rst_n for disable iff, which the unit also uses as its asynchronous
    // reset.
    /* verilator lint_off SYNCASYNCNET */
    a_half_release_time :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_rdma_load_valid && seq_rdma_load.half == 1'(half) && token_seen_q[half]
      |-> 32'(token_age_q[half]) >= HALF_RELEASE)
    else
      $error(
          "pst_bf_seq: load into half %0d %0d cycles after its last token", half, token_age_q[half]
      );

    a_half_fill_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
      fill_q[half] || (load_take && seq_rdma_load.half == 1'(half))
      |-> reader_q[half] == '0 && !lane_use[half])
    else $error("pst_bf_seq: half %0d filled while a lane may read it", half);
    /* verilator lint_on SYNCASYNCNET */
  end

endmodule
