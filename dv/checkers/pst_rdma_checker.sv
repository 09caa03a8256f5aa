// Assertions for pst_rdma: AXI read rules, per-ID beat accounting, line fills and abort
// Reset is sampled by the clocked assertions as well as used by the model flops
/* verilator lint_off SYNCASYNCNET */
module pst_rdma_checker #(
    parameter int unsigned AXI_ID_W = 4,
    parameter int unsigned LINE_QUEUE_DEPTH = 4,
    parameter int unsigned BEAT_QUEUE_DEPTH = 4
) (
    input logic                                           clk,
    input logic                                           rst_n,
    // Only the frame fields of the job are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input pst_pkg::pst_job_t                              csr_unit_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                           csr_unit_start,
    input logic                                           csr_unit_abort,
    input logic                                           rdma_csr_error,
    input logic                                           rdma_csr_idle,
    input logic                                           rdma_band_req_ready,
    input logic                                           rdma_band_fill_valid,
    input pst_pkg::pst_stream_e                           rdma_band_fill_stream,
    input logic                 [pst_pkg::AXI_DATA_W-1:0] rdma_band_fill_data,
    input logic                                           rdma_band_fill_last,
    input logic                 [                    1:0] band_rdma_fill_ready,
    input logic                                           axi_arvalid,
    input logic                                           axi_arready,
    input logic                 [           AXI_ID_W-1:0] axi_arid,
    input logic                 [pst_pkg::AXI_ADDR_W-1:0] axi_araddr,
    input logic                 [                    7:0] axi_arlen,
    input logic                 [                    2:0] axi_arsize,
    input logic                 [                    1:0] axi_arburst,
    input logic                 [                    3:0] axi_arcache,
    input logic                 [                    2:0] axi_arprot,
    input logic                                           axi_rvalid,
    input logic                                           axi_rready,
    input logic                 [           AXI_ID_W-1:0] axi_rid,
    input logic                 [pst_pkg::AXI_DATA_W-1:0] axi_rdata,
    input logic                 [                    1:0] axi_rresp,
    input logic                                           axi_rlast,
    input logic                 [                    1:0] line_push,
    input logic                 [                    2:0] line_count           [2],
    input logic                                           beat_push,
    input logic                 [                    2:0] beat_count,
    input logic                                           r_valid_s1,
    input pst_pkg::pst_stream_e                           r_stream_s1,
    input logic                 [                    1:0] info_valid
);

  import pst_pkg::*;

  localparam int unsigned QUEUE_SLOTS = 16;

  logic ar_fire;
  logic r_fire;
  logic ar_new;
  logic ar_pending_q;
  logic stopped_q;
  logic error_seen_q;
  logic ar_closed_q;
  int unsigned outstanding_q;
  int unsigned burst_len_q[2][QUEUE_SLOTS];
  int unsigned burst_head_q[2];
  int unsigned burst_count_q[2];
  int unsigned beat_index_q[2];
  int unsigned fill_index_q[2];
  int unsigned r_stream;
  int unsigned r_len;
  logic r_last_expected;
  logic [AXI_ADDR_W-1:0] frame_base;
  longint unsigned frame_end;

  assign ar_fire = axi_arvalid && axi_arready;
  assign r_fire = axi_rvalid && axi_rready;
  assign ar_new = axi_arvalid && !ar_pending_q;
  assign r_stream = 32'(axi_rid[0]);
  assign r_len = burst_len_q[r_stream][burst_head_q[r_stream]];
  assign r_last_expected = (beat_index_q[r_stream] == r_len);

  // Burst lengths per ID, in issue order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_pending_q  <= 1'b0;
      stopped_q     <= 1'b0;
      error_seen_q  <= 1'b0;
      ar_closed_q   <= 1'b0;
      outstanding_q <= 0;
      for (int id = 0; id < 2; id++) begin
        burst_head_q[id]  <= 0;
        burst_count_q[id] <= 0;
        beat_index_q[id]  <= 0;
        fill_index_q[id]  <= 0;
      end
    end else begin
      ar_pending_q <= axi_arvalid && !axi_arready;
      if (csr_unit_start) begin
        stopped_q <= 1'b0;
      end else if (rdma_csr_error || csr_unit_abort) begin
        stopped_q <= 1'b1;
      end
      // A new address may still come up to two cycles after an error response, which is one
      // cycle after the error pulse and in the cycle abort rises
      error_seen_q <= rdma_csr_error && !csr_unit_start;
      if (csr_unit_start) begin
        ar_closed_q <= 1'b0;
      end else if (error_seen_q || csr_unit_abort) begin
        ar_closed_q <= 1'b1;
      end
      outstanding_q <= outstanding_q + 32'(ar_fire) - 32'(r_fire && r_last_expected);
      for (int id = 0; id < 2; id++) begin
        if (ar_fire && axi_arid[0] == id[0]) begin
          burst_len_q[id][(burst_head_q[id]+burst_count_q[id])%QUEUE_SLOTS] <= 32'(axi_arlen);
        end
        if (r_fire && r_stream == id && r_last_expected) begin
          burst_head_q[id] <= (burst_head_q[id] + 1) % QUEUE_SLOTS;
        end
        burst_count_q[id] <= burst_count_q[id] + 32'(ar_fire && axi_arid[0] == id[0])
            - 32'(r_fire && r_stream == id && r_last_expected);
        if (r_fire && r_stream == id) begin
          beat_index_q[id] <= r_last_expected ? 0 : beat_index_q[id] + 1;
        end
        if (csr_unit_start) begin
          fill_index_q[id] <= 0;
        end else if (rdma_band_fill_valid && band_rdma_fill_ready[id] && rdma_band_fill_stream == id[0]) begin
          fill_index_q[id] <= rdma_band_fill_last ? 0 : fill_index_q[id] + 1;
        end
      end
    end
  end

  // Reset
  assert property (@(posedge clk) !rst_n |-> !axi_arvalid && !axi_rready && !rdma_band_fill_valid
      && !rdma_band_req_ready)
  else $error("pst_rdma: valid or ready high in reset");

  // Address channel
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid && !axi_arready |=> axi_arvalid
      && $stable(
      axi_arid
  ) && $stable(
      axi_araddr
  ) && $stable(
      axi_arlen
  ))
  else $error("pst_rdma: AR dropped or changed before ARREADY");

  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid |-> axi_arsize == 3'd4
      && axi_arburst == 2'b01 && axi_arcache == 4'b0011 && axi_arprot == 3'b000
      && axi_arlen <= 8'd15 && axi_arid <= AXI_ID_W'(1) && axi_araddr[7:0] == 8'd0)
  else $error("pst_rdma: bad AR attributes");

  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q + 32'(axi_arvalid)
      <= AXI_READ_OUTSTANDING)
  else $error("pst_rdma: more than %0d read bursts outstanding", AXI_READ_OUTSTANDING);

  // Every line read lies in its frame
  assign frame_base = (axi_arid[0] == STREAM_SEARCH) ? csr_unit_job.search_base : csr_unit_job.ref_base;
  assign frame_end = 64'(frame_base) + 64'(csr_unit_job.lines - 1) * 64'(csr_unit_job.pitch)
      + 2 * 64'(csr_unit_job.samples);

  assert property (@(posedge clk) disable iff (!rst_n) ar_new |-> axi_araddr >= frame_base
      && 64'(axi_araddr) + 16 * (64'(axi_arlen) + 1) <= frame_end)
  else $error("pst_rdma: read at %h outside the frame", axi_araddr);

  // Read data channel, from the subordinate
  assert property (@(posedge clk) disable iff (!rst_n) axi_rvalid && !axi_rready |=> axi_rvalid
      && $stable(
      axi_rid
  ) && $stable(
      axi_rdata
  ) && $stable(
      axi_rresp
  ) && $stable(
      axi_rlast
  ))
  else $error("pst_rdma: R beat dropped or changed before RREADY");

  assert property (@(posedge clk) disable iff (!rst_n) axi_rvalid |-> axi_rid <= AXI_ID_W'(1))
  else $error("pst_rdma: RID %0d was never issued", axi_rid);

  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> burst_count_q[r_stream] != 0)
  else $error("pst_rdma: read beat on ID %0d with no burst outstanding", r_stream);

  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> axi_rlast == r_last_expected)
  else
    $error(
        "pst_rdma: RLAST on ID %0d at beat %0d of a %0d-beat burst",
        r_stream,
        beat_index_q[r_stream],
        r_len + 1
    );

  // Internal queues never overflow
  for (genvar stream = 0; stream < 2; stream++) begin : g_stream
    assert property (@(posedge clk) disable iff (!rst_n) line_push[stream]
        |-> 32'(line_count[stream]) < LINE_QUEUE_DEPTH)
    else $error("pst_rdma: line request pushed into a full queue");
  end

  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> 32'(beat_count) < BEAT_QUEUE_DEPTH)
  else $error("pst_rdma: read beat pushed into a full buffer");

  // Burst info is pushed a cycle after the address loads, and a beat must still find it
  assert property (@(posedge clk) disable iff (!rst_n) r_valid_s1 |-> info_valid[r_stream_s1])
  else $error("pst_rdma: read beat of stream %0d before its burst info", r_stream_s1);

  // Line fills
  assert property (@(posedge clk) disable iff (!rst_n) rdma_band_fill_valid
      && !band_rdma_fill_ready[rdma_band_fill_stream] |=> stopped_q || rdma_csr_error
      || (rdma_band_fill_valid && $stable(
      rdma_band_fill_stream
  ) && $stable(
      rdma_band_fill_data
  ) && $stable(
      rdma_band_fill_last
  )))
  else $error("pst_rdma: fill beat dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) rdma_band_fill_valid
      |-> rdma_band_fill_last == (fill_index_q[rdma_band_fill_stream]
      == 32'(csr_unit_job.samples[SAMPLES_W-1:3]) - 1))
  else $error("pst_rdma: fill last flag wrong at beat %0d", fill_index_q[rdma_band_fill_stream]);

  // After an error or abort
  assert property (@(posedge clk) disable iff (!rst_n) ar_closed_q |-> !ar_new)
  else $error("pst_rdma: read address first offered more than two cycles after an error response");

  // The error pulse comes a cycle after its beat, so a good beat taken earlier may still be offered
  assert property (@(posedge clk) disable iff (!rst_n) stopped_q |-> !rdma_band_fill_valid)
  else $error("pst_rdma: beat forwarded after an error");

  // RREADY is a flop, so it can still be low in the cycle of the error pulse
  assert property (@(posedge clk) disable iff (!rst_n) stopped_q |-> axi_rready)
  else $error("pst_rdma: beat refused after an error");

  assert property (@(posedge clk) disable iff (!rst_n) rdma_csr_idle |-> outstanding_q == 0
      && !axi_arvalid && !rdma_band_fill_valid)
  else $error("pst_rdma: idle with work in flight");

  // Read order per ID through to the band, and whole lines per stream
  localparam int unsigned ORDER_DEPTH = 16;

  logic [AXI_DATA_W-1:0] order_data_q[2][ORDER_DEPTH];
  int unsigned order_head_q[2];
  int unsigned order_count_q[2];
  int unsigned lines_requested_q[2];
  int unsigned lines_filled_q[2];
  logic stopped_before_q;
  logic fill_fire;
  int unsigned fill_stream;

  assign fill_stream = 32'(rdma_band_fill_stream == STREAM_SEARCH);
  assign fill_fire   = rdma_band_fill_valid && band_rdma_fill_ready[fill_stream];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_before_q <= 1'b0;
      for (int id = 0; id < 2; id++) begin
        order_head_q[id]      <= 0;
        order_count_q[id]     <= 0;
        lines_requested_q[id] <= 0;
        lines_filled_q[id]    <= 0;
      end
    end else begin
      stopped_before_q <= stopped_q && !csr_unit_start;
      for (int id = 0; id < 2; id++) begin
        if (csr_unit_start) begin
          order_head_q[id]      <= 0;
          order_count_q[id]     <= 0;
          lines_requested_q[id] <= 0;
          lines_filled_q[id]    <= 0;
        end else begin
          if (r_fire && r_stream == id && !stopped_q) begin
            order_data_q[id][(order_head_q[id]+order_count_q[id])%ORDER_DEPTH] <= axi_rdata;
          end
          if (fill_fire && fill_stream == id && !stopped_q) begin
            order_head_q[id] <= (order_head_q[id] + 1) % ORDER_DEPTH;
          end
          order_count_q[id] <= order_count_q[id] + 32'(r_fire && r_stream == id && !stopped_q)
              - 32'(fill_fire && fill_stream == id && !stopped_q);
          lines_requested_q[id] <= lines_requested_q[id] + 32'(line_push[id]);
          lines_filled_q[id] <= lines_filled_q[id]
              + 32'(fill_fire && fill_stream == id && rdma_band_fill_last);
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) fill_fire && !stopped_q
      |-> order_count_q[fill_stream] != 0
      && rdma_band_fill_data == order_data_q[fill_stream][order_head_q[fill_stream]])
  else $error("pst_rdma: fill beat of stream %0d out of read order", fill_stream);

  assert property (@(posedge clk) disable iff (!rst_n) order_count_q[0] < ORDER_DEPTH
      && order_count_q[1] < ORDER_DEPTH)
  else $error("pst_rdma: more read beats in flight than the order model holds");

  assert property (@(posedge clk) disable iff (!rst_n) rdma_csr_idle && !stopped_q
      |-> lines_filled_q[0] == lines_requested_q[0] && lines_filled_q[1] == lines_requested_q[1])
  else
    $error(
        "pst_rdma: idle with %0d of %0d reference and %0d of %0d search lines filled",
        lines_filled_q[0],
        lines_requested_q[0],
        lines_filled_q[1],
        lines_requested_q[1]
    );

  assert property (@(posedge clk) disable iff (!rst_n) stopped_q && stopped_before_q
      |-> rdma_band_req_ready)
  else $error("pst_rdma: line request refused after an error");

endmodule
