// Proof harness of the channel buffer halves of pst_bf_seq
//
// The harness plays every unit around the sequencer for one job. Loads are taken whenever the read
// side is ready and are done in order after any number of cycles. Seeds, setups, lane ready,
// credits, idle flags, errors, aborts and every data field are free. One lane stands for the
// array. It may read a half from any cycle in which the sequencer shows a descriptor or a token of
// a group on that half until LANE_TAIL cycles later. We bound a lane's last word request of a group
// by the last stage of its token pipeline, LANE_LATENCY - 1 stages after the distribution stage,
// and the read then takes CHBUF_READ_LATENCY. The lane drops that request when the token leaves
// stage 9, so the bound holds for any lane that releases a bank within its pipeline. A fill runs
// from the load handshake to its done.
module formal_bf_half
  import pst_bf_pkg::CHBUF_READ_LATENCY;
  import pst_bf_pkg::DIST_LATENCY;
  import pst_bf_pkg::DIST_GROUP_LANES;
  import pst_bf_pkg::GROUP_LINES;
  import pst_bf_pkg::LANE_LATENCY;
  import pst_bf_pkg::bf_job_t;
  import pst_bf_pkg::bf_status_e;
  import pst_bf_pkg::bf_load_t;
  import pst_bf_pkg::bf_group_t;
  import pst_bf_pkg::bf_setup_t;
  import pst_bf_pkg::bf_lane_group_t;
  import pst_bf_pkg::bf_token_t;
  import pst_bf_pkg::bf_sum_token_t;
#(
    parameter int unsigned ELEMENTS = 4,
    parameter int unsigned BAND_SAMPLES = 16,
    parameter int unsigned MAX_LINES = 8,
    parameter int unsigned MAX_SAMPLES = 32,
    parameter int unsigned MAX_JOB_ANGLES = 2,
    localparam int unsigned DIST_GROUPS = (ELEMENTS + DIST_GROUP_LANES - 1) / DIST_GROUP_LANES
) (
    input logic                        clk,
    input bf_job_t                     any_job,
    input logic                        any_start,
    input logic                        any_abort,
    input logic                        any_load_ready,
    input logic                        any_load_done,
    input logic                        any_rdma_error,
    input logic                        any_rdma_idle,
    input logic                        any_group_ready,
    input logic                        any_seed_idle,
    input logic                        any_setup_valid,
    input bf_setup_t                   any_setup,
    input logic      [DIST_GROUPS-1:0] any_lane_ready,
    input logic                        any_sum_idle,
    input logic                        any_credit,
    input logic                        any_wdma_error,
    input logic                        any_wdma_idle
);

  localparam int unsigned LANE_TAIL = DIST_LATENCY + LANE_LATENCY - 1 + CHBUF_READ_LATENCY;
  localparam int unsigned HALF_RELEASE = 16 + DIST_LATENCY;
  localparam int unsigned READER_W = $clog2(LANE_TAIL + 1);
  localparam int unsigned AGE_W = $clog2(HALF_RELEASE + 1);
  localparam int unsigned COUNT_W = $clog2(BAND_SAMPLES + 1);

  // The lane window ends this many cycles before the released half goes free. A window that
  // reaches the release leaves a negative margin, and elaboration then stops with its length
  // rather than the induction failing at a helper.
  localparam int READ_MARGIN = int'(HALF_RELEASE) - 2 - int'(LANE_TAIL);

  if (READ_MARGIN < 0) begin : g_window_check
    $error("formal_bf_half: a lane read window of %0d cycles must end %0d cycles after the token",
           LANE_TAIL, HALF_RELEASE - 2);
  end

  // State codes of the sequencer's load walk
  localparam logic [2:0] LOAD_IDLE = 3'd0;
  localparam logic [2:0] LOAD_WAIT = 3'd4;
  localparam logic [2:0] LOAD_ISSUE = 3'd5;
  localparam logic [pst_bf_pkg::DEPTH_W-1:0] LENGTH_MINUS1 = pst_bf_pkg::DEPTH_W'(BAND_SAMPLES - 1);

  logic           rst_n;
  bf_job_t        csr_unit_job;
  logic           csr_unit_start;
  logic           seq_unit_abort;
  logic           seq_csr_done;
  bf_status_e     seq_csr_status;
  logic           seq_rdma_load_valid;
  logic           rdma_seq_load_ready;
  bf_load_t       seq_rdma_load;
  logic           rdma_seq_load_done;
  logic           seq_seed_group_valid;
  bf_group_t      seq_seed_group;
  logic           seq_lane_next_valid;
  bf_lane_group_t seq_lane_next;
  bf_token_t      seq_lane_token;
  bf_sum_token_t  seq_sum_token;

  pst_bf_seq #(
      .ELEMENTS    (ELEMENTS),
      .BAND_SAMPLES(BAND_SAMPLES),
      .MAX_LINES   (MAX_LINES),
      .MAX_SAMPLES (MAX_SAMPLES)
  ) u_seq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr_unit_job        (csr_unit_job),
      .csr_unit_start      (csr_unit_start),
      .csr_seq_abort       (any_abort),
      .seq_unit_abort      (seq_unit_abort),
      .seq_csr_done        (seq_csr_done),
      .seq_csr_status      (seq_csr_status),
      .seq_rdma_load_valid (seq_rdma_load_valid),
      .rdma_seq_load_ready (rdma_seq_load_ready),
      .seq_rdma_load       (seq_rdma_load),
      .rdma_seq_load_done  (rdma_seq_load_done),
      .rdma_seq_error      (any_rdma_error),
      .rdma_seq_idle       (any_rdma_idle),
      .seq_seed_group_valid(seq_seed_group_valid),
      .seed_seq_group_ready(any_group_ready),
      .seq_seed_group      (seq_seed_group),
      .seed_seq_idle       (any_seed_idle),
      .seed_seq_setup_valid(any_setup_valid),
      .seed_seq_setup      (any_setup),
      .seq_lane_next_valid (seq_lane_next_valid),
      .seq_lane_next       (seq_lane_next),
      .dist_seq_ready      (any_lane_ready),
      .seq_lane_token      (seq_lane_token),
      .seq_sum_token       (seq_sum_token),
      .sum_seq_idle        (any_sum_idle),
      .wdma_seq_credit     (any_credit),
      .wdma_seq_error      (any_wdma_error),
      .wdma_seq_idle       (any_wdma_idle)
  );

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // One small job, held by the register unit while it runs
  logic    started_q;
  bf_job_t job_q;

  assign csr_unit_start = any_start && !init_q && !started_q;
  assign csr_unit_job   = started_q ? job_q : any_job;

  always_ff @(posedge clk) begin
    if (init_q) begin
      started_q <= 1'b0;
    end else if (csr_unit_start) begin
      started_q <= 1'b1;
      job_q     <= any_job;
    end
  end

  always_comb begin
    if (csr_unit_start) begin
      assume (any_job.lines >= 8'd1 && 32'(any_job.lines) <= MAX_LINES);
      assume (any_job.samples >= 12'd16 && any_job.samples[3:0] == '0
              && 32'(any_job.samples) <= MAX_SAMPLES);
      assume (any_job.angles >= 4'd1 && 32'(any_job.angles) <= MAX_JOB_ANGLES);
    end
  end

  // Read side: loads in order, each done after any number of cycles
  logic [1:0] loads_open_q;
  logic       done_half_q;
  logic       load_take;
  logic [1:0] fill_q;

  assign rdma_seq_load_ready = any_load_ready;
  assign load_take           = seq_rdma_load_valid && rdma_seq_load_ready;
  assign rdma_seq_load_done  = any_load_done && loads_open_q != '0;

  always_ff @(posedge clk) begin
    if (init_q) begin
      loads_open_q <= '0;
      done_half_q  <= 1'b0;
      fill_q       <= '0;
    end else begin
      loads_open_q <= loads_open_q + 2'(load_take) - 2'(rdma_seq_load_done);
      if (csr_unit_start) begin
        done_half_q <= 1'b0;
      end else if (rdma_seq_load_done) begin
        done_half_q         <= !done_half_q;
        fill_q[done_half_q] <= 1'b0;
      end
      if (load_take) begin
        fill_q[seq_rdma_load.half] <= 1'b1;
      end
    end
  end

  // Lane reads
  logic                     descriptor_half_q;
  logic                     token_half_q;
  logic                     group_half;
  logic [1:0]               lane_use;
  logic [1:0][READER_W-1:0] reader_q;

  assign group_half = seq_lane_token.first ? descriptor_half_q : token_half_q;

  always_ff @(posedge clk) begin
    if (seq_lane_next_valid) begin
      descriptor_half_q <= seq_lane_next.half;
    end
    if (seq_lane_token.valid) begin
      token_half_q <= group_half;
    end
  end

  for (genvar half = 0; half < 2; half++) begin : g_lane
    assign lane_use[half] = (seq_lane_next_valid && seq_lane_next.half == 1'(half))
                         || (seq_lane_token.valid && group_half == 1'(half));

    always_ff @(posedge clk) begin
      if (init_q) begin
        reader_q[half] <= '0;
      end else if (lane_use[half]) begin
        reader_q[half] <= READER_W'(LANE_TAIL);
      end else if (reader_q[half] != '0) begin
        reader_q[half] <= reader_q[half] - 1'b1;
      end
    end
  end

  // Groups started in the job
  logic group_started_q;

  always_ff @(posedge clk) begin
    if (init_q) begin
      group_started_q <= 1'b0;
    end else if (u_seq.start_q) begin
      group_started_q <= 1'b1;
    end
  end

  // Sequencer state for the helpers
  logic [1:0] half_free;
  logic [1:0] half_loaded;
  logic [1:0] half_releasing;
  logic       run_half;
  logic       token_running;

  assign half_free      = u_seq.u_load.half_free_q;
  assign half_loaded    = u_seq.u_load.half_loaded_q;
  assign half_releasing = u_seq.u_load.half_releasing_q;
  assign run_half       = u_seq.run_half_q;
  assign token_running  = u_seq.u_token.running_q;

  // Cycles since the last token of a group on each half
  logic [1:0]            token_seen_q;
  logic [1:0][AGE_W-1:0] token_age_q;

  for (genvar half = 0; half < 2; half++) begin : g_age
    always_ff @(posedge clk) begin
      if (init_q) begin
        token_seen_q[half] <= 1'b0;
        token_age_q[half]  <= '0;
      end else if (seq_lane_token.valid && group_half == 1'(half)) begin
        token_seen_q[half] <= 1'b1;
        token_age_q[half]  <= AGE_W'(1);
      end else if (token_age_q[half] != '1) begin
        token_age_q[half] <= token_age_q[half] + 1'b1;
      end
    end
  end

  // Cycles since the last token of a half's last group, until that half's next load is offered
  logic [1:0]            release_pending_q;
  logic [1:0][AGE_W-1:0] release_age_q;

  for (genvar half = 0; half < 2; half++) begin : g_release
    always_ff @(posedge clk) begin
      if (init_q || csr_unit_start
          || (u_seq.u_load.load_issue && u_seq.u_load.load_half_q == 1'(half))) begin
        release_pending_q[half] <= 1'b0;
        release_age_q[half]     <= '0;
      end else if (u_seq.release_start && run_half == 1'(half)) begin
        release_pending_q[half] <= 1'b1;
        release_age_q[half]     <= '0;
      end else if (release_age_q[half] != '1) begin
        release_age_q[half] <= release_age_q[half] + 1'b1;
      end
    end
  end

  // Refills reached
  logic [1:0] loads_taken_q;

  always_ff @(posedge clk) begin
    if (init_q) begin
      loads_taken_q <= '0;
    end else if (load_take && loads_taken_q != '1) begin
      loads_taken_q <= loads_taken_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (load_take && loads_taken_q == 2'd2
             && 32'(token_age_q[seq_rdma_load.half]) == HALF_RELEASE);
    end
  end

  // Tokens of the group under way
  logic               group_open_q;
  logic [COUNT_W-1:0] token_count_q;
  logic [COUNT_W-1:0] token_index;

  assign token_index = seq_lane_token.first ? COUNT_W'(1) : token_count_q + 1'b1;

  always_ff @(posedge clk) begin
    if (init_q) begin
      group_open_q  <= 1'b0;
      token_count_q <= '0;
    end else begin
      group_open_q <= seq_lane_token.valid && !seq_lane_token.last;
      if (seq_lane_token.valid) begin
        token_count_q <= token_index;
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      // a group's tokens come back to back, one per depth of the band
      if (group_open_q) begin
        assert (seq_lane_token.valid && !seq_lane_token.first);
      end
      if (seq_lane_token.valid && seq_lane_token.last) begin
        assert (32'(token_index) == BAND_SAMPLES);
      end
      for (int half = 0; half < 2; half++) begin
        // a load of a half is offered only after the release time since its last token
        if (seq_rdma_load_valid && seq_rdma_load.half == 1'(half) && token_seen_q[half]) begin
          assert (32'(token_age_q[half]) >= HALF_RELEASE);
        end
        // a load waiting for a released half is offered at the release time after the last token
        if (release_pending_q[half] && 32'(release_age_q[half]) >= HALF_RELEASE - 1
            && u_seq.u_load.load_state_q == LOAD_WAIT && u_seq.u_load.load_half_q == 1'(half)
            && !u_seq.load_halt) begin
          assert (u_seq.u_load.load_issue);
        end
        // no read of a half in flight at any cycle of its fill
        if (fill_q[half] || (load_take && seq_rdma_load.half == 1'(half))) begin
          assert (reader_q[half] == '0 && !lane_use[half]);
        end
      end
      // no lane read of the job in flight when its completion is posted, even of a group that was
      // withdrawn when the job stopped
      if (seq_csr_done) begin
        assert (reader_q == '0 && lane_use == '0);
      end
    end
  end

  // Helper invariants for the induction
  always_comb begin
    if (rst_n) begin
      // the read side's queue of loads
      assert (done_half_q == u_seq.u_load.done_half_q && (started_q || !done_half_q));
      assert (loads_open_q <= 2'd2);
      assert (32'(loads_open_q) == 32'(fill_q[0]) + 32'(fill_q[1]));
      if (loads_open_q == 2'd1) begin
        assert (fill_q[done_half_q] && !fill_q[!done_half_q]);
      end
      assert (!started_q || u_seq.u_load.load_half_q == (done_half_q ^ loads_open_q[0]));
      assert (seq_rdma_load_valid == (u_seq.u_load.load_state_q == LOAD_ISSUE));
      if (seq_rdma_load_valid) begin
        assert (seq_rdma_load.half == u_seq.u_load.load_half_q);
        assert (loads_open_q != 2'd2 && !fill_q[seq_rdma_load.half]);
      end
      for (int half = 0; half < 2; half++) begin
        // a half is free, filling, loaded or releasing, one at a time
        assert (32'(half_free[half]) + 32'(fill_q[half] || (seq_rdma_load_valid
                && seq_rdma_load.half == 1'(half))) + 32'(half_loaded[half])
                + 32'(half_releasing[half]) <= 1);
        if (half_free[half]) begin
          assert (reader_q[half] == '0 && !lane_use[half]);
          assert (!token_seen_q[half] || 32'(token_age_q[half]) >= HALF_RELEASE - 1);
        end
        if ((fill_q[half] || (seq_rdma_load_valid && seq_rdma_load.half == 1'(half)))
            && token_seen_q[half]) begin
          assert (32'(token_age_q[half]) >= HALF_RELEASE);
        end
        if (half_releasing[half]) begin
          assert (release_pending_q[half] && 32'(release_age_q[half])
                  + 32'(u_seq.u_load.half_release_count_q[half]) == HALF_RELEASE - 1);
        end
        if (release_pending_q[half] && !half_releasing[half]) begin
          assert (half_free[half] && 32'(release_age_q[half]) >= HALF_RELEASE - 1);
        end
        if (half_releasing[half] && 32'(u_seq.u_load.half_release_count_q[half]) != HALF_RELEASE - 1)
        begin
          assert (32'(token_age_q[half]) + 32'(u_seq.u_load.half_release_count_q[half])
                  == HALF_RELEASE - 1 && token_seen_q[half]);
        end
        if (half_releasing[half]) begin
          assert (reader_q[half] == '0 || 32'(reader_q[half]) + 32'(READ_MARGIN)
                  <= 32'(u_seq.u_load.half_release_count_q[half]));
          assert (u_seq.u_load.half_release_count_q[half] != '0);
          if (lane_use[half]) begin
            assert (32'(u_seq.u_load.half_release_count_q[half]) == HALF_RELEASE - 1
                    && seq_lane_token.valid && seq_lane_token.last
                    && !(seq_lane_next_valid && seq_lane_next.half == 1'(half)));
          end
        end
        if (!half_loaded[half] && !half_releasing[half]) begin
          assert (reader_q[half] == '0 && !lane_use[half]);
        end
      end
      // nothing before the job, and 16-sample groups in it
      if (!started_q) begin
        assert (!u_seq.running_q && !token_running && !u_seq.next_held_q
                && !u_seq.seq_seed_group_valid_q && !seq_lane_next_valid && !u_seq.start_q
                && !seq_lane_token.valid && half_free == '0 && half_loaded == '0
                && half_releasing == '0 && !seq_rdma_load_valid && loads_open_q == '0
                && u_seq.u_load.load_state_q == LOAD_IDLE
                && u_seq.prepare_q == '0 && token_seen_q == '0 && reader_q == '0);
      end else begin
        assert (u_seq.last_band_length_minus1_q == LENGTH_MINUS1);
      end
      // no group or command offered once the job has ended, whatever group it held when it
      // stopped
      if (started_q && !u_seq.running_q) begin
        assert (!seq_lane_next_valid && !u_seq.seq_seed_group_valid_q);
      end
      // after the job's last command no group or command is left
      if (u_seq.next_held_q && u_seq.next_q.job_last) begin
        assert (!u_seq.command_more_q && !u_seq.seq_seed_group_valid_q);
      end
      if ((token_running || u_seq.tokens_done_q) && u_seq.run_job_last_q) begin
        assert (!u_seq.command_more_q && !u_seq.seq_seed_group_valid_q && !u_seq.next_held_q
                && !seq_lane_next_valid);
      end
      if (u_seq.tokens_done_q) begin
        assert (u_seq.run_job_last_q && u_seq.prepare_q == '0);
      end
      if (u_seq.seq_seed_group_valid_q) begin
        assert (u_seq.command_info_q.length_minus1 == LENGTH_MINUS1);
        assert (!u_seq.next_held_q && !seq_lane_next_valid);
      end
      if (u_seq.next_held_q) begin
        assert (u_seq.next_q.length_minus1 == LENGTH_MINUS1);
      end
      if (token_running) begin
        assert (u_seq.u_token.length_minus1_q == LENGTH_MINUS1);
      end

      if (token_running || seq_lane_token.valid) begin
        assert (group_started_q);
      end
      if (!group_started_q) begin
        assert (half_releasing == '0);
        if (u_seq.next_held_q) begin
          assert (!u_seq.next_q.half);
        end
        if (u_seq.seq_seed_group_valid_q) begin
          assert (!u_seq.command_info_q.half);
        end
      end

      // group order: the next group is on the running group's half unless that one was the last
      // of its band and angle
      if (group_started_q && u_seq.next_held_q) begin
        assert ((u_seq.next_q.half != run_half) == u_seq.run_load_last_q);
      end
      if (started_q && u_seq.next_held_q) begin
        assert (u_seq.command_half_q == (u_seq.next_q.half ^ u_seq.next_q.load_last));
      end
      if (started_q && !group_started_q && !u_seq.next_held_q && !u_seq.seq_seed_group_valid_q) begin
        assert (u_seq.command_half_q == 1'b0);
      end
      if (group_started_q && u_seq.seq_seed_group_valid_q) begin
        assert ((u_seq.command_info_q.half != run_half) == u_seq.run_load_last_q);
      end
      if (u_seq.seq_seed_group_valid_q) begin
        assert (u_seq.command_half_q == u_seq.command_info_q.half);
        assert (u_seq.command_info_q.load_last == u_seq.command_group_last);
      end
      if (started_q) begin
        assert (u_seq.command_group_q <= u_seq.last_group_q);
        assert (32'(u_seq.last_group_q) < (MAX_LINES + GROUP_LINES - 1) / GROUP_LINES);
      end else begin
        assert (!group_started_q);
      end
      if (group_started_q && !u_seq.next_held_q && !u_seq.seq_seed_group_valid_q) begin
        assert (u_seq.command_half_q == (run_half ^ u_seq.run_load_last_q));
      end

      // the running group and the descriptor of the next
      if (token_running) begin
        assert (half_loaded[run_half]);
        assert (u_seq.u_token.depth_q <= u_seq.u_token.length_minus1_q);
      end
      if (seq_lane_token.valid) begin
        assert (seq_lane_token.last || token_running);
        if (!seq_lane_token.last) begin
          assert (group_half == run_half);
          assert (8'(token_index) == u_seq.u_token.depth_q);
        end
      end
      if (token_running) begin
        assert (seq_lane_token.valid);
      end
      assert (group_open_q == (seq_lane_token.valid && !seq_lane_token.first));
      if (seq_lane_next_valid) begin
        assert (u_seq.next_held_q && seq_lane_next.half == u_seq.next_q.half);
        assert (half_loaded[seq_lane_next.half]);
      end
      if (u_seq.start_q) begin
        assert (descriptor_half_q == u_seq.next_q.half && half_loaded[u_seq.next_q.half]);
      end

      // the quiet count restarts with every lane window, so it outlasts them
      if (seq_lane_token.valid) begin
        assert (u_seq.quiet_q == '0);
      end
      for (int half = 0; half < 2; half++) begin
        if (reader_q[half] != '0) begin
          assert (32'(u_seq.quiet_q) + 32'(reader_q[half]) <= LANE_TAIL + 1);
        end
      end
    end
  end

endmodule
