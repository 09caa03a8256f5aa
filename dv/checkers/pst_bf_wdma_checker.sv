// Assertions for pst_bf_wdma: AXI write rules, burst shape, segment writes, transpose and abort
// Reset is sampled by the clocked assertions as well as used by the model flops
/* verilator lint_off SYNCASYNCNET */
module pst_bf_wdma_checker #(
    parameter int unsigned BAND_SAMPLES = pst_bf_pkg::BAND_SAMPLES,
    parameter int unsigned AXI_ID_W = pst_bf_pkg::AXI_ID_W
) (
    input logic                                             clk,
    input logic                                             rst_n,
    // Only the frame layout is checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input pst_bf_pkg::bf_job_t                              csr_unit_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                             csr_unit_start,
    // Only the valid bit and the depth are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input pst_bf_pkg::bf_out_t                              sum_wdma_out,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                             wdma_seq_credit,
    input logic                                             wdma_seq_error,
    input logic                                             wdma_seq_idle,
    input logic                                             axi_awvalid,
    input logic                                             axi_awready,
    input logic                [              AXI_ID_W-1:0] axi_awid,
    input logic                [pst_bf_pkg::AXI_ADDR_W-1:0] axi_awaddr,
    input logic                [                       7:0] axi_awlen,
    input logic                [                       2:0] axi_awsize,
    input logic                [                       1:0] axi_awburst,
    input logic                [                       3:0] axi_awcache,
    input logic                [                       2:0] axi_awprot,
    input logic                                             axi_wvalid,
    input logic                                             axi_wready,
    input logic                [pst_bf_pkg::AXI_DATA_W-1:0] axi_wdata,
    input logic                [pst_bf_pkg::AXI_STRB_W-1:0] axi_wstrb,
    input logic                                             axi_wlast,
    input logic                                             axi_bvalid,
    input logic                                             axi_bready,
    input logic                [                       1:0] axi_bresp,
    input logic                                             stop_now,
    input logic                                             aw_push,
    input logic                                             aw_not_full,
    input logic                                             beat_push,
    input logic                                             w_not_full,
    input logic                [                       1:0] ram_write,
    input logic                                             read_issue,
    input logic                                             w_buffer_q,
    input logic                                             copy_done,
    input logic                                             copy_group_last_q,
    input logic                                             copy_buffer_q,
    input logic                                             multiply_active_q,
    input logic                                             multiply_buffer_q
);

  localparam int unsigned WRITE_OUTSTANDING = 8;
  localparam int unsigned SLOTS = 16;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic aw_new;
  logic aw_pending_q;
  logic stopped_q;
  logic error_seen_q;
  logic released_q;
  logic aw_repeat;
  int unsigned aw_count_q;
  int unsigned w_done_q;
  int unsigned b_count_q;
  int unsigned burst_len_q[SLOTS];
  int unsigned w_beat_q;
  logic [pst_bf_pkg::AXI_ADDR_W-1:0] segment_seen_q[$];
  logic job_seen_q;
  int unsigned next_band_q;
  int unsigned next_line_q;
  int unsigned next_offset_q;
  int unsigned bands;
  int unsigned job_bands_q;
  int unsigned segment_bytes;
  longint unsigned next_address;

  // Next segment burst of the frame: band by band, line by line, 256-byte blocks in order
  assign bands = (32'(csr_unit_job.samples) + BAND_SAMPLES - 1) / BAND_SAMPLES;
  assign segment_bytes = 2 * ((32'(csr_unit_job.samples) - next_band_q * BAND_SAMPLES < BAND_SAMPLES)
      ? 32'(csr_unit_job.samples) - next_band_q * BAND_SAMPLES : BAND_SAMPLES);
  assign next_address = 64'(csr_unit_job.out_base) + 64'(next_line_q) * 64'(csr_unit_job.out_pitch)
      + 64'(2 * BAND_SAMPLES) * 64'(next_band_q) + 64'(next_offset_q);

  assign aw_fire = axi_awvalid && axi_awready;
  assign w_fire  = axi_wvalid && axi_wready;
  assign b_fire  = axi_bvalid && axi_bready;
  assign aw_new  = axi_awvalid && !aw_pending_q;

  always_comb begin
    aw_repeat = 1'b0;
    foreach (segment_seen_q[index]) begin
      if (segment_seen_q[index] == axi_awaddr) begin
        aw_repeat = 1'b1;
      end
    end
  end

  // Reference bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_pending_q  <= 1'b0;
      job_seen_q    <= 1'b0;
      job_bands_q   <= 0;
      next_band_q   <= 0;
      next_line_q   <= 0;
      next_offset_q <= 0;
      stopped_q     <= 1'b0;
      error_seen_q  <= 1'b0;
      released_q    <= 1'b0;
      aw_count_q    <= 0;
      w_done_q      <= 0;
      b_count_q     <= 0;
      w_beat_q      <= 0;
      segment_seen_q.delete();
    end else begin
      released_q   <= 1'b1;
      aw_pending_q <= axi_awvalid && !axi_awready;
      if (csr_unit_start) begin
        stopped_q <= 1'b0;
      end else if (stop_now) begin
        stopped_q <= 1'b1;
      end
      if (csr_unit_start) begin
        error_seen_q <= 1'b0;
      end else if (wdma_seq_error) begin
        error_seen_q <= 1'b1;
      end
      job_bands_q <= bands;
      if (csr_unit_start) begin
        job_seen_q    <= 1'b1;
        next_band_q   <= 0;
        next_line_q   <= 0;
        next_offset_q <= 0;
      end else if (aw_fire) begin
        if (next_offset_q + 16 * (32'(axi_awlen) + 1) < segment_bytes) begin
          next_offset_q <= next_offset_q + 16 * (32'(axi_awlen) + 1);
        end else if (next_line_q + 1 < 32'(csr_unit_job.lines)) begin
          next_offset_q <= 0;
          next_line_q   <= next_line_q + 1;
        end else begin
          next_offset_q <= 0;
          next_line_q   <= 0;
          next_band_q   <= next_band_q + 1;
        end
      end
      if (csr_unit_start) begin
        segment_seen_q.delete();
      end else if (aw_fire) begin
        segment_seen_q.push_back(axi_awaddr);
      end
      if (aw_fire) begin
        burst_len_q[aw_count_q%SLOTS] <= 32'(axi_awlen);
        aw_count_q <= aw_count_q + 1;
      end
      if (w_fire) begin
        if (axi_wlast) begin
          w_beat_q <= 0;
          w_done_q <= w_done_q + 1;
        end else begin
          w_beat_q <= w_beat_q + 1;
        end
      end
      if (b_fire) begin
        b_count_q <= b_count_q + 1;
      end
    end
  end

  // Reset and the ready outputs
  assert property (@(posedge clk) !rst_n |-> !axi_awvalid && !axi_wvalid && !axi_bready)
  else $error("pst_bf_wdma: valid or ready high in reset");

  assert property (@(posedge clk) disable iff (!rst_n) released_q |-> axi_bready)
  else $error("pst_bf_wdma: BREADY low after reset");

  // Address channel
  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid && !axi_awready |=> axi_awvalid
      && $stable(
      axi_awid
  ) && $stable(
      axi_awaddr
  ) && $stable(
      axi_awlen
  ))
  else $error("pst_bf_wdma: AW dropped or changed before AWREADY");

  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid |-> axi_awid == '0
      && axi_awsize == 3'd4 && axi_awburst == 2'b01 && axi_awcache == 4'b0011
      && axi_awprot == 3'b000 && axi_awlen <= 8'd15 && axi_awlen[0] && axi_awaddr[4:0] == 5'd0)
  else $error("pst_bf_wdma: bad AW attributes, address %h length %0d", axi_awaddr, axi_awlen);

  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid
      |-> 32'(axi_awaddr[7:0]) + 16 * (32'(axi_awlen) + 1) <= 256)
  else $error("pst_bf_wdma: burst at %h of %0d beats crosses 256 bytes", axi_awaddr, axi_awlen + 1);

  assert property (@(posedge clk) disable iff (!rst_n) aw_count_q - b_count_q <= WRITE_OUTSTANDING)
  else $error("pst_bf_wdma: more than %0d write bursts outstanding", WRITE_OUTSTANDING);

  assert property (@(posedge clk) disable iff (!rst_n) aw_new |-> !stopped_q)
  else $error("pst_bf_wdma: write address %h issued after an error or abort", axi_awaddr);

  assert property (@(posedge clk) disable iff (!rst_n) aw_new |-> !aw_repeat)
  else $error("pst_bf_wdma: segment burst at %h written twice in one job", axi_awaddr);

  // Every segment of a job exactly once and in order
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire
      |-> next_band_q < bands && 64'(axi_awaddr) == next_address)
  else
    $error(
        "pst_bf_wdma: burst at %h where band %0d line %0d offset %0d at %h was next",
        axi_awaddr,
        next_band_q,
        next_line_q,
        next_offset_q,
        next_address
    );

  assert property (@(posedge clk) disable iff (!rst_n) csr_unit_start && job_seen_q && !stopped_q
      |-> next_band_q == job_bands_q)
  else $error("pst_bf_wdma: job ended after %0d of %0d bands", next_band_q, job_bands_q);

  assert property (@(posedge clk) disable iff (!rst_n) aw_push |-> aw_not_full)
  else $error("pst_bf_wdma: request pushed into a full address slice");

  // Data channel, only for accepted addresses
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid && !axi_wready |=> axi_wvalid
      && $stable(
      axi_wdata
  ) && $stable(
      axi_wstrb
  ) && $stable(
      axi_wlast
  ))
  else $error("pst_bf_wdma: W dropped or changed before WREADY");

  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid |-> w_done_q < aw_count_q)
  else $error("pst_bf_wdma: W beat for burst %0d before its address", w_done_q);

  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid
      |-> axi_wlast == (w_beat_q == burst_len_q[w_done_q%SLOTS]) && axi_wstrb == '1)
  else
    $error(
        "pst_bf_wdma: WLAST at beat %0d of a %0d-beat burst",
        w_beat_q,
        burst_len_q[w_done_q%SLOTS] + 1
    );

  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> w_not_full)
  else $error("pst_bf_wdma: beat pushed into a full data slice");

  // Responses
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> b_count_q < w_done_q)
  else $error("pst_bf_wdma: write response before the burst's last beat");

  // Transpose buffers
  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
    assert property (@(posedge clk) disable iff (!rst_n) ram_write[buffer]
        |-> !(read_issue && w_buffer_q == buffer[0]))
    else $error("pst_bf_wdma: transpose buffer %0d read and written in one cycle", buffer);
  end

  assert property (@(posedge clk) disable iff (!rst_n) copy_done && copy_group_last_q
      |-> !(multiply_active_q && multiply_buffer_q == copy_buffer_q))
  else $error("pst_bf_wdma: group complete before its base address");

  assert property (@(posedge clk) disable iff (!rst_n) sum_wdma_out.valid && !stopped_q
      && sum_wdma_out.depth != '0 |-> 32'(sum_wdma_out.depth) < BAND_SAMPLES)
  else $error("pst_bf_wdma: depth %0d beyond the band", sum_wdma_out.depth);

  // Idle in the cycle after the job's last response, from which the sequencer ignores an abort
  assert property (@(posedge clk) disable iff (!rst_n) b_fire && !csr_unit_start
      && next_band_q == bands && aw_count_q == b_count_q + 1 |=> wdma_seq_idle)
  else $error("pst_bf_wdma: not idle in the cycle after the job's last write response");

  // Error, credit and idle
  assert property (@(posedge clk) disable iff (!rst_n) b_fire && axi_bresp != 2'b00 && !error_seen_q
      && !csr_unit_start |=> wdma_seq_error || error_seen_q)
  else $error("pst_bf_wdma: write error not reported");

  assert property (@(posedge clk) disable iff (!rst_n) wdma_seq_error |-> !error_seen_q)
  else $error("pst_bf_wdma: second error pulse in one job");

  assert property (@(posedge clk) disable iff (!rst_n) wdma_seq_credit |-> !stopped_q)
  else $error("pst_bf_wdma: credit after an error or abort");

  assert property (@(posedge clk) disable iff (!rst_n) wdma_seq_idle
      |-> !axi_awvalid && !axi_wvalid && aw_count_q == b_count_q)
  else $error("pst_bf_wdma: idle with a write burst unfinished");

endmodule
