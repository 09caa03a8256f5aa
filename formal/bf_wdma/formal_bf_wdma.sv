// Proof harness of pst_bf_wdma: every line segment of a job is written once, in order, and the
// job's writes end within a bound after its last depth
//
// The harness plays the sequencer and the sum unit for one job of up to MAX_LINES lines and
// BANDS bands of 16 samples, started in the first cycle after reset. Groups of the last angle come in
// band and group order, each only with a credit, one depth per cycle, with up to GAP idle cycles
// before each group. AXI waits at most one cycle on AWREADY and WREADY, or never with STALL at
// zero, and answers a burst within two cycles of its last beat. A segment of 16 samples is one burst of two beats at this size, so
// the n-th write address must be the n-th segment of the frame, line by line within a band.
module formal_bf_wdma
  import pst_bf_pkg::AXI_ADDR_W;
  import pst_bf_pkg::AXI_DATA_W;
  import pst_bf_pkg::AXI_ID_W;
  import pst_bf_pkg::GROUP_LINES;
  import pst_bf_pkg::LINES_W;
  import pst_bf_pkg::bf_job_t;
  import pst_bf_pkg::bf_out_t;
#(
    parameter int unsigned BAND_SAMPLES = 16,
    parameter int unsigned MAX_LINES = 8,
    parameter int unsigned BANDS = 2,
    parameter int unsigned ABORT = 0,
    parameter int unsigned GAP = 0,
    parameter int unsigned STALL = 1,
    parameter int unsigned BOUNDS = 1,
    parameter int unsigned HELPERS = 0,
    parameter int unsigned DRAIN_BOUND = 34,
    parameter int unsigned JOB_BOUND = 52
) (
    input logic                  clk,
    input bf_job_t               any_job,
    input logic                  any_abort,
    input logic                  any_depth,
    input logic [GROUP_LINES*pst_bf_pkg::OUT_W-1:0] any_sample,
    input logic                  axi_awready,
    input logic                  axi_wready,
    input logic                  axi_bvalid,
    input logic [AXI_ID_W-1:0]   axi_bid,
    input logic [           1:0] axi_bresp
);

  localparam int unsigned SEGMENT_BYTES = 2 * BAND_SAMPLES;
  localparam logic [AXI_ADDR_W-1:0] OUT_BASE = 40'h12_3456_7800;
  localparam int unsigned GROUPS = MAX_LINES / GROUP_LINES;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  logic                  rst_n;
  bf_job_t               csr_unit_job;
  logic                  csr_unit_start;
  logic                  seq_unit_abort;
  bf_out_t               sum_wdma_out;
  logic                  wdma_seq_credit;
  logic                  wdma_seq_error;
  logic                  wdma_seq_idle;
  logic                  axi_awvalid;
  logic [  AXI_ID_W-1:0] axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [           7:0] axi_awlen;
  logic [           2:0] axi_awsize;
  logic [           1:0] axi_awburst;
  logic [           3:0] axi_awcache;
  logic [           2:0] axi_awprot;
  logic                  axi_wvalid;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [          15:0] axi_wstrb;
  logic                  axi_wlast;
  logic                  axi_bready;

  pst_bf_wdma #(
      .BAND_SAMPLES(BAND_SAMPLES)
  ) u_wdma (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr_unit_job   (csr_unit_job),
      .csr_unit_start (csr_unit_start),
      .seq_unit_abort (seq_unit_abort),
      .sum_wdma_out   (sum_wdma_out),
      .wdma_seq_credit(wdma_seq_credit),
      .wdma_seq_error (wdma_seq_error),
      .wdma_seq_idle  (wdma_seq_idle),
      .axi_awvalid    (axi_awvalid),
      .axi_awready    (axi_awready),
      .axi_awid       (axi_awid),
      .axi_awaddr     (axi_awaddr),
      .axi_awlen      (axi_awlen),
      .axi_awsize     (axi_awsize),
      .axi_awburst    (axi_awburst),
      .axi_awcache    (axi_awcache),
      .axi_awprot     (axi_awprot),
      .axi_wvalid     (axi_wvalid),
      .axi_wready     (axi_wready),
      .axi_wdata      (axi_wdata),
      .axi_wstrb      (axi_wstrb),
      .axi_wlast      (axi_wlast),
      .axi_bvalid     (axi_bvalid),
      .axi_bready     (axi_bready),
      .axi_bid        (axi_bid),
      .axi_bresp      (axi_bresp)
  );

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // Job: taken at its start and held until the harness sees it finished
  bf_job_t job_q;
  logic    busy_q;
  logic    feeding_q;
  logic    stopped_q;
  logic    finished;

  logic started_q;

  // One frame layout, in which a burst's address names its line and band. The layout is a
  // constant rather than an assumption, so that the address logic folds away.
  bf_job_t start_job;

  always_comb begin
    start_job           = any_job;
    start_job.out_base  = OUT_BASE;
    start_job.out_pitch = 32'd256;
  end

  assign csr_unit_start = !init_q && !started_q;
  assign csr_unit_job   = csr_unit_start ? start_job : job_q;

  always_comb begin
    if (csr_unit_start) begin
      assume (any_job.lines >= LINES_W'(1) && 32'(any_job.lines) <= MAX_LINES);
      assume (any_job.samples >= 12'(BAND_SAMPLES) && 32'(any_job.samples) <= BANDS * BAND_SAMPLES);
      assume (any_job.samples % 12'(BAND_SAMPLES) == '0);
    end
  end

  // Abort as the sequencer gives it: from an abort or the first error until the job ends
  logic abort_now;

  assign abort_now = busy_q && !csr_unit_start && (stopped_q || wdma_seq_error
                     || (ABORT != 0 && any_abort));
  assign seq_unit_abort = abort_now;

  always_comb begin
    if (ABORT == 0) begin
      assume (axi_bresp == RESP_OKAY);
    end
  end

  // Groups of the last angle in band and group order, each after a credit
  logic [1:0]         credits_q;
  logic [1:0]         band_q;
  logic [1:0]         group_q;
  logic [4:0]         depth_q;
  logic [1:0]         bands;
  logic [1:0]         groups;
  logic [LINES_W-1:0] first_line;
  logic               group_running_q;
  logic               depth_send;
  logic               group_begin;
  logic               group_end;

  assign bands  = 2'(job_q.samples / 12'(BAND_SAMPLES));
  assign groups = 2'((job_q.lines + LINES_W'(GROUP_LINES - 1)) / LINES_W'(GROUP_LINES));
  assign first_line = LINES_W'(group_q) * LINES_W'(GROUP_LINES);

  assign group_begin = feeding_q && !group_running_q && credits_q != '0 && !abort_now;
  assign depth_send  = any_depth && (group_running_q || group_begin);
  assign group_end   = depth_send && depth_q == 5'(BAND_SAMPLES - 1);

  always_comb begin
    sum_wdma_out            = '0;
    sum_wdma_out.valid      = depth_send;
    sum_wdma_out.depth      = 8'(depth_q);
    sum_wdma_out.first_line = first_line;
    sum_wdma_out.band       = 3'(band_q);
    sum_wdma_out.group_last = depth_q == 5'(BAND_SAMPLES - 1);
    sum_wdma_out.sample     = any_sample;
    for (int line = 0; line < GROUP_LINES; line++) begin
      sum_wdma_out.line_mask[line] = 32'(first_line) + line < 32'(job_q.lines);
    end
  end

  always_ff @(posedge clk) begin
    if (init_q) begin
      started_q       <= 1'b0;
      busy_q          <= 1'b0;
      feeding_q       <= 1'b0;
      stopped_q       <= 1'b0;
      credits_q       <= 2'd2;
      band_q          <= '0;
      group_q         <= '0;
      depth_q         <= '0;
      group_running_q <= 1'b0;
    end else if (csr_unit_start) begin
      started_q       <= 1'b1;
      job_q           <= start_job;
      busy_q          <= 1'b1;
      feeding_q       <= 1'b1;
      stopped_q       <= 1'b0;
      credits_q       <= 2'd2;
      band_q          <= '0;
      group_q         <= '0;
      depth_q         <= '0;
      group_running_q <= 1'b0;
    end else begin
      if (abort_now) begin
        stopped_q <= 1'b1;
      end
      if (finished) begin
        busy_q <= 1'b0;
      end
      credits_q <= credits_q - 2'(group_begin) + 2'(wdma_seq_credit);
      if (group_begin && !depth_send) begin
        group_running_q <= 1'b1;
      end
      if (depth_send) begin
        depth_q         <= group_end ? '0 : depth_q + 1'b1;
        group_running_q <= !group_end;
      end
      if (abort_now && !group_running_q && !depth_send) begin
        feeding_q <= 1'b0;
      end
      if (group_end) begin
        if (group_q == groups - 1'b1) begin
          group_q <= '0;
          if (band_q == bands - 1'b1) begin
            feeding_q <= 1'b0;
          end else begin
            band_q <= band_q + 1'b1;
          end
        end else begin
          group_q <= group_q + 1'b1;
        end
      end
    end
  end

  // Depths of a group back to back, and a group waits at most GAP cycles once it has a credit.
  // A group that runs when the job stops still finishes, as the sequencer lets it.
  logic [2:0] wait_q;

  always_ff @(posedge clk) begin
    if (init_q || depth_send) begin
      wait_q <= '0;
    end else if (group_begin && wait_q != 3'(GAP)) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  always_comb begin
    if (group_running_q || (group_begin && wait_q == 3'(GAP))) begin
      assume (any_depth);
    end
  end

  assign finished = busy_q && !feeding_q && !group_running_q && wdma_seq_idle && !csr_unit_start;

  // AXI: responses only for bursts whose last beat has gone, in order
  logic [4:0] bursts_sent_q;
  logic       b_fire;

  assign b_fire = axi_bvalid && axi_bready;

  always_ff @(posedge clk) begin
    if (init_q) begin
      bursts_sent_q <= '0;
    end else begin
      bursts_sent_q <= bursts_sent_q + 5'(axi_wvalid && axi_wready && axi_wlast) - 5'(b_fire);
    end
  end

  logic aw_waiting_q;
  logic w_waiting_q;
  logic b_waiting_q;
  logic b_late_q;

  always_ff @(posedge clk) begin
    aw_waiting_q <= !init_q && axi_awvalid && !axi_awready;
    w_waiting_q  <= !init_q && axi_wvalid && !axi_wready;
    b_waiting_q  <= !init_q && bursts_sent_q != '0 && !b_fire;
    b_late_q     <= !init_q && b_waiting_q && bursts_sent_q != '0 && !b_fire;
  end

  always_comb begin
    assume (!axi_bvalid || bursts_sent_q != '0);
    if (aw_waiting_q || STALL == 0) begin
      assume (axi_awready);
    end
    if (w_waiting_q || STALL == 0) begin
      assume (axi_wready);
    end
    if (b_late_q && bursts_sent_q != '0) begin
      assume (axi_bvalid);
    end
  end

  // Expected segment of the next write address
  logic [AXI_ADDR_W-1:0] line_address_q;
  logic [AXI_ADDR_W-1:0] band_offset_q;
  logic [LINES_W-1:0]    next_line_q;
  logic [1:0]            next_band_q;
  logic                  frame_done_q;
  logic                  aw_fire;

  assign aw_fire = axi_awvalid && axi_awready;

  always_ff @(posedge clk) begin
    if (csr_unit_start) begin
      line_address_q <= OUT_BASE;
      band_offset_q  <= '0;
      next_line_q    <= '0;
      next_band_q    <= '0;
      frame_done_q   <= 1'b0;
    end else if (aw_fire) begin
      if (next_line_q == job_q.lines - 1'b1) begin
        line_address_q <= job_q.out_base;
        band_offset_q  <= band_offset_q + AXI_ADDR_W'(SEGMENT_BYTES);
        next_line_q    <= '0;
        next_band_q    <= next_band_q + 1'b1;
        frame_done_q   <= next_band_q == bands - 1'b1;
      end else begin
        line_address_q <= line_address_q + AXI_ADDR_W'(job_q.out_pitch);
        next_line_q    <= next_line_q + 1'b1;
      end
    end
  end

  // Cycles since the start and since the last depth of the job
  logic [7:0] drain_q;
  logic [7:0] cycle_q;

  always_ff @(posedge clk) begin
    if (init_q) begin
      cycle_q <= '0;
    end else if (cycle_q != '1) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (init_q || feeding_q || group_running_q) begin
      drain_q <= '0;
    end else if (busy_q && drain_q != '1) begin
      drain_q <= drain_q + 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (BOUNDS != 0 && rst_n && busy_q) begin
      assert (drain_q <= 8'(DRAIN_BOUND));
      assert (cycle_q <= 8'(JOB_BOUND));
    end
    if (rst_n) begin
      if (aw_fire) begin
        assert (busy_q && !frame_done_q);
        assert (axi_awaddr == line_address_q + band_offset_q);
        assert (axi_awlen == 8'd1);
      end
      if (finished && !stopped_q) begin
        assert (frame_done_q);
      end
    end
  end

  // Helper invariants for the induction
  //
  // They hold for 16-sample bands, where every line of a group is one segment and one burst of
  // two beats. Groups are numbered in the order the harness feeds them (band * groups + group).
  // Counters count the groups the harness began, fed (depth 0 sent), the unit opened and the
  // unit's address walker finished, and the credits returned. The unit's buffers hold the groups
  // from the walked count on, alternating from the walker's buffer.
  if (HELPERS != 0) begin : g_helpers
    localparam logic [AXI_ADDR_W-6:0] BASE_BLOCK = OUT_BASE[AXI_ADDR_W-1:5];
    localparam int unsigned PITCH_BLOCKS = 8;
    localparam int unsigned BAND_BLOCKS = SEGMENT_BYTES / 32;
    // Address slice entries at this size: a 35-bit block, beats - 1, then the burst's buffer, a
    // 2-bit word, words and the last flag. The first helper below ties the layout to the unit.
    localparam int unsigned INFO_W = 8;
    localparam int unsigned REQUEST_W = AXI_ADDR_W - 5 + 4 + INFO_W;

    typedef struct packed {
      logic [1:0]         band;
      logic [LINES_W-1:0] line;
    } segment_t;

    logic [3:0] begun_q;
    logic [3:0] fed_q;
    logic [3:0] opened_q;
    logic [3:0] walked_q;
    logic [3:0] returned_q;
    logic [3:0] total_groups;

    assign total_groups = 4'(bands) * 4'(groups);

    always_ff @(posedge clk) begin
      if (init_q || csr_unit_start) begin
        begun_q    <= '0;
        fed_q      <= '0;
        opened_q   <= '0;
        walked_q   <= '0;
        returned_q <= '0;
      end else begin
        begun_q    <= begun_q + 4'(group_begin);
        fed_q      <= fed_q + 4'(depth_send && depth_q == '0);
        opened_q   <= opened_q + 4'(u_wdma.group_start_s1);
        walked_q   <= walked_q + 4'(u_wdma.aw_buffer_end || u_wdma.aw_skip_buffer);
        returned_q <= returned_q + 4'(wdma_seq_credit);
      end
    end

    // Segments of a group, and the segment k places after another
    function automatic logic [1:0] band_of(input logic [3:0] group_number);
      return (groups == 2'd2) ? 2'(group_number >> 1) : 2'(group_number);
    endfunction

    function automatic logic [LINES_W-1:0] first_line_of(input logic [3:0] group_number);
      return (groups == 2'd2 && group_number[0]) ? LINES_W'(GROUP_LINES) : '0;
    endfunction

    function automatic segment_t after(input segment_t segment, input int unsigned steps);
      segment_t next = segment;
      for (int step = 0; step < 2; step++) begin
        if (step < steps) begin
          if (next.line == job_q.lines - 1'b1) begin
            next.band = next.band + 1'b1;
            next.line = '0;
          end else begin
            next.line = next.line + 1'b1;
          end
        end
      end
      return next;
    endfunction

    function automatic logic [AXI_ADDR_W-6:0] block_of(input segment_t segment);
      return BASE_BLOCK + (AXI_ADDR_W - 5)'(segment.band) * (AXI_ADDR_W - 5)'(BAND_BLOCKS)
          + (AXI_ADDR_W - 5)'(segment.line) * (AXI_ADDR_W - 5)'(PITCH_BLOCKS);
    endfunction

    function automatic logic [GROUP_LINES-1:0] mask_of(input logic [3:0] group_number);
      logic [GROUP_LINES-1:0] mask;
      for (int line = 0; line < GROUP_LINES; line++) begin
        mask[line] = 32'(first_line_of(group_number)) + line < 32'(job_q.lines);
      end
      return mask;
    endfunction

    // Expected segment, and the one the walker must push next
    segment_t               expected;
    segment_t               walker_expected;
    logic [1:0]             slice_count;
    logic                   head_valid;
    logic                   spare_valid;
    logic [REQUEST_W-1:0]   head_request;
    logic [REQUEST_W-1:0]   spare_request;

    assign expected      = '{band: next_band_q, line: next_line_q};
    assign head_valid    = u_wdma.u_aw_slice.out_valid_q;
    assign spare_valid   = u_wdma.u_aw_slice.spare_valid_q;
    assign head_request  = u_wdma.u_aw_slice.out_data_q;
    assign spare_request = u_wdma.u_aw_slice.spare_data_q;
    assign slice_count   = 2'(head_valid) + 2'(spare_valid);
    assign walker_expected = after(expected, 32'(slice_count));

    // Groups held by the unit, and each buffer's group
    logic       walker_buffer;
    logic [3:0] held_groups;
    logic [3:0] buffer_group [2];
    logic       copy_pending;

    assign walker_buffer = u_wdma.aw_buffer_q;
    assign copy_pending  = u_wdma.copy_active_q && u_wdma.copy_group_last_q;
    assign held_groups   = 4'(u_wdma.aw_active_q) + 4'(u_wdma.ready_q[0]) + 4'(u_wdma.ready_q[1])
                        + 4'(copy_pending) + 4'(u_wdma.group_open_q);
    for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer_group
      assign buffer_group[buffer] = walked_q + 4'(buffer[0] ^ walker_buffer);
    end

    // Credits still on their way back: last bursts of a buffer in the address slice, the burst
    // queue and the data walker, a last word waiting and the credit flop
    logic [3:0] credits_pending;

    always_comb begin
      credits_pending = 4'(u_wdma.credit_q) + 4'(u_wdma.word_valid_q && u_wdma.word_credit_q)
                      + 4'(u_wdma.w_active_q && u_wdma.w_buffer_last_q);
      if (head_valid && head_request[0]) credits_pending += 4'd1;
      if (spare_valid && spare_request[0]) credits_pending += 4'd1;
      for (int entry = 0; entry < 8; entry++) begin
        if (32'(entry) < 32'(u_wdma.u_burst_info.count_q)
            && u_wdma.u_burst_info.mem_q[3'(u_wdma.u_burst_info.read_ptr_q + 3'(entry))][0]) begin
          credits_pending += 4'd1;
        end
      end
    end

    logic [3:0] fill_parity;
    logic [3:0] copy_parity;

    logic [3:0] copy_group;

    assign fill_parity = opened_q - walked_q - 4'(u_wdma.group_open_q);
    assign copy_group  = opened_q - 4'd1 - 4'(u_wdma.group_open_q);
    assign copy_parity = copy_group - walked_q;

    // Depth sent in the cycle before
    bf_out_t sent_q;

    always_ff @(posedge clk) begin
      sent_q       <= sum_wdma_out;
      sent_q.valid <= !init_q && !csr_unit_start && sum_wdma_out.valid;
    end

    always_comb begin
      if (rst_n) begin
        // before the start the unit is as reset left it
        if (!started_q) begin
          assert (!head_valid && !spare_valid && !u_wdma.aw_active_q && u_wdma.ready_q == '0
                  && !u_wdma.group_open_q && !u_wdma.copy_active_q && !u_wdma.in_valid_s1
                  && u_wdma.u_burst_info.count_q == '0 && !u_wdma.w_active_q
                  && !u_wdma.word_valid_q && !u_wdma.credit_q);
        end
        if (started_q) begin
          // the harness's own state, and the unit stops only with the harness's abort or an error
          // response, which the harness sees a cycle later
          if (ABORT == 0) begin
            assert (!stopped_q && !u_wdma.u_stop.stop_q && !u_wdma.u_stop.error_pulse_q);
            if (u_wdma.b_valid_s1) assert (u_wdma.b_resp_s1 == RESP_OKAY);
          end
          // the job's last response can still carry an error once the harness has finished it
          if (busy_q) assert (u_wdma.u_stop.stop_q == stopped_q);
          if (stopped_q) assert (u_wdma.u_stop.stop_q);
          if (!u_wdma.u_stop.stop_q) assert (!u_wdma.u_stop.error_seen_q || u_wdma.error_now);
          if (u_wdma.u_stop.error_pulse_q) assert (u_wdma.u_stop.error_seen_q);
          assert (line_address_q == OUT_BASE + AXI_ADDR_W'(next_line_q) * AXI_ADDR_W'(256));
          assert (band_offset_q == AXI_ADDR_W'(next_band_q) * AXI_ADDR_W'(SEGMENT_BYTES));
          assert (next_line_q < job_q.lines && next_band_q <= bands);
          assert (frame_done_q == (next_band_q == bands));
          assert (job_q.out_base == OUT_BASE && job_q.out_pitch == 32'd256);
          assert (job_q.lines >= LINES_W'(1) && 32'(job_q.lines) <= MAX_LINES);
          assert (bands >= 2'd1 && 32'(bands) <= BANDS);
          assert (job_q.samples == 12'(bands) * 12'(BAND_SAMPLES));
          if (feeding_q) begin
            assert (busy_q && band_q < bands && group_q < groups);
            assert (4'(band_q) * 4'(groups) + 4'(group_q) == fed_q - 4'(depth_q != '0));
          end else begin
            assert (!group_running_q && depth_q == '0);
            if (busy_q && !stopped_q) assert (fed_q == total_groups);
          end
          if (!busy_q) begin
            assert (!feeding_q && !head_valid && !spare_valid && u_wdma.ready_q == '0
                    && !u_wdma.aw_active_q && !u_wdma.group_open_q && !u_wdma.copy_active_q
                    && !u_wdma.multiply_active_q && !u_wdma.in_valid_s1);
            if (!stopped_q) assert (fed_q == total_groups && walked_q == total_groups);
          end
          assert (32'(depth_q) < BAND_SAMPLES);
          if (depth_q != '0) assert (group_running_q);
          assert (fed_q <= begun_q && begun_q <= total_groups);
        end
        // after a stop only the burst at the slice's output may still leave
        if (started_q && u_wdma.u_stop.stop_q) begin
          assert (u_wdma.ready_q == '0 && !u_wdma.aw_active_q && !u_wdma.group_open_q
                  && !u_wdma.copy_active_q && !u_wdma.multiply_active_q && !spare_valid
                  && !u_wdma.in_valid_s1 && !u_wdma.credit_q);
          if (head_valid) begin
            assert (!frame_done_q);
            assert (head_request[REQUEST_W-1-:AXI_ADDR_W-5] == block_of(expected));
          end
        end
        if (started_q && !u_wdma.u_stop.stop_q) begin
          // credits and the groups in flight
          assert (credits_q == 2'd2 - 2'(begun_q - returned_q));
          assert (begun_q - fed_q == 4'(group_running_q && depth_q == '0));
          assert (fed_q - opened_q == 4'(u_wdma.group_start_s1));
          assert (opened_q - walked_q == held_groups);
          // the walker steps over the masked lines after the buffer's last burst
          assert (walked_q - returned_q
                  + 4'(u_wdma.aw_active_q && !u_wdma.aw_mask[u_wdma.aw_line_q]) == credits_pending);
          assert (returned_q <= walked_q && walked_q <= opened_q && opened_q <= fed_q
                  && begun_q - returned_q <= 4'd2);
        end
        if (started_q) begin
          // the burst queue and the data walker hold bursts of one word each
          assert (u_wdma.u_burst_info.count_q <= 4'd8
                  && u_wdma.u_burst_info.write_ptr_q
                     == u_wdma.u_burst_info.read_ptr_q + 3'(u_wdma.u_burst_info.count_q)
                  && u_wdma.u_burst_info.push_ready_q == (u_wdma.u_burst_info.count_q != 4'd8)
                  && u_wdma.u_burst_info.pop_valid_q == (u_wdma.u_burst_info.count_q != '0));
          for (int entry = 0; entry < 8; entry++) begin
            if (32'(entry) < 32'(u_wdma.u_burst_info.count_q)) begin
              assert (u_wdma.u_burst_info.mem_q[3'(u_wdma.u_burst_info.read_ptr_q + 3'(entry))][4:1]
                      == 4'd1);
            end
          end
          if (u_wdma.w_active_q) assert (u_wdma.w_words_left_q == 4'd1);
          // bursts in flight: in the address slice, the burst queue, the data walker, as a word,
          // as a last beat in the data slice, sent and answered
          assert (32'(u_wdma.outstanding_q) == 32'(slice_count)
                  + 32'(u_wdma.u_burst_info.count_q) + 32'(u_wdma.w_active_q)
                  + 32'(u_wdma.word_valid_q && u_wdma.word_last_q)
                  + 32'(u_wdma.u_w_slice.out_valid_q && u_wdma.u_w_slice.out_data_q[0])
                  + 32'(u_wdma.u_w_slice.spare_valid_q && u_wdma.u_w_slice.spare_data_q[0])
                  + 32'(bursts_sent_q) + 32'(u_wdma.b_valid_s1));
          assert (u_wdma.outstanding_q <= 4'd8
                  && u_wdma.outstanding_room_q == (u_wdma.outstanding_q < 4'd8));
          if (u_wdma.u_w_slice.spare_valid_q) assert (u_wdma.u_w_slice.out_valid_q);
          if (u_wdma.word_valid_q) assert (u_wdma.word_last_q);
          if (head_valid) assert (head_request[4:1] == 4'd1);
          if (spare_valid) assert (spare_request[4:1] == 4'd1);
          assert (u_wdma.aw_out.block == head_request[REQUEST_W-1-:AXI_ADDR_W-5]
                  && u_wdma.aw_out.beats_minus_one == head_request[INFO_W+:4]
                  && u_wdma.aw_out.info.buffer_last == head_request[0]);
        end
        if (started_q && !u_wdma.u_stop.stop_q) begin
          // the address slice holds the next segments in order
          if (head_valid) begin
            assert (!frame_done_q);
            assert (head_request[REQUEST_W-1-:AXI_ADDR_W-5] == block_of(expected));
            assert (head_request[INFO_W+:4] == 4'd1);
          end
          if (spare_valid) begin
            assert (head_valid && after(expected, 1).band < bands);
            assert (spare_request[REQUEST_W-1-:AXI_ADDR_W-5] == block_of(after(expected, 1)));
            assert (spare_request[INFO_W+:4] == 4'd1);
          end
          // the walker's buffer and the other hold consecutive groups
          if (u_wdma.aw_active_q) begin
            assert (!u_wdma.ready_q[walker_buffer]);
            assert (u_wdma.aw_block_q == u_wdma.aw_line_block_q && u_wdma.aw_beats_left_q == 2'd2
                    && u_wdma.aw_segment_q == '0);
            assert (u_wdma.aw_line_block_q == u_wdma.buffer_base_q[walker_buffer]
                    + (AXI_ADDR_W - 5)'(u_wdma.aw_line_q) * (AXI_ADDR_W - 5)'(PITCH_BLOCKS));
            if (mask_of(walked_q)[u_wdma.aw_line_q]) begin
              assert (walker_expected.band == band_of(walked_q)
                      && walker_expected.line == first_line_of(walked_q)
                                                 + LINES_W'(u_wdma.aw_line_q));
            end else begin
              assert (walker_expected.band == band_of(walked_q) + 1'b1
                      && walker_expected.line == '0);
            end
          end else if (walked_q != total_groups) begin
            assert (walker_expected.band == band_of(walked_q)
                    && walker_expected.line == first_line_of(walked_q));
          end else begin
            assert (walker_expected.band == bands);
          end
          if (u_wdma.ready_q[!walker_buffer]) begin
            assert (u_wdma.aw_active_q || u_wdma.ready_q[walker_buffer]);
          end
          for (int buffer = 0; buffer < 2; buffer++) begin
            if (u_wdma.ready_q[buffer] || (u_wdma.aw_active_q && walker_buffer == buffer[0])) begin
              assert (buffer_group[buffer] < total_groups);
              assert (u_wdma.buffer_base_q[buffer] == block_of('{band: band_of(buffer_group[buffer]),
                                                                 line: first_line_of(buffer_group[buffer])}));
              assert (u_wdma.buffer_mask_q[buffer] == mask_of(buffer_group[buffer]));
              assert (u_wdma.buffer_segments_q[buffer] == 1'b1);
            end
          end
          // the group being received, its base address by shift and add, and its last copy
          if (u_wdma.multiply_active_q) begin
            assert (u_wdma.group_open_q && u_wdma.multiply_buffer_q == u_wdma.fill_buffer_q);
            assert (u_wdma.multiply_sum_q
                    + u_wdma.multiply_addend_q * (AXI_ADDR_W - 5)'(u_wdma.multiply_line_q)
                    == block_of('{band: band_of(opened_q - 4'd1),
                                  line: first_line_of(opened_q - 4'd1)}));
            assert (u_wdma.multiply_addend_q
                    == (AXI_ADDR_W - 5)'(PITCH_BLOCKS) << (first_line_of(opened_q - 4'd1) == '0 ? 0
                       : (u_wdma.multiply_line_q == 8'd4 ? 0 : u_wdma.multiply_line_q == 8'd2 ? 1
                          : u_wdma.multiply_line_q == 8'd1 ? 2 : 3)));
          end
          if (u_wdma.group_open_q) begin
            assert (opened_q != '0 && opened_q - 4'd1 < total_groups);
            assert (u_wdma.buffer_mask_q[u_wdma.fill_buffer_q] == mask_of(opened_q - 4'd1));
            if (!u_wdma.multiply_active_q) begin
              assert (u_wdma.buffer_base_q[u_wdma.fill_buffer_q]
                      == block_of('{band: band_of(opened_q - 4'd1),
                                    line: first_line_of(opened_q - 4'd1)}));
            end
          end
          if (u_wdma.copy_active_q) begin
            assert (u_wdma.copy_group_last_q && copy_group < total_groups);
            assert (u_wdma.buffer_base_q[u_wdma.copy_buffer_q]
                    == block_of('{band: band_of(copy_group), line: first_line_of(copy_group)}));
            assert (u_wdma.buffer_mask_q[u_wdma.copy_buffer_q] == mask_of(copy_group));
            assert (u_wdma.buffer_segments_q[u_wdma.copy_buffer_q] == 1'b1);
          end
          // the unit's input register and open group follow the depths sent
          assert (u_wdma.in_valid_s1 == sent_q.valid);
          if (sent_q.valid) begin
            assert (u_wdma.in_s1.depth == sent_q.depth && u_wdma.in_s1.band == sent_q.band
                    && u_wdma.in_s1.first_line == sent_q.first_line
                    && u_wdma.in_s1.line_mask == sent_q.line_mask
                    && u_wdma.in_s1.group_last == sent_q.group_last);
            assert (32'(sent_q.depth) == (depth_q == '0 ? BAND_SAMPLES - 1 : 32'(depth_q) - 1));
            assert (4'(sent_q.band) * 4'(groups) + 4'(sent_q.first_line / GROUP_LINES)
                    == fed_q - 4'd1);
          end
          assert (u_wdma.group_open_q == (depth_q >= 5'd2 || (depth_q == '0 && sent_q.valid)));
          // the buffer being filled follows the held groups
          assert (u_wdma.fill_buffer_q == (walker_buffer ^ fill_parity[0]));
          if (copy_pending) begin
            assert (u_wdma.copy_buffer_q == (walker_buffer ^ copy_parity[0]));
          end
        end
      end
    end
  end

endmodule
