// Unit testbench for pst_norm feeding pst_peak: lane values, records, drain pace and ready loop
module tb_normpeak
  import pst_pkg::NORM_LANES, pst_pkg::LANE_W, pst_pkg::NCC_W, pst_pkg::POINT_W, pst_pkg::GRID_X_W,
      pst_pkg::GRID_Y_W, pst_pkg::SKS_W, pst_pkg::SUM_W, pst_pkg::SQUARE_SUM_W, pst_pkg::RECORD_W,
      pst_pkg::pst_job_t, pst_pkg::pst_point_t, pst_pkg::pst_corr_beat_t, pst_pkg::pst_wstat_beat_t,
      pst_pkg::pst_lane_beat_t, pst_pkg::pst_record_t;
#(
    parameter int unsigned ARRAY_ROWS = pst_pkg::ARRAY_ROWS,
    parameter int unsigned ARRAY_COLS = pst_pkg::ARRAY_COLS
);

  localparam int unsigned BEATS = (ARRAY_ROWS * ARRAY_COLS + NORM_LANES - 1) / NORM_LANES;

  localparam int unsigned PACE_CYCLES = 120;
  localparam longint unsigned READY_LOOP_LIMIT = 96;
  localparam longint unsigned TIMEOUT_CYCLES = 2_000_000;
  localparam int unsigned REPORT_LIMIT = 10;
  // 2^-19 in units of 2^-40
  localparam longint LANE_TOLERANCE = 64'sd1 <<< 21;

  typedef struct {
    logic signed [NCC_W-1:0] threshold;
    bit                      pace;
    int unsigned             ready_percent;
    int unsigned             first;
    int unsigned             count;
  } group_t;

  logic                                         clk;
  logic                                         rst_n;
  pst_job_t                                     job;
  logic                                         corr_norm_valid;
  pst_corr_beat_t                               corr_norm_beat;
  pst_wstat_beat_t                              wstat_norm_beat;
  logic                                         norm_corr_ready;
  logic                                         norm_peak_valid;
  pst_lane_beat_t                               norm_peak_beat;
  logic                                         peak_norm_ready;
  logic                                         norm_csr_idle;
  logic                                         peak_wdma_valid;
  pst_record_t                                  peak_wdma_record;
  logic                                         wdma_peak_ready;
  logic                                         peak_csr_idle;

  // Test data
  string                                        dir;
  group_t                                       groups            [];
  pst_point_t                                   points            [];
  pst_corr_beat_t                               corr_beats        [];
  pst_wstat_beat_t                              wstat_beats       [];
  logic            [NORM_LANES-1:0][LANE_W-1:0] lane_expected     [];
  logic            [NORM_LANES-1:0]             es_zero_expected  [];
  logic                                         ek_zero_expected  [];
  longint                                       exact             [] [NORM_LANES];
  logic            [  RECORD_W-1:0]             record_expected   [];

  // Progress and results
  longint unsigned                              cycle;
  int unsigned                                  ready_percent;
  int unsigned                                  failures;
  int unsigned                                  beats_seen;
  int unsigned                                  records_seen;
  int unsigned                                  lanes_checked;
  longint                                       largest_error;
  longint unsigned                              largest_loop;
  int unsigned                                  loops_measured;
  longint unsigned                              loop_start;
  longint unsigned                              loop_stalls;
  longint unsigned                              largest_free_loop;
  bit                                           loop_open;
  longint unsigned                              largest_slip;
  longint unsigned                              shortest_period;
  longint unsigned                              previous_start;

  pst_norm u_norm (
      .clk            (clk),
      .rst_n          (rst_n),
      .corr_norm_valid(corr_norm_valid),
      .corr_norm_beat (corr_norm_beat),
      .wstat_norm_beat(wstat_norm_beat),
      .norm_corr_ready(norm_corr_ready),
      .norm_peak_valid(norm_peak_valid),
      .norm_peak_beat (norm_peak_beat),
      .peak_norm_ready(peak_norm_ready),
      .norm_csr_idle  (norm_csr_idle)
  );

  pst_peak #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS)
  ) u_peak (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_unit_job    (job),
      .norm_peak_valid (norm_peak_valid),
      .norm_peak_beat  (norm_peak_beat),
      .peak_norm_ready (peak_norm_ready),
      .peak_wdma_valid (peak_wdma_valid),
      .peak_wdma_record(peak_wdma_record),
      .wdma_peak_ready (wdma_peak_ready),
      .peak_csr_idle   (peak_csr_idle)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > TIMEOUT_CYCLES) begin
      $fatal(1, "tb_normpeak: timeout after %0d cycles", cycle);
    end
  end

  function automatic void fail(string message);
    failures++;
    if (failures <= REPORT_LIMIT) begin
      $display("ERROR tb_normpeak: %s", message);
    end
  endfunction

  function automatic int lane_int(logic [LANE_W-1:0] lane);
    return int'($signed(lane));
  endfunction

  // Inputs written by gen.py
  task automatic load_files();
    int fd;
    int group_count;
    int point_count;
    int found;
    int unsigned threshold;
    int unsigned pace;
    logic [SQUARE_SUM_W-1:0] sss[NORM_LANES];
    logic [SKS_W-1:0] sks[NORM_LANES];
    logic [SUM_W-1:0] ss[NORM_LANES];
    logic [LANE_W-1:0] lane[NORM_LANES];
    logic [63:0] value[NORM_LANES];
    logic [NORM_LANES-1:0] mask;
    logic [SUM_W-1:0] sk;
    logic [SQUARE_SUM_W-1:0] skk;
    logic flag;
    logic [RECORD_W-1:0] record;
    int unsigned index, grid_y, grid_x, out_of_frame, last;

    if (!$value$plusargs("dir=%s", dir)) begin
      $fatal(1, "tb_normpeak: +dir=DIR is required");
    end
    fd = $fopen({dir, "/sizes.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_normpeak: cannot open %s/sizes.txt", dir);
    found = $fscanf(fd, "%d %d", group_count, point_count);
    $fclose(fd);
    if (found != 2 || group_count < 1 || point_count < 1) $fatal(1, "tb_normpeak: bad sizes.txt");

    groups = new[group_count];
    points = new[point_count];
    record_expected = new[point_count];
    corr_beats = new[point_count * BEATS];
    wstat_beats = new[point_count * BEATS];
    lane_expected = new[point_count * BEATS];
    es_zero_expected = new[point_count * BEATS];
    ek_zero_expected = new[point_count * BEATS];
    exact = new[point_count * BEATS];

    fd = $fopen({dir, "/groups.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_normpeak: cannot open groups.txt");
    foreach (groups[g]) begin
      found = $fscanf(
          fd,
          "%h %d %d %d %d",
          threshold,
          pace,
          groups[g].ready_percent,
          groups[g].first,
          groups[g].count
      );
      if (found != 5) $fatal(1, "tb_normpeak: bad groups.txt line %0d", g);
      groups[g].threshold = NCC_W'(threshold);
      groups[g].pace = pace != 0;
    end
    $fclose(fd);

    fd = $fopen({dir, "/points.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_normpeak: cannot open points.txt");
    foreach (points[p]) begin
      found = $fscanf(fd, "%h %h %h %d %d", index, grid_y, grid_x, out_of_frame, last);
      if (found != 5) $fatal(1, "tb_normpeak: bad points.txt line %0d", p);
      points[p].index = POINT_W'(index);
      points[p].grid_y = GRID_Y_W'(grid_y);
      points[p].grid_x = GRID_X_W'(grid_x);
      points[p].out_of_frame = out_of_frame != 0;
      points[p].last = last != 0;
    end
    $fclose(fd);

    fd = $fopen({dir, "/beats.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_normpeak: cannot open beats.txt");
    foreach (corr_beats[b]) begin
      found = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          mask,
          sks[0],
          sks[1],
          sks[2],
          sks[3],
          ss[0],
          ss[1],
          ss[2],
          ss[3],
          sss[0],
          sss[1],
          sss[2],
          sss[3],
          sk,
          skk
      );
      if (found != 15) $fatal(1, "tb_normpeak: bad beats.txt line %0d", b);
      corr_beats[b].first = b % BEATS == 0;
      corr_beats[b].last  = b % BEATS == BEATS - 1;
      corr_beats[b].valid = mask;
      corr_beats[b].point = points[b/BEATS];
      for (int lane_index = 0; lane_index < NORM_LANES; lane_index++) begin
        corr_beats[b].sks[lane_index]  = sks[lane_index];
        wstat_beats[b].ss[lane_index]  = ss[lane_index];
        wstat_beats[b].sss[lane_index] = sss[lane_index];
      end
      wstat_beats[b].sk  = sk;
      wstat_beats[b].skk = skk;
    end
    $fclose(fd);

    fd = $fopen({dir, "/lanes.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_normpeak: cannot open lanes.txt");
    foreach (lane_expected[b]) begin
      found = $fscanf(fd, "%h %h %h %h %h %h", lane[0], lane[1], lane[2], lane[3], mask, flag);
      if (found != 6) $fatal(1, "tb_normpeak: bad lanes.txt line %0d", b);
      for (int lane_index = 0; lane_index < NORM_LANES; lane_index++) begin
        lane_expected[b][lane_index] = lane[lane_index];
      end
      es_zero_expected[b] = mask;
      ek_zero_expected[b] = flag;
    end
    $fclose(fd);

    fd = $fopen({dir, "/exact.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_normpeak: cannot open exact.txt");
    foreach (exact[b]) begin
      found = $fscanf(fd, "%h %h %h %h", value[0], value[1], value[2], value[3]);
      if (found != 4) $fatal(1, "tb_normpeak: bad exact.txt line %0d", b);
      for (int lane_index = 0; lane_index < NORM_LANES; lane_index++) begin
        exact[b][lane_index] = longint'(value[lane_index]);
      end
    end
    $fclose(fd);

    fd = $fopen({dir, "/records.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_normpeak: cannot open records.txt");
    foreach (record_expected[p]) begin
      found = $fscanf(fd, "%h", record);
      if (found != 1) $fatal(1, "tb_normpeak: bad records.txt line %0d", p);
      record_expected[p] = record;
    end
    $fclose(fd);
  endtask

  // Drain source in the manner of pst_corr and pst_wstat: a drain starts in the cycle after
  // norm_corr_ready was seen high with a point waiting, and runs its beats without a gap
  task automatic drain_point(int unsigned point);
    for (int beat = 0; beat < BEATS; beat++) begin
      corr_norm_valid <= 1'b1;
      corr_norm_beat  <= corr_beats[point*BEATS+beat];
      wstat_norm_beat <= wstat_beats[point*BEATS+beat];
      @(posedge clk);
    end
    corr_norm_valid <= 1'b0;
  endtask

  task automatic run_group(int unsigned group);
    longint unsigned group_start;
    longint unsigned available;

    while (!(norm_csr_idle && peak_csr_idle && records_seen == groups[group].first)) begin
      @(posedge clk);
    end
    job.threshold <= groups[group].threshold;
    ready_percent = groups[group].ready_percent;
    @(posedge clk);
    group_start = cycle;
    for (int unsigned k = 0; k < groups[group].count; k++) begin
      available = groups[group].pace ? group_start + PACE_CYCLES * k : 0;
      while (cycle < available || !norm_corr_ready) begin
        @(posedge clk);
      end
      if (groups[group].pace && cycle - available > largest_slip) begin
        largest_slip = cycle - available;
      end
      if (k > 0 && cycle - previous_start < shortest_period) begin
        shortest_period = cycle - previous_start;
      end
      previous_start = cycle;
      drain_point(groups[group].first + k);
    end
  endtask

  // Lane monitor
  always @(posedge clk) begin
    if (rst_n && norm_peak_valid) begin
      check_beat(beats_seen);
      beats_seen++;
    end
  end

  task automatic check_beat(int unsigned beat);
    longint error;
    pst_corr_beat_t sent;
    sent = corr_beats[beat];
    if (beat >= corr_beats.size()) begin
      fail($sformatf("unexpected beat %0d", beat));
      return;
    end
    if (norm_peak_beat.first != sent.first || norm_peak_beat.last != sent.last
        || norm_peak_beat.valid != sent.valid || norm_peak_beat.point != sent.point) begin
      fail($sformatf("beat %0d framing or descriptor differs", beat));
    end
    if (norm_peak_beat.ek_zero != ek_zero_expected[beat]) begin
      fail(
          $sformatf(
          "beat %0d ek_zero %0b, expected %0b", beat, norm_peak_beat.ek_zero, ek_zero_expected[beat]
          ));
    end
    for (int lane = 0; lane < NORM_LANES; lane++) begin
      if (!sent.valid[lane]) continue;
      lanes_checked++;
      if (norm_peak_beat.lane[lane] != lane_expected[beat][lane]
          || norm_peak_beat.es_zero[lane] != es_zero_expected[beat][lane]) begin
        fail($sformatf(
             "point %0d candidate %0d: lane %0d es_zero %0b, expected %0d %0b",
             beat / BEATS,
             NORM_LANES * (beat % BEATS) + lane,
             lane_int(
                 norm_peak_beat.lane[lane]
             ),
             norm_peak_beat.es_zero[lane],
             lane_int(
                 lane_expected[beat][lane]
             ),
             es_zero_expected[beat][lane]
             ));
      end
      error = (longint'(lane_int(norm_peak_beat.lane[lane])) <<< 20) - exact[beat][lane];
      if (error < 0) error = -error;
      if (error > largest_error) largest_error = error;
      if (error > LANE_TOLERANCE) begin
        fail($sformatf(
             "point %0d candidate %0d: lane %0d is %0d x 2^-40 from the exact NCC",
             beat / BEATS,
             NORM_LANES * (beat % BEATS) + lane,
             lane_int(
                 norm_peak_beat.lane[lane]
             ),
             error
             ));
      end
    end
  endtask

  // Record sink with random back-pressure
  always @(posedge clk) begin
    if (!rst_n) begin
      wdma_peak_ready <= 1'b0;
    end else begin
      if (peak_wdma_valid && wdma_peak_ready) begin
        if (records_seen >= record_expected.size()) begin
          fail("record beyond the last point");
        end else begin
          if (peak_wdma_record.data != record_expected[records_seen]
              || peak_wdma_record.index != points[records_seen].index
              || peak_wdma_record.last != points[records_seen].last) begin
            fail($sformatf(
                 "point %0d: record %016h index %0d last %0b, expected %016h %0d %0b",
                 records_seen,
                 peak_wdma_record.data,
                 peak_wdma_record.index,
                 peak_wdma_record.last,
                 record_expected[records_seen],
                 points[records_seen].index,
                 points[records_seen].last
                 ));
          end
        end
        records_seen++;
      end
      wdma_peak_ready <= $urandom_range(99) < ready_percent;
    end
  end

  // Ready loop, from a first beat at the peak unit to its ready rising again. Cycles in which a
  // record waits for pst_wdma are left out of the bound, because no unit can promise them.
  always @(posedge clk) begin
    if (rst_n && norm_peak_valid && norm_peak_beat.first) begin
      loop_open   <= 1'b1;
      loop_start  <= cycle;
      loop_stalls <= 0;
    end else if (rst_n && loop_open && peak_norm_ready) begin
      loop_open <= 1'b0;
      loops_measured++;
      if (cycle - loop_start > largest_loop) largest_loop = cycle - loop_start;
      if (cycle - loop_start - loop_stalls > largest_free_loop) begin
        largest_free_loop = cycle - loop_start - loop_stalls;
      end
      if (cycle - loop_start - loop_stalls > READY_LOOP_LIMIT) begin
        fail($sformatf(
             "ready loop of %0d cycles, %0d of them with the record waiting",
             cycle - loop_start,
             loop_stalls
             ));
      end
    end else if (loop_open && peak_wdma_valid && !wdma_peak_ready) begin
      loop_stalls <= loop_stalls + 1;
    end
  end

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    job = '0;
    corr_norm_valid = 1'b0;
    corr_norm_beat = '0;
    wstat_norm_beat = '0;
    ready_percent = 100;
    failures = 0;
    beats_seen = 0;
    records_seen = 0;
    lanes_checked = 0;
    largest_error = 0;
    largest_loop = 0;
    largest_free_loop = 0;
    loop_stalls = 0;
    loops_measured = 0;
    loop_open = 1'b0;
    largest_slip = 0;
    shortest_period = '1;
    previous_start = 0;
    load_files();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    foreach (groups[g]) begin
      previous_start = '1;
      run_group(g);
    end
    while (!(records_seen == points.size() && norm_csr_idle && peak_csr_idle)) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);

    if (beats_seen != corr_beats.size()) fail($sformatf("%0d beats seen", beats_seen));
    if (records_seen != points.size()) fail($sformatf("%0d records seen", records_seen));
    if (loops_measured != points.size()) fail($sformatf("%0d ready loops", loops_measured));
    if (largest_slip != 0) fail($sformatf("a paced drain slipped by %0d cycles", largest_slip));
    $display("tb_normpeak: %0d points, %0d lane values checked", points.size(), lanes_checked);
    $display("tb_normpeak: largest lane error %0.3f x 2^-19", real'(largest_error) / 2.0 ** 21);
    $display("tb_normpeak: ready loop at most %0d cycles without output stalls, %0d with them",
             largest_free_loop, largest_loop);
    $display("tb_normpeak: drain period at least %0d cycles, paced drains slipped by %0d",
             shortest_period, largest_slip);
    if (failures != 0) begin
      $fatal(1, "tb_normpeak: %0d failures", failures);
    end
    $display("PASS tb_normpeak");
    $finish;
  end

endmodule
