// AXI4 write manager for the compounded frame
//
// Depths of a group land in a two-segment staging array, and each finished segment is copied
// line by line into the group's transpose RAM as one word of 16 sign-extended samples. Once a
// group is whole, the address walker cuts each unmasked line into 256-byte bursts, and the data
// walker reads the words of every burst whose address has been accepted and sends them as beats.
// After a write error or an abort we drop the buffered groups, issue no new burst and finish the
// bursts already accepted, through WLAST and their responses.
module pst_bf_wdma #(
    parameter int unsigned BAND_SAMPLES = pst_bf_pkg::BAND_SAMPLES,
    parameter int unsigned AXI_ID_W = pst_bf_pkg::AXI_ID_W
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    // Only the output base and line pitch are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  pst_bf_pkg::bf_job_t                              csr_unit_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                             csr_unit_start,
    input  logic                                             seq_unit_abort,
    input  pst_bf_pkg::bf_out_t                              sum_wdma_out,
    output logic                                             wdma_seq_credit,
    output logic                                             wdma_seq_error,
    output logic                                             wdma_seq_idle,
    output logic                                             axi_awvalid,
    input  logic                                             axi_awready,
    output logic                [              AXI_ID_W-1:0] axi_awid,
    output logic                [pst_bf_pkg::AXI_ADDR_W-1:0] axi_awaddr,
    output logic                [                       7:0] axi_awlen,
    output logic                [                       2:0] axi_awsize,
    output logic                [                       1:0] axi_awburst,
    output logic                [                       3:0] axi_awcache,
    output logic                [                       2:0] axi_awprot,
    output logic                                             axi_wvalid,
    input  logic                                             axi_wready,
    output logic                [pst_bf_pkg::AXI_DATA_W-1:0] axi_wdata,
    output logic                [pst_bf_pkg::AXI_STRB_W-1:0] axi_wstrb,
    output logic                                             axi_wlast,
    input  logic                                             axi_bvalid,
    output logic                                             axi_bready,
    // One ID, and responses return in order
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                [              AXI_ID_W-1:0] axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                [                       1:0] axi_bresp
);

  import pst_bf_pkg::AXI_ADDR_W;
  import pst_bf_pkg::AXI_DATA_W;
  import pst_bf_pkg::AXI_MAX_BURST_BEATS;
  import pst_bf_pkg::GROUP_LINES;
  import pst_bf_pkg::SEGMENT_SAMPLES;
  import pst_bf_pkg::SAMPLE_BITS;
  import pst_bf_pkg::CHBUF_WORD_W;
  import pst_bf_pkg::OUT_W;
  import pst_bf_pkg::LINES_W;
  import pst_bf_pkg::BAND_W;
  import pst_bf_pkg::DEPTH_W;
  import pst_bf_pkg::bf_out_t;

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned STAGES = 2;
  localparam int unsigned SEGMENTS = BAND_SAMPLES / SEGMENT_SAMPLES;
  localparam int unsigned SEGMENT_W = $clog2(SEGMENTS + 1);
  localparam int unsigned SLOT_W = $clog2(SEGMENT_SAMPLES);
  localparam int unsigned LINE_INDEX_W = $clog2(GROUP_LINES);
  localparam int unsigned WORD_W = CHBUF_WORD_W;
  localparam int unsigned BUFFER_WORDS = GROUP_LINES * SEGMENTS;
  // Bands above 64 samples use the 64 x 256 macro, smaller ones fit in flops
  localparam int unsigned RAM_DEPTH = (BUFFER_WORDS * WORD_W <= 4096) ? BUFFER_WORDS : 64;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned BEATS_W = $clog2(2 * SEGMENTS + 1);
  localparam int unsigned BLOCK_W = AXI_ADDR_W - 5;
  localparam int unsigned PITCH_W = 27;
  localparam int unsigned BURST_WORDS = AXI_MAX_BURST_BEATS / 2;
  localparam int unsigned WRITE_OUTSTANDING = 8;
  localparam int unsigned OUTSTANDING_W = $clog2(WRITE_OUTSTANDING + 1);
  localparam int unsigned INFO_COUNT_W = $clog2(WRITE_OUTSTANDING + 1);
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef struct packed {
    logic                  buffer;
    logic [RAM_ADDR_W-1:0] word;
    logic [3:0]            words;
    logic                  buffer_last;
  } burst_info_t;

  typedef struct packed {
    logic [BLOCK_W-1:0] block;
    logic [3:0]         beats_minus_one;
    burst_info_t        info;
  } write_request_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
  } write_beat_t;

  // Job view
  logic           [      BLOCK_W-1:0] job_base_block;
  logic           [      PITCH_W-1:0] job_pitch_block;

  // Abort and error
  logic                               job_clear;
  logic                               error_handshake;
  logic                               error_now;
  logic                               stop_now;
  logic                               error_pulse;

  // Input register
  logic                               in_valid_s1;
  // The valid bit travels in in_valid_s1
  /* verilator lint_off UNUSEDSIGNAL */
  bf_out_t                            in_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               group_start_s1;
  logic                               segment_end_s1;

  // Staging and copy into the transpose RAMs
  logic           [        OUT_W-1:0] staging_q          [ STAGES] [GROUP_LINES][SEGMENT_SAMPLES];
  logic                               stage_select_q;
  logic                               group_open_q;
  logic                               fill_buffer_q;
  logic                               copy_active_q;
  logic           [ LINE_INDEX_W-1:0] copy_line_q;
  logic                               copy_stage_q;
  logic           [    SEGMENT_W-1:0] copy_segment_q;
  logic                               copy_group_last_q;
  logic                               copy_buffer_q;
  logic           [       WORD_W-1:0] copy_word;
  logic                               copy_done;

  // Line address of the group, by shift and add
  logic                               multiply_active_q;
  logic           [      LINES_W-1:0] multiply_line_q;
  logic           [      BLOCK_W-1:0] multiply_addend_q;
  logic           [      BLOCK_W-1:0] multiply_sum_q;
  logic                               multiply_buffer_q;

  // Buffer state
  logic           [      BUFFERS-1:0] ready_q;
  logic           [      BLOCK_W-1:0] buffer_base_q      [BUFFERS];
  logic           [  GROUP_LINES-1:0] buffer_mask_q      [BUFFERS];
  logic           [    SEGMENT_W-1:0] buffer_segments_q  [BUFFERS];

  // Address walker
  logic                               aw_buffer_q;
  logic                               aw_active_q;
  logic           [ LINE_INDEX_W-1:0] aw_line_q;
  logic           [      BLOCK_W-1:0] aw_line_block_q;
  logic           [      BLOCK_W-1:0] aw_block_q;
  logic           [      BEATS_W-1:0] aw_beats_left_q;
  logic           [    SEGMENT_W-1:0] aw_segment_q;
  logic           [  GROUP_LINES-1:0] aw_mask;
  logic                               aw_start;
  logic                               aw_skip_buffer;
  logic                               aw_line_masked;
  logic                               aw_push;
  logic                               aw_line_end;
  logic                               aw_line_step;
  logic                               aw_buffer_end;
  logic                               aw_last_line;
  logic           [              4:0] aw_beats;
  write_request_t                     aw_request;

  // Address slice and bursts in flight
  logic                               aw_not_full;
  logic                               aw_empty;
  write_request_t                     aw_out;
  logic                               aw_fire;
  logic           [OUTSTANDING_W-1:0] outstanding_q;
  logic           [OUTSTANDING_W-1:0] outstanding_next;
  logic                               outstanding_room_q;
  logic                               burst_dropped;

  // Accepted bursts, in address order
  logic                               info_ready_unused;
  logic                               info_valid;
  burst_info_t                        info_head;
  logic                               info_pop;
  logic           [ INFO_COUNT_W-1:0] info_count;

  // Data walker
  logic                               w_active_q;
  logic                               w_buffer_q;
  logic           [   RAM_ADDR_W-1:0] w_word_q;
  logic           [              3:0] w_words_left_q;
  logic                               w_buffer_last_q;
  logic                               word_valid_q;
  logic                               word_odd_q;
  logic                               word_last_q;
  logic                               word_buffer_q;
  logic                               word_credit_q;
  logic                               read_issue;
  logic                               read_last;
  logic                               beat_push;
  logic                               word_consumed;
  write_beat_t                        beat;

  // Transpose RAMs
  logic           [      BUFFERS-1:0] ram_enable;
  logic           [      BUFFERS-1:0] ram_write;
  logic           [   RAM_ADDR_W-1:0] ram_addr           [BUFFERS];
  logic           [       WORD_W-1:0] ram_rdata          [BUFFERS];
  logic           [   RAM_ADDR_W-1:0] copy_addr;

  // Data slice
  logic                               w_not_full;
  logic                               w_empty;
  write_beat_t                        w_out;

  // Responses
  logic                               bready_q;
  logic                               b_valid_s1;
  logic           [              1:0] b_resp_s1;

  logic                               credit_q;
  logic                               idle_q;

  // Bands are 2 x BAND_SAMPLES bytes apart, 512 in the full build. A band of a power of two keeps
  // every segment inside its 256-byte blocks.
  if ((BAND_SAMPLES & (BAND_SAMPLES - 1)) != 0) begin : g_band_check
    $error("pst_bf_wdma: BAND_SAMPLES %0d is not a power of two", BAND_SAMPLES);
  end

  // Job view, in 32-byte words
  assign job_base_block = csr_unit_job.out_base[AXI_ADDR_W-1:5];
  assign job_pitch_block = csr_unit_job.out_pitch[31:5];

  // Abort and error
  assign job_clear = csr_unit_start;
  assign error_handshake = axi_bvalid && bready_q && (axi_bresp != RESP_OKAY);
  assign error_now = b_valid_s1 && (b_resp_s1 != RESP_OKAY);

  pst_bf_stop u_stop (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_clear      (job_clear),
      .error_handshake(error_handshake),
      .error_now      (error_now),
      .abort_now      (seq_unit_abort),
      .stop_now       (stop_now),
      .error_pulse    (error_pulse)
  );

  // Input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s1 <= 1'b0;
    end else begin
      in_valid_s1 <= sum_wdma_out.valid && !stop_now && !job_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_wdma_out.valid) begin
      in_s1 <= sum_wdma_out;
    end
  end

  assign group_start_s1 = in_valid_s1 && (in_s1.depth == '0);
  assign segment_end_s1 = in_valid_s1
      && ((in_s1.depth[SLOT_W-1:0] == SLOT_W'(SEGMENT_SAMPLES - 1)) || in_s1.group_last);

  // Staging, two segments deep so a segment can be copied while the next one arrives
  always_ff @(posedge clk) begin
    if (in_valid_s1) begin
      for (int line = 0; line < GROUP_LINES; line++) begin
        staging_q[stage_select_q][line][in_s1.depth[SLOT_W-1:0]] <= in_s1.sample[line];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_select_q <= 1'b0;
      group_open_q   <= 1'b0;
      fill_buffer_q  <= 1'b0;
      copy_active_q  <= 1'b0;
    end else if (job_clear || stop_now) begin
      stage_select_q <= 1'b0;
      group_open_q   <= 1'b0;
      fill_buffer_q  <= 1'b0;
      copy_active_q  <= 1'b0;
    end else begin
      if (segment_end_s1) begin
        stage_select_q <= !stage_select_q;
      end
      if (segment_end_s1 && in_s1.group_last) begin
        group_open_q  <= 1'b0;
        fill_buffer_q <= !fill_buffer_q;
      end else if (group_start_s1) begin
        group_open_q <= 1'b1;
      end
      if (segment_end_s1) begin
        copy_active_q <= 1'b1;
      end else if (copy_done) begin
        copy_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (segment_end_s1) begin
      copy_line_q       <= '0;
      copy_stage_q      <= stage_select_q;
      copy_segment_q    <= SEGMENT_W'(in_s1.depth[DEPTH_W-1:SLOT_W]);
      copy_group_last_q <= in_s1.group_last;
      copy_buffer_q     <= fill_buffer_q;
    end else if (copy_active_q) begin
      copy_line_q <= copy_line_q + 1'b1;
    end
  end

  // Copy one line of a segment per cycle
  assign copy_done = copy_active_q && (copy_line_q == LINE_INDEX_W'(GROUP_LINES - 1));
  assign copy_addr = RAM_ADDR_W'(32'(copy_line_q) * SEGMENTS + 32'(copy_segment_q));

  always_comb begin
    for (int slot = 0; slot < SEGMENT_SAMPLES; slot++) begin
      copy_word[slot*SAMPLE_BITS+:SAMPLE_BITS] =
          SAMPLE_BITS'($signed(staging_q[copy_stage_q][copy_line_q][slot]));
    end
  end

  // Group base address
  // first_line x pitch by shift and add over eight cycles, well inside the 16 or more depths of a
  // group.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      multiply_active_q <= 1'b0;
    end else if (job_clear || stop_now) begin
      multiply_active_q <= 1'b0;
    end else if (group_start_s1) begin
      multiply_active_q <= 1'b1;
    end else if (multiply_line_q == '0) begin
      multiply_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (group_start_s1) begin
      multiply_line_q   <= in_s1.first_line;
      multiply_addend_q <= BLOCK_W'(job_pitch_block);
      multiply_sum_q    <= job_base_block + BLOCK_W'(32'(in_s1.band) * SEGMENTS);
      multiply_buffer_q <= fill_buffer_q;
    end else if (multiply_active_q) begin
      multiply_line_q   <= multiply_line_q >> 1;
      multiply_addend_q <= multiply_addend_q << 1;
      if (multiply_line_q[0]) begin
        multiply_sum_q <= multiply_sum_q + multiply_addend_q;
      end
    end
  end

  // Buffer state
  always_ff @(posedge clk) begin
    if (multiply_active_q && (multiply_line_q == '0)) begin
      buffer_base_q[multiply_buffer_q] <= multiply_sum_q;
    end
    if (group_start_s1) begin
      buffer_mask_q[fill_buffer_q] <= in_s1.line_mask;
    end
    if (segment_end_s1 && in_s1.group_last) begin
      buffer_segments_q[fill_buffer_q] <= SEGMENT_W'(in_s1.depth[DEPTH_W-1:SLOT_W]) + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= '0;
    end else if (job_clear || stop_now) begin
      ready_q <= '0;
    end else begin
      for (int buffer = 0; buffer < BUFFERS; buffer++) begin
        if (copy_done && copy_group_last_q && (copy_buffer_q == buffer[0])) begin
          ready_q[buffer] <= 1'b1;
        end else if ((aw_start || aw_skip_buffer) && (aw_buffer_q == buffer[0])) begin
          ready_q[buffer] <= 1'b0;
        end
      end
    end
  end

  // Address walker
  assign aw_mask = buffer_mask_q[aw_buffer_q];
  assign aw_start = !aw_active_q && ready_q[aw_buffer_q] && (aw_mask != '0) && !stop_now;
  assign aw_skip_buffer = !aw_active_q && ready_q[aw_buffer_q] && (aw_mask == '0) && !stop_now;
  assign aw_line_masked = aw_active_q && !aw_mask[aw_line_q] && !stop_now;
  assign aw_push = aw_active_q && aw_mask[aw_line_q] && aw_not_full && outstanding_room_q
      && !stop_now;

  assign aw_line_end = (32'(aw_beats_left_q) <= AXI_MAX_BURST_BEATS);
  assign aw_beats = aw_line_end ? 5'(aw_beats_left_q) : 5'(AXI_MAX_BURST_BEATS);
  assign aw_line_step = aw_line_masked || (aw_push && aw_line_end);
  assign aw_buffer_end = aw_line_step && (aw_line_q == LINE_INDEX_W'(GROUP_LINES - 1));
  assign aw_last_line = ((aw_mask >> aw_line_q) >> 1) == '0;

  assign aw_request = '{
          block: aw_block_q,
          beats_minus_one: 4'(aw_beats - 1'b1),
          info: '{
              buffer: aw_buffer_q,
              word: RAM_ADDR_W'(32'(aw_line_q) * SEGMENTS + 32'(aw_segment_q)),
              words: 4'(aw_beats >> 1),
              buffer_last: aw_line_end && aw_last_line
          }
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_buffer_q <= 1'b0;
      aw_active_q <= 1'b0;
    end else if (job_clear || stop_now) begin
      aw_buffer_q <= 1'b0;
      aw_active_q <= 1'b0;
    end else if (aw_start) begin
      aw_active_q <= 1'b1;
    end else if (aw_skip_buffer) begin
      aw_buffer_q <= !aw_buffer_q;
    end else if (aw_buffer_end) begin
      aw_active_q <= 1'b0;
      aw_buffer_q <= !aw_buffer_q;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_start) begin
      aw_line_q       <= '0;
      aw_line_block_q <= buffer_base_q[aw_buffer_q];
      aw_block_q      <= buffer_base_q[aw_buffer_q];
      aw_beats_left_q <= {buffer_segments_q[aw_buffer_q], 1'b0};
      aw_segment_q    <= '0;
    end else if (aw_line_step) begin
      aw_line_q       <= aw_line_q + 1'b1;
      aw_line_block_q <= aw_line_block_q + BLOCK_W'(job_pitch_block);
      aw_block_q      <= aw_line_block_q + BLOCK_W'(job_pitch_block);
      aw_beats_left_q <= {buffer_segments_q[aw_buffer_q], 1'b0};
      aw_segment_q    <= '0;
    end else if (aw_push) begin
      aw_block_q      <= aw_block_q + BLOCK_W'(BURST_WORDS);
      aw_beats_left_q <= BEATS_W'(32'(aw_beats_left_q) - AXI_MAX_BURST_BEATS);
      aw_segment_q    <= SEGMENT_W'(32'(aw_segment_q) + BURST_WORDS);
    end
  end

  // Address slice
  assign burst_dropped = stop_now && !aw_not_full;

  pst_bf_slice #(
      .WIDTH($bits(write_request_t))
  ) u_aw_slice (
      .clk             (clk),
      .rst_n           (rst_n),
      .slice_drop_spare(stop_now),
      .push_valid      (aw_push),
      .push_data       (aw_request),
      .slice_not_full  (aw_not_full),
      .slice_empty     (aw_empty),
      .out_valid       (axi_awvalid),
      .out_ready       (axi_awready),
      .out_data        (aw_out)
  );

  assign aw_fire = axi_awvalid && axi_awready;

  // Bursts in flight, from entering the slice to the response
  always_comb begin
    outstanding_next = outstanding_q + OUTSTANDING_W'(aw_push) - OUTSTANDING_W'(b_valid_s1)
        - OUTSTANDING_W'(burst_dropped);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q      <= '0;
      outstanding_room_q <= 1'b0;
    end else begin
      outstanding_q      <= outstanding_next;
      outstanding_room_q <= (outstanding_next < OUTSTANDING_W'(WRITE_OUTSTANDING));
    end
  end

  // Accepted bursts
  pst_fifo #(
      .WIDTH($bits(burst_info_t)),
      .DEPTH(WRITE_OUTSTANDING)
  ) u_burst_info (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_clear(1'b0),
      .push_valid(aw_fire),
      .push_ready(info_ready_unused),
      .push_data (aw_out.info),
      .pop_valid (info_valid),
      .pop_ready (info_pop),
      .pop_data  (info_head),
      .fifo_count(info_count)
  );

  // Data walker
  // A RAM word carries two beats. The RAM holds its read data while W stalls, so no word register
  // is needed and the next read issues in the cycle the second beat leaves.
  assign beat_push = word_valid_q && w_not_full;
  assign word_consumed = beat_push && word_odd_q;
  assign read_issue = w_active_q && (!word_valid_q || word_consumed);
  assign read_last = read_issue && (w_words_left_q == 4'd1);
  assign info_pop = info_valid && (!w_active_q || read_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_active_q   <= 1'b0;
      word_valid_q <= 1'b0;
      word_odd_q   <= 1'b0;
    end else begin
      if (info_pop) begin
        w_active_q <= 1'b1;
      end else if (read_last) begin
        w_active_q <= 1'b0;
      end
      if (read_issue) begin
        word_valid_q <= 1'b1;
        word_odd_q   <= 1'b0;
      end else if (word_consumed) begin
        word_valid_q <= 1'b0;
        word_odd_q   <= 1'b0;
      end else if (beat_push) begin
        word_odd_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (info_pop) begin
      w_buffer_q      <= info_head.buffer;
      w_word_q        <= info_head.word;
      w_words_left_q  <= info_head.words;
      w_buffer_last_q <= info_head.buffer_last;
    end else if (read_issue) begin
      w_word_q       <= w_word_q + 1'b1;
      w_words_left_q <= w_words_left_q - 1'b1;
    end
    if (read_issue) begin
      word_last_q   <= read_last;
      word_buffer_q <= w_buffer_q;
      word_credit_q <= read_last && w_buffer_last_q;
    end
  end

  // Transpose RAMs
  // The copy writes only the filling buffer and the data walker reads only sent ones, so one RAM
  // never sees both in a cycle.
  for (genvar buffer = 0; buffer < BUFFERS; buffer++) begin : g_buffer
    assign ram_write[buffer]  = copy_active_q && (copy_buffer_q == buffer[0]);
    assign ram_enable[buffer] = ram_write[buffer] || (read_issue && (w_buffer_q == buffer[0]));
    assign ram_addr[buffer]   = ram_write[buffer] ? copy_addr : w_word_q;

    pst_ram_sp #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(WORD_W)
    ) u_transpose (
        .clk       (clk),
        .ram_enable(ram_enable[buffer]),
        .ram_write (ram_write[buffer]),
        .ram_addr  (ram_addr[buffer]),
        .ram_wdata (copy_word),
        .ram_rdata (ram_rdata[buffer])
    );
  end

  // Data slice
  assign beat.data = word_odd_q ? ram_rdata[word_buffer_q][WORD_W-1:AXI_DATA_W]
      : ram_rdata[word_buffer_q][AXI_DATA_W-1:0];
  assign beat.last = word_odd_q && word_last_q;

  pst_bf_slice #(
      .WIDTH($bits(write_beat_t))
  ) u_w_slice (
      .clk             (clk),
      .rst_n           (rst_n),
      .slice_drop_spare(1'b0),
      .push_valid      (beat_push),
      .push_data       (beat),
      .slice_not_full  (w_not_full),
      .slice_empty     (w_empty),
      .out_valid       (axi_wvalid),
      .out_ready       (axi_wready),
      .out_data        (w_out)
  );

  // Responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q   <= 1'b0;
      b_valid_s1 <= 1'b0;
    end else begin
      bready_q   <= 1'b1;
      b_valid_s1 <= axi_bvalid && bready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (axi_bvalid && bready_q) begin
      b_resp_s1 <= axi_bresp;
    end
  end

  // Credit and idle
  // Idle counts a response from its own handshake, not from b_valid_s1, so it rises in the cycle
  // after the job's last response. The sequencer relies on that cycle to ignore a late abort.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= 1'b0;
      idle_q   <= 1'b1;
    end else begin
      credit_q <= ((word_consumed && word_credit_q) || aw_skip_buffer) && !stop_now && !job_clear;
      idle_q <= !in_valid_s1 && !sum_wdma_out.valid && !group_open_q && !copy_active_q
          && !multiply_active_q && (ready_q == '0) && !aw_active_q
          && (outstanding_next == OUTSTANDING_W'(axi_bvalid && bready_q)) && (info_count == '0)
          && !info_pop && !w_active_q && !word_valid_q && aw_empty && w_empty;
    end
  end

  // Outputs
  assign wdma_seq_credit = credit_q;
  assign wdma_seq_error  = error_pulse;
  assign wdma_seq_idle   = idle_q;

  assign axi_awid        = '0;
  assign axi_awaddr      = {aw_out.block, 5'd0};
  assign axi_awlen       = {4'd0, aw_out.beats_minus_one};
  assign axi_awsize      = 3'd4;
  assign axi_awburst     = 2'b01;
  assign axi_awcache     = 4'b0011;
  assign axi_awprot      = 3'b000;
  assign axi_wdata       = w_out.data;
  assign axi_wstrb       = '1;
  assign axi_wlast       = w_out.last;
  assign axi_bready      = bready_q;

endmodule
