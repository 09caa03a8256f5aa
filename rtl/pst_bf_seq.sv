// Beamformer job sequencer
//
// We walk the running job band by band, angle by angle and group by group. Window loads run one
// band and angle ahead into the free channel buffer half, the seed unit gets each group's command
// as soon as the group before it has started, and a group starts when its half is loaded, its
// setup is known, every lane is ready and the transpose and accumulator interlocks allow it. The
// first error or abort stops new loads and groups, and the completion is posted once every unit
// is idle.
module pst_bf_seq
  import pst_bf_pkg::bf_job_t;
  import pst_bf_pkg::bf_status_e;
  import pst_bf_pkg::bf_load_t;
  import pst_bf_pkg::bf_group_t;
  import pst_bf_pkg::bf_setup_t;
  import pst_bf_pkg::bf_lane_group_t;
  import pst_bf_pkg::bf_token_t;
  import pst_bf_pkg::bf_sum_token_t;
#(
    parameter int unsigned ELEMENTS = pst_bf_pkg::ELEMENTS,
    parameter int unsigned BAND_SAMPLES = pst_bf_pkg::BAND_SAMPLES,
    parameter int unsigned MAX_LINES = pst_bf_pkg::MAX_LINES,
    parameter int unsigned MAX_SAMPLES = pst_bf_pkg::MAX_SAMPLES,
    localparam int unsigned DIST_LANES =
        (ELEMENTS < pst_bf_pkg::DIST_GROUP_LANES) ? ELEMENTS : pst_bf_pkg::DIST_GROUP_LANES,
    localparam int unsigned DIST_GROUPS = (ELEMENTS + DIST_LANES - 1) / DIST_LANES
) (
    input logic clk,
    input logic rst_n,

    // Job
    // Only the frame sizes, the geometry and the angle table are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  bf_job_t    csr_unit_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       csr_unit_start,
    input  logic       csr_seq_abort,
    output logic       seq_unit_abort,
    output logic       seq_csr_aborting,
    output logic       seq_csr_done,
    output bf_status_e seq_csr_status,

    // Window loads
    output logic     seq_rdma_load_valid,
    input  logic     rdma_seq_load_ready,
    output bf_load_t seq_rdma_load,
    input  logic     rdma_seq_load_done,
    input  logic     rdma_seq_error,
    input  logic     rdma_seq_idle,

    // Group commands and setup
    output logic      seq_seed_group_valid,
    input  logic      seed_seq_group_ready,
    output bf_group_t seq_seed_group,
    input  logic      seed_seq_idle,
    input  logic      seed_seq_setup_valid,
    input  bf_setup_t seed_seq_setup,

    // Lanes and sum
    output logic                             seq_lane_next_valid,
    output bf_lane_group_t                   seq_lane_next,
    input  logic           [DIST_GROUPS-1:0] dist_seq_ready,
    output bf_token_t                        seq_lane_token,
    output bf_sum_token_t                    seq_sum_token,
    input  logic                             sum_seq_idle,

    // Write side
    input logic wdma_seq_credit,
    input logic wdma_seq_error,
    input logic wdma_seq_idle
);

  import pst_bf_pkg::*;

  localparam int unsigned BAND_SHIFT = $clog2(BAND_SAMPLES);
  localparam int unsigned SEGMENTS = BAND_SAMPLES / SEGMENT_SAMPLES;
  localparam int unsigned BANDS_W = $clog2(MAX_SAMPLES / BAND_SAMPLES + 1);
  localparam int unsigned GROUPS_W = $clog2(MAX_LINES / GROUP_LINES + 1);
  localparam int unsigned TOP_DEPTH_W = Z0_W + 2;
  localparam int unsigned X_LAST_W = X0_W + 2;
  localparam int unsigned SPAN_W = LINES_W + LINE_PITCH_W;
  localparam int unsigned QUIET_CYCLES = 16 + DIST_LATENCY;
  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);
  localparam int unsigned IDLE_HOLD = 4;
  localparam int unsigned IDLE_W = $clog2(IDLE_HOLD + 1);
  localparam int unsigned READY_GUARD = DIST_LATENCY + READY_LATENCY + 7;
  localparam int unsigned GUARD_W = $clog2(READY_GUARD + 1);
  localparam int unsigned ANGLE_WAIT_W = $clog2(ANGLE_MIN_CYCLES);
  localparam int unsigned CREDITS = 2;
  localparam int unsigned CREDIT_W = 3;
  localparam int unsigned PREPARE_CYCLES = 2;
  localparam logic [TOP_DEPTH_W-1:0] BAND_DEPTH_STEP = TOP_DEPTH_W'(32 * BAND_SAMPLES);
  localparam logic [T_STEP_W-1:0] T_STEP_OFFSET = T_STEP_W'(4096);

  // One group as the sequencer tracks it from its command to its start
  typedef struct packed {
    logic [BAND_W-1:0]      band;
    logic [GROUP_W-1:0]     group;
    logic [LINES_W-1:0]     first_line;
    logic [GROUP_LINES-1:0] line_mask;
    logic                   half;
    logic [DEPTH_W-1:0]     length_minus1;
    logic [T_STEP_W-1:0]    t_step;
    logic                   acc_read;
    logic                   acc_write;
    logic                   acc_output;
    logic                   angle_wait;
    logic                   load_last;
    logic                   job_last;
  } seq_group_t;

  // Job constants
  logic                                              running_q;
  logic           [PREPARE_CYCLES-1:0]               prepare_q;
  logic           [ ANGLE_INDEX_W-1:0]               last_angle_q;
  logic           [      GROUPS_W-1:0]               last_group_q;
  logic           [   GROUP_LINES-1:0]               last_group_mask_q;
  logic           [       BANDS_W-1:0]               last_band_q;
  logic           [       DEPTH_W-1:0]               last_band_length_minus1_q;
  logic           [        SPAN_W-1:0]               line_span_q;
  logic signed    [      X_LAST_W-1:0]               x_last_q;
  logic           [     SAMPLES_W-1:0]               band_count;
  logic           [     SAMPLES_W-1:0]               last_sample;
  logic           [       LINES_W-1:0]               group_count;

  // Errors, abort and completion
  logic                                              error_event;
  logic                                              responses_done;
  logic                                              aborting_q;
  bf_status_e                                        status_q;
  logic                                              tokens_done_q;
  logic           [       QUIET_W-1:0]               quiet_q;
  logic           [        IDLE_W-1:0]               idle_count_q;
  logic                                              units_idle;
  logic                                              done_go;
  logic                                              seq_csr_done_q;
  bf_status_e                                        seq_csr_status_q;

  // Window loads and halves
  logic                                              load_halt;
  logic                                              release_start;
  logic           [               1:0]               half_loaded;
  logic signed    [               1:0][ INDEX_W-1:0] half_window;

  // Group commands
  logic           [       BANDS_W-1:0]               command_band_q;
  logic           [ ANGLE_INDEX_W-1:0]               command_angle_q;
  logic           [      GROUPS_W-1:0]               command_group_q;
  logic                                              command_half_q;
  logic           [   TOP_DEPTH_W-1:0]               command_top_q;
  logic                                              command_more_q;
  logic                                              command_raise;
  logic                                              command_take;
  logic                                              command_group_last;
  logic                                              command_angle_last;
  logic                                              command_band_last;
  seq_group_t                                        command_info_q;
  logic                                              seq_seed_group_valid_q;
  bf_group_t                                         seq_seed_group_q;

  // Next group
  seq_group_t                                        next_q;
  logic                                              next_held_q;
  logic                                              setup_captured_q;
  logic                                              setup_biased_q;
  logic                                              setup_known_q;
  bf_setup_t                                         setup_q;
  logic           [ BAND_SEGMENTS-1:0][ RECIP_W-1:0] recip_masked;
  logic signed    [   GROUP_LINES-1:0][TX_ACC_W-1:0] tx_biased_q;
  logic signed    [   GROUP_LINES-1:0][TX_ACC_W-1:0] tx_second_q;
  logic signed    [   GROUP_LINES-1:0][ DELAY_W-1:0] tx_first;
  logic                                              next_raise;
  logic                                              seq_lane_next_valid_q;
  bf_lane_group_t                                    seq_lane_next_q;

  // Group start
  logic           [   DIST_GROUPS-1:0]               ready_group_q;
  logic                                              ready_all_q;
  logic           [       GUARD_W-1:0]               ready_guard_q;
  logic           [      CREDIT_W-1:0]               credit_q;
  logic           [  ANGLE_WAIT_W-1:0]               angle_wait_q;
  logic                                              start_go;
  logic                                              start_q;
  logic                                              run_half_q;
  logic                                              run_load_last_q;
  logic                                              run_job_last_q;
  logic                                              token_running;
  logic                                              token_last_issue;

  // Job constants
  // The size arithmetic below uses a power-of-two band length.
  assign band_count  = (csr_unit_job.samples + SAMPLES_W'(BAND_SAMPLES - 1)) >> BAND_SHIFT;
  assign last_sample = csr_unit_job.samples - 1'b1;
  assign group_count = (csr_unit_job.lines + LINES_W'(GROUP_LINES - 1)) >> 2;

  always_ff @(posedge clk) begin
    if (csr_unit_start) begin
      last_angle_q <= ANGLE_INDEX_W'(csr_unit_job.angles - 1'b1);
      last_group_q <= GROUPS_W'(group_count - 1'b1);
      last_band_q <= BANDS_W'(band_count - 1'b1);
      last_band_length_minus1_q <= DEPTH_W'(last_sample & SAMPLES_W'(BAND_SAMPLES - 1));
      line_span_q <= SPAN_W'(csr_unit_job.lines - 1'b1) * SPAN_W'(csr_unit_job.geometry.line_pitch);
      unique case (csr_unit_job.lines[1:0])
        2'd1:    last_group_mask_q <= 4'b0001;
        2'd2:    last_group_mask_q <= 4'b0011;
        2'd3:    last_group_mask_q <= 4'b0111;
        default: last_group_mask_q <= 4'b1111;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (prepare_q[0]) begin
      x_last_q <= X_LAST_W'(csr_unit_job.geometry.x0) + $signed(X_LAST_W'(line_span_q));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prepare_q <= '0;
    end else begin
      prepare_q <= {prepare_q[PREPARE_CYCLES-2:0], csr_unit_start};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (csr_unit_start || done_go) begin
      running_q <= csr_unit_start;
    end
  end

  // Errors and abort
  // The read and write units raise their error pulses in the cycle after the response's handshake,
  // and a software abort arrives in the cycle after its setup phase. Requests that met at the ports
  // therefore meet here too, and the status takes the read error, the write error and the abort in
  // that order.
  //
  // The job's last write response has been taken once every token is out and the sum and write
  // units are idle. The write unit counts that response from its handshake, which makes this hold
  // when an abort written in the same cycle arrives, and we ignore the abort from then on. A write
  // error carried by that response is reported later and still counts.
  assign responses_done = tokens_done_q && sum_seq_idle && wdma_seq_idle;
  assign error_event = running_q && !aborting_q && !done_go
                    && (rdma_seq_error || wdma_seq_error || (csr_seq_abort && !responses_done));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborting_q <= 1'b0;
    end else if (csr_unit_start || error_event || seq_csr_done_q) begin
      aborting_q <= error_event;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= STATUS_DONE;
    end else if (csr_unit_start || error_event) begin
      if (csr_unit_start) begin
        status_q <= STATUS_DONE;
      end else if (rdma_seq_error) begin
        status_q <= STATUS_READ_ERROR;
      end else if (wdma_seq_error) begin
        status_q <= STATUS_WRITE_ERROR;
      end else begin
        status_q <= STATUS_ABORTED;
      end
    end
  end

  // Completion
  assign units_idle = sum_seq_idle && wdma_seq_idle && rdma_seq_idle && seed_seq_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_count_q <= '0;
    end else if (csr_unit_start || !units_idle) begin
      idle_count_q <= '0;
    end else if (idle_count_q != IDLE_W'(IDLE_HOLD)) begin
      idle_count_q <= idle_count_q + 1'b1;
    end
  end

  // The lanes fetch a group's first words as soon as it is offered, so the quiet count also
  // restarts while a group is offered. An abort that withdraws it then posts the completion only
  // after those words are back, because the next job's start clears the lanes' reads in flight.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else if (csr_unit_start || start_q || token_running || seq_lane_next_valid_q) begin
      quiet_q <= '0;
    end else if (quiet_q != QUIET_W'(QUIET_CYCLES)) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tokens_done_q <= 1'b0;
    end else if (csr_unit_start || (token_last_issue && run_job_last_q)) begin
      tokens_done_q <= !csr_unit_start;
    end
  end

  // Units can still show the idle of the previous job in the first cycles after the start, so the
  // idle count restarts there. Holding idle for a few cycles also covers a handover between two
  // units whose idle flags settle a cycle apart.
  assign done_go = running_q && (tokens_done_q || aborting_q) && !start_q && !token_running
                && quiet_q == QUIET_W'(QUIET_CYCLES) && idle_count_q == IDLE_W'(IDLE_HOLD)
                && units_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_csr_done_q   <= 1'b0;
      seq_csr_status_q <= STATUS_DONE;
    end else begin
      seq_csr_done_q <= done_go;
      if (done_go) begin
        seq_csr_status_q <= status_q;
      end
    end
  end

  // Window loads and halves
  assign release_start = token_last_issue && run_load_last_q;
  assign load_halt     = error_event || aborting_q;

  pst_bf_seq_load #(
      .BAND_SAMPLES(BAND_SAMPLES),
      .BANDS_W     (BANDS_W),
      .TOP_DEPTH_W (TOP_DEPTH_W),
      .X_LAST_W    (X_LAST_W)
  ) u_load (
      .clk              (clk),
      .rst_n            (rst_n),
      .load_clear       (csr_unit_start),
      .load_begin       (prepare_q[PREPARE_CYCLES-1]),
      .load_halt        (load_halt),
      .load_angle_table (csr_unit_job.angle_table),
      .load_x_first     (csr_unit_job.geometry.x0),
      .load_x_last      (x_last_q),
      .load_top_first   (TOP_DEPTH_W'(csr_unit_job.geometry.z0)),
      .load_last_angle  (last_angle_q),
      .load_last_band   (last_band_q),
      .load_release     (release_start),
      .load_release_half(run_half_q),
      .load_valid       (seq_rdma_load_valid),
      .load_ready       (rdma_seq_load_ready),
      .load_request     (seq_rdma_load),
      .load_done        (rdma_seq_load_done),
      .half_loaded      (half_loaded),
      .half_window      (half_window)
  );

  // Group commands
  assign command_group_last = command_group_q == last_group_q;
  assign command_angle_last = command_angle_q == last_angle_q;
  assign command_band_last = command_band_q == last_band_q;
  assign command_raise = command_more_q && !aborting_q && !error_event
                      && (prepare_q[PREPARE_CYCLES-1] || start_q);
  assign command_take = seq_seed_group_valid_q && seed_seq_group_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_more_q <= 1'b0;
    end else if (csr_unit_start || command_take) begin
      command_more_q <= csr_unit_start || !command_info_q.job_last;
    end
  end

  always_ff @(posedge clk) begin
    if (csr_unit_start) begin
      command_band_q  <= '0;
      command_angle_q <= '0;
      command_group_q <= '0;
      command_half_q  <= 1'b0;
      command_top_q   <= TOP_DEPTH_W'(csr_unit_job.geometry.z0);
    end else if (command_take) begin
      if (!command_group_last) begin
        command_group_q <= command_group_q + 1'b1;
      end else begin
        command_group_q <= '0;
        command_half_q  <= !command_half_q;
        if (!command_angle_last) begin
          command_angle_q <= command_angle_q + 1'b1;
        end else begin
          command_angle_q <= '0;
          command_band_q  <= command_band_q + 1'b1;
          command_top_q   <= command_top_q + BAND_DEPTH_STEP;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_seed_group_valid_q <= 1'b0;
    end else if (csr_unit_start || command_take || error_event || aborting_q) begin
      seq_seed_group_valid_q <= 1'b0;
    end else if (command_raise) begin
      seq_seed_group_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (command_raise) begin
      command_info_q.band <= BAND_W'(command_band_q);
      command_info_q.group <= GROUP_W'(command_group_q);
      command_info_q.first_line <= LINES_W'({command_group_q, 2'b00});
      command_info_q.line_mask <= command_group_last ? last_group_mask_q : '1;
      command_info_q.half <= command_half_q;
      command_info_q.length_minus1 <= command_band_last ? last_band_length_minus1_q
                                                        : DEPTH_W'(BAND_SAMPLES - 1);
      command_info_q.t_step <= {command_top_q, 8'b0} + T_STEP_OFFSET;
      command_info_q.acc_read <= command_angle_q != '0;
      command_info_q.acc_write <= !command_angle_last;
      command_info_q.acc_output <= command_angle_last;
      command_info_q.angle_wait <= command_group_q == '0 && command_angle_q != '0;
      command_info_q.load_last <= command_group_last;
      command_info_q.job_last <= command_group_last && command_angle_last && command_band_last;
    end
  end

  always_ff @(posedge clk) begin
    if (command_raise) begin
      seq_seed_group_q.band       <= BAND_W'(command_band_q);
      seq_seed_group_q.angle      <= command_angle_q;
      seq_seed_group_q.first_line <= LINES_W'({command_group_q, 2'b00});
      seq_seed_group_q.line_mask  <= command_group_last ? last_group_mask_q : '1;
    end
  end

  // Next group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_held_q <= 1'b0;
    end else if (csr_unit_start || command_take || start_q) begin
      next_held_q <= command_take;
    end
  end

  always_ff @(posedge clk) begin
    if (command_take) begin
      next_q <= command_info_q;
    end
  end

  // Setup: capture, bias, then the first TX and the accumulators one depth on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_captured_q <= 1'b0;
      setup_biased_q   <= 1'b0;
      setup_known_q    <= 1'b0;
    end else if (csr_unit_start || start_q) begin
      setup_captured_q <= 1'b0;
      setup_biased_q   <= 1'b0;
      setup_known_q    <= 1'b0;
    end else begin
      setup_captured_q <= seed_seq_setup_valid;
      setup_biased_q   <= setup_captured_q;
      if (setup_biased_q) begin
        setup_known_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seed_seq_setup_valid) begin
      setup_q <= seed_seq_setup;
    end
  end

  always_ff @(posedge clk) begin
    if (setup_captured_q) begin
      for (int line = 0; line < GROUP_LINES; line++) begin
        tx_biased_q[line] <= setup_q.tx_acc[line] + TX_ACC_W'(1 << (TX_ACC_FRAC - 1));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (setup_biased_q) begin
      for (int line = 0; line < GROUP_LINES; line++) begin
        tx_second_q[line] <= tx_biased_q[line] + setup_q.tx_step;
      end
    end
  end

  for (genvar line = 0; line < GROUP_LINES; line++) begin : g_tx_first
    assign tx_first[line] = DELAY_W'(tx_biased_q[line] >>> TX_ACC_FRAC);
  end

  // Segments past the end of a short band read as zero
  for (genvar segment = 0; segment < BAND_SEGMENTS; segment++) begin : g_recip
    if (segment == 0) begin : g_first
      assign recip_masked[segment] = setup_q.recip[segment];
    end else if (segment < SEGMENTS) begin : g_used
      assign recip_masked[segment] = (DEPTH_W'(segment) <= (next_q.length_minus1 >> 4))
                                   ? setup_q.recip[segment] : '0;
    end else begin : g_unused
      assign recip_masked[segment] = '0;
    end
  end

  // A group held when the job stopped stays held after its completion, so the raise also needs a
  // running job. Offered then, the lanes would fetch its words into the next job's start.
  assign next_raise = running_q && next_held_q && setup_known_q && half_loaded[next_q.half]
                   && !seq_lane_next_valid_q && !start_q && !aborting_q && !error_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_lane_next_valid_q <= 1'b0;
    end else if (csr_unit_start || start_q || error_event || aborting_q) begin
      seq_lane_next_valid_q <= 1'b0;
    end else if (next_raise) begin
      seq_lane_next_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (next_raise) begin
      seq_lane_next_q.half         <= next_q.half;
      seq_lane_next_q.window_start <= half_window[next_q.half];
      seq_lane_next_q.line_mask    <= next_q.line_mask;
      seq_lane_next_q.tx_first     <= tx_first;
      seq_lane_next_q.recip_first  <= recip_masked[0];
    end
  end

  // Lane ready reduction
  // Each group has ANDed its lanes already. Its bit crosses the array into a flop of its own.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_group_q <= '0;
      ready_all_q   <= 1'b0;
    end else begin
      ready_group_q <= dist_seq_ready;
      ready_all_q   <= &ready_group_q;
    end
  end

  // The reduction still shows the ready of the group just started, or of the previous job, for a
  // few cycles. The lanes see the start DIST_LATENCY + 1 cycles after start_q and drop their ready
  // a cycle later, and the reduction takes READY_LATENCY + 2 more, so the guard covers that and
  // keeps four cycles of margin.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_guard_q <= '0;
    end else if (csr_unit_start || start_q) begin
      ready_guard_q <= GUARD_W'(READY_GUARD);
    end else if (ready_guard_q != '0) begin
      ready_guard_q <= ready_guard_q - 1'b1;
    end
  end

  // Transpose credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else if (csr_unit_start) begin
      credit_q <= CREDIT_W'(CREDITS);
    end else begin
      credit_q <= credit_q + CREDIT_W'(wdma_seq_credit) - CREDIT_W'(start_q && next_q.acc_output);
    end
  end

  // Accumulator interlock between the first groups of two angles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_wait_q <= '0;
    end else if (csr_unit_start) begin
      angle_wait_q <= '0;
    end else if (start_q && next_q.group == '0) begin
      angle_wait_q <= ANGLE_WAIT_W'(ANGLE_MIN_CYCLES - 2);
    end else if (angle_wait_q != '0) begin
      angle_wait_q <= angle_wait_q - 1'b1;
    end
  end

  // Group start
  // The start is decided a cycle ahead from flops only and registered, so the first token follows
  // the last token of the group before it with no gap.
  assign start_go = running_q && next_held_q && seq_lane_next_valid_q && ready_all_q
                 && ready_guard_q == '0 && !start_q && !aborting_q && !error_event
                 && (!token_running || token_last_issue)
                 && (!next_q.acc_output || credit_q != '0)
                 && (!next_q.angle_wait || angle_wait_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else if (csr_unit_start) begin
      start_q <= 1'b0;
    end else begin
      start_q <= start_go;
    end
  end

  always_ff @(posedge clk) begin
    if (start_q) begin
      run_half_q      <= next_q.half;
      run_load_last_q <= next_q.load_last;
      run_job_last_q  <= next_q.job_last;
    end
  end

  pst_bf_seq_token u_token (
      .clk                (clk),
      .rst_n              (rst_n),
      .token_clear        (csr_unit_start),
      .group_start        (start_q),
      .group_line_mask    (next_q.line_mask),
      .group_index        (next_q.group),
      .group_first_line   (next_q.first_line),
      .group_band         (next_q.band),
      .group_acc_read     (next_q.acc_read),
      .group_acc_write    (next_q.acc_write),
      .group_acc_output   (next_q.acc_output),
      .group_length_minus1(next_q.length_minus1),
      .group_t_step       (next_q.t_step),
      .group_tx_first     (tx_first),
      .group_tx_second    (tx_second_q),
      .group_tx_step      (setup_q.tx_step),
      .group_recip        (recip_masked),
      .token_lane         (seq_lane_token),
      .token_sum          (seq_sum_token),
      .token_running      (token_running),
      .token_last_issue   (token_last_issue)
  );

  // Outputs
  assign seq_unit_abort       = aborting_q;
  assign seq_csr_aborting     = aborting_q || error_event;
  assign seq_csr_done         = seq_csr_done_q;
  assign seq_csr_status       = seq_csr_status_q;
  assign seq_seed_group_valid = seq_seed_group_valid_q;
  assign seq_seed_group       = seq_seed_group_q;
  assign seq_lane_next_valid  = seq_lane_next_valid_q;
  assign seq_lane_next        = seq_lane_next_q;

endmodule
