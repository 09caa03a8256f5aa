// AXI4 read manager for the band's line fills
//
// Each stream queues its line requests and splits the head line into 256-byte bursts, and a
// round-robin arbiter feeds both into an AR output slice of two entries with at most 8 bursts in
// flight. The arbiter only looks at whether the slice's spare entry is free, so ARREADY moves the
// slice and nothing else. Read beats are registered, matched by RID against the bursts of their
// stream, and passed through a small buffer to the band. After an error response or an abort, no
// new address is issued, a burst still waiting in the spare entry is dropped, and every remaining
// beat is counted and dropped until the outstanding bursts have all returned. The stop flag and
// the burst-info pushes are flops of their own, so the read register never reaches the address side.
module pst_rdma #(
    parameter int unsigned AXI_ID_W = pst_pkg::AXI_ID_W
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    // Bases and pitch are 256-byte multiples, so their low bytes are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  pst_pkg::pst_job_t                              csr_unit_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                           csr_unit_start,
    input  logic                                           csr_unit_abort,
    output logic                                           rdma_csr_error,
    output logic                                           rdma_csr_idle,
    input  logic                                           band_rdma_req_valid,
    input  pst_pkg::pst_stream_e                           band_rdma_req_stream,
    input  logic                 [   pst_pkg::LINES_W-1:0] band_rdma_req_line,
    output logic                                           rdma_band_req_ready,
    output logic                                           rdma_band_fill_valid,
    output pst_pkg::pst_stream_e                           rdma_band_fill_stream,
    output logic                 [pst_pkg::AXI_DATA_W-1:0] rdma_band_fill_data,
    output logic                                           rdma_band_fill_last,
    input  logic                 [                    1:0] band_rdma_fill_ready,
    output logic                                           axi_arvalid,
    input  logic                                           axi_arready,
    output logic                 [           AXI_ID_W-1:0] axi_arid,
    output logic                 [pst_pkg::AXI_ADDR_W-1:0] axi_araddr,
    output logic                 [                    7:0] axi_arlen,
    output logic                 [                    2:0] axi_arsize,
    output logic                 [                    1:0] axi_arburst,
    output logic                 [                    3:0] axi_arcache,
    output logic                 [                    2:0] axi_arprot,
    input  logic                                           axi_rvalid,
    output logic                                           axi_rready,
    // Only IDs 0 and 1 are issued, and the checker flags any other RID
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 [           AXI_ID_W-1:0] axi_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 [pst_pkg::AXI_DATA_W-1:0] axi_rdata,
    input  logic                 [                    1:0] axi_rresp,
    // Bursts end by our own beat count, and the checker compares RLAST with it
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                           axi_rlast
    /* verilator lint_on UNUSEDSIGNAL */
);

  import pst_pkg::*;

  localparam int unsigned STREAMS = 2;
  localparam int unsigned LINE_QUEUE_DEPTH = 4;
  localparam int unsigned LINE_COUNT_W = $clog2(LINE_QUEUE_DEPTH + 1);
  localparam int unsigned BEAT_QUEUE_DEPTH = 4;
  localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_QUEUE_DEPTH + 1);
  localparam int unsigned ISSUED_W = $clog2(AXI_READ_OUTSTANDING + 1);
  localparam int unsigned BURST_COUNT_W = $clog2(AXI_READ_OUTSTANDING + 1);
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef struct packed {
    logic [3:0] len;
    logic       line_last;
  } burst_info_t;

  typedef struct packed {
    logic                  stream;
    logic [AXI_ADDR_W-1:0] addr;
    burst_info_t           info;
  } ar_burst_t;

  typedef struct packed {
    pst_stream_e           stream;
    logic                  last;
    logic [AXI_DATA_W-1:0] data;
  } fill_beat_t;

  // Error and abort
  logic                            stop_q;
  logic                            error_next;
  logic                            error_now;
  logic                            stop_now;
  logic                            job_clear;

  // Line requests
  logic                            req_ready_q;
  logic                            req_fire;
  logic        [      STREAMS-1:0] line_push;
  logic        [ LINE_COUNT_W-1:0] line_count        [STREAMS];
  logic        [      STREAMS-1:0] line_valid;
  logic        [   AXI_ADDR_W-1:0] line_addr         [STREAMS];
  logic        [              3:0] line_len          [STREAMS];
  logic        [      STREAMS-1:0] line_last;
  logic        [      STREAMS-1:0] line_grant;
  logic        [      STREAMS-1:0] line_busy;
  logic                            lines_have_room;

  // Address channel
  logic                            ar_load;
  logic                            grant_stream;
  logic                            round_robin_q;
  ar_burst_t                       ar_grant_burst;
  logic                            ar_spare_valid_q;
  ar_burst_t                       ar_spare_q;
  logic                            ar_drop;
  logic                            ar_offer_valid;
  ar_burst_t                       ar_offer;
  logic                            ar_out_free;
  logic                            ar_out_load;
  logic                            arvalid_q;
  logic        [   AXI_ADDR_W-1:0] araddr_q;
  logic        [              3:0] arlen_q;
  logic                            arid_q;
  logic        [     ISSUED_W-1:0] issued_q;
  logic        [     ISSUED_W-1:0] issued_next;
  logic                            burst_done;

  // Burst bookkeeping per stream
  logic        [      STREAMS-1:0] info_push_q;
  burst_info_t                     info_push_data_q;
  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [      STREAMS-1:0] info_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  burst_info_t                     info_head         [STREAMS];
  logic        [      STREAMS-1:0] info_pop;
  logic        [      STREAMS-1:0] info_ready_unused;
  logic        [BURST_COUNT_W-1:0] info_count_unused [STREAMS];
  logic        [              3:0] beat_count_q      [STREAMS];

  // Read data
  logic                            rready_q;
  logic                            r_accept;
  logic                            r_valid_s1;
  logic        [   AXI_DATA_W-1:0] r_data_s1;
  logic        [              1:0] r_resp_s1;
  pst_stream_e                     r_stream_s1;
  burst_info_t                     r_info_s1;
  logic                            r_burst_last_s1;
  fill_beat_t                      beat_push_data;
  logic                            beat_push;
  logic                            beat_valid;
  fill_beat_t                      beat_head;
  logic                            beat_pop;
  logic                            beat_ready_unused;
  logic        [ BEAT_COUNT_W-1:0] beat_count;

  // Fill output
  logic                            fill_valid_q;
  fill_beat_t                      fill_beat_q;
  logic                            fill_fire;

  assign job_clear = csr_unit_start;

  // Error and abort
  // stop_q is high from the cycle of the error pulse until the next start, exactly as an error
  // flag ORed with the pulse would be. It is formed from the ports a cycle ahead to keep the read
  // register and its response compare off the address grant and the queue clears.
  assign error_next = r_accept && (axi_rresp != RESP_OKAY);
  assign error_now  = r_valid_s1 && (r_resp_s1 != RESP_OKAY);
  assign stop_now   = stop_q || csr_unit_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q <= 1'b0;
    end else begin
      stop_q <= error_next || (!job_clear && (stop_q || csr_unit_abort));
    end
  end

  // Line requests
  assign req_fire = band_rdma_req_valid && req_ready_q;

  always_comb begin
    line_push = '0;
    line_push[band_rdma_req_stream] = req_fire;
  end

  // Two free entries per queue, because the ready flop lags its queue by a cycle
  assign lines_have_room = (line_count[STREAM_REF] <= LINE_COUNT_W'(LINE_QUEUE_DEPTH - 2))
      && (line_count[STREAM_SEARCH] <= LINE_COUNT_W'(LINE_QUEUE_DEPTH - 2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ready_q <= 1'b0;
    end else begin
      req_ready_q <= lines_have_room && !job_clear;
    end
  end

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream

    pst_rdma_line #(
        .LINE_QUEUE_DEPTH(LINE_QUEUE_DEPTH)
    ) u_line (
        .clk(clk),
        .rst_n(rst_n),
        .line_clear(job_clear || stop_now),
        .job_base_block    ((stream == 0) ? csr_unit_job.ref_base[AXI_ADDR_W-1:8]
                                : csr_unit_job.search_base[AXI_ADDR_W-1:8]),
        .job_pitch_block(csr_unit_job.pitch[PITCH_W-1:8]),
        .job_line_beats(csr_unit_job.samples[SAMPLES_W-1:3]),
        .band_line_valid(line_push[stream]),
        .band_line_number(band_rdma_req_line),
        .line_queue_count(line_count[stream]),
        .line_arb_valid(line_valid[stream]),
        .line_arb_addr(line_addr[stream]),
        .line_arb_len(line_len[stream]),
        .line_arb_line_last(line_last[stream]),
        .arb_line_grant(line_grant[stream]),
        .line_busy(line_busy[stream])
    );

    pst_fifo #(
        .WIDTH($bits(burst_info_t)),
        .DEPTH(AXI_READ_OUTSTANDING)
    ) u_burst_info (
        .clk       (clk),
        .rst_n     (rst_n),
        .fifo_clear(job_clear),
        .push_valid(info_push_q[stream]),
        .push_ready(info_ready_unused[stream]),
        .push_data (info_push_data_q),
        .pop_valid (info_valid[stream]),
        .pop_ready (info_pop[stream]),
        .pop_data  (info_head[stream]),
        .fifo_count(info_count_unused[stream])
    );

    assign info_pop[stream] = r_valid_s1 && r_burst_last_s1 && (r_stream_s1 == stream[0]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_count_q[stream] <= '0;
      end else if (job_clear) begin
        beat_count_q[stream] <= '0;
      end else if (r_valid_s1 && (r_stream_s1 == stream[0])) begin
        beat_count_q[stream] <= r_burst_last_s1 ? '0 : beat_count_q[stream] + 1'b1;
      end
    end

  end

  // Stream arbiter, round robin when both have a burst ready
  always_comb begin
    if (line_valid[0] && line_valid[1]) begin
      grant_stream = round_robin_q;
    end else begin
      grant_stream = line_valid[1];
    end
  end

  assign ar_load = (line_valid != '0) && !ar_spare_valid_q && !stop_now
      && (issued_q < ISSUED_W'(AXI_READ_OUTSTANDING));
  assign line_grant[0] = ar_load && (grant_stream == 1'b0);
  assign line_grant[1] = ar_load && (grant_stream == 1'b1);
  assign ar_grant_burst = '{
          stream: grant_stream,
          addr: line_addr[grant_stream],
          info: '{len: line_len[grant_stream], line_last: line_last[grant_stream]}
      };

  // Address slice
  // A granted burst goes straight to the output register when that is free, and to the spare entry
  // when AR is stalled. The spare entry is dropped on an error or abort, so no address reaches the
  // port for the first time after that.
  assign ar_drop        = ar_spare_valid_q && stop_now;
  assign ar_offer_valid = (ar_spare_valid_q && !stop_now) || ar_load;
  assign ar_offer       = ar_spare_valid_q ? ar_spare_q : ar_grant_burst;
  assign ar_out_free    = !arvalid_q || axi_arready;
  assign ar_out_load    = ar_offer_valid && ar_out_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_robin_q    <= 1'b0;
      ar_spare_valid_q <= 1'b0;
      arvalid_q        <= 1'b0;
    end else begin
      if (ar_load) begin
        round_robin_q <= !grant_stream;
      end
      ar_spare_valid_q <= ar_offer_valid && !ar_out_free;
      arvalid_q        <= ar_offer_valid || !ar_out_free;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_spare_q <= ar_grant_burst;
    end
    if (ar_out_load) begin
      araddr_q <= ar_offer.addr;
      arlen_q  <= ar_offer.info.len;
      arid_q   <= ar_offer.stream;
    end
  end

  // Burst info push
  // The info of a burst enters its stream's queue a cycle after the burst loads the AR register,
  // to keep ARREADY and the grant off the queue pointers. Its first beat is taken two cycles after
  // that load at the earliest and reaches the read register a cycle later, so the entry is in
  // place by then. The pending push is part of issued_q, which keeps the queue from overflowing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_push_q <= '0;
    end else begin
      info_push_q[0] <= ar_out_load && !ar_offer.stream;
      info_push_q[1] <= ar_out_load && ar_offer.stream;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_out_load) begin
      info_push_data_q <= ar_offer.info;
    end
  end

  // Bursts from the grant to their last beat, the spare entry included
  always_comb begin
    issued_next = issued_q;
    if (ar_load) begin
      issued_next = issued_next + 1'b1;
    end
    if (burst_done) begin
      issued_next = issued_next - 1'b1;
    end
    if (ar_drop) begin
      issued_next = issued_next - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else begin
      issued_q <= issued_next;
    end
  end

  // Read beat register
  assign r_accept = axi_rvalid && rready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_s1 <= 1'b0;
    end else begin
      r_valid_s1 <= r_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (r_accept) begin
      r_stream_s1 <= pst_stream_e'(axi_rid[0]);
      r_data_s1   <= axi_rdata;
      r_resp_s1   <= axi_rresp;
    end
  end

  // Beats are matched to bursts by our own count, and RLAST is checked by an assertion
  assign r_info_s1 = info_head[r_stream_s1];
  assign r_burst_last_s1 = (beat_count_q[r_stream_s1] == r_info_s1.len);
  assign burst_done = r_valid_s1 && r_burst_last_s1;

  assign beat_push = r_valid_s1 && !stop_now;
  assign beat_push_data = '{
          stream: r_stream_s1,
          last: r_burst_last_s1 && r_info_s1.line_last,
          data: r_data_s1
      };

  pst_fifo #(
      .WIDTH($bits(fill_beat_t)),
      .DEPTH(BEAT_QUEUE_DEPTH)
  ) u_beat_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_clear(job_clear || stop_now),
      .push_valid(beat_push),
      .push_ready(beat_ready_unused),
      .push_data (beat_push_data),
      .pop_valid (beat_valid),
      .pop_ready (beat_pop),
      .pop_data  (beat_head),
      .fifo_count(beat_count)
  );

  // Space for the beat in the register and one more, since RREADY is a flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= stop_now
          || ((beat_count + BEAT_COUNT_W'(r_valid_s1)) <= BEAT_COUNT_W'(BEAT_QUEUE_DEPTH - 2));
    end
  end

  // Fill output register
  assign fill_fire = fill_valid_q && band_rdma_fill_ready[fill_beat_q.stream];
  assign beat_pop  = beat_valid && (!fill_valid_q || fill_fire) && !stop_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
    end else if (stop_now) begin
      fill_valid_q <= 1'b0;
    end else if (beat_pop) begin
      fill_valid_q <= 1'b1;
    end else if (fill_fire) begin
      fill_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_pop) begin
      fill_beat_q <= beat_head;
    end
  end

  // Idle lags the work by a cycle, and only a new request can end it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdma_csr_idle <= 1'b1;
    end else begin
      rdma_csr_idle <= (line_busy == '0) && !arvalid_q && (issued_q == '0) && !r_valid_s1
          && !beat_valid && !fill_valid_q && !req_fire;
    end
  end

  // Outputs
  assign rdma_csr_error        = error_now;
  assign rdma_band_req_ready   = req_ready_q;
  assign rdma_band_fill_valid  = fill_valid_q;
  assign rdma_band_fill_stream = fill_beat_q.stream;
  assign rdma_band_fill_data   = fill_beat_q.data;
  assign rdma_band_fill_last   = fill_beat_q.last;

  assign axi_arvalid           = arvalid_q;
  assign axi_arid              = AXI_ID_W'(arid_q);
  assign axi_araddr            = araddr_q;
  assign axi_arlen             = {4'd0, arlen_q};
  assign axi_arsize            = 3'd4;
  assign axi_arburst           = 2'b01;
  assign axi_arcache           = 4'b0011;
  assign axi_arprot            = 3'b000;
  assign axi_rready            = rready_q;

endmodule
