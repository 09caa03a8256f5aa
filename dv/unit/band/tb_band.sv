// Unit testbench of pst_band
//
// A behavioural line source stands in for pst_rdma and two simple array models drive ready.
// Expected behaviour comes from the specification, with frame words given by a hash of stream,
// line and word.
module tb_band #(
    parameter int unsigned ARRAY_ROWS     = pst_pkg::ARRAY_ROWS,
    parameter int unsigned ARRAY_COLS     = pst_pkg::ARRAY_COLS,
    parameter int unsigned KERNEL_SAMPLES = pst_pkg::KERNEL_SAMPLES,
    parameter int unsigned KERNEL_LINES   = pst_pkg::KERNEL_LINES,
    parameter int unsigned SEARCH_RAMS    = pst_pkg::SEARCH_RAMS,
    parameter int unsigned REF_RAMS       = pst_pkg::REF_RAMS
);
  import pst_pkg::*;

  localparam int unsigned ARRAYS = 2;
  localparam int unsigned SEG_WORDS = segment_words(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int unsigned KERN_WORDS = kernel_words(KERNEL_SAMPLES);
  localparam int unsigned SEG_INDEX_W = (SEG_WORDS > 1) ? $clog2(SEG_WORDS) : 1;
  localparam int unsigned KERN_INDEX_W = (KERN_WORDS > 1) ? $clog2(KERN_WORDS) : 1;
  localparam int unsigned BEAT = beat_cycles(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int SEG_LEAD = segment_lead(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int KERN_LEAD = kernel_lead(KERNEL_SAMPLES);

  // Point geometry from the specification
  localparam int ROW_FIRST = -int'(ARRAY_ROWS / 2);
  localparam int KLINE_FIRST = -int'(KERNEL_LINES / 2);
  localparam int SEARCH_LOW = ROW_FIRST + KLINE_FIRST;
  localparam int SEARCH_HIGH = ROW_FIRST + int'(ARRAY_ROWS) - 1 + KLINE_FIRST
      + int'(KERNEL_LINES) - 1;
  localparam int REF_LOW = KLINE_FIRST;
  localparam int REF_HIGH = KLINE_FIRST + int'(KERNEL_LINES) - 1;
  localparam int X_LOW = -int'(ARRAY_COLS / 2) - int'(KERNEL_SAMPLES / 2);
  localparam int X_HIGH = int'(ARRAY_COLS) - 1 - int'(ARRAY_COLS / 2)
      + int'(KERNEL_SAMPLES) - 1 - int'(KERNEL_SAMPLES / 2);
  localparam int STREAM_RAMS[2] = '{REF_RAMS, SEARCH_RAMS};
  localparam int STREAM_LOW[2] = '{REF_LOW, SEARCH_LOW};
  localparam int STREAM_HIGH[2] = '{REF_HIGH, SEARCH_HIGH};

  // DUT
  logic                                           clk;
  logic                                           rst_n;
  pst_job_t                                       csr_unit_job;
  logic                                           csr_unit_start;
  logic                                           csr_unit_abort;
  logic                                           band_csr_idle;
  logic                                           band_rdma_req_valid;
  pst_stream_e                                    band_rdma_req_stream;
  logic        [     LINES_W-1:0]                 band_rdma_req_line;
  logic                                           rdma_band_req_ready;
  logic                                           rdma_band_fill_valid;
  pst_stream_e                                    rdma_band_fill_stream;
  logic        [  AXI_DATA_W-1:0]                 rdma_band_fill_data;
  logic                                           rdma_band_fill_last;
  logic        [             1:0]                 band_rdma_fill_ready;
  logic                                           band_corr_beat;
  logic                                           band_corr_line_valid  [ARRAYS];
  pst_line_t                                      band_corr_line        [ARRAYS];
  logic                                           band_corr_seg_valid   [ARRAYS];
  logic        [ SEG_INDEX_W-1:0]                 band_corr_seg_index   [ARRAYS];
  logic        [  ARRAY_ROWS-1:0][AXI_DATA_W-1:0] band_corr_seg_word    [ARRAYS];
  logic                                           band_corr_kern_valid  [ARRAYS];
  logic        [KERN_INDEX_W-1:0]                 band_corr_kern_index  [ARRAYS];
  logic        [  AXI_DATA_W-1:0]                 band_corr_kern_word   [ARRAYS];
  logic        [      ARRAYS-1:0]                 corr_band_ready;

  pst_band #(
      .ARRAY_ROWS    (ARRAY_ROWS),
      .ARRAY_COLS    (ARRAY_COLS),
      .KERNEL_SAMPLES(KERNEL_SAMPLES),
      .KERNEL_LINES  (KERNEL_LINES),
      .SEARCH_RAMS   (SEARCH_RAMS),
      .REF_RAMS      (REF_RAMS)
  ) u_dut (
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

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  longint cycle;

  task automatic fail(input string message);
    $display("FAIL tb_band cycle %0d: %s", cycle, message);
    $fatal(1, "tb_band failed");
  endtask

  // Frame content
  function automatic logic [31:0] mix(input logic [31:0] value);
    logic [31:0] h;
    h = value;
    h = h ^ (h >> 16);
    h = h * 32'h7feb352d;
    h = h ^ (h >> 15);
    h = h * 32'h846ca68b;
    h = h ^ (h >> 16);
    return h;
  endfunction

  int unsigned job_seed;

  function automatic logic [AXI_DATA_W-1:0] frame_word(input int stream, input int line,
                                                       input int word);
    logic [AXI_DATA_W-1:0] data;
    logic [31:0] key;
    key = mix(job_seed ^ (32'(stream) << 30) ^ (32'(line) << 12) ^ 32'(word));
    for (int part = 0; part < AXI_DATA_W / 32; part++) begin
      data[32*part+:32] = mix(key + 32'(part));
    end
    return data;
  endfunction

  // Test settings
  int unsigned req_ready_percent;
  int unsigned fill_gap_percent;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned drain_hold_max;
  int unsigned noisy_ready;

  // Job state
  int          job_lines;
  int          job_samples;
  int          grid_x;
  int          grid_y;
  int          points;
  logic        job_active;
  logic        aborting;
  logic        aborted;

  // Line source
  int          requested            [     2];
  int          queue_line           [     2] [        $];
  longint      queue_time           [     2] [        $];
  longint      next_time            [     2];
  longint      line_done            [     2] [MAX_LINES];
  int          fill_word            [     2];
  int          beat_stream;
  logic        beat_valid;

  // Arrays
  int          next_point;
  logic        loading              [ARRAYS];
  logic        in_flight            [ARRAYS];
  int          point_i              [ARRAYS];
  int          point_y              [ARRAYS];
  int          point_line           [ARRAYS];
  logic        point_last_line      [ARRAYS];
  longint      line_cycle           [ARRAYS];
  int          seg_count            [ARRAYS];
  int          kern_count           [ARRAYS];
  longint      finish_cycle         [ARRAYS];
  longint      drain_empty          [ARRAYS];
  longint      drain_empty_before   [ARRAYS];

  // Beat record
  longint      beat_cycle;
  logic        beat_seen;
  logic        ready_at_beat        [ARRAYS];
  logic        free_at_beat         [ARRAYS];
  logic        abort_at_beat;
  logic        lines_at_beat;
  logic        points_at_beat;
  logic        dispatched_at_beat   [ARRAYS];

  // Statistics
  longint      job_start_cycle;
  longint      first_dispatch_cycle;
  longint      last_load_cycle;
  longint      array_beats_loaded;
  longint      lost_wait_lines;
  longint      lost_other;
  longint      load_words_checked;

  // Lines a point at y needs from a stream
  function automatic int need_line(input int stream, input int y);
    int line;
    line = y + STREAM_HIGH[stream];
    return (line > job_lines - 1) ? job_lines - 1 : line;
  endfunction

  function automatic logic lines_resident(input int y, input longint limit_cycle);
    for (int stream = 0; stream < 2; stream++) begin
      int line;
      line = need_line(stream, y);
      if (line_done[stream][line] < 0 || line_done[stream][line] >= limit_cycle) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A line may take RAM n mod RAMS once no point in flight or waiting needs another line there
  task automatic check_ram_free(input int stream, input int line, input string what);
    int ram;
    ram = line % STREAM_RAMS[stream];
    for (int array = 0; array < ARRAYS; array++) begin
      if (in_flight[array]) begin
        for (
            int used = point_y[array] + STREAM_LOW[stream];
            used <= point_y[array] + STREAM_HIGH[stream];
            used++
        ) begin
          if (used >= 0 && used < job_lines && used % STREAM_RAMS[stream] == ram) begin
            fail($sformatf(
                 "%s of stream %0d line %0d while array %0d reads line %0d",
                 what,
                 stream,
                 line,
                 array,
                 used
                 ));
          end
        end
      end
    end
    if (next_point < points && !aborting) begin
      int y;
      y = 2 * (next_point / grid_x);
      for (int used = y + STREAM_LOW[stream]; used <= y + STREAM_HIGH[stream]; used++) begin
        if (used >= 0 && used < job_lines && used != line && used % STREAM_RAMS[stream] == ram)
        begin
          fail($sformatf(
               "%s of stream %0d line %0d while waiting point %0d needs line %0d",
               what,
               stream,
               line,
               next_point,
               used
               ));
        end
      end
    end
  endtask

  // Requests
  task automatic take_request();
    int stream;
    int line;
    longint ready_time;
    stream = (band_rdma_req_stream == STREAM_SEARCH) ? 1 : 0;
    line   = int'(band_rdma_req_line);
    if (aborting || aborted) begin
      return;
    end
    if (!job_active) fail("line request outside a job");
    if (line != requested[stream]) begin
      fail($sformatf("stream %0d requested line %0d, expected %0d", stream, line, requested[stream]
           ));
    end
    if (line >= job_lines) fail($sformatf("stream %0d requested line %0d outside", stream, line));
    check_ram_free(stream, line, "request");
    requested[stream]++;
    ready_time = cycle + longint'(latency_min + $urandom_range(latency_max - latency_min));
    if (ready_time < next_time[stream]) begin
      ready_time = next_time[stream];
    end
    next_time[stream] = ready_time;
    queue_line[stream].push_back(line);
    queue_time[stream].push_back(ready_time);
  endtask

  // Fill beats
  // Beats of a stream come in line order. The two streams interleave at random, one beat per cycle.
  task automatic take_fill_beat();
    int line;
    line = queue_line[beat_stream][0];
    check_ram_free(beat_stream, line, "fill");
    fill_word[beat_stream]++;
    if (fill_word[beat_stream] == job_samples / 8) begin
      line_done[beat_stream][line] = cycle;
      void'(queue_line[beat_stream].pop_front());
      void'(queue_time[beat_stream].pop_front());
      fill_word[beat_stream] = 0;
    end
  endtask

  task automatic drive_fill();
    int choice;
    int first;
    choice = -1;
    if (!aborting && !aborted && $urandom_range(99) >= fill_gap_percent) begin
      first = $urandom_range(1);
      for (int pick = 0; pick < 2; pick++) begin
        int stream;
        stream = (pick == 0) ? first : 1 - first;
        if (choice < 0 && queue_line[stream].size() > 0 && queue_time[stream][0] <= cycle) begin
          choice = stream;
        end
      end
    end
    beat_valid = (choice >= 0);
    if (beat_valid) begin
      beat_stream = choice;
      rdma_band_fill_stream <= (choice == 1) ? STREAM_SEARCH : STREAM_REF;
      rdma_band_fill_data   <= frame_word(choice, queue_line[choice][0], fill_word[choice]);
      rdma_band_fill_last   <= (fill_word[choice] == job_samples / 8 - 1);
    end
    rdma_band_fill_valid <= beat_valid;
  endtask

  // Arrays
  function automatic logic [AXI_DATA_W-1:0] expected_word(input int stream, input int line,
                                                          input int word);
    if (line < 0 || line >= job_lines || word < 0 || word >= job_samples / 8) begin
      return '0;
    end
    return frame_word(stream, line, word);
  endfunction

  task automatic take_line(input int array);
    pst_line_t line;
    int offset;
    line   = band_corr_line[array];
    offset = int'(LOAD_LATENCY) + array * int'(SEG_WORDS);
    if (!beat_seen || cycle != beat_cycle + longint'(offset)) begin
      fail($sformatf("array %0d line announced %0d cycles after the beat", array, cycle - beat_cycle
           ));
    end
    if (loading[array] && (seg_count[array] != SEG_WORDS || kern_count[array] != KERN_WORDS)) begin
      fail($sformatf(
           "array %0d previous line had %0d segment and %0d kernel words",
           array,
           seg_count[array],
           kern_count[array]
           ));
    end
    if (line.first) begin
      int   i;
      int   j;
      int   x;
      int   y;
      logic outside;
      if (loading[array]) fail($sformatf("array %0d new point before the last line", array));
      if (in_flight[array] && seg_count[array] != SEG_WORDS) begin
        fail($sformatf("array %0d new point before the last words", array));
      end
      if (!job_active) fail("dispatch outside a job");
      if (next_point >= points) fail("dispatch past the last point");
      i = next_point % grid_x;
      j = next_point / grid_x;
      x = 16 * i + 8;
      y = 2 * j;
      outside = (y + SEARCH_LOW < 0) || (y + SEARCH_HIGH > job_lines - 1) || (x + X_LOW < 0)
          || (x + X_HIGH > job_samples - 1);
      if (int'(line.point.index) != next_point || int'(line.point.grid_x) != i
          || int'(line.point.grid_y) != j || line.point.out_of_frame != outside
          || line.point.last != (next_point == points - 1)) begin
        fail($sformatf(
             "array %0d descriptor %0d/%0d/%0d/%0b/%0b, expected %0d/%0d/%0d/%0b/%0b",
             array,
             line.point.index,
             line.point.grid_x,
             line.point.grid_y,
             line.point.out_of_frame,
             line.point.last,
             next_point,
             i,
             j,
             outside,
             next_point == points - 1
             ));
      end
      if (!ready_at_beat[array]) fail($sformatf("array %0d dispatched without ready", array));
      if (!free_at_beat[array]) fail($sformatf("array %0d dispatched while busy", array));
      if (abort_at_beat) fail("dispatch in a beat that started during the abort");
      if (!lines_resident(y, beat_cycle)) begin
        fail($sformatf("point %0d dispatched before its lines were resident", next_point));
      end
      if (array == 1 && ready_at_beat[0] && free_at_beat[0]) begin
        fail("array 1 took a point that array 0 was free and ready for");
      end
      if (next_point == 0) first_dispatch_cycle = beat_cycle;
      dispatched_at_beat[array] = 1'b1;
      next_point++;
      in_flight[array]  = 1'b1;
      point_i[array]    = i;
      point_y[array]    = y;
      point_line[array] = 0;
    end else begin
      if (!loading[array]) fail($sformatf("array %0d line without a point", array));
      if (cycle != line_cycle[array] + longint'(BEAT))
        fail($sformatf("array %0d line late", array));
      point_line[array]++;
    end
    if (line.last != (point_line[array] == int'(KERNEL_LINES) - 1)) begin
      fail($sformatf("array %0d last flag wrong at line %0d", array, point_line[array]));
    end
    if (line.first != (point_line[array] == 0)) fail("first flag wrong");
    loading[array] = !line.last;
    point_last_line[array] = line.last;
    line_cycle[array] = cycle;
    seg_count[array] = 0;
    kern_count[array] = 0;
    array_beats_loaded++;
    if (line.last) begin
      // the array computes this line in the next beat and the sums then wait for the drain
      drain_empty_before[array] = drain_empty[array];
      finish_cycle[array] = beat_cycle + 2 * BEAT - 1;
      drain_empty[array] = (finish_cycle[array] > drain_empty[array] ? finish_cycle[array]
                                                                     : drain_empty[array])
          + longint'(DRAIN_CYCLES + $urandom_range(drain_hold_max));
    end
  endtask

  task automatic take_seg(input int array);
    int w;
    w = int'(band_corr_seg_index[array]);
    if (!in_flight[array]) fail($sformatf("array %0d segment word without a point", array));
    if (w != seg_count[array] || cycle != line_cycle[array] + longint'(w)) begin
      fail($sformatf("array %0d segment word %0d out of slot", array, w));
    end
    for (int row = 0; row < int'(ARRAY_ROWS); row++) begin
      int line;
      int word;
      line = point_y[array] + SEARCH_LOW + row + point_line[array];
      word = (16 * point_i[array] + 8 - SEG_LEAD) / 8 + w;
      if (band_corr_seg_word[array][row] !== expected_word(1, line, word)) begin
        fail($sformatf(
             "array %0d row %0d word %0d (line %0d, frame word %0d) is %h, expected %h",
             array,
             row,
             w,
             line,
             word,
             band_corr_seg_word[array][row],
             expected_word(
                 1, line, word
             )
             ));
      end
    end
    load_words_checked++;
    seg_count[array]++;
    if (point_last_line[array] && seg_count[array] == SEG_WORDS) begin
      in_flight[array] = 1'b0;
      last_load_cycle  = cycle;
    end
  endtask

  task automatic take_kern(input int array);
    int w;
    int line;
    int word;
    w = int'(band_corr_kern_index[array]);
    if (!in_flight[array]) fail($sformatf("array %0d kernel word without a point", array));
    if (w != kern_count[array] || cycle != line_cycle[array] + longint'(w)) begin
      fail($sformatf("array %0d kernel word %0d out of slot", array, w));
    end
    line = point_y[array] + REF_LOW + point_line[array];
    word = (16 * point_i[array] + 8 - KERN_LEAD) / 8 + w;
    if (band_corr_kern_word[array] !== expected_word(0, line, word)) begin
      fail($sformatf(
           "array %0d kernel word %0d (line %0d, frame word %0d) is %h, expected %h",
           array,
           w,
           line,
           word,
           band_corr_kern_word[array],
           expected_word(
               0, line, word
           )
           ));
    end
    kern_count[array]++;
  endtask

  // The array can start a point at the next beat when no point is half loaded and its drain
  // buffer is empty by the end of that beat
  function automatic logic array_ready(input int array);
    longint beat_end;
    beat_end = cycle + longint'(BEAT);
    if (noisy_ready != 0) begin
      return $urandom_range(1) == 1;
    end
    if (loading[array]) begin
      return 1'b0;
    end
    if (finish_cycle[array] == beat_end) begin
      return drain_empty_before[array] <= beat_end;
    end
    return drain_empty[array] <= beat_end;
  endfunction

  // Beat bookkeeping
  // A beat in which an array was free and ready while points remained, and the array got no
  // point, is lost, either waiting for lines or for another reason.
  task automatic take_beat();
    if (beat_seen && cycle != beat_cycle + longint'(BEAT)) fail("beat period wrong");
    if (beat_seen && job_active && !aborting && !aborted && points_at_beat) begin
      for (int array = 0; array < ARRAYS; array++) begin
        if (ready_at_beat[array] && free_at_beat[array] && !dispatched_at_beat[array]) begin
          if (lines_at_beat) lost_other++;
          else lost_wait_lines++;
        end
      end
    end
    for (int array = 0; array < ARRAYS; array++) begin
      if (loading[array] && cycle > line_cycle[array] + longint'(BEAT)) begin
        fail($sformatf("array %0d missed a line load", array));
      end
      ready_at_beat[array] = corr_band_ready[array];
      free_at_beat[array] = !loading[array];
      dispatched_at_beat[array] = 1'b0;
    end
    abort_at_beat = csr_unit_abort;
    points_at_beat = next_point < points;
    lines_at_beat = points_at_beat && lines_resident(2 * (next_point / grid_x), cycle - 4);
    beat_cycle = cycle;
    beat_seen = 1'b1;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (band_corr_beat) take_beat();
      if (band_rdma_req_valid && rdma_band_req_ready) take_request();
      if (rdma_band_fill_valid && band_rdma_fill_ready[rdma_band_fill_stream]) begin
        if (!beat_valid) fail("fill beat taken that the source did not offer");
        take_fill_beat();
      end else if (rdma_band_fill_valid && !aborting && !aborted) begin
        fail("band held a fill beat");
      end
      for (int array = 0; array < ARRAYS; array++) begin
        if (band_corr_line_valid[array]) take_line(array);
        if (band_corr_kern_valid[array]) take_kern(array);
        if (band_corr_seg_valid[array]) take_seg(array);
      end
      if (band_csr_idle && job_active && !aborting && !aborted && !csr_unit_start) begin
        for (int array = 0; array < ARRAYS; array++) begin
          if (in_flight[array]) fail("idle while a point is loaded");
        end
        for (int stream = 0; stream < 2; stream++) begin
          if (queue_line[stream].size() != 0) fail("idle while a fill is expected");
        end
      end
      if (band_csr_idle && (aborting || aborted)) begin
        for (int array = 0; array < ARRAYS; array++) begin
          if (in_flight[array]) fail("idle during the abort while a point is loaded");
        end
      end

      rdma_band_req_ready <= $urandom_range(99) < req_ready_percent;
      drive_fill();
      for (int array = 0; array < ARRAYS; array++) begin
        corr_band_ready[array] <= array_ready(array);
      end
    end
    cycle <= cycle + 1;
  end

  // Jobs
  task automatic start_job(input int lines, input int samples);
    pst_job_t job;
    while (!band_csr_idle) @(posedge clk);
    job = '0;
    job.lines = LINES_W'(lines);
    job.samples = SAMPLES_W'(samples);
    job.ref_base = AXI_ADDR_W'({$urandom, $urandom});
    job.search_base = AXI_ADDR_W'({$urandom, $urandom});
    job.pitch = 32'(4 * samples);
    job.tag = 8'($urandom);
    job_seed = $urandom;
    job_lines = lines;
    job_samples = samples;
    grid_x = samples / 16;
    grid_y = (lines + 1) / 2;
    points = grid_x * grid_y;
    requested = '{default: 0};
    next_time = '{default: 0};
    for (int stream = 0; stream < 2; stream++) begin
      queue_line[stream].delete();
      queue_time[stream].delete();
      for (int line = 0; line < MAX_LINES; line++) line_done[stream][line] = -1;
    end
    beat_valid = 1'b0;
    fill_word  = '{default: 0};
    next_point = 0;
    for (int array = 0; array < ARRAYS; array++) begin
      loading[array]   = 1'b0;
      in_flight[array] = 1'b0;
    end
    array_beats_loaded = 0;
    lost_wait_lines = 0;
    lost_other = 0;
    aborting = 1'b0;
    aborted = 1'b0;
    csr_unit_job   <= job;
    csr_unit_start <= 1'b1;
    @(posedge clk);
    csr_unit_start <= 1'b0;
    job_active = 1'b1;
    job_start_cycle = cycle;
  endtask

  task automatic finish_job(input string name, input longint timeout);
    longint limit;
    limit = cycle + timeout;
    while (!(next_point == points && !in_flight[0] && !in_flight[1] && band_csr_idle)) begin
      if (cycle > limit) begin
        fail($sformatf("%s: timeout with %0d of %0d points dispatched", name, next_point, points));
      end
      @(posedge clk);
    end
    for (int stream = 0; stream < 2; stream++) begin
      if (requested[stream] != job_lines) begin
        fail($sformatf(
             "%s: stream %0d requested %0d of %0d lines", name, stream, requested[stream], job_lines
             ));
      end
      for (int line = 0; line < job_lines; line++) begin
        if (line_done[stream][line] < 0) fail($sformatf("%s: line %0d not filled", name, line));
      end
    end
    job_active = 1'b0;
    $display(
        "tb_band %s: L %0d S %0d, %0d points in %0d cycles, %0d array-beats lost waiting for lines, %0d otherwise",
        name, job_lines, job_samples, points, cycle - job_start_cycle, lost_wait_lines, lost_other);
  endtask

  task automatic run_job(input string name, input int lines, input int samples);
    start_job(lines, samples);
    finish_job(name, 20000 + longint'(points) * 400 + longint'(lines) * samples * 4);
  endtask

  // With a phase from 1 to 4 the abort rises that many cycles after cycle BEAT - 3 of a beat
  // before which an array is free and the next point's lines are resident, so it meets a pending
  // dispatch decision.
  task automatic abort_job(input string name, input int lines, input int samples,
                           input int abort_after, input int phase);
    int dispatched;
    start_job(lines, samples);
    repeat (abort_after) @(posedge clk);
    if (phase > 0) begin
      forever begin
        do @(negedge clk); while (!band_corr_beat);
        repeat (int'(BEAT) - 3) @(negedge clk);
        if (next_point < points && (!loading[0] || !loading[1]) && lines_resident(
                2 * (next_point / grid_x), cycle - 4
            )) begin
          break;
        end
      end
      repeat (phase) @(negedge clk);
    end
    csr_unit_abort <= 1'b1;
    @(posedge clk);
    aborting   = 1'b1;
    dispatched = next_point;
    // the band must finish the points it dispatched and then report idle
    repeat (int'(KERNEL_LINES + 2) * int'(BEAT)) @(posedge clk);
    if (!band_csr_idle) fail($sformatf("%s: not idle after the abort", name));
    for (int array = 0; array < ARRAYS; array++) begin
      if (in_flight[array]) fail($sformatf("%s: array %0d still loading", name, array));
    end
    repeat (50) @(posedge clk);
    if (band_rdma_req_valid) fail($sformatf("%s: request after the abort", name));
    csr_unit_abort <= 1'b0;
    aborted = 1'b1;
    repeat (3 * int'(BEAT)) @(posedge clk);
    if (band_rdma_req_valid || !band_csr_idle)
      fail($sformatf("%s: band woke after the abort", name));
    $display("tb_band %s: aborted after %0d cycles with %0d of %0d points dispatched", name,
             abort_after, dispatched, points);
    job_active = 1'b0;
  endtask

  task automatic report_utilization(input string name);
    $display(
        "tb_band %s: dispatch utilization %0.2f %% over %0d cycles from the first dispatch, %0d array-beats loaded",
        name,
        100.0 * real'(array_beats_loaded) * real'(BEAT) / (2.0 * real'(last_load_cycle - first_dispatch_cycle + 1)),
        last_load_cycle - first_dispatch_cycle + 1, array_beats_loaded);
  endtask

  task automatic set_traffic(input int unsigned ready_percent, input int unsigned gap_percent,
                             input int unsigned lat_min, input int unsigned lat_max,
                             input int unsigned hold_max, input int unsigned noisy);
    req_ready_percent = ready_percent;
    fill_gap_percent = gap_percent;
    latency_min = lat_min;
    latency_max = lat_max;
    drain_hold_max = hold_max;
    noisy_ready = noisy;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    rst_n = 1'b0;
    csr_unit_job = '0;
    csr_unit_start = 1'b0;
    csr_unit_abort = 1'b0;
    rdma_band_req_ready = 1'b0;
    rdma_band_fill_valid = 1'b0;
    rdma_band_fill_stream = STREAM_REF;
    rdma_band_fill_data = '0;
    rdma_band_fill_last = 1'b0;
    corr_band_ready = '0;
    job_active = 1'b0;
    aborting = 1'b0;
    aborted = 1'b0;
    beat_seen = 1'b0;
    beat_valid = 1'b0;
    points = 0;
    next_point = 0;
    grid_x = 1;
    job_lines = 1;
    job_samples = 16;
    load_words_checked = 0;
    for (int array = 0; array < ARRAYS; array++) begin
      loading[array] = 1'b0;
      in_flight[array] = 1'b0;
      finish_cycle[array] = 0;
      drain_empty[array] = 0;
      drain_empty_before[array] = 0;
    end
    set_traffic(70, 20, 5, 60, 40, 0);

    // geometry of the specification at full size
    if (ARRAY_ROWS == 7 && ARRAY_COLS == 31 && KERNEL_SAMPLES == 24 && KERNEL_LINES == 5) begin
      if (SEG_WORDS != 8 || KERN_WORDS != 4 || BEAT != 24 || SEG_LEAD != 32 || KERN_LEAD != 16)
      begin
        fail("package geometry differs from the specification");
      end
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    if (!band_csr_idle) fail("not idle after reset");

    run_job("one line", 1, 16);
    run_job("spec example", 13, 64);
    run_job("narrow", 20, 16);
    run_job("two lines", 2, 32);
    set_traffic(50, 50, 1, 200, 150, 0);
    run_job("slow source", 9, 48);
    run_job("wide", 6, 2048);
    set_traffic(80, 10, 1, 20, 30, 1);
    run_job("random ready", 15, 96);
    set_traffic(70, 20, 5, 60, 40, 0);
    for (int round = 0; round < 4; round++) begin
      run_job($sformatf("random %0d", round), 1 + $urandom_range(39), 16 * (1 + $urandom_range(15
              )));
    end
    abort_job("abort", 40, 256, 3000 + $urandom_range(3000), -1);
    run_job("after abort", 11, 128);
    abort_job("abort at start", 30, 64, 2, -1);
    run_job("after early abort", 7, 80);
    for (int round = 0; round < 8; round++) begin
      int phase;
      phase = 1 + round % 4;
      abort_job($sformatf("abort in beat cycle %0d", (int'(BEAT) - 3 + phase) % BEAT), 12, 64,
                200 + $urandom_range(400), phase);
    end
    run_job("after beat aborts", 5, 32);

    if (!$test$plusargs("quick")) begin
      set_traffic(100, 0, 2, 8, 20, 0);
      run_job("full frame", MAX_LINES, MAX_SAMPLES);
      report_utilization("full frame");
      set_traffic(75, 25, 200, 260, 40, 0);
      run_job("full frame, slow source", MAX_LINES, MAX_SAMPLES);
      report_utilization("full frame, slow source");
    end

    $display("tb_band: %0d load words checked", load_words_checked);
    $display("PASS tb_band");
    $finish;
  end

endmodule
