// Assertions on pst_band: line requests and fills, dispatch order and conditions, loads, idle
//
// The checker rebuilds what the specification says from the ports: the raster point due next,
// the points in flight from their line announcements, and the lines requested and filled per
// stream. A point counts as in flight from its first announcement until its last load word, and
// the next undispatched point counts as waiting, so the dispatch cycles before the announcement
// stay covered.
module pst_band_checker
  import pst_pkg::LINES_W, pst_pkg::SAMPLES_W, pst_pkg::POINT_W,
    pst_pkg::GRID_X_W, pst_pkg::GRID_Y_W, pst_pkg::LOAD_LATENCY, pst_pkg::pst_job_t,
    pst_pkg::pst_stream_e, pst_pkg::STREAM_SEARCH, pst_pkg::pst_line_t, pst_pkg::segment_words,
    pst_pkg::kernel_words, pst_pkg::beat_cycles;
#(
    parameter  int unsigned ARRAY_ROWS     = pst_pkg::ARRAY_ROWS,
    parameter  int unsigned ARRAY_COLS     = pst_pkg::ARRAY_COLS,
    parameter  int unsigned KERNEL_SAMPLES = pst_pkg::KERNEL_SAMPLES,
    parameter  int unsigned KERNEL_LINES   = pst_pkg::KERNEL_LINES,
    parameter  int unsigned SEARCH_RAMS    = pst_pkg::SEARCH_RAMS,
    parameter  int unsigned REF_RAMS       = pst_pkg::REF_RAMS,
    parameter  int unsigned LINE_WORDS     = pst_pkg::LINE_WORDS,
    parameter  int unsigned DISPATCH_GAP   = 4096,
    localparam int unsigned ARRAYS         = 2,
    localparam int unsigned SEG_WORDS      = segment_words(KERNEL_SAMPLES, ARRAY_COLS),
    localparam int unsigned KERN_WORDS     = kernel_words(KERNEL_SAMPLES),
    localparam int unsigned SEG_INDEX_W    = (SEG_WORDS > 1) ? $clog2(SEG_WORDS) : 1,
    localparam int unsigned KERN_INDEX_W   = (KERN_WORDS > 1) ? $clog2(KERN_WORDS) : 1
) (
    input logic                           clk,
    input logic                           rst_n,
    // Only the line and sample counts of the job are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input pst_job_t                       csr_unit_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           csr_unit_start,
    input logic                           csr_unit_abort,
    input logic                           band_csr_idle,
    input logic                           band_rdma_req_valid,
    input pst_stream_e                    band_rdma_req_stream,
    input logic        [     LINES_W-1:0] band_rdma_req_line,
    input logic                           rdma_band_req_ready,
    input logic                           rdma_band_fill_valid,
    input pst_stream_e                    rdma_band_fill_stream,
    input logic                           rdma_band_fill_last,
    input logic        [             1:0] band_rdma_fill_ready,
    input logic                           band_corr_beat,
    input logic                           band_corr_line_valid [ARRAYS],
    input pst_line_t                      band_corr_line       [ARRAYS],
    input logic                           band_corr_seg_valid  [ARRAYS],
    input logic        [ SEG_INDEX_W-1:0] band_corr_seg_index  [ARRAYS],
    input logic                           band_corr_kern_valid [ARRAYS],
    input logic        [KERN_INDEX_W-1:0] band_corr_kern_index [ARRAYS],
    input logic        [      ARRAYS-1:0] corr_band_ready,
    input logic        [ SEARCH_RAMS-1:0] sram_read_s0,
    input logic        [ SEARCH_RAMS-1:0] sram_write_s1,
    input logic        [    REF_RAMS-1:0] rram_read_s0,
    input logic        [    REF_RAMS-1:0] rram_write_s1,
    input logic                           search_req_pending,
    input logic        [     LINES_W-1:0] search_req_line,
    input logic                           search_req_take,
    input logic                           ref_req_pending,
    input logic        [     LINES_W-1:0] ref_req_line,
    input logic                           ref_req_take
);

  localparam int unsigned BEAT = beat_cycles(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int unsigned SEARCH_BELOW = ARRAY_ROWS / 2 + KERNEL_LINES / 2;
  localparam int unsigned SEARCH_ABOVE = (ARRAY_ROWS - 1 - ARRAY_ROWS / 2)
      + (KERNEL_LINES - 1 - KERNEL_LINES / 2);
  localparam int unsigned REF_BELOW = KERNEL_LINES / 2;
  localparam int unsigned REF_ABOVE = KERNEL_LINES - 1 - KERNEL_LINES / 2;
  localparam int unsigned X_BEFORE = ARRAY_COLS / 2 + KERNEL_SAMPLES / 2;
  localparam int unsigned X_AFTER = (ARRAY_COLS - 1 - ARRAY_COLS / 2)
      + (KERNEL_SAMPLES - 1 - KERNEL_SAMPLES / 2);

  // Job
  logic        [  LINES_W-1:0] lines_q;
  logic        [SAMPLES_W-1:0] samples_q;
  logic                        started_q;
  logic                        aborted_q;
  logic                        running;
  int unsigned                 grid_x;
  int unsigned                 grid_y;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_q   <= '0;
      samples_q <= '0;
      started_q <= 1'b0;
      aborted_q <= 1'b0;
    end else if (csr_unit_start) begin
      lines_q   <= csr_unit_job.lines;
      samples_q <= csr_unit_job.samples;
      started_q <= 1'b1;
      aborted_q <= 1'b0;
    end else if (csr_unit_abort) begin
      aborted_q <= 1'b1;
    end
  end

  assign running = started_q && !aborted_q && !csr_unit_abort;
  assign grid_x  = int'(samples_q) / 16;
  assign grid_y  = (int'(lines_q) + 1) / 2;

  // Beat phase
  int unsigned phase;
  int unsigned phase_q;

  assign phase = band_corr_beat ? 0 : phase_q + 1;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 0;
    end else begin
      phase_q <= phase;
    end
  end

  // Requests and fills per stream
  logic req_fire;
  logic fill_fire;
  int   stream;
  int   req_stream;
  int   requested_q[2];
  int   filled_q   [2];
  int   fill_word_q[2];

  assign req_fire = band_rdma_req_valid && rdma_band_req_ready;
  assign fill_fire = rdma_band_fill_valid && band_rdma_fill_ready[rdma_band_fill_stream] && running;
  assign stream = (rdma_band_fill_stream == STREAM_SEARCH) ? 1 : 0;
  assign req_stream = (band_rdma_req_stream == STREAM_SEARCH) ? 1 : 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requested_q <= '{default: 0};
      filled_q    <= '{default: 0};
      fill_word_q <= '{default: 0};
    end else if (csr_unit_start) begin
      requested_q <= '{default: 0};
      filled_q    <= '{default: 0};
      fill_word_q <= '{default: 0};
    end else begin
      if (req_fire) begin
        requested_q[req_stream] <= requested_q[req_stream] + 1;
      end
      if (fill_fire) begin
        fill_word_q[stream] <= rdma_band_fill_last ? 0 : fill_word_q[stream] + 1;
        if (rdma_band_fill_last) begin
          filled_q[stream] <= filled_q[stream] + 1;
        end
      end
    end
  end

  // Points due, waiting and in flight
  int unsigned              next_index_q;
  int unsigned              next_i_q;
  int unsigned              next_j_q;
  logic        [ARRAYS-1:0] loading_q;
  logic        [ARRAYS-1:0] inflight_q;
  logic        [ARRAYS-1:0] last_line_q;
  int unsigned              y_q          [ARRAYS];
  logic        [ARRAYS-1:0] first_seen;
  logic        [ARRAYS-1:0] load_done;
  logic                     points_left;

  assign points_left = running && (next_index_q < grid_x * grid_y);

  for (genvar array = 0; array < ARRAYS; array++) begin : g_seen
    assign first_seen[array] = band_corr_line_valid[array] && band_corr_line[array].first;
    assign load_done[array] = band_corr_seg_valid[array] && last_line_q[array]
        && (band_corr_seg_index[array] == SEG_INDEX_W'(SEG_WORDS - 1));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_index_q <= 0;
      next_i_q     <= 0;
      next_j_q     <= 0;
      loading_q    <= '0;
      inflight_q   <= '0;
      last_line_q  <= '0;
      y_q          <= '{default: 0};
    end else begin
      if (csr_unit_start) begin
        next_index_q <= 0;
        next_i_q     <= 0;
        next_j_q     <= 0;
      end else if (|first_seen) begin
        next_index_q <= next_index_q + 1;
        if (next_i_q + 1 == grid_x) begin
          next_i_q <= 0;
          next_j_q <= next_j_q + 1;
        end else begin
          next_i_q <= next_i_q + 1;
        end
      end
      for (int array = 0; array < ARRAYS; array++) begin
        if (band_corr_line_valid[array]) begin
          loading_q[array]   <= !band_corr_line[array].last;
          last_line_q[array] <= band_corr_line[array].last;
          if (band_corr_line[array].first) begin
            inflight_q[array] <= 1'b1;
            y_q[array]        <= 2 * int'(band_corr_line[array].point.grid_y);
          end
        end else if (load_done[array]) begin
          inflight_q[array]  <= 1'b0;
          last_line_q[array] <= 1'b0;
        end
      end
    end
  end

  // Conditions at the beat that a dispatch saw
  logic [ARRAYS-1:0] ready_beat_q;
  logic [ARRAYS-1:0] free_beat_q;
  logic              abort_beat_q;
  int                search_res_beat_q;
  int                ref_res_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_beat_q      <= '0;
      free_beat_q       <= '0;
      abort_beat_q      <= 1'b0;
      search_res_beat_q <= 0;
      ref_res_beat_q    <= 0;
    end else if (band_corr_beat) begin
      ready_beat_q      <= corr_band_ready;
      free_beat_q       <= ~loading_q;
      abort_beat_q      <= csr_unit_abort || !started_q || aborted_q;
      search_res_beat_q <= filled_q[1];
      ref_res_beat_q    <= filled_q[0];
    end
  end

  // Window rule: line n of a stream may take its RAM only when the line n - RAMS is below every
  // point in flight or waiting.
  function automatic logic line_free(input int line, input int stream_index);
    int   rams;
    int   below;
    int   above;
    logic ok;
    rams = stream_index == 1 ? int'(SEARCH_RAMS) : int'(REF_RAMS);
    below = stream_index == 1 ? int'(SEARCH_BELOW) : int'(REF_BELOW);
    above = stream_index == 1 ? int'(SEARCH_ABOVE) : int'(REF_ABOVE);
    ok = 1'b1;
    for (int array = 0; array < ARRAYS; array++) begin
      if (inflight_q[array]) begin
        if (line + below >= int'(y_q[array]) + rams || line <= int'(y_q[array]) + above) begin
          ok = 1'b0;
        end
      end
    end
    if (points_left && (line + below >= 2 * int'(next_j_q) + rams)) begin
      ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic logic point_resident(input int unsigned y, input int search_res,
                                          input int ref_res);
    int lines;
    int search_need;
    int ref_need;
    lines = int'(lines_q);
    search_need = int'(y) + int'(SEARCH_ABOVE);
    ref_need = int'(y) + int'(REF_ABOVE);
    if (search_need > lines - 1) search_need = lines - 1;
    if (ref_need > lines - 1) ref_need = lines - 1;
    return (search_need < search_res) && (ref_need < ref_res);
  endfunction

  function automatic logic point_outside(input int unsigned i, input int unsigned j);
    int x;
    int y;
    x = 16 * int'(i) + 8;
    y = 2 * int'(j);
    return (y < int'(SEARCH_BELOW)) || (y + int'(SEARCH_ABOVE) > int'(lines_q) - 1)
        || (x < int'(X_BEFORE)) || (x + int'(X_AFTER) > int'(samples_q) - 1);
  endfunction

  // Line requests
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_rdma_req_valid && !rdma_band_req_ready && !csr_unit_abort && !csr_unit_start
      |=> band_rdma_req_valid && $stable(
      band_rdma_req_stream
  ) && $stable(
      band_rdma_req_line
  ))
  else $error("band request dropped or changed before it was taken");

  a_req_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_fire |-> int'(band_rdma_req_line) == requested_q[req_stream]
                   && band_rdma_req_line < lines_q)
  else $error("band request for line %0d out of order or outside the frame", band_rdma_req_line);

  a_req_window :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire && !csr_unit_abort |-> line_free(
      int'(band_rdma_req_line), req_stream
  ))
  else $error("band requested line %0d before its RAM retired", band_rdma_req_line);

  a_req_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aborted_q || !started_q) |-> !band_rdma_req_valid)
  else $error("band request outside a running job");

  // Line fills
  a_fill_ready :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> band_rdma_fill_ready == 2'b11)
  else $error("band fill ready low");

  a_fill_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_fire |-> filled_q[stream] < requested_q[stream])
  else $error("fill beat for a line that was not requested");

  a_fill_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_fire |-> rdma_band_fill_last == (fill_word_q[stream] == int'(samples_q) / 8 - 1))
  else $error("fill line length differs from the job's samples");

  a_fill_window :
  assert property (@(posedge clk) disable iff (!rst_n) fill_fire |-> line_free(
      filled_q[stream], stream
  ))
  else $error("fill into a RAM whose line a point in flight or waiting still needs");

  a_ram_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(|(sram_read_s0 & sram_write_s1)) && !(|(rram_read_s0 & rram_write_s1)))
  else $error("line RAM read and written in one cycle");

  a_line_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_unit_start |-> int'(csr_unit_job.samples) / 8 <= int'(LINE_WORDS))
  else $error("job line longer than the line RAMs");

  // Dispatch and loads per array
  for (genvar array = 0; array < ARRAYS; array++) begin : g_array
    localparam int unsigned LOAD_PHASE = LOAD_LATENCY + array * SEG_WORDS;

    a_dispatch_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        first_seen[array] |-> next_index_q < grid_x * grid_y
            && int'(band_corr_line[array].point.index) == int'(next_index_q)
            && int'(band_corr_line[array].point.grid_x) == int'(next_i_q)
            && int'(band_corr_line[array].point.grid_y) == int'(next_j_q)
            && band_corr_line[array].point.last == (next_index_q + 1 == grid_x * grid_y)
            && band_corr_line[array].point.out_of_frame == point_outside(
        next_i_q, next_j_q
    ))
    else
      $error(
          "array %0d dispatched point %0d (%0d, %0d, %0b, %0b), expected %0d (%0d, %0d, %0b, %0b)",
          array,
          band_corr_line[array].point.index,
          band_corr_line[array].point.grid_x,
          band_corr_line[array].point.grid_y,
          band_corr_line[array].point.out_of_frame,
          band_corr_line[array].point.last,
          next_index_q,
          next_i_q,
          next_j_q,
          point_outside(
              next_i_q, next_j_q
          ),
          next_index_q + 1 == grid_x * grid_y
      );

    a_dispatch_allowed :
    assert property (@(posedge clk) disable iff (!rst_n)
        first_seen[array] |-> ready_beat_q[array] && free_beat_q[array] && !abort_beat_q
            && point_resident(
        2 * next_j_q, search_res_beat_q, ref_res_beat_q
    ))
    else
      $error("array %0d dispatched without ready, while busy, aborting or before its lines", array);

    if (array == 1) begin : g_prefer
      a_dispatch_prefer :
      assert property (@(posedge clk) disable iff (!rst_n)
          first_seen[1] |-> !(ready_beat_q[0] && free_beat_q[0]))
      else $error("array 1 took a point that array 0 was free and ready for");
    end

    a_line_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        band_corr_line_valid[array] |-> phase == LOAD_PHASE)
    else $error("array %0d line announced in beat cycle %0d", array, phase);

    a_line_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        band_corr_line_valid[array] |-> band_corr_line[array].first == !loading_q[array])
    else $error("array %0d line announcement breaks the point's line sequence", array);

    a_line_next :
    assert property (@(posedge clk) disable iff (!rst_n)
        band_corr_line_valid[array] && !band_corr_line[array].last
        |-> ##BEAT band_corr_line_valid[array] && !band_corr_line[array].first)
    else $error("array %0d point missed a line load", array);

    a_seg_words :
    assert property (@(posedge clk) disable iff (!rst_n)
        band_corr_seg_valid[array] |-> (inflight_q[array] || band_corr_line_valid[array])
            && phase == LOAD_PHASE + int'(band_corr_seg_index[array]))
    else
      $error(
          "array %0d segment word %0d in beat cycle %0d", array, band_corr_seg_index[array], phase
      );

    a_kern_words :
    assert property (@(posedge clk) disable iff (!rst_n)
        band_corr_kern_valid[array] |-> (inflight_q[array] || band_corr_line_valid[array])
            && phase == LOAD_PHASE + int'(band_corr_kern_index[array]))
    else
      $error(
          "array %0d kernel word %0d in beat cycle %0d", array, band_corr_kern_index[array], phase
      );

    a_line_words :
    assert property (@(posedge clk) disable iff (!rst_n)
        band_corr_line_valid[array] |-> band_corr_seg_valid[array] [* SEG_WORDS])
    else $error("array %0d line without all its segment words", array);

    a_line_kern :
    assert property (@(posedge clk) disable iff (!rst_n)
        band_corr_line_valid[array] |-> band_corr_kern_valid[array] [* KERN_WORDS])
    else $error("array %0d line without all its kernel words", array);

    a_idle_loads :
    assert property (@(posedge clk) disable iff (!rst_n)
        band_csr_idle |-> !inflight_q[array] && !band_corr_line_valid[array])
    else $error("band idle while array %0d is loaded", array);
  end

  // Idle
  // Dispatch progress, from the specification's timing bound between consecutive points
  int unsigned dispatch_gap_q;
  logic        fill_wait;

  // The next point waits on the read side when its lines are all requested, or a request waits for
  // the read manager, and not yet all filled. The band cannot tell a held or late AXI read, which
  // the bound leaves out, from a prompt one, so these cycles are not counted here. The top-level
  // latency checker counts them against the memory's bounds.
  assign fill_wait = !point_resident(2 * next_j_q, filled_q[1], filled_q[0])
      && (point_resident(2 * next_j_q, requested_q[1], requested_q[0])
          || band_rdma_req_valid && !rdma_band_req_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_gap_q <= 0;
    end else if (csr_unit_start || (|first_seen) || next_index_q == 0 || !points_left
        || (band_corr_beat && corr_band_ready == '0)) begin
      // A beat with no array ready is a stall from downstream (slow write responses), which
      // the dispatch bound does not cover, so the count starts again
      dispatch_gap_q <= 0;
    end else if (dispatch_gap_q <= DISPATCH_GAP && !fill_wait) begin
      dispatch_gap_q <= dispatch_gap_q + 1;
    end
  end

  a_dispatch_gap :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_gap_q <= DISPATCH_GAP)
  else $error("no point dispatched for %0d cycles", DISPATCH_GAP);

  a_idle_fills :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_csr_idle && running |-> !band_rdma_req_valid && requested_q[0] == filled_q[0]
          && requested_q[1] == filled_q[1] && !points_left)
  else $error("band idle with fills expected or points left");

  // Line requests go to the stream whose line is needed by the earlier point row
  function automatic int first_row(input int line, input int unsigned reach);
    int row;
    row = line - int'(reach);
    if (row < 0) begin
      row = 0;
    end
    return (row + int'(pst_pkg::GRID_STEP_Y) - 1) / int'(pst_pkg::GRID_STEP_Y);
  endfunction

  a_request_order_search :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_req_take && ref_req_pending
      |-> first_row(int'(search_req_line), SEARCH_ABOVE) <= first_row(int'(ref_req_line), REF_ABOVE))
  else $error("search line %0d requested ahead of reference line %0d of an earlier point row",
              search_req_line, ref_req_line);

  a_request_order_ref :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_req_take && search_req_pending
      |-> first_row(int'(ref_req_line), REF_ABOVE) <= first_row(int'(search_req_line), SEARCH_ABOVE))
  else $error("reference line %0d requested ahead of search line %0d of an earlier point row",
              ref_req_line, search_req_line);

endmodule
