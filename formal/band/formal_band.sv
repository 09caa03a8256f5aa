// Proof harness of pst_band at the reduced size
//
// The inputs are free except for the rules of the interfaces: a job starts only while the band is
// idle, the abort holds until the band is idle, fill beats come only for requested lines, in order,
// with the last flag on the line's last word, and none during the abort. A point counts as
// dispatched at the band's dispatch decision and stays in flight until its last load word leaves
// the array port. The auxiliary invariants at the end tie the harness's counters to the band's own
// state, so that induction closes.
//
// With PROGRESS set, the line source answers within bounds, a free array is always ready and no
// abort comes, and the time between dispatches is bounded. Those traces are a subset of the ones
// above, so the properties and invariants proved without PROGRESS are taken as assumptions there.
// The progress bound closes by induction through a cost, the cycles still needed for the next
// dispatch at most, which falls by one in every cycle the point waits.
// Proved without PROGRESS, assumed with it
`define BAND_FACT(expr) if (PROGRESS == 0) assert (expr); else assume (expr)

module formal_band
  import pst_pkg::LINES_W, pst_pkg::SAMPLES_W, pst_pkg::AXI_DATA_W, pst_pkg::LOAD_LATENCY,
    pst_pkg::pst_job_t, pst_pkg::pst_stream_e, pst_pkg::STREAM_SEARCH, pst_pkg::pst_line_t,
    pst_pkg::segment_words, pst_pkg::kernel_words, pst_pkg::beat_cycles;
#(
    parameter int unsigned PROGRESS = 0
) (
    input logic                         clk,
    input logic                         rst_n,
    input pst_job_t                     csr_unit_job,
    input logic                         csr_unit_start,
    input logic                         csr_unit_abort,
    input logic                         rdma_band_req_ready,
    input logic                         rdma_band_fill_valid,
    input pst_stream_e                  rdma_band_fill_stream,
    input logic        [AXI_DATA_W-1:0] rdma_band_fill_data,
    input logic                         rdma_band_fill_last,
    input logic        [           1:0] corr_band_ready
);

  localparam int unsigned ARRAY_ROWS = 2;
  localparam int unsigned ARRAY_COLS = 3;
  localparam int unsigned KERNEL_SAMPLES = 3;
  localparam int unsigned KERNEL_LINES = 2;
  localparam int unsigned SEARCH_RAMS = 6;
  localparam int unsigned REF_RAMS = 4;
  localparam int unsigned LINE_WORDS = 8;
  localparam int unsigned ARRAYS = 2;
  localparam int unsigned SEG_WORDS = segment_words(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int unsigned KERN_WORDS = kernel_words(KERNEL_SAMPLES);
  localparam int unsigned SEG_INDEX_W = (SEG_WORDS > 1) ? $clog2(SEG_WORDS) : 1;
  localparam int unsigned KERN_INDEX_W = (KERN_WORDS > 1) ? $clog2(KERN_WORDS) : 1;
  localparam int BEAT = beat_cycles(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int SEARCH_BELOW = ARRAY_ROWS / 2 + KERNEL_LINES / 2;
  localparam int SEARCH_ABOVE = (ARRAY_ROWS - 1 - ARRAY_ROWS / 2)
      + (KERNEL_LINES - 1 - KERNEL_LINES / 2);
  localparam int REF_BELOW = KERNEL_LINES / 2;
  localparam int REF_ABOVE = KERNEL_LINES - 1 - KERNEL_LINES / 2;
  localparam int GRID_X = 4;
  localparam int SAMPLES = 16 * GRID_X;
  localparam int POINTS = 16;
  localparam int STREAM_RAMS[2] = '{REF_RAMS, SEARCH_RAMS};
  localparam int STREAM_BELOW[2] = '{REF_BELOW, SEARCH_BELOW};
  localparam int STREAM_ABOVE[2] = '{REF_ABOVE, SEARCH_ABOVE};

  // The last load word of a point reaches its array at most this many cycles after the dispatch
  localparam int LOAD_BOUND = (KERNEL_LINES - 1) * BEAT + int'(LOAD_LATENCY) + 2 * SEG_WORDS - 1;

  // DUT
  logic                                           band_csr_idle;
  logic                                           band_rdma_req_valid;
  pst_stream_e                                    band_rdma_req_stream;
  logic        [     LINES_W-1:0]                 band_rdma_req_line;
  logic        [             1:0]                 band_rdma_fill_ready;
  logic                                           band_corr_beat;
  logic                                           band_corr_line_valid [ARRAYS];
  pst_line_t                                      band_corr_line       [ARRAYS];
  logic                                           band_corr_seg_valid  [ARRAYS];
  logic        [ SEG_INDEX_W-1:0]                 band_corr_seg_index  [ARRAYS];
  logic        [  ARRAY_ROWS-1:0][AXI_DATA_W-1:0] band_corr_seg_word   [ARRAYS];
  logic                                           band_corr_kern_valid [ARRAYS];
  logic        [KERN_INDEX_W-1:0]                 band_corr_kern_index [ARRAYS];
  logic        [  AXI_DATA_W-1:0]                 band_corr_kern_word  [ARRAYS];

  pst_band #(
      .ARRAY_ROWS    (ARRAY_ROWS),
      .ARRAY_COLS    (ARRAY_COLS),
      .KERNEL_SAMPLES(KERNEL_SAMPLES),
      .KERNEL_LINES  (KERNEL_LINES),
      .SEARCH_RAMS   (SEARCH_RAMS),
      .REF_RAMS      (REF_RAMS),
      .LINE_WORDS    (LINE_WORDS)
  ) u_band (
      .clk                  (clk),
      .rst_n                (rst_n),
      .csr_unit_job         (csr_unit_job),
      .csr_unit_start       (csr_unit_start),
      .csr_unit_abort       (csr_unit_abort),
      .band_csr_idle        (band_csr_idle),
      .band_rdma_req_valid  (band_rdma_req_valid),
      .band_rdma_req_stream (band_rdma_req_stream),
      .band_rdma_req_line   (band_rdma_req_line),
      .rdma_band_req_ready  (rdma_band_req_ready),
      .rdma_band_fill_valid (rdma_band_fill_valid),
      .rdma_band_fill_stream(rdma_band_fill_stream),
      .rdma_band_fill_data  (rdma_band_fill_data),
      .rdma_band_fill_last  (rdma_band_fill_last),
      .band_rdma_fill_ready (band_rdma_fill_ready),
      .band_corr_beat       (band_corr_beat),
      .band_corr_line_valid (band_corr_line_valid),
      .band_corr_line       (band_corr_line),
      .band_corr_seg_valid  (band_corr_seg_valid),
      .band_corr_seg_index  (band_corr_seg_index),
      .band_corr_seg_word   (band_corr_seg_word),
      .band_corr_kern_valid (band_corr_kern_valid),
      .band_corr_kern_index (band_corr_kern_index),
      .band_corr_kern_word  (band_corr_kern_word),
      .corr_band_ready      (corr_band_ready)
  );

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    assume (rst_n == !init_q);
  end

  // Job
  logic               started_q;
  logic               aborted_q;
  logic               abort_q;
  logic [LINES_W-1:0] lines_q;
  int                 lines;
  logic               running;

  assign lines   = int'(lines_q);
  assign running = started_q && !aborted_q && !csr_unit_abort;

  always_ff @(posedge clk) begin
    if (init_q) begin
      started_q <= 1'b0;
      aborted_q <= 1'b0;
      abort_q   <= 1'b0;
      lines_q   <= '0;
    end else begin
      abort_q <= csr_unit_abort;
      if (csr_unit_start) begin
        lines_q   <= csr_unit_job.lines;
        started_q <= 1'b1;
        aborted_q <= 1'b0;
      end else if (csr_unit_abort) begin
        aborted_q <= 1'b1;
      end
    end
  end

  // Grid of 4 by 4 points with 7 or 8 lines, held while the job runs
  always_comb begin
    assume (csr_unit_job.samples == SAMPLES_W'(SAMPLES));
    assume (csr_unit_job.lines == LINES_W'(7) || csr_unit_job.lines == LINES_W'(8));
    assume (!started_q || csr_unit_start || csr_unit_job.lines == lines_q);
    assume (!csr_unit_start || (band_csr_idle && !csr_unit_abort && !init_q));
    assume (!csr_unit_abort || (started_q && !csr_unit_start));
    assume (!abort_q || band_csr_idle || csr_unit_abort);
  end

  // Lines requested and filled per stream
  logic       req_fire;
  logic       fill_fire;
  int         stream;
  int         req_stream;
  logic [3:0] requested_q[2];
  logic [3:0] filled_q   [2];
  logic [2:0] fill_word_q[2];

  assign req_fire   = band_rdma_req_valid && rdma_band_req_ready;
  assign fill_fire  = rdma_band_fill_valid && band_rdma_fill_ready[rdma_band_fill_stream];
  assign stream     = (rdma_band_fill_stream == STREAM_SEARCH) ? 1 : 0;
  assign req_stream = (band_rdma_req_stream == STREAM_SEARCH) ? 1 : 0;

  always_ff @(posedge clk) begin
    if (init_q || csr_unit_start) begin
      requested_q <= '{default: '0};
      filled_q    <= '{default: '0};
      fill_word_q <= '{default: '0};
    end else begin
      if (req_fire && running) begin
        requested_q[req_stream] <= requested_q[req_stream] + 1'b1;
      end
      if (fill_fire) begin
        fill_word_q[stream] <= rdma_band_fill_last ? '0 : fill_word_q[stream] + 1'b1;
        if (rdma_band_fill_last) begin
          filled_q[stream] <= filled_q[stream] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    assume (!rdma_band_fill_valid || (running && filled_q[stream] < requested_q[stream]));
    assume (rdma_band_fill_last == (int'(fill_word_q[stream]) == SAMPLES / 8 - 1));
  end

  // Beat phase
  logic [3:0] phase_q;
  logic       beat_seen_q;
  int         phase;

  assign phase = band_corr_beat ? 0 : int'(phase_q) + 1;
  always_ff @(posedge clk) begin
    if (init_q) begin
      phase_q     <= '0;
      beat_seen_q <= 1'b0;
    end else begin
      phase_q     <= 4'((phase >= BEAT) ? BEAT : phase);
      beat_seen_q <= beat_seen_q || band_corr_beat;
    end
  end

  // Points dispatched and in flight
  logic [       1:0] take;
  logic [       4:0] dispatched_q;
  logic [ARRAYS-1:0] in_flight_q;
  logic [ARRAYS-1:0] last_line_q;
  logic [       1:0] lines_seen_q [ARRAYS];
  logic [       4:0] point_q      [ARRAYS];
  logic [       4:0] age_q        [ARRAYS];
  logic [ARRAYS-1:0] load_done;
  int                next_i;
  int                next_j;
  logic              points_left;

  assign take        = u_band.u_dispatch.take;
  assign next_i      = int'(dispatched_q[1:0]);
  assign next_j      = int'(dispatched_q[4:2]);
  assign points_left = int'(dispatched_q) < POINTS;

  for (genvar array = 0; array < ARRAYS; array++) begin : g_done
    assign load_done[array] = band_corr_seg_valid[array] && last_line_q[array]
        && (band_corr_seg_index[array] == SEG_INDEX_W'(SEG_WORDS - 1));
  end

  always_ff @(posedge clk) begin
    if (init_q) begin
      dispatched_q <= '0;
      in_flight_q  <= '0;
      last_line_q  <= '0;
      lines_seen_q <= '{default: '0};
      point_q      <= '{default: '0};
      age_q        <= '{default: '0};
    end else begin
      if (csr_unit_start) begin
        dispatched_q <= '0;
      end else if (|take) begin
        dispatched_q <= dispatched_q + 1'b1;
      end
      for (int array = 0; array < ARRAYS; array++) begin
        if (take[array]) begin
          in_flight_q[array]  <= 1'b1;
          last_line_q[array]  <= 1'b0;
          lines_seen_q[array] <= '0;
          point_q[array]      <= dispatched_q;
          age_q[array]        <= '0;
        end else begin
          if (in_flight_q[array] && age_q[array] != '1) begin
            age_q[array] <= age_q[array] + 1'b1;
          end
          if (band_corr_line_valid[array]) begin
            last_line_q[array]  <= band_corr_line[array].last;
            lines_seen_q[array] <= lines_seen_q[array] + 1'b1;
          end else if (load_done[array]) begin
            in_flight_q[array] <= 1'b0;
            last_line_q[array] <= 1'b0;
          end
        end
      end
    end
  end

  function automatic int point_y(input logic [4:0] point);
    return 2 * int'(point[4:2]);
  endfunction

  // Line n of a stream may take its RAM only when the line n - RAMS is below every point in
  // flight or waiting, and no point in flight reads line n itself
  function automatic logic line_free(input int line, input int stream_index);
    logic ok;
    ok = 1'b1;
    for (int array = 0; array < ARRAYS; array++) begin
      if (in_flight_q[array] && (line + STREAM_BELOW[stream_index] >= point_y(
              point_q[array]
          ) + STREAM_RAMS[stream_index] || line <= point_y(
              point_q[array]
          ) + STREAM_ABOVE[stream_index])) begin
        ok = 1'b0;
      end
    end
    if (points_left && (line + STREAM_BELOW[stream_index] >= 2 * next_j + STREAM_RAMS[stream_index]))
    begin
      ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic int need(input int y, input int stream_index);
    int line;
    line = y + STREAM_ABOVE[stream_index];
    return (line > lines - 1) ? lines - 1 : line;
  endfunction

  // Properties
  begin : g_properties
    always_ff @(posedge clk) begin
      if (!init_q) begin
        // Each grid point dispatched once, in raster order
        `BAND_FACT(!(take[0] && take[1]));
        for (int array = 0; array < ARRAYS; array++) begin
          if (take[array]) begin
            `BAND_FACT(running && band_corr_beat && corr_band_ready[array] && !in_flight_q[array]);
            `BAND_FACT(int'(filled_q[1]) > need(
                2 * next_j, 1
            ) && int'(filled_q[0]) > need(
                2 * next_j, 0
            ));
          end
        end
        if (take[1]) begin
          `BAND_FACT(!(corr_band_ready[0] && !in_flight_q[0]));
        end
        if (|take) begin
          `BAND_FACT(points_left);
          `BAND_FACT(int'(u_band.u_dispatch.next_point.index) == int'(dispatched_q));
          `BAND_FACT(int'(u_band.u_dispatch.next_point.grid_x) == next_i);
          `BAND_FACT(int'(u_band.u_dispatch.next_point.grid_y) == next_j);
          `BAND_FACT(u_band.u_dispatch.next_point.last == (int'(dispatched_q) == POINTS - 1));
        end
        if (band_csr_idle) begin
          `BAND_FACT(in_flight_q == '0);
          if (started_q && !aborted_q && !csr_unit_start) begin
            `BAND_FACT(int'(dispatched_q) == POINTS);
          end
        end

        // The arrays see the dispatched point on every line
        for (int array = 0; array < ARRAYS; array++) begin
          if (band_corr_line_valid[array]) begin
            `BAND_FACT(in_flight_q[array]);
            `BAND_FACT(band_corr_line[array].first == (lines_seen_q[array] == '0));
            `BAND_FACT(band_corr_line[array].last
                    == (int'(lines_seen_q[array]) == int'(KERNEL_LINES) - 1));
            `BAND_FACT(band_corr_line[array].point.index == 14'(point_q[array]));
            `BAND_FACT(band_corr_line[array].point.grid_x == 7'(point_q[array][1:0]));
            `BAND_FACT(band_corr_line[array].point.grid_y == 7'(point_q[array][4:2]));
            `BAND_FACT(band_corr_line[array].point.last == (int'(point_q[array]) == POINTS - 1));
          end
        end

        // No refill of a line in use
        if (fill_fire && running) begin
          `BAND_FACT(line_free(int'(filled_q[stream]), stream));
        end
        if (req_fire && running) begin
          `BAND_FACT(line_free(int'(band_rdma_req_line), req_stream));
          `BAND_FACT(int'(band_rdma_req_line) == int'(requested_q[req_stream]));
          `BAND_FACT(int'(band_rdma_req_line) < lines);
        end

        // Loads of a dispatched point end within LOAD_BOUND cycles, one line per beat
        for (int array = 0; array < ARRAYS; array++) begin
          if (in_flight_q[array]) begin
            `BAND_FACT(int'(age_q[array]) + 1 <= LOAD_BOUND);
          end
          if (band_corr_line_valid[array]) begin
            `BAND_FACT(phase == int'(LOAD_LATENCY) + array * int'(SEG_WORDS));
            `BAND_FACT(int'(age_q[array]) + 1
                    == int'(lines_seen_q[array]) * BEAT + int'(LOAD_LATENCY)
                       + array * int'(SEG_WORDS));
          end
          if (load_done[array]) begin
            `BAND_FACT(int'(lines_seen_q[array]) == int'(KERNEL_LINES));
          end
        end
      end
    end
  end

  // Progress under a prompt line source and ready arrays
  localparam int REQUEST_BOUND = 4;
  localparam int FILL_GAP_BOUND = 4;
  localparam int DISPATCH_BOUND = 100;

  logic [2:0] request_wait_q;
  logic [2:0] fill_wait_q     [2];
  logic [6:0] dispatch_wait_q;

  always_ff @(posedge clk) begin
    if (init_q) begin
      request_wait_q  <= '0;
      fill_wait_q     <= '{default: '0};
      dispatch_wait_q <= '0;
    end else begin
      request_wait_q <= (band_rdma_req_valid && !rdma_band_req_ready) ? request_wait_q + 1'b1 : '0;
      for (int index = 0; index < 2; index++) begin
        fill_wait_q[index] <= (filled_q[index] < requested_q[index]
                               && !(fill_fire && stream == index)) ? fill_wait_q[index] + 1'b1 : '0;
      end
      if (csr_unit_start || (|take) || !points_left || !running) begin
        dispatch_wait_q <= '0;
      end else if (int'(dispatch_wait_q) <= DISPATCH_BOUND) begin
        dispatch_wait_q <= dispatch_wait_q + 1'b1;
      end
    end
  end

  if (PROGRESS != 0) begin : g_progress
    always_comb begin
      assume (!csr_unit_abort);
      assume (int'(request_wait_q) + 1 < REQUEST_BOUND || rdma_band_req_ready);
      for (int index = 0; index < 2; index++) begin
        assume (int'(fill_wait_q[index]) + 1 < FILL_GAP_BOUND
                || (rdma_band_fill_valid && stream == index));
      end
      for (int array = 0; array < ARRAYS; array++) begin
        assume (!band_corr_beat || in_flight_q[array] || corr_band_ready[array]);
      end
    end

    // Cycles still needed for the next dispatch at most, which falls by one in every cycle. Each
    // missing beat of a needed line costs FILL_GAP_BOUND, each needed line not yet requested
    // REQUEST_BOUND + 1, and the wait for the beat BEAT + 3. A row change with two lines missing
    // in each stream costs 100, hence DISPATCH_BOUND.
    int   next_line        [2];
    logic line_ok          [2];
    int   beats_left       [2];
    int   unrequested      [2];
    int   fill_cost        [2];
    int   window_line      [2];
    int   window_resident  [2];
    int   request_cost;
    int   register_line;
    int   register_stream;
    int   align_cost;
    int   beat_cycle;
    int   edge_distance;
    int   cost;

    assign window_line[0] = int'(u_band.u_ref_window.req_line_q);
    assign window_line[1] = int'(u_band.u_search_window.req_line_q);
    assign window_resident[0] = int'(u_band.u_ref_window.resident_q);
    assign window_resident[1] = int'(u_band.u_search_window.resident_q);
    assign beat_cycle = int'(u_band.u_dispatch.cycle_q);

    always_comb begin
      request_cost = 0;
      for (int index = 0; index < 2; index++) begin
        next_line[index] = need(2 * next_j, index);
        line_ok[index] = window_resident[index] > next_line[index];
        beats_left[index] = (int'(filled_q[index]) > next_line[index]) ? 0
            : (SAMPLES / 8) * (next_line[index] + 1 - int'(filled_q[index])) - int'(fill_word_q[index]);
        unrequested[index] = (window_line[index] > next_line[index]) ? 0
            : next_line[index] + 1 - window_line[index];
        fill_cost[index] = line_ok[index] ? 0
            : FILL_GAP_BOUND * beats_left[index] - int'(fill_wait_q[index]) + 1;
        request_cost = request_cost + (REQUEST_BOUND + 1) * unrequested[index];
      end

      // A request in the register counts while it or one behind it is needed
      register_line = int'(u_band.req_line_q);
      register_stream = (u_band.req_stream_q == STREAM_SEARCH) ? 1 : 0;
      if (u_band.req_valid_q && (register_line <= next_line[register_stream] || request_cost != 0))
      begin
        request_cost = request_cost + REQUEST_BOUND - int'(request_wait_q);
      end
      edge_distance = (beat_cycle <= BEAT - 2) ? BEAT - 2 - beat_cycle : BEAT - 1;
      if (edge_distance == 0 && !u_band.u_dispatch.eligible_q) begin
        edge_distance = BEAT;
      end
      if (u_band.u_dispatch.offer_q != '0) begin
        align_cost = (beat_cycle == 0) ? 0 : 1;
      end else begin
        align_cost = edge_distance + 2;
      end
      if (!(line_ok[0] && line_ok[1])) begin
        align_cost = BEAT + 3;
      end
      cost = request_cost + ((fill_cost[0] > fill_cost[1]) ? fill_cost[0] : fill_cost[1]) + align_cost;
    end

    always_ff @(posedge clk) begin
      if (!init_q) begin
        assert (int'(dispatch_wait_q) <= DISPATCH_BOUND);
        if (running && points_left && started_q) begin
          assert (int'(dispatch_wait_q) + cost <= DISPATCH_BOUND);
        end
        assert (int'(request_wait_q) < REQUEST_BOUND);
        assert (int'(fill_wait_q[0]) < FILL_GAP_BOUND && int'(fill_wait_q[1]) < FILL_GAP_BOUND);
        if (beat_cycle == BEAT - 2) begin
          assert (u_band.u_dispatch.continue_d != '1);
        end

        // The assumptions leave dispatches and long waits possible
        cover ((|take) && int'(dispatched_q) == 3);
        cover ((|take) && int'(dispatch_wait_q) >= 40);
      end
    end
  end

  // Reachability of the interesting cases
  if (PROGRESS == 0) begin : g_reach
    always_ff @(posedge clk) begin
      if (!init_q) begin
        cover (|take);
        cover (fill_fire && running && in_flight_q == 2'b11);
        cover (band_csr_idle && aborted_q && int'(dispatched_q) > 2);
        cover (csr_unit_start && started_q);
      end
    end
  end

  // Auxiliary invariants of the band's state
  begin : g_invariants
    logic [ARRAYS-1:0] final_active;
    int                cycle;
    int                slot_cycle;
    int                slot_offset;
    int                oldest_y;
    int                next_y;
    int                resident      [     2];
    int                req_line      [     2];
    int                plan_y        [ARRAYS];
    int                plan_line     [ARRAYS];
    logic              window_pending[     2];

    logic [LINES_W-1:0] oldest_past_q;

    always_ff @(posedge clk) begin
      oldest_past_q <= (init_q || csr_unit_start) ? '0 : u_band.u_dispatch.oldest_y_d;
    end

    assign final_active = u_band.u_dispatch.active_q & ~u_band.u_dispatch.offer_q;
    assign cycle = int'(u_band.u_dispatch.cycle_q);
    assign slot_cycle = (cycle == BEAT - 1) ? 0 : cycle + 1;
    assign slot_offset = (slot_cycle >= int'(SEG_WORDS)) ? slot_cycle - int'(SEG_WORDS) : slot_cycle;
    assign oldest_y = int'(u_band.u_dispatch.oldest_y_q);
    assign next_y = 2 * int'(u_band.u_dispatch.next_j_q);
    assign resident[0] = int'(u_band.u_ref_window.resident_q);
    assign resident[1] = int'(u_band.u_search_window.resident_q);
    assign req_line[0] = int'(u_band.u_ref_window.req_line_q);
    assign req_line[1] = int'(u_band.u_search_window.req_line_q);
    assign window_pending[0] = u_band.req_valid_q && (u_band.req_stream_q != STREAM_SEARCH);
    assign window_pending[1] = u_band.req_valid_q && (u_band.req_stream_q == STREAM_SEARCH);

    for (genvar array = 0; array < ARRAYS; array++) begin : g_plan
      assign plan_y[array] = 2 * int'(u_band.u_dispatch.plan_q[array].point.grid_y);
      assign plan_line[array] = int'(u_band.u_dispatch.plan_q[array].kline);
    end


    function automatic logic plan_consistent(input int array);
      int   index;
      int   grid_x;
      int   grid_y;
      int   line;
      int   search_line;
      int   ref_line;
      logic ok;
      index = int'(u_band.u_dispatch.plan_q[array].point.index);
      grid_x = int'(u_band.u_dispatch.plan_q[array].point.grid_x);
      grid_y = int'(u_band.u_dispatch.plan_q[array].point.grid_y);
      line = plan_line[array];
      search_line = 2 * grid_y - SEARCH_BELOW + line;
      ref_line = 2 * grid_y - REF_BELOW + line;
      ok = (line < int'(KERNEL_LINES)) && (grid_x < GRID_X) && (grid_y < 4);
      ok = ok && (index == 4 * grid_y + grid_x);
      ok = ok && (u_band.u_dispatch.plan_q[array].point.last == (index == POINTS - 1));
      ok = ok && (u_band.u_dispatch.plan_q[array].search_line == 10'(search_line));
      ok = ok && (u_band.u_dispatch.plan_q[array].ref_line == 10'(ref_line));
      ok = ok && (int'(u_band.u_dispatch.plan_q[array].search_ram)
                  == (search_line + SEARCH_RAMS) % SEARCH_RAMS);
      ok = ok && (int'(u_band.u_dispatch.plan_q[array].ref_ram) == (ref_line + REF_RAMS) % REF_RAMS);
      return ok;
    endfunction

    always_ff @(posedge clk) begin
      if (!init_q) begin
        // Beat counter and the read slot decoded from it
        `BAND_FACT(cycle < BEAT);
        `BAND_FACT(u_band.u_dispatch.slot_array_q == {3{slot_cycle >= int'(SEG_WORDS)}});
        `BAND_FACT(u_band.u_dispatch.seg_go_q == (slot_cycle < 2 * int'(SEG_WORDS)
                && u_band.u_dispatch.active_q[slot_cycle >= int'(SEG_WORDS)]));
        `BAND_FACT(u_band.u_dispatch.kern_go_q == (slot_cycle < 2 * int'(SEG_WORDS)
                && slot_offset < int'(KERN_WORDS)
                && u_band.u_dispatch.active_q[slot_cycle >= int'(SEG_WORDS)]));
        `BAND_FACT(u_band.u_dispatch.slot_q.seg_index == SEG_INDEX_W'(slot_offset));
        `BAND_FACT(u_band.u_dispatch.slot_q.seg_first == (slot_offset == 0));
        `BAND_FACT(u_band.u_dispatch.slot_q.kern_index == KERN_INDEX_W'(slot_offset));
        `BAND_FACT(u_band.u_dispatch.oldest_y_q == oldest_past_q);
        `BAND_FACT(u_band.u_dispatch.beat_q == (cycle == 0));
        if (beat_seen_q) begin
          `BAND_FACT(phase == cycle);
        end

        // Job registers and the next point
        if (started_q) begin
          `BAND_FACT(int'(u_band.job_lines_q) == lines);
          `BAND_FACT(int'(u_band.job_samples_q) == SAMPLES);
          `BAND_FACT(u_band.u_dispatch.next_index_q == 14'(dispatched_q));
          if (u_band.u_dispatch.next_left_q) begin
            `BAND_FACT(points_left);
            `BAND_FACT(int'(u_band.u_dispatch.next_i_q) == next_i);
            `BAND_FACT(int'(u_band.u_dispatch.next_j_q) == next_j);
          end else begin
            `BAND_FACT(int'(dispatched_q) == POINTS);
            `BAND_FACT(int'(u_band.u_dispatch.next_j_q) == 3);
          end
          `BAND_FACT(int'(u_band.u_dispatch.next_search_ram_q)
                  == (next_y - SEARCH_BELOW + SEARCH_RAMS) % SEARCH_RAMS);
          `BAND_FACT(int'(u_band.u_dispatch.next_ref_ram_q) == (next_y - REF_BELOW + REF_RAMS) % REF_RAMS);
        end
        if (u_band.job_running_q) begin
          `BAND_FACT(started_q && !aborted_q);
        end
        if (started_q && !aborted_q) begin
          `BAND_FACT(u_band.job_running_q);
          `BAND_FACT(u_band.u_dispatch.next_left_q == points_left);
        end
        if (!started_q) begin
          `BAND_FACT(u_band.u_dispatch.offer_q == '0);
          `BAND_FACT(u_band.u_dispatch.active_q == '0);
          `BAND_FACT(!u_band.u_dispatch.eligible_q);
          `BAND_FACT(!u_band.job_running_q);
        end

        // Array plans
        for (int array = 0; array < ARRAYS; array++) begin
          if (u_band.u_dispatch.offer_q[array]) begin
            `BAND_FACT(cycle == BEAT - 1 || cycle == 0);
            `BAND_FACT(cycle != 0 || !in_flight_q[array]);
            `BAND_FACT(u_band.u_dispatch.active_q[array]);
            `BAND_FACT(!u_band.u_dispatch.continue_q[array]);
            `BAND_FACT(u_band.u_dispatch.next_left_q);
            `BAND_FACT(u_band.u_dispatch.plan_q[array].point == u_band.u_dispatch.next_point);
            `BAND_FACT(plan_line[array] == 0);
            `BAND_FACT(plan_consistent(array));
            `BAND_FACT(resident[1] > need(next_y, 1) && resident[0] > need(next_y, 0));
          end
          if (cycle == BEAT - 1 || cycle == 0) begin
            `BAND_FACT(u_band.u_dispatch.continue_q[array] == final_active[array]);
          end
          if (final_active[array]) begin
            `BAND_FACT(plan_consistent(array));
            `BAND_FACT(u_band.u_dispatch.plan_q[array].point.index == 14'(point_q[array]));
            `BAND_FACT(int'(point_q[array]) < int'(dispatched_q));
            `BAND_FACT(oldest_y <= plan_y[array]);
            `BAND_FACT(resident[1] > need(plan_y[array], 1) && resident[0] > need(plan_y[array], 0));
            `BAND_FACT(plan_line[array] > 0 || cycle != BEAT - 1);
            // array 0 gets its last word before the plan moves on
            if (plan_line[array] == int'(KERNEL_LINES) - 1
                && cycle >= int'(LOAD_LATENCY) + (array + 1) * int'(SEG_WORDS) && cycle != BEAT - 1)
            begin
              `BAND_FACT(!in_flight_q[array]);
              `BAND_FACT(int'(lines_seen_q[array]) == int'(KERNEL_LINES));
            end else begin
              `BAND_FACT(in_flight_q[array]);
              `BAND_FACT(int'(age_q[array])
                      == plan_line[array] * BEAT + cycle - 1 - ((cycle == BEAT - 1) ? BEAT : 0));
              `BAND_FACT(int'(lines_seen_q[array]) == plan_line[array]
                      + ((cycle > int'(LOAD_LATENCY) + array * int'(SEG_WORDS)
                          && cycle != BEAT - 1) ? 1 : 0));
            end
          end else if (in_flight_q[array]) begin
            `BAND_FACT(array == 1 && cycle == BEAT - 1 && last_line_q[array]);
            `BAND_FACT(int'(age_q[array]) == (int'(KERNEL_LINES) - 1) * BEAT + BEAT - 2);
            `BAND_FACT(int'(lines_seen_q[array]) == int'(KERNEL_LINES));
            `BAND_FACT(oldest_y <= point_y(point_q[array]));
          end
          if (in_flight_q[array]) begin
            `BAND_FACT(int'(point_q[array]) < int'(dispatched_q));
            `BAND_FACT(int'(point_q[array]) + ARRAYS >= int'(dispatched_q));
            `BAND_FACT(resident[1] > need(point_y(point_q[array]), 1));
            `BAND_FACT(resident[0] > need(point_y(point_q[array]), 0));
          end
        end
        if (final_active == 2'b11) begin
          `BAND_FACT(point_q[0] != point_q[1]);
        end
        if (u_band.u_dispatch.eligible_q && cycle != 1) begin
          `BAND_FACT(u_band.u_dispatch.next_left_q);
          `BAND_FACT(resident[1] > need(next_y, 1) && resident[0] > need(next_y, 0));
        end
        if (u_band.u_dispatch.next_left_q && started_q && !aborted_q) begin
          `BAND_FACT(oldest_y <= next_y);
        end

        // Windows
        if (started_q && !aborted_q) begin
          if (dispatched_q != '0) begin
            `BAND_FACT(resident[1] > need(point_y(dispatched_q - 1'b1), 1));
            `BAND_FACT(resident[0] > need(point_y(dispatched_q - 1'b1), 0));
          end
          for (int index = 0; index < 2; index++) begin
            `BAND_FACT(int'(requested_q[index]) + (window_pending[index] ? 1 : 0) == req_line[index]);
            `BAND_FACT(req_line[index] <= lines);
            `BAND_FACT(req_line[index] + STREAM_BELOW[index] <= oldest_y + STREAM_RAMS[index]);
            `BAND_FACT(resident[index] <= int'(filled_q[index]));
            `BAND_FACT(filled_q[index] <= requested_q[index]);
          end
          `BAND_FACT(int'(filled_q[0])
                  == int'(u_band.u_ref_window.resident_q) + (u_band.ref_written_s1 ? 1 : 0));
          `BAND_FACT(int'(filled_q[1])
                  == int'(u_band.u_search_window.resident_q) + (u_band.search_written_s1 ? 1 : 0));
          `BAND_FACT(fill_word_q[0] == u_band.u_ref_window.fill_word_q);
          `BAND_FACT(fill_word_q[1] == u_band.u_search_window.fill_word_q);
          `BAND_FACT(int'(u_band.u_ref_window.fill_ram_q) == int'(filled_q[0]) % REF_RAMS);
          `BAND_FACT(int'(u_band.u_search_window.fill_ram_q) == int'(filled_q[1]) % SEARCH_RAMS);
          if (u_band.req_valid_q) begin
            `BAND_FACT(int'(u_band.req_line_q) + 1
                    == req_line[(u_band.req_stream_q == STREAM_SEARCH) ? 1 : 0]);
          end
        end
      end
    end
  end

endmodule
