// Proof harness of pst_rdma with up to eight line requests per stream and job
module formal_rdma
  import pst_pkg::*;
#(
    parameter int unsigned SAMPLES = 64,
    parameter int unsigned ABORT = 0,
    localparam int unsigned LINE_BEATS = SAMPLES / 8,
    localparam int unsigned BURST_BEATS = (LINE_BEATS < 16) ? LINE_BEATS : 16,
    localparam int unsigned LINE_BURSTS = LINE_BEATS / BURST_BEATS,
    localparam int unsigned TAG_W = 9
) (
    input logic                         clk,
    input pst_job_t                     any_job,
    input logic                         any_start,
    input logic                         any_abort,
    input logic                         any_post,
    input logic                         band_rdma_req_valid,
    input pst_stream_e                  band_rdma_req_stream,
    input logic        [           2:0] any_line,
    input logic        [           3:0] any_pitch_low,
    input logic        [           1:0] any_pitch_high,
    input logic        [           1:0] band_rdma_fill_ready,
    input logic                         axi_arready,
    input logic                         axi_rvalid,
    input logic                         any_rid,
    input logic        [AXI_DATA_W-1:0] any_rdata,
    input logic        [           1:0] axi_rresp
);

  localparam int unsigned MAX_REQUESTS = 8;
  localparam int unsigned BURST_SHIFT = $clog2(BURST_BEATS);
  localparam int unsigned LINE_SHIFT = $clog2(LINE_BEATS);
  localparam int unsigned LINE_BURST_SHIFT = $clog2(LINE_BURSTS);
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // DUT
  logic                         rst_n;
  pst_job_t                     csr_unit_job;
  logic                         csr_unit_start;
  logic                         csr_unit_abort;
  logic                         rdma_csr_error;
  logic                         rdma_csr_idle;
  logic        [   LINES_W-1:0] band_rdma_req_line;
  logic                         rdma_band_req_ready;
  logic                         rdma_band_fill_valid;
  pst_stream_e                  rdma_band_fill_stream;
  logic        [AXI_DATA_W-1:0] rdma_band_fill_data;
  logic                         rdma_band_fill_last;
  logic                         axi_arvalid;
  logic        [  AXI_ID_W-1:0] axi_arid;
  logic        [AXI_ADDR_W-1:0] axi_araddr;
  logic        [           7:0] axi_arlen;
  logic        [           2:0] axi_arsize;
  logic        [           1:0] axi_arburst;
  logic        [           3:0] axi_arcache;
  logic        [           2:0] axi_arprot;
  logic                         axi_rready;
  logic        [  AXI_ID_W-1:0] axi_rid;
  logic        [AXI_DATA_W-1:0] axi_rdata;
  logic                         axi_rlast;

  pst_rdma u_rdma (
      .clk                  (clk),
      .rst_n                (rst_n),
      .csr_unit_job         (csr_unit_job),
      .csr_unit_start       (csr_unit_start),
      .csr_unit_abort       (csr_unit_abort),
      .rdma_csr_error       (rdma_csr_error),
      .rdma_csr_idle        (rdma_csr_idle),
      .band_rdma_req_valid  (band_rdma_req_valid),
      .band_rdma_req_stream (band_rdma_req_stream),
      .band_rdma_req_line   (band_rdma_req_line),
      .rdma_band_req_ready  (rdma_band_req_ready),
      .rdma_band_fill_valid (rdma_band_fill_valid),
      .rdma_band_fill_stream(rdma_band_fill_stream),
      .rdma_band_fill_data  (rdma_band_fill_data),
      .rdma_band_fill_last  (rdma_band_fill_last),
      .band_rdma_fill_ready (band_rdma_fill_ready),
      .axi_arvalid          (axi_arvalid),
      .axi_arready          (axi_arready),
      .axi_arid             (axi_arid),
      .axi_araddr           (axi_araddr),
      .axi_arlen            (axi_arlen),
      .axi_arsize           (axi_arsize),
      .axi_arburst          (axi_arburst),
      .axi_arcache          (axi_arcache),
      .axi_arprot           (axi_arprot),
      .axi_rvalid           (axi_rvalid),
      .axi_rready           (axi_rready),
      .axi_rid              (axi_rid),
      .axi_rdata            (axi_rdata),
      .axi_rresp            (axi_rresp),
      .axi_rlast            (axi_rlast)
  );

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // Line offset in 256-byte blocks, by shifts and adds
  function automatic logic [31:0] line_offset(input logic [LINES_W-1:0] line,
                                              input logic [31:0] pitch);
    logic [31:0] offset;
    offset = '0;
    for (int bit_index = 0; bit_index < LINES_W; bit_index++) begin
      if (line[bit_index]) begin
        offset = offset + (pitch << bit_index);
      end
    end
    return offset;
  endfunction

  function automatic logic [AXI_ADDR_W-9:0] stream_base(input pst_job_t job, input int stream);
    return (stream == 0) ? job.ref_base[AXI_ADDR_W-1:8] : job.search_base[AXI_ADDR_W-1:8];
  endfunction

  // Job control as the sequencer drives it
  logic           started_q;
  logic           busy_q;
  logic     [1:0] settle_q;
  logic           stopped_q;
  logic           stopped_old_q;
  logic           abort_q;
  logic           error_q;
  logic           bad_beat_q;
  logic           post;
  logic     [1:0] jobs_q;
  pst_job_t       job_q;

  // The pitch has free bits 11:8 and 25:24 only. We do this because a free 24-bit pitch leaves
  // the solver with the line multiplier, while these bits still reach both of its partial products.
  assign csr_unit_start = any_start;
  assign csr_unit_abort = any_abort;
  assign csr_unit_job = '{
          ref_base: any_job.ref_base,
          search_base: any_job.search_base,
          out_base: any_job.out_base,
          pitch: PITCH_W'({any_pitch_high, 12'd0, any_pitch_low, 8'd0}),
          lines: any_job.lines,
          samples: SAMPLES_W'(SAMPLES),
          threshold: any_job.threshold,
          tag: any_job.tag
      };

  assign post = any_post && busy_q && settle_q == '0 && !csr_unit_start && rdma_csr_idle
      && !rdma_csr_error && !band_rdma_req_valid;

  always_ff @(posedge clk) begin
    if (init_q) begin
      started_q     <= 1'b0;
      busy_q        <= 1'b0;
      settle_q      <= '0;
      stopped_q     <= 1'b0;
      stopped_old_q <= 1'b0;
      abort_q       <= 1'b0;
      error_q       <= 1'b0;
      bad_beat_q    <= 1'b0;
      jobs_q        <= '0;
    end else begin
      abort_q    <= csr_unit_abort;
      error_q    <= rdma_csr_error;
      bad_beat_q <= axi_rvalid && axi_rready && axi_rresp != RESP_OKAY;
      if (post && jobs_q != '1) begin
        jobs_q <= jobs_q + 1'b1;
      end
      if (csr_unit_start) begin
        started_q     <= 1'b1;
        busy_q        <= 1'b1;
        settle_q      <= 2'd2;
        stopped_q     <= 1'b0;
        stopped_old_q <= 1'b0;
        job_q         <= csr_unit_job;
      end else begin
        stopped_old_q <= stopped_q;
        if (post) begin
          busy_q <= 1'b0;
        end
        if (settle_q != '0) begin
          settle_q <= settle_q - 1'b1;
        end
        if (csr_unit_abort || bad_beat_q) begin
          stopped_q <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    assume (!csr_unit_start || (!init_q && !busy_q));
    if (csr_unit_start) begin
      assume (any_job.lines >= LINES_W'(1) && any_job.lines <= LINES_W'(MAX_REQUESTS));
      assume (any_job.ref_base[7:0] == '0 && any_job.search_base[7:0] == '0);
      assume (csr_unit_job.pitch >= PITCH_W'(2 * SAMPLES));
    end
    if (busy_q && !csr_unit_start) begin
      assume (csr_unit_job == job_q);
    end
    if (ABORT == 0) begin
      assume (!csr_unit_abort);
      assume (axi_rresp == RESP_OKAY);
    end else begin
      assume (!csr_unit_abort || (busy_q && !csr_unit_start));
      assume (!(abort_q && busy_q) || csr_unit_abort);
      assume (!(error_q && busy_q) || csr_unit_abort);
    end
  end

  // Line requests, at most eight per stream and job, of any line in the frame
  logic       req_fire;
  int         req_stream;
  logic [3:0] req_count_q[2];
  logic [2:0] req_line_q [2] [MAX_REQUESTS];

  assign band_rdma_req_line = LINES_W'(any_line);
  assign req_fire = band_rdma_req_valid && rdma_band_req_ready;
  assign req_stream = (band_rdma_req_stream == STREAM_SEARCH) ? 1 : 0;

  always_ff @(posedge clk) begin
    if (init_q || csr_unit_start) begin
      req_count_q <= '{default: '0};
    end else if (req_fire) begin
      req_line_q[req_stream][req_count_q[req_stream][2:0]] <= band_rdma_req_line[2:0];
      req_count_q[req_stream] <= req_count_q[req_stream] + 1'b1;
    end
  end

  always_comb begin
    if (band_rdma_req_valid) begin
      assume (busy_q && !csr_unit_start);
      assume (band_rdma_req_line < job_q.lines);
      assume (32'(req_count_q[req_stream]) < MAX_REQUESTS);
    end
  end

  // Read subordinate, in order per ID, with the beat number of its ID in the low data bits
  logic                  ar_fire;
  logic                  r_fire;
  logic                  ar_new;
  int                    ar_stream;
  int                    r_stream;
  logic                  ar_wait_q;
  logic [AXI_ADDR_W-1:0] ar_addr_q;
  logic [           7:0] ar_len_q;
  logic [  AXI_ID_W-1:0] ar_id_q;
  logic                  r_wait_q;
  logic                  r_id_q;
  logic [AXI_DATA_W-1:0] r_data_q;
  logic [           1:0] r_resp_q;
  logic                  r_last_s1_q;
  logic [           4:0] ar_count_q  [2];
  logic [           4:0] ar_done_q   [2];
  logic [     TAG_W-1:0] r_count_q   [2];
  logic [     TAG_W-1:0] r_count;

  assign ar_fire   = axi_arvalid && axi_arready;
  assign r_fire    = axi_rvalid && axi_rready;
  assign ar_new    = axi_arvalid && !ar_wait_q;
  assign ar_stream = int'(axi_arid[0]);
  assign r_stream  = any_rid ? 1 : 0;
  assign r_count   = r_count_q[r_stream];
  assign axi_rid   = AXI_ID_W'(any_rid);
  assign axi_rdata = {any_rdata[AXI_DATA_W-1:TAG_W], r_count};
  assign axi_rlast = (r_count[BURST_SHIFT-1:0] == BURST_SHIFT'(BURST_BEATS - 1));

  always_ff @(posedge clk) begin
    if (init_q) begin
      ar_wait_q <= 1'b0;
      r_wait_q  <= 1'b0;
    end else begin
      ar_wait_q <= axi_arvalid && !axi_arready;
      r_wait_q  <= axi_rvalid && !axi_rready;
    end
    if (init_q || csr_unit_start) begin
      ar_count_q <= '{default: '0};
      ar_done_q  <= '{default: '0};
      r_count_q  <= '{default: '0};
    end else begin
      if (ar_new) begin
        ar_count_q[ar_stream] <= ar_count_q[ar_stream] + 1'b1;
      end
      if (ar_fire) begin
        ar_done_q[ar_stream] <= ar_done_q[ar_stream] + 1'b1;
      end
      if (r_fire) begin
        r_count_q[r_stream] <= r_count_q[r_stream] + 1'b1;
      end
    end
    ar_addr_q <= axi_araddr;
    ar_len_q  <= axi_arlen;
    ar_id_q   <= axi_arid;
    r_id_q    <= any_rid;
    r_data_q  <= axi_rdata;
    r_resp_q  <= axi_rresp;
    if (r_fire) begin
      r_last_s1_q <= axi_rlast;
    end
  end

  always_comb begin
    assume (!axi_rvalid || (r_count >> BURST_SHIFT) < TAG_W'(ar_done_q[r_stream]));
    if (r_wait_q) begin
      assume (axi_rvalid && any_rid == r_id_q && axi_rdata == r_data_q && axi_rresp == r_resp_q);
    end
  end

  // Fills seen by the band
  logic                         fill_fire;
  int                           fill_stream;
  logic        [     TAG_W-1:0] fill_count_q  [2];
  logic                         fill_wait_q;
  pst_stream_e                  fill_stream_q;
  logic        [AXI_DATA_W-1:0] fill_data_q;
  logic                         fill_last_q;

  assign fill_stream = (rdma_band_fill_stream == STREAM_SEARCH) ? 1 : 0;
  assign fill_fire   = rdma_band_fill_valid && band_rdma_fill_ready[fill_stream];

  always_ff @(posedge clk) begin
    if (init_q) begin
      fill_wait_q <= 1'b0;
    end else begin
      fill_wait_q <= rdma_band_fill_valid && !band_rdma_fill_ready[fill_stream];
    end
    if (init_q || csr_unit_start) begin
      fill_count_q <= '{default: '0};
    end else if (fill_fire) begin
      fill_count_q[fill_stream] <= fill_count_q[fill_stream] + 1'b1;
    end
    fill_stream_q <= rdma_band_fill_stream;
    fill_data_q   <= rdma_band_fill_data;
    fill_last_q   <= rdma_band_fill_last;
  end

  // Bursts in flight at the port, and the block the next burst of a stream must read
  logic [ 4:0] port_outstanding;
  logic [31:0] ar_block;

  assign ar_block = stream_base(
      job_q, ar_stream
  ) + line_offset(
      LINES_W'(req_line_q[ar_stream][3'(ar_count_q[ar_stream]>>LINE_BURST_SHIFT)]),
      32'(job_q.pitch[PITCH_W-1:8])
  ) + 32'(ar_count_q[ar_stream] & 5'(LINE_BURSTS - 1));

  always_comb begin
    port_outstanding = 5'(axi_arvalid);
    for (int stream = 0; stream < 2; stream++) begin
      port_outstanding = port_outstanding + ar_done_q[stream]
          - 5'(r_count_q[stream] >> BURST_SHIFT);
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (!init_q) begin
      // Address channel
      if (ar_wait_q) begin
        assert (axi_arvalid && axi_araddr == ar_addr_q && axi_arlen == ar_len_q
                && axi_arid == ar_id_q);
      end
      if (axi_arvalid) begin
        assert (axi_arid <= AXI_ID_W'(1) && axi_arsize == 3'd4 && axi_arburst == 2'b01
                && axi_arcache == 4'b0011 && axi_arprot == 3'b000);
      end
      assert (port_outstanding <= 5'(AXI_READ_OUTSTANDING));
      if (ar_new) begin
        assert (busy_q && !stopped_q);
        assert ((ar_count_q[ar_stream] >> LINE_BURST_SHIFT) < 5'(req_count_q[ar_stream]));
        assert (axi_araddr == {ar_block, 8'd0});
        assert (axi_arlen == 8'(BURST_BEATS - 1));
      end

      // Read data, each burst ended by the design's own count on its last beat
      if (u_rdma.r_valid_s1) begin
        assert (u_rdma.r_burst_last_s1 == r_last_s1_q);
      end

      // Fills, in request order with the last flag on the last beat of each line
      if (fill_wait_q && !stopped_q) begin
        assert (rdma_band_fill_valid && rdma_band_fill_stream == fill_stream_q
                && rdma_band_fill_data == fill_data_q && rdma_band_fill_last == fill_last_q);
      end
      if (rdma_band_fill_valid) begin
        assert (!stopped_q);
        assert (rdma_band_fill_data[TAG_W-1:0] == fill_count_q[fill_stream]);
        assert (rdma_band_fill_last
                == (fill_count_q[fill_stream][LINE_SHIFT-1:0] == LINE_SHIFT'(LINE_BEATS - 1)));
      end

      // Idle only once every beat of every burst is in, and every requested line delivered
      if (rdma_csr_idle) begin
        assert (!axi_arvalid && !rdma_band_fill_valid);
        for (int stream = 0; stream < 2; stream++) begin
          assert (ar_done_q[stream] == ar_count_q[stream]);
          assert (r_count_q[stream] == TAG_W'(ar_done_q[stream]) << BURST_SHIFT);
          if (!stopped_q) begin
            assert (ar_done_q[stream] == 5'(req_count_q[stream]) << LINE_BURST_SHIFT);
            assert (fill_count_q[stream] == TAG_W'(req_count_q[stream]) << LINE_SHIFT);
          end
        end
      end

      // After an error or abort
      if (stopped_q) begin
        assert (axi_rready);
        assert (!ar_new);
      end
      if (stopped_q && stopped_old_q) begin
        assert (rdma_band_req_ready);
      end
    end
  end

  // Supporting invariants
  localparam int unsigned LINE_DEPTH = 4;
  localparam int unsigned INFO_DEPTH = AXI_READ_OUTSTANDING;
  localparam int unsigned BEAT_DEPTH = 4;

  typedef struct packed {
    logic [3:0] len;
    logic       line_last;
  } burst_info_t;

  typedef struct packed {
    pst_stream_e           stream;
    logic                  last;
    logic [AXI_DATA_W-1:0] data;
  } fill_beat_t;

  typedef struct packed {
    logic                  stream;
    logic [AXI_ADDR_W-1:0] addr;
    burst_info_t           info;
  } ar_burst_t;

  logic        [        2:0] line_count      [         2];
  logic        [        1:0] line_read       [         2];
  logic        [        1:0] line_write      [         2];
  logic        [        1:0] line_push_ready;
  logic        [        1:0] line_pop_valid;
  logic        [LINES_W-1:0] line_entry      [         2] [LINE_DEPTH];
  logic        [        1:0] calc_s1;
  logic        [        1:0] calc_s2;
  logic        [        1:0] bursting;
  logic        [       31:0] offset_rows_s1  [         2];
  logic        [       31:0] offset_halves_s2[         2];
  logic        [       31:0] line_block      [         2];
  logic        [       31:0] burst_block     [         2];
  logic        [        9:0] beats_left      [         2];
  logic        [        3:0] info_count      [         2];
  logic        [        2:0] info_read       [         2];
  logic        [        2:0] info_write      [         2];
  logic        [        1:0] info_push_ready;
  logic        [        1:0] info_pop_valid;
  logic        [        1:0] info_pending;
  burst_info_t               info_entry      [         2] [INFO_DEPTH];
  logic        [        3:0] beat_index      [         2];
  logic        [        2:0] beat_count;
  logic        [        1:0] beat_read;
  fill_beat_t                beat_entry      [BEAT_DEPTH];
  fill_beat_t                fill_beat;

  // Bursts at the port and granted per stream, lines taken from the queue, beats past the read
  // register
  logic        [        4:0] loaded          [         2];
  logic        [        4:0] granted         [         2];
  logic                      spare_valid;
  ar_burst_t                 spare;
  logic        [        3:0] popped          [         2];
  logic        [  TAG_W-1:0] counted         [         2];
  logic        [        4:0] finished        [         2];
  logic        [        4:0] line_loaded     [         2];
  logic        [LINES_W-1:0] split_line      [         2];

  for (genvar stream = 0; stream < 2; stream++) begin : g_view
    assign line_count[stream]      = u_rdma.g_stream[stream].u_line.u_line_queue.count_q;
    assign line_read[stream]       = u_rdma.g_stream[stream].u_line.u_line_queue.read_ptr_q;
    assign line_write[stream]      = u_rdma.g_stream[stream].u_line.u_line_queue.write_ptr_q;
    assign line_push_ready[stream] = u_rdma.g_stream[stream].u_line.u_line_queue.push_ready_q;
    assign line_pop_valid[stream]  = u_rdma.g_stream[stream].u_line.u_line_queue.pop_valid_q;
    for (genvar slot = 0; slot < LINE_DEPTH; slot++) begin : g_line
      assign line_entry[stream][slot] = u_rdma.g_stream[stream].u_line.u_line_queue.mem_q[
          line_read[stream] + 2'(slot)];
    end
    assign calc_s1[stream]         = u_rdma.g_stream[stream].u_line.calc_valid_s1;
    assign calc_s2[stream]         = u_rdma.g_stream[stream].u_line.calc_valid_s2;
    assign bursting[stream]        = u_rdma.g_stream[stream].u_line.burst_valid_q;
    assign burst_block[stream]     = u_rdma.g_stream[stream].u_line.burst_block_q;
    assign beats_left[stream]      = u_rdma.g_stream[stream].u_line.beats_left_q;

    assign info_count[stream]      = u_rdma.g_stream[stream].u_burst_info.count_q;
    assign info_read[stream]       = u_rdma.g_stream[stream].u_burst_info.read_ptr_q;
    assign info_write[stream]      = u_rdma.g_stream[stream].u_burst_info.write_ptr_q;
    assign info_push_ready[stream] = u_rdma.g_stream[stream].u_burst_info.push_ready_q;
    assign info_pop_valid[stream]  = u_rdma.g_stream[stream].u_burst_info.pop_valid_q;
    assign info_pending[stream]    = u_rdma.info_push_q[stream];
    for (genvar slot = 0; slot < INFO_DEPTH; slot++) begin : g_info
      assign info_entry[stream][slot] = burst_info_t'(u_rdma.g_stream[stream].u_burst_info.mem_q[
          info_read[stream] + 3'(slot)]);
    end
    assign beat_index[stream] = u_rdma.beat_count_q[stream];

    assign loaded[stream] = ar_count_q[stream] + 5'(ar_new && ar_stream == stream);
    assign granted[stream] = loaded[stream] + 5'(spare_valid && spare.stream == stream[0]);
    assign popped[stream] = req_count_q[stream] - 4'(line_count[stream]);
    assign counted[stream] = r_count_q[stream]
        - TAG_W'(u_rdma.r_valid_s1 && u_rdma.r_stream_s1 == pst_stream_e'(stream));
    assign finished[stream] = 5'(counted[stream] >> BURST_SHIFT);
    assign line_loaded[stream] = granted[stream] & 5'(LINE_BURSTS - 1);
    assign split_line[stream] = LINES_W'(req_line_q[stream][3'(popped[stream]-1'b1)]);
    assign line_block[stream] = stream_base(
        job_q, stream
    ) + line_offset(
        split_line[stream], 32'(job_q.pitch[31:8])
    );
  end

  // Line address of each splitter, summed from its rows and halves
  for (genvar stream = 0; stream < 2; stream++) begin : g_offset
    logic [1:0][31:0] rows;
    logic [1:0][15:0] high;
    logic [16:0] low;

    assign rows = u_rdma.g_stream[stream].u_line.offset_row_s1;
    assign high = u_rdma.g_stream[stream].u_line.offset_high_s2;
    assign low = u_rdma.g_stream[stream].u_line.offset_low_s2;
    assign offset_rows_s1[stream] = rows[0] + rows[1];
    assign offset_halves_s2[stream] = {high[0] + high[1] + 16'(low[16]), low[15:0]};
  end

  assign spare_valid = u_rdma.ar_spare_valid_q;
  assign spare = ar_burst_t'(u_rdma.ar_spare_q);

  assign beat_count = u_rdma.u_beat_queue.count_q;
  assign beat_read  = u_rdma.u_beat_queue.read_ptr_q;
  for (genvar slot = 0; slot < BEAT_DEPTH; slot++) begin : g_beat
    assign beat_entry[slot] = fill_beat_t'(u_rdma.u_beat_queue.mem_q[beat_read+2'(slot)]);
  end
  assign fill_beat = fill_beat_t'(u_rdma.fill_beat_q);

  function automatic logic [2:0] requested_line(input int stream, input logic [3:0] number);
    return req_line_q[stream][number[2:0]];
  endfunction

  // Block of a stream's burst, counted from the first of the job
  function automatic logic [31:0] burst_block_of(input int stream, input logic [4:0] number);
    return stream_base(
        job_q, stream
    ) + line_offset(
        LINES_W'(req_line_q[stream][3'(number>>LINE_BURST_SHIFT)]), 32'(job_q.pitch[PITCH_W-1:8])
    ) + 32'(number & 5'(LINE_BURSTS - 1));
  endfunction

  function automatic logic tag_matches(input fill_beat_t beat, input logic [TAG_W-1:0] tag);
    return beat.data[TAG_W-1:0] == tag
        && beat.last == (tag[LINE_SHIFT-1:0] == LINE_SHIFT'(LINE_BEATS - 1));
  endfunction

  // Beats in flight, oldest first, carry the next numbers of their stream
  function automatic logic beats_in_order();
    logic ok;
    logic [TAG_W-1:0] next[2];
    int stream;
    ok   = 1'b1;
    next = fill_count_q;
    if (u_rdma.fill_valid_q) begin
      stream = (fill_beat.stream == STREAM_SEARCH) ? 1 : 0;
      ok = ok && tag_matches(fill_beat, next[stream]);
      next[stream] = next[stream] + 1'b1;
    end
    for (int slot = 0; slot < BEAT_DEPTH; slot++) begin
      if (3'(slot) < beat_count) begin
        stream = (beat_entry[slot].stream == STREAM_SEARCH) ? 1 : 0;
        ok = ok && tag_matches(beat_entry[slot], next[stream]);
        next[stream] = next[stream] + 1'b1;
      end
    end
    return ok && next[0] == counted[0] && next[1] == counted[1];
  endfunction

  always_ff @(posedge clk) begin
    if (!init_q) begin
      assert (u_rdma.stop_q == (stopped_q || bad_beat_q));
      // The error output is formed from the read register, and it must equal the error of the
      // handshake a cycle earlier, which is what bad_beat_q holds
      assert (rdma_csr_error == bad_beat_q);
      assert (!bad_beat_q || (u_rdma.r_valid_s1 && u_rdma.r_resp_s1 != RESP_OKAY));
      if (u_rdma.r_valid_s1 && !bad_beat_q) begin
        assert (u_rdma.r_resp_s1 == RESP_OKAY);
      end
      if (stopped_q || bad_beat_q) begin
        assert (started_q);
      end

      if (!started_q) begin
        assert (!busy_q && settle_q == '0 && !stopped_q);
        assert (!u_rdma.arvalid_q && u_rdma.issued_q == '0 && !u_rdma.r_valid_s1);
        assert (!spare_valid);
        assert (!u_rdma.fill_valid_q && beat_count == '0);
        for (int stream = 0; stream < 2; stream++) begin
          assert (line_count[stream] == '0 && !calc_s1[stream] && !calc_s2[stream]);
          assert (!bursting[stream] && info_count[stream] == '0 && !info_pending[stream]);
          assert (ar_count_q[stream] == '0 && ar_done_q[stream] == '0);
          assert (r_count_q[stream] == '0 && req_count_q[stream] == '0);
        end
      end else begin
        // FIFO bookkeeping
        for (int stream = 0; stream < 2; stream++) begin
          assert (line_count[stream] <= 3'(LINE_DEPTH));
          assert (line_push_ready[stream] == (line_count[stream] != 3'(LINE_DEPTH)));
          assert (line_pop_valid[stream] == (line_count[stream] != '0));
          assert (line_write[stream] == line_read[stream] + 2'(line_count[stream]));
          assert (info_count[stream] <= 4'(INFO_DEPTH));
          assert (info_push_ready[stream] == (info_count[stream] != 4'(INFO_DEPTH)));
          assert (info_pop_valid[stream] == (info_count[stream] != '0));
          assert (info_write[stream] == info_read[stream] + 3'(info_count[stream]));
        end
        assert (beat_count <= 3'(BEAT_DEPTH));
        assert (u_rdma.u_beat_queue.push_ready_q == (beat_count != 3'(BEAT_DEPTH)));
        assert (u_rdma.u_beat_queue.pop_valid_q == (beat_count != '0));
        assert (u_rdma.u_beat_queue.write_ptr_q == beat_read + 2'(beat_count));
        assert (32'(beat_count) + 32'(u_rdma.r_valid_s1) <= BEAT_DEPTH);
        if (u_rdma.rready_q && !stopped_q) begin
          assert (32'(beat_count) + 32'(u_rdma.r_valid_s1) < BEAT_DEPTH);
        end

        // Job registers
        assert (csr_unit_job == job_q || !busy_q);
        if (settle_q == 2'd2) begin
          assert (!u_rdma.req_ready_q);
        end
        if (u_rdma.req_ready_q) begin
          assert (line_count[0] < 3'(LINE_DEPTH) && line_count[1] < 3'(LINE_DEPTH));
        end

        // Read side, from the address slice to the read register
        assert (6'(granted[0] - finished[0]) + 6'(granted[1] - finished[1])
                <= 6'(AXI_READ_OUTSTANDING));
        assert (u_rdma.issued_q == 4'((granted[0] - finished[0]) + (granted[1] - finished[1])));
        assert (32'(u_rdma.issued_q) == 32'(info_count[0]) + 32'(info_count[1]) + 32'(spare_valid)
                + 32'(info_pending[0]) + 32'(info_pending[1]));
        assert (!(info_pending[0] && info_pending[1]));
        assert (u_rdma.issued_q <= 4'(AXI_READ_OUTSTANDING));
        if (spare_valid) begin
          assert (u_rdma.arvalid_q && !stopped_q);
          assert (spare.addr == {burst_block_of(int'(spare.stream), loaded[spare.stream]), 8'd0});
          assert (spare.info.len == 4'(BURST_BEATS - 1));
          assert (spare.info.line_last == ((loaded[spare.stream] & 5'(LINE_BURSTS - 1))
                                           == 5'(LINE_BURSTS - 1)));
        end
        for (int stream = 0; stream < 2; stream++) begin
          assert (loaded[stream] <= granted[stream]);
          assert (granted[stream] <= 5'(MAX_REQUESTS * LINE_BURSTS));
          assert (finished[stream] <= loaded[stream] && ar_done_q[stream] <= loaded[stream]);
          assert (ar_done_q[stream]
                  == loaded[stream] - 5'(u_rdma.arvalid_q && u_rdma.arid_q == stream[0]));
          assert ((r_count_q[stream] >> BURST_SHIFT) <= TAG_W'(ar_done_q[stream]));
          assert (r_count_q[stream] <= TAG_W'(ar_done_q[stream]) << BURST_SHIFT);
          assert (beat_index[stream] == 4'(counted[stream] & TAG_W'(BURST_BEATS - 1)));
          assert (info_count[stream]
                  == 4'(loaded[stream] - finished[stream] - 5'(info_pending[stream])));
          // A pending push belongs to the burst at the port, which has not been taken yet
          if (info_pending[stream]) begin
            assert (u_rdma.arvalid_q && u_rdma.arid_q == stream[0]);
            assert (ar_done_q[stream] == loaded[stream] - 5'd1);
            assert (u_rdma.info_push_data_q.len == 4'(BURST_BEATS - 1));
            assert (u_rdma.info_push_data_q.line_last
                    == (((loaded[stream] - 5'd1) & 5'(LINE_BURSTS - 1)) == 5'(LINE_BURSTS - 1)));
          end
          for (int slot = 0; slot < INFO_DEPTH; slot++) begin
            if (4'(slot) < info_count[stream]) begin
              assert (info_entry[stream][slot].len == 4'(BURST_BEATS - 1));
              assert (info_entry[stream][slot].line_last
                      == (((finished[stream] + 5'(slot)) & 5'(LINE_BURSTS - 1))
                          == 5'(LINE_BURSTS - 1)));
            end
          end
        end
        if (u_rdma.r_valid_s1) begin
          assert (r_count_q[u_rdma.r_stream_s1] != '0);
          assert (u_rdma.r_data_s1[TAG_W-1:0] == r_count_q[u_rdma.r_stream_s1] - 1'b1);
          assert (r_last_s1_q
                  == (u_rdma.r_data_s1[BURST_SHIFT-1:0] == BURST_SHIFT'(BURST_BEATS - 1)));
        end

        if (rdma_csr_idle) begin
          assert (!u_rdma.arvalid_q && u_rdma.issued_q == '0 && !u_rdma.r_valid_s1);
          assert (!u_rdma.fill_valid_q && beat_count == '0);
          for (int stream = 0; stream < 2; stream++) begin
            assert (line_count[stream] == '0 && !calc_s1[stream] && !calc_s2[stream]);
            assert (!bursting[stream]);
          end
        end
        if (!busy_q) begin
          assert (settle_q == '0 && rdma_csr_idle);
        end

        if (stopped_q) begin
          assert (beat_count == '0 && !u_rdma.fill_valid_q);
          for (int stream = 0; stream < 2; stream++) begin
            assert (!calc_s1[stream] && !calc_s2[stream] && !bursting[stream]);
            assert (line_count[stream] == '0);
          end
        end else begin
          // Line queues and splitters
          for (int stream = 0; stream < 2; stream++) begin
            assert (4'(line_count[stream]) <= req_count_q[stream]);
            assert (req_count_q[stream] <= 4'(MAX_REQUESTS));
            for (int slot = 0; slot < LINE_DEPTH; slot++) begin
              if (3'(slot) < line_count[stream]) begin
                assert (line_entry[stream][slot] ==
                        LINES_W'(requested_line(stream, popped[stream] + 4'(slot))));
              end
            end
            assert (32'(calc_s1[stream]) + 32'(calc_s2[stream]) + 32'(bursting[stream]) <= 1);
            if (calc_s1[stream] || calc_s2[stream] || bursting[stream]) begin
              assert (popped[stream] != '0);
              assert ((granted[stream] >> LINE_BURST_SHIFT) == 5'(popped[stream] - 1'b1));
            end else begin
              assert (granted[stream] == 5'(popped[stream]) << LINE_BURST_SHIFT);
            end
            // Base plus line offset, as carry-save rows and then as two halves and a carry
            if (calc_s1[stream]) begin
              assert (offset_rows_s1[stream] == line_block[stream]);
            end
            if (calc_s2[stream]) begin
              assert (offset_halves_s2[stream] == line_block[stream]);
            end
            if (bursting[stream]) begin
              assert (burst_block[stream] == line_block[stream] + 32'(line_loaded[stream]));
              assert (beats_left[stream]
                      == 10'(LINE_BEATS) - (10'(line_loaded[stream]) << BURST_SHIFT));
            end
          end

          // Beats on their way to the band
          assert (beats_in_order());
        end
      end
    end
  end

  // Read back-pressure. RREADY drops only in the cycle after the beat buffer and the read register
  // held three beats or more, and while the band takes every fill the buffer never holds two.
  logic held_three_q;
  logic fill_refused_q;

  always_ff @(posedge clk) begin
    held_three_q <= 32'(beat_count) + 32'(u_rdma.r_valid_s1) >= 3;
    if (init_q || csr_unit_start) begin
      fill_refused_q <= 1'b0;
    end else if (rdma_band_fill_valid && !band_rdma_fill_ready[fill_stream]) begin
      fill_refused_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!init_q && started_q) begin
      if (!axi_rready) begin
        assert (held_three_q && !stopped_q);
      end
      if (!fill_refused_q) begin
        assert (beat_count <= 3'd1 && axi_rready);
      end
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (!init_q) begin
      cover (rdma_csr_idle && busy_q && !stopped_q && req_count_q[0] == 4'd1
             && req_count_q[1] == 4'd1 && settle_q == '0);
      cover (port_outstanding == 5'(AXI_READ_OUTSTANDING));
      cover (post && stopped_q && ar_count_q[0] != '0 && ar_count_q[1] != '0);
      cover (fill_fire && jobs_q != '0);
    end
  end

endmodule
