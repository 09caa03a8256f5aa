// AXI4 read manager for the channel buffer windows
//
// Each accepted load goes through a short setup pipeline that finds its inside word range and the
// start address of element 0, then three walkers share its record. The issue walker steps through
// the inside words element by element and cuts them into bursts at 256-byte boundaries, the fetch
// walker pairs returning beats into words and writes them, and the zero walker writes the outside
// words in the fill cycles that the beats leave free. After a read error or an abort we drop every
// load, issue nothing more and discard the beats of the bursts still outstanding.
module pst_bf_rdma #(
    parameter int unsigned ELEMENTS = pst_bf_pkg::ELEMENTS,
    parameter int unsigned WINDOW_WORDS = pst_bf_pkg::WINDOW_WORDS,
    parameter int unsigned AXI_ID_W = pst_bf_pkg::AXI_ID_W
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    // Only the channel layout and the window length are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  pst_bf_pkg::bf_job_t                               csr_unit_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                              csr_unit_start,
    input  logic                                              seq_unit_abort,
    input  logic                                              seq_rdma_load_valid,
    output logic                                              rdma_seq_load_ready,
    input  pst_bf_pkg::bf_load_t                              seq_rdma_load,
    output logic                                              rdma_seq_load_done,
    output logic                                              rdma_seq_error,
    output logic                                              rdma_seq_idle,
    output logic                                              rdma_chbuf_fill_valid,
    output pst_bf_pkg::bf_fill_t                              rdma_chbuf_fill,
    output logic                                              axi_arvalid,
    input  logic                                              axi_arready,
    output logic                 [              AXI_ID_W-1:0] axi_arid,
    output logic                 [pst_bf_pkg::AXI_ADDR_W-1:0] axi_araddr,
    output logic                 [                       7:0] axi_arlen,
    output logic                 [                       2:0] axi_arsize,
    output logic                 [                       1:0] axi_arburst,
    output logic                 [                       3:0] axi_arcache,
    output logic                 [                       2:0] axi_arprot,
    input  logic                                              axi_rvalid,
    output logic                                              axi_rready,
    // One ID, and bursts return in order
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 [              AXI_ID_W-1:0] axi_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 [pst_bf_pkg::AXI_DATA_W-1:0] axi_rdata,
    input  logic                 [                       1:0] axi_rresp,
    input  logic                                              axi_rlast
);

  import pst_bf_pkg::AXI_ADDR_W;
  import pst_bf_pkg::AXI_DATA_W;
  import pst_bf_pkg::AXI_READ_OUTSTANDING;
  import pst_bf_pkg::CHBUF_WORD_W;
  import pst_bf_pkg::LANES_PER_RAM;
  import pst_bf_pkg::ANGLE_INDEX_W;
  import pst_bf_pkg::INDEX_W;
  import pst_bf_pkg::bf_fill_t;
  import pst_bf_pkg::bf_load_t;

  localparam int unsigned BLOCK_W = AXI_ADDR_W - 5;
  localparam int unsigned WORD_W = $clog2(WINDOW_WORDS + 1);
  localparam int unsigned ELEMENT_W = (ELEMENTS > 1) ? $clog2(ELEMENTS) : 1;
  localparam int unsigned LANE_SHIFT = $clog2(LANES_PER_RAM);
  localparam int unsigned QUARTER_W = INDEX_W - 4;
  localparam int unsigned RANGE_W = 17;
  localparam int unsigned STRIDE_W = 27;
  localparam int unsigned OUTSTANDING_W = $clog2(AXI_READ_OUTSTANDING + 1);
  localparam int unsigned LOADS = 2;
  localparam int unsigned BLOCK_WORDS = 8;
  localparam logic [ELEMENT_W-1:0] LAST_ELEMENT = ELEMENT_W'(ELEMENTS - 1);
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef struct packed {
    logic [BLOCK_W-1:0] block;
    logic [2:0]         words_minus_one;
  } read_request_t;

  typedef struct packed {
    logic               half;
    logic [WORD_W-1:0]  inside_first;
    logic [WORD_W-1:0]  inside_end;
    logic [WORD_W-1:0]  inside_words;
    logic [BLOCK_W-1:0] start_block;
  } load_record_t;

  // Job view
  logic          [      BLOCK_W-1:0] job_base_block;
  logic          [      BLOCK_W-1:0] job_pitch_block;
  logic          [     STRIDE_W-1:0] job_stride_block;
  logic          [       WORD_W-1:0] job_window_words;
  logic          [             11:0] job_record_words;

  // Abort and error
  logic                              job_clear;
  logic                              error_handshake;
  logic                              error_now;
  logic                              stop_now;
  logic                              error_pulse;

  // Load intake
  logic                              load_ready_q;
  logic                              load_fire;
  logic          [              1:0] loads_q;
  logic          [              1:0] loads_next;
  logic                              load_done_q;
  logic                              load_retire;

  // Setup pipeline
  logic                              setup_valid_s1;
  logic                              setup_valid_s2;
  logic                              setup_valid_s3;
  logic                              setup_valid_s4;
  bf_load_t                          setup_load_s1;
  logic                              setup_angle_high_s2;
  logic                              setup_half_s2;
  logic                              setup_half_s3;
  logic                              setup_half_s4;
  logic signed   [    QUARTER_W-1:0] setup_quarter_s2;
  logic signed   [    QUARTER_W-1:0] setup_quarter_s3;
  logic signed   [      RANGE_W-1:0] setup_low_s2;
  logic signed   [      RANGE_W-1:0] setup_high_s2;
  logic          [     STRIDE_W+1:0] setup_angle_offset_s2;
  logic          [     STRIDE_W+2:0] setup_angle_offset_s3;
  logic          [       WORD_W-1:0] setup_first_s3;
  logic          [       WORD_W-1:0] setup_end_s3;
  logic          [       WORD_W-1:0] setup_first_s4;
  logic          [       WORD_W-1:0] setup_end_s4;
  logic          [      BLOCK_W-1:0] setup_angle_base_s4;
  logic signed   [      RANGE_W-1:0] setup_first_quarter_s4;
  logic          [      BLOCK_W-1:0] setup_start_block_s5;
  logic          [       WORD_W-1:0] setup_first_s5;
  logic          [       WORD_W-1:0] setup_end_s5;
  logic                              setup_half_s5;
  logic                              setup_valid_s5;

  // Load records
  load_record_t                      record_q               [LOADS];
  logic          [        LOADS-1:0] record_live_q;
  logic          [        LOADS-1:0] issue_pending_q;
  logic          [        LOADS-1:0] fetch_pending_q;
  logic          [        LOADS-1:0] zero_pending_q;
  logic                              record_write_ptr_q;
  logic                              done_ptr_q;

  // Issue walker
  logic                              issue_ptr_q;
  logic                              issue_active_q;
  logic          [    ELEMENT_W-1:0] issue_element_q;
  logic          [      BLOCK_W-1:0] issue_block_q;
  logic          [       WORD_W-1:0] issue_left_q;
  logic          [      BLOCK_W-1:0] issue_next_element_q;
  // Each walker reads only its own fields of the record
  /* verilator lint_off UNUSEDSIGNAL */
  load_record_t                      issue_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              issue_start;
  logic                              issue_skip;
  logic                              issue_push;
  logic          [              3:0] issue_room;
  logic          [              3:0] issue_words;
  logic                              issue_element_end;
  read_request_t                     issue_request;

  // Address slice and bursts in flight
  logic                              ar_not_full;
  logic                              ar_empty;
  read_request_t                     ar_request;
  logic          [OUTSTANDING_W-1:0] inflight_q;
  logic                              inflight_room_q;
  logic          [OUTSTANDING_W-1:0] inflight_next;
  logic                              burst_dropped;
  logic                              burst_done;

  // Read beats
  logic                              rready_q;
  logic                              r_valid_s1;
  logic          [   AXI_DATA_W-1:0] r_data_s1;
  logic          [              1:0] r_resp_s1;
  logic                              r_last_s1;
  logic                              beat_odd_q;
  logic          [   AXI_DATA_W-1:0] beat_low_q;
  logic                              word_ready;

  // Fetch walker
  logic                              fetch_ptr_q;
  logic                              fetch_active_q;
  logic          [    ELEMENT_W-1:0] fetch_element_q;
  logic          [       WORD_W-1:0] fetch_word_q;
  /* verilator lint_off UNUSEDSIGNAL */
  load_record_t                      fetch_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              fetch_start;
  logic                              fetch_skip;
  logic                              fetch_write;
  logic                              fetch_word_end;

  // Zero walker
  logic                              zero_ptr_q;
  logic                              zero_active_q;
  logic          [    ELEMENT_W-1:0] zero_element_q;
  logic          [       WORD_W-1:0] zero_word_q;
  /* verilator lint_off UNUSEDSIGNAL */
  load_record_t                      zero_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [       WORD_W-1:0] zero_first_word;
  logic          [       WORD_W-1:0] zero_next_word;
  logic                              zero_start;
  logic                              zero_skip;
  logic                              zero_write;
  logic                              zero_word_end;

  // Fill register
  logic                              fill_valid_q;
  bf_fill_t                          fill_q;
  logic          [    ELEMENT_W-1:0] fill_element;
  logic          [       WORD_W-1:0] fill_word;
  logic                              fill_half;

  logic                              idle_q;

  // Job view, in 32-byte blocks
  assign job_base_block = csr_unit_job.channel_base[AXI_ADDR_W-1:5];
  assign job_pitch_block = BLOCK_W'(csr_unit_job.channel_pitch[31:5]);
  assign job_stride_block = csr_unit_job.angle_stride[31:5];
  assign job_window_words = WORD_W'(csr_unit_job.window[pst_bf_pkg::WINDOW_W-1:4]);
  assign job_record_words = csr_unit_job.record_samples[15:4];

  // Abort and error
  assign job_clear = csr_unit_start;
  assign error_handshake = axi_rvalid && rready_q && (axi_rresp != RESP_OKAY);
  assign error_now = r_valid_s1 && (r_resp_s1 != RESP_OKAY);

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

  // Load intake
  // A load taken while the job stops is dropped rather than refused, so the sequencer never waits
  // on us during an abort.
  assign load_fire = seq_rdma_load_valid && load_ready_q;
  assign load_retire = record_live_q[done_ptr_q] && !issue_pending_q[done_ptr_q]
      && !fetch_pending_q[done_ptr_q] && !zero_pending_q[done_ptr_q];

  always_comb begin
    loads_next = loads_q;
    if (job_clear || stop_now) begin
      loads_next = '0;
    end else if (load_fire && !load_retire) begin
      loads_next = loads_q + 1'b1;
    end else if (load_retire && !load_fire) begin
      loads_next = loads_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loads_q      <= '0;
      load_ready_q <= 1'b0;
      load_done_q  <= 1'b0;
    end else begin
      loads_q      <= loads_next;
      load_ready_q <= (loads_next < 2'(LOADS)) && !job_clear;
      load_done_q  <= load_retire && !job_clear && !stop_now;
    end
  end

  // Setup stage 1, the load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_valid_s1 <= 1'b0;
      setup_valid_s2 <= 1'b0;
      setup_valid_s3 <= 1'b0;
      setup_valid_s4 <= 1'b0;
      setup_valid_s5 <= 1'b0;
    end else if (job_clear || stop_now) begin
      setup_valid_s1 <= 1'b0;
      setup_valid_s2 <= 1'b0;
      setup_valid_s3 <= 1'b0;
      setup_valid_s4 <= 1'b0;
      setup_valid_s5 <= 1'b0;
    end else begin
      setup_valid_s1 <= load_fire;
      setup_valid_s2 <= setup_valid_s1;
      setup_valid_s3 <= setup_valid_s2;
      setup_valid_s4 <= setup_valid_s3;
      setup_valid_s5 <= setup_valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (load_fire) begin
      setup_load_s1 <= seq_rdma_load;
    end
  end

  // Setup stage 2, raw word range and low angle bits
  always_ff @(posedge clk) begin
    if (setup_valid_s1) begin
      setup_half_s2 <= setup_load_s1.half;
      setup_angle_high_s2 <= setup_load_s1.angle[ANGLE_INDEX_W-1];
      setup_quarter_s2 <= $signed(setup_load_s1.window_start[INDEX_W-1:4]);
      setup_low_s2 <= -RANGE_W'($signed(setup_load_s1.window_start[INDEX_W-1:4]));
      setup_high_s2 <= $signed(
          RANGE_W'(job_record_words)
      ) - RANGE_W'($signed(
          setup_load_s1.window_start[INDEX_W-1:4]
      ));
      setup_angle_offset_s2 <= (setup_load_s1.angle[0] ? (STRIDE_W + 2)'(job_stride_block) : '0)
          + (setup_load_s1.angle[1] ? (STRIDE_W + 2)'({job_stride_block, 1'b0}) : '0);
    end
  end

  // Setup stage 3, clamped range and angle offset
  always_ff @(posedge clk) begin
    if (setup_valid_s2) begin
      setup_half_s3 <= setup_half_s2;
      setup_quarter_s3 <= setup_quarter_s2;
      if (setup_low_s2 <= 0) begin
        setup_first_s3 <= '0;
      end else if (setup_low_s2 >= $signed(RANGE_W'(job_window_words))) begin
        setup_first_s3 <= job_window_words;
      end else begin
        setup_first_s3 <= WORD_W'(setup_low_s2);
      end
      if (setup_high_s2 <= 0) begin
        setup_end_s3 <= '0;
      end else if (setup_high_s2 >= $signed(RANGE_W'(job_window_words))) begin
        setup_end_s3 <= job_window_words;
      end else begin
        setup_end_s3 <= WORD_W'(setup_high_s2);
      end
      setup_angle_offset_s3 <= (STRIDE_W + 3)'(setup_angle_offset_s2)
          + (setup_angle_high_s2 ? (STRIDE_W + 3)'({job_stride_block, 2'b00}) : '0);
    end
  end

  // Setup stage 4, angle base
  always_ff @(posedge clk) begin
    if (setup_valid_s3) begin
      setup_half_s4 <= setup_half_s3;
      setup_first_s4 <= setup_first_s3;
      setup_end_s4 <= (setup_end_s3 > setup_first_s3) ? setup_end_s3 : setup_first_s3;
      setup_angle_base_s4 <= job_base_block + BLOCK_W'(setup_angle_offset_s3);
      setup_first_quarter_s4 <= RANGE_W'(setup_quarter_s3) + $signed(RANGE_W'(setup_first_s3));
    end
  end

  // Setup stage 5, start of element 0
  always_ff @(posedge clk) begin
    if (setup_valid_s4) begin
      setup_half_s5 <= setup_half_s4;
      setup_first_s5 <= setup_first_s4;
      setup_end_s5 <= setup_end_s4;
      setup_start_block_s5 <= setup_angle_base_s4 + BLOCK_W'(setup_first_quarter_s4);
    end
  end

  // Load records
  always_ff @(posedge clk) begin
    if (setup_valid_s5) begin
      record_q[record_write_ptr_q] <= '{
          half: setup_half_s5,
          inside_first: setup_first_s5,
          inside_end: setup_end_s5,
          inside_words: setup_end_s5 - setup_first_s5,
          start_block: setup_start_block_s5
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_write_ptr_q <= 1'b0;
      done_ptr_q         <= 1'b0;
      record_live_q      <= '0;
      issue_pending_q    <= '0;
      fetch_pending_q    <= '0;
      zero_pending_q     <= '0;
    end else if (job_clear || stop_now) begin
      record_write_ptr_q <= 1'b0;
      done_ptr_q         <= 1'b0;
      record_live_q      <= '0;
      issue_pending_q    <= '0;
      fetch_pending_q    <= '0;
      zero_pending_q     <= '0;
    end else begin
      if (setup_valid_s5) begin
        record_write_ptr_q <= !record_write_ptr_q;
      end
      if (load_retire) begin
        done_ptr_q <= !done_ptr_q;
      end
      for (int slot = 0; slot < LOADS; slot++) begin
        if (setup_valid_s5 && (record_write_ptr_q == slot[0])) begin
          record_live_q[slot]   <= 1'b1;
          issue_pending_q[slot] <= 1'b1;
          fetch_pending_q[slot] <= 1'b1;
          zero_pending_q[slot]  <= 1'b1;
        end else begin
          if (load_retire && (done_ptr_q == slot[0])) begin
            record_live_q[slot] <= 1'b0;
          end
          if ((issue_skip || (issue_push && issue_element_end && (issue_element_q == LAST_ELEMENT)))
              && (issue_ptr_q == slot[0])) begin
            issue_pending_q[slot] <= 1'b0;
          end
          if ((fetch_skip || (fetch_write && fetch_word_end && (fetch_element_q == LAST_ELEMENT)))
              && (fetch_ptr_q == slot[0])) begin
            fetch_pending_q[slot] <= 1'b0;
          end
          if ((zero_skip || (zero_write && zero_word_end && (zero_element_q == LAST_ELEMENT)))
              && (zero_ptr_q == slot[0])) begin
            zero_pending_q[slot] <= 1'b0;
          end
        end
      end
    end
  end

  // Issue walker
  assign issue_record = record_q[issue_ptr_q];
  assign issue_start = !issue_active_q && issue_pending_q[issue_ptr_q]
      && (issue_record.inside_words != '0);
  assign issue_skip = !issue_active_q && issue_pending_q[issue_ptr_q]
      && (issue_record.inside_words == '0);
  assign issue_push = issue_active_q && ar_not_full && inflight_room_q && !stop_now;

  // Words to the next 256-byte boundary, or to the end of the element
  assign issue_room = 4'(BLOCK_WORDS) - {1'b0, issue_block_q[2:0]};
  assign issue_words = (32'(issue_room) >= 32'(issue_left_q)) ? 4'(issue_left_q) : issue_room;
  assign issue_element_end = (WORD_W'(issue_words) == issue_left_q);
  assign issue_request = '{block: issue_block_q, words_minus_one: 3'(issue_words - 4'd1)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_ptr_q    <= 1'b0;
      issue_active_q <= 1'b0;
    end else if (job_clear || stop_now) begin
      issue_ptr_q    <= 1'b0;
      issue_active_q <= 1'b0;
    end else if (issue_start) begin
      issue_active_q <= 1'b1;
    end else if (issue_skip) begin
      issue_ptr_q <= !issue_ptr_q;
    end else if (issue_push && issue_element_end && (issue_element_q == LAST_ELEMENT)) begin
      issue_active_q <= 1'b0;
      issue_ptr_q    <= !issue_ptr_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_start) begin
      issue_element_q <= '0;
      issue_block_q <= issue_record.start_block;
      issue_left_q <= issue_record.inside_words;
      issue_next_element_q <= issue_record.start_block + job_pitch_block;
    end else if (issue_push) begin
      if (issue_element_end) begin
        issue_element_q <= issue_element_q + 1'b1;
        issue_block_q <= issue_next_element_q;
        issue_left_q <= issue_record.inside_words;
        issue_next_element_q <= issue_next_element_q + job_pitch_block;
      end else begin
        issue_block_q <= issue_block_q + BLOCK_W'(issue_words);
        issue_left_q  <= issue_left_q - WORD_W'(issue_words);
      end
    end
  end

  // Address slice
  assign burst_dropped = stop_now && !ar_empty && !ar_not_full;

  pst_bf_slice #(
      .WIDTH($bits(read_request_t))
  ) u_ar_slice (
      .clk             (clk),
      .rst_n           (rst_n),
      .slice_drop_spare(stop_now),
      .push_valid      (issue_push),
      .push_data       (issue_request),
      .slice_not_full  (ar_not_full),
      .slice_empty     (ar_empty),
      .out_valid       (axi_arvalid),
      .out_ready       (axi_arready),
      .out_data        (ar_request)
  );

  // Bursts in flight, from entering the slice to the last beat
  assign burst_done = r_valid_s1 && r_last_s1;

  always_comb begin
    inflight_next = inflight_q + OUTSTANDING_W'(issue_push) - OUTSTANDING_W'(burst_done)
        - OUTSTANDING_W'(burst_dropped);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q      <= '0;
      inflight_room_q <= 1'b0;
    end else begin
      inflight_q      <= inflight_next;
      inflight_room_q <= (inflight_next < OUTSTANDING_W'(AXI_READ_OUTSTANDING));
    end
  end

  // Read beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q   <= 1'b0;
      r_valid_s1 <= 1'b0;
      beat_odd_q <= 1'b0;
    end else begin
      rready_q   <= 1'b1;
      r_valid_s1 <= axi_rvalid && rready_q;
      if (r_valid_s1) begin
        beat_odd_q <= !beat_odd_q && !r_last_s1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (axi_rvalid && rready_q) begin
      r_data_s1 <= axi_rdata;
      r_resp_s1 <= axi_rresp;
      r_last_s1 <= axi_rlast;
    end
    if (r_valid_s1 && !beat_odd_q) begin
      beat_low_q <= r_data_s1;
    end
  end

  assign word_ready = r_valid_s1 && beat_odd_q && !stop_now;

  // Fetch walker
  assign fetch_record = record_q[fetch_ptr_q];
  assign fetch_start = !fetch_active_q && fetch_pending_q[fetch_ptr_q]
      && (fetch_record.inside_words != '0);
  assign fetch_skip = !fetch_active_q && fetch_pending_q[fetch_ptr_q]
      && (fetch_record.inside_words == '0);
  assign fetch_write = fetch_active_q && word_ready;
  assign fetch_word_end = (fetch_word_q + 1'b1 == fetch_record.inside_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_ptr_q    <= 1'b0;
      fetch_active_q <= 1'b0;
    end else if (job_clear || stop_now) begin
      fetch_ptr_q    <= 1'b0;
      fetch_active_q <= 1'b0;
    end else if (fetch_start) begin
      fetch_active_q <= 1'b1;
    end else if (fetch_skip) begin
      fetch_ptr_q <= !fetch_ptr_q;
    end else if (fetch_write && fetch_word_end && (fetch_element_q == LAST_ELEMENT)) begin
      fetch_active_q <= 1'b0;
      fetch_ptr_q    <= !fetch_ptr_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_start) begin
      fetch_element_q <= '0;
      fetch_word_q    <= fetch_record.inside_first;
    end else if (fetch_write) begin
      if (fetch_word_end) begin
        fetch_element_q <= fetch_element_q + 1'b1;
        fetch_word_q    <= fetch_record.inside_first;
      end else begin
        fetch_word_q <= fetch_word_q + 1'b1;
      end
    end
  end

  // Zero walker, over the words below and above the inside range
  assign zero_record = record_q[zero_ptr_q];
  assign zero_first_word = (zero_record.inside_first == '0) ? zero_record.inside_end : '0;
  assign zero_start = !zero_active_q && zero_pending_q[zero_ptr_q]
      && (zero_record.inside_words != job_window_words);
  assign zero_skip = !zero_active_q && zero_pending_q[zero_ptr_q]
      && (zero_record.inside_words == job_window_words);
  assign zero_write = zero_active_q && !fetch_write && !stop_now;

  always_comb begin
    zero_next_word = zero_word_q + 1'b1;
    if (zero_next_word == zero_record.inside_first) begin
      zero_next_word = zero_record.inside_end;
    end
  end

  assign zero_word_end = (zero_next_word == job_window_words);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_ptr_q    <= 1'b0;
      zero_active_q <= 1'b0;
    end else if (job_clear || stop_now) begin
      zero_ptr_q    <= 1'b0;
      zero_active_q <= 1'b0;
    end else if (zero_start) begin
      zero_active_q <= 1'b1;
    end else if (zero_skip) begin
      zero_ptr_q <= !zero_ptr_q;
    end else if (zero_write && zero_word_end && (zero_element_q == LAST_ELEMENT)) begin
      zero_active_q <= 1'b0;
      zero_ptr_q    <= !zero_ptr_q;
    end
  end

  always_ff @(posedge clk) begin
    if (zero_start) begin
      zero_element_q <= '0;
      zero_word_q    <= zero_first_word;
    end else if (zero_write) begin
      if (zero_word_end) begin
        zero_element_q <= zero_element_q + 1'b1;
        zero_word_q    <= zero_first_word;
      end else begin
        zero_word_q <= zero_next_word;
      end
    end
  end

  // Fill register, fetched words first
  assign fill_element = fetch_write ? fetch_element_q : zero_element_q;
  assign fill_word = fetch_write ? fetch_word_q : zero_word_q;
  assign fill_half = fetch_write ? fetch_record.half : zero_record.half;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
    end else begin
      fill_valid_q <= fetch_write || zero_write;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_write || zero_write) begin
      fill_q.half <= fill_half;
      fill_q.ram  <= 4'(fill_element >> LANE_SHIFT);
      fill_q.addr <= 8'((32'(fill_element) & (LANES_PER_RAM - 1)) * WINDOW_WORDS + 32'(fill_word));
      fill_q.data <= fetch_write ? {r_data_s1, beat_low_q} : '0;
    end
  end

  // Idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= (loads_next == '0) && !load_fire && (inflight_next == '0) && !setup_valid_s1
          && !setup_valid_s2 && !setup_valid_s3 && !setup_valid_s4 && !setup_valid_s5
          && !fill_valid_q;
    end
  end

  // Outputs
  assign rdma_seq_load_ready   = load_ready_q;
  assign rdma_seq_load_done    = load_done_q;
  assign rdma_seq_error        = error_pulse;
  assign rdma_seq_idle         = idle_q;
  assign rdma_chbuf_fill_valid = fill_valid_q;
  assign rdma_chbuf_fill       = fill_q;

  assign axi_arid              = '0;
  assign axi_araddr            = {ar_request.block, 5'b0};
  assign axi_arlen             = {4'd0, ar_request.words_minus_one, 1'b1};
  assign axi_arsize            = 3'd4;
  assign axi_arburst           = 2'b01;
  assign axi_arcache           = 4'b0011;
  assign axi_arprot            = 3'b000;
  assign axi_rready            = rready_q;

endmodule
