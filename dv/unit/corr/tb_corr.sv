// Unit test of one correlator array, pst_corr with its pst_wstat

module tb_corr #(
    parameter int unsigned ARRAY_ROWS = pst_pkg::ARRAY_ROWS,
    parameter int unsigned ARRAY_COLS = pst_pkg::ARRAY_COLS,
    parameter int unsigned KERNEL_SAMPLES = pst_pkg::KERNEL_SAMPLES,
    parameter int unsigned KERNEL_LINES = pst_pkg::KERNEL_LINES
);

  localparam int unsigned SEG_SAMPLES = pst_pkg::segment_samples(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int unsigned SEG_SKIP = pst_pkg::segment_skip(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int unsigned SEG_WORDS = pst_pkg::segment_words(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int unsigned KERN_SKIP = pst_pkg::kernel_skip(KERNEL_SAMPLES);
  localparam int unsigned KERN_WORDS = pst_pkg::kernel_words(KERNEL_SAMPLES);
  localparam int unsigned SEG_INDEX_W = (SEG_WORDS > 1) ? $clog2(SEG_WORDS) : 1;
  localparam int unsigned KERN_INDEX_W = (KERN_WORDS > 1) ? $clog2(KERN_WORDS) : 1;
  localparam int unsigned BEAT_CYCLES = pst_pkg::beat_cycles(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int unsigned LOAD_LATENCY = pst_pkg::LOAD_LATENCY;
  localparam int unsigned WORD_SAMPLES = pst_pkg::WORD_SAMPLES;
  localparam int unsigned LANES = pst_pkg::NORM_LANES;
  localparam int unsigned CANDIDATES = ARRAY_ROWS * ARRAY_COLS;
  localparam int unsigned DRAIN_CYCLES = (CANDIDATES + LANES - 1) / LANES;
  localparam int unsigned WINDOW = KERNEL_SAMPLES * KERNEL_LINES;
  localparam int unsigned MAX_ERRORS = 20;

  // The previous point must be captured and drained before the beat that dispatches the next
  // one, which small geometries with one kernel line cannot do
  localparam bit BACK_TO_BACK = KERNEL_SAMPLES + 5 + DRAIN_CYCLES <= KERNEL_LINES * BEAT_CYCLES;

  typedef enum int {
    DATA_RANDOM,
    DATA_FULL_POS,
    DATA_FULL_NEG,
    DATA_KERN_POS_SEG_NEG,
    DATA_KERN_NEG_SEG_POS,
    DATA_ZERO,
    DATA_CONSTANT,
    DATA_IDENTICAL,
    DATA_SPARSE,
    DATA_SMALL,
    DATA_MIXED
  } data_mode_e;

  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_LONG_LOW
  } ready_mode_e;

  // One point: its samples, descriptor and the sums computed directly from the samples
  class point_c;
    data_mode_e mode;
    int kern[KERNEL_LINES][KERNEL_SAMPLES];
    int seg[KERNEL_LINES][ARRAY_ROWS][SEG_SAMPLES];
    pst_pkg::pst_point_t desc;
    longint sks[CANDIDATES];
    longint ss[CANDIDATES];
    longint sss[CANDIDATES];
    longint sk;
    longint skk;

    function void fill(data_mode_e fill_mode);
      int kern_const;
      int seg_const;
      mode = fill_mode;
      kern_const = random_sample();
      seg_const = random_sample();
      for (int line = 0; line < KERNEL_LINES; line++) begin
        for (int t = 0; t < KERNEL_SAMPLES; t++) begin
          kern[line][t] = pick(mode, 1'b1, kern_const);
        end
        for (int row = 0; row < ARRAY_ROWS; row++) begin
          for (int i = 0; i < SEG_SAMPLES; i++) begin
            seg[line][row][i] = pick(mode, 1'b0, seg_const);
          end
        end
      end
      if (mode == DATA_IDENTICAL) begin
        for (int line = 0; line < KERNEL_LINES; line++) begin
          for (int t = 0; t < KERNEL_SAMPLES; t++) begin
            seg[line][ARRAY_ROWS/2][t+ARRAY_COLS/2] = kern[line][t];
          end
        end
      end
      desc = pst_pkg::pst_point_t'($bits(pst_pkg::pst_point_t)'({$urandom(), $urandom()}));
      compute();
    endfunction

    function void compute();
      sk  = 0;
      skk = 0;
      for (int line = 0; line < KERNEL_LINES; line++) begin
        for (int t = 0; t < KERNEL_SAMPLES; t++) begin
          sk += longint'(kern[line][t]);
          skk += kern[line][t] * kern[line][t];
        end
      end
      for (int row = 0; row < ARRAY_ROWS; row++) begin
        for (int col = 0; col < ARRAY_COLS; col++) begin
          int c;
          c = row * ARRAY_COLS + col;
          sks[c] = 0;
          ss[c] = 0;
          sss[c] = 0;
          for (int line = 0; line < KERNEL_LINES; line++) begin
            for (int t = 0; t < KERNEL_SAMPLES; t++) begin
              longint s;
              s = longint'(seg[line][row][t+col]);
              sks[c] += kern[line][t] * s;
              ss[c] += s;
              sss[c] += s * s;
            end
          end
        end
      end
    endfunction
  endclass

  function automatic int random_sample();
    return int'($urandom_range(4095)) - 2048;
  endfunction

  function automatic int pick(data_mode_e mode, bit is_kern, int constant);
    case (mode)
      DATA_FULL_POS: return 2047;
      DATA_FULL_NEG: return -2048;
      DATA_KERN_POS_SEG_NEG: return is_kern ? 2047 : -2048;
      DATA_KERN_NEG_SEG_POS: return is_kern ? -2048 : 2047;
      DATA_ZERO: return 0;
      DATA_CONSTANT: return constant;
      DATA_SPARSE: begin
        case ($urandom_range(
            7
        ))
          0: return 2047;
          1: return -2048;
          default: return 0;
        endcase
      end
      DATA_SMALL: return int'($urandom_range(6)) - 3;
      default: return random_sample();
    endcase
  endfunction

  logic clk;
  logic rst_n;

  // Band to array
  logic band_corr_beat;
  logic band_corr_line_valid;
  pst_pkg::pst_line_t band_corr_line;
  logic band_corr_seg_valid;
  logic [SEG_INDEX_W-1:0] band_corr_seg_index;
  logic [ARRAY_ROWS-1:0][pst_pkg::AXI_DATA_W-1:0] band_corr_seg_word;
  logic band_corr_kern_valid;
  logic [KERN_INDEX_W-1:0] band_corr_kern_index;
  logic [pst_pkg::AXI_DATA_W-1:0] band_corr_kern_word;
  logic corr_band_ready;

  // Drain
  logic corr_wstat_capture;
  logic corr_wstat_shift;
  logic corr_norm_valid;
  pst_pkg::pst_corr_beat_t corr_norm_beat;
  pst_pkg::pst_wstat_beat_t wstat_norm_beat;
  logic norm_corr_ready;
  logic corr_csr_idle;

  pst_corr #(
      .ARRAY_ROWS    (ARRAY_ROWS),
      .ARRAY_COLS    (ARRAY_COLS),
      .KERNEL_SAMPLES(KERNEL_SAMPLES),
      .KERNEL_LINES  (KERNEL_LINES)
  ) u_corr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .band_corr_beat      (band_corr_beat),
      .band_corr_line_valid(band_corr_line_valid),
      .band_corr_line      (band_corr_line),
      .band_corr_seg_valid (band_corr_seg_valid),
      .band_corr_seg_index (band_corr_seg_index),
      .band_corr_seg_word  (band_corr_seg_word),
      .band_corr_kern_valid(band_corr_kern_valid),
      .band_corr_kern_index(band_corr_kern_index),
      .band_corr_kern_word (band_corr_kern_word),
      .corr_band_ready     (corr_band_ready),
      .corr_wstat_capture  (corr_wstat_capture),
      .corr_wstat_shift    (corr_wstat_shift),
      .corr_norm_valid     (corr_norm_valid),
      .corr_norm_beat      (corr_norm_beat),
      .norm_corr_ready     (norm_corr_ready),
      .corr_csr_idle       (corr_csr_idle)
  );

  pst_wstat #(
      .ARRAY_ROWS    (ARRAY_ROWS),
      .ARRAY_COLS    (ARRAY_COLS),
      .KERNEL_SAMPLES(KERNEL_SAMPLES),
      .KERNEL_LINES  (KERNEL_LINES)
  ) u_wstat (
      .clk                 (clk),
      .rst_n               (rst_n),
      .band_corr_beat      (band_corr_beat),
      .band_corr_line_valid(band_corr_line_valid),
      .band_corr_line      (band_corr_line),
      .band_corr_seg_valid (band_corr_seg_valid),
      .band_corr_seg_index (band_corr_seg_index),
      .band_corr_seg_word  (band_corr_seg_word),
      .band_corr_kern_valid(band_corr_kern_valid),
      .band_corr_kern_index(band_corr_kern_index),
      .band_corr_kern_word (band_corr_kern_word),
      .corr_wstat_capture  (corr_wstat_capture),
      .corr_wstat_shift    (corr_wstat_shift),
      .wstat_norm_beat     (wstat_norm_beat)
  );

  // Processing elements driven on their own, for the sweep of every operand pair
  localparam int unsigned SWEEP_PES = 16;
  localparam int unsigned SWEEP_STEPS = 4096 * 4096 / SWEEP_PES;

  logic signed [pst_pkg::SAMPLE_W-1:0] sweep_kern[SWEEP_PES];
  logic [pst_pkg::SAMPLE_W-1:0] sweep_seg[SWEEP_PES];
  logic sweep_valid = 1'b0;
  logic signed [pst_pkg::SKS_W-1:0] sweep_sum[SWEEP_PES];

  for (genvar pe = 0; pe < SWEEP_PES; pe++) begin : g_sweep
    pst_corr_pe u_pe (
        .clk                (clk),
        .corr_pe_kern_sample(sweep_kern[pe]),
        .corr_pe_seg_sample (sweep_seg[pe]),
        .corr_pe_valid_s0   (sweep_valid),
        .corr_pe_valid_s1   (sweep_valid),
        .corr_pe_valid_s2   (sweep_valid),
        .corr_pe_restart_s2 (1'b1),
        .pe_corr_sum        (sweep_sum[pe])
    );
  end

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Test state
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  point_c dispatch_queue[$];
  point_c drain_queue[$];
  point_c load_point;
  int load_line = KERNEL_LINES;
  bit band_enable = 1'b0;
  bit back_to_back = 1'b0;
  int unsigned dispatch_percent = 100;
  int unsigned slot_start = 0;
  ready_mode_e ready_mode = READY_ALWAYS;
  int unsigned ready_percent = 100;
  string phase_name = "reset";

  // Coverage of the cases that must be reached
  int unsigned points_checked = 0;
  int unsigned bubbles = 0;
  int unsigned dispatch_blocked = 0;
  int unsigned hold_cycles = 0;
  int unsigned back_to_back_starts = 0;
  int unsigned last_lane_beats = 0;

  task automatic fail(string message);
    errors++;
    $error("tb_corr [%s] cycle %0d: %s", phase_name, cycle, message);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "tb_corr: too many errors");
    end
  endtask

  function automatic logic [pst_pkg::AXI_DATA_W-1:0] junk_word();
    logic [pst_pkg::AXI_DATA_W-1:0] word;
    for (int i = 0; i < pst_pkg::AXI_DATA_W / 32; i++) begin
      word[32*i+:32] = $urandom();
    end
    return word;
  endfunction

  // Word w of a row: the segment samples at their positions, anything else around them
  function automatic logic [pst_pkg::AXI_DATA_W-1:0] seg_word(point_c point, int line, int row,
                                                              int word);
    logic [pst_pkg::AXI_DATA_W-1:0] data;
    data = junk_word();
    for (int lane = 0; lane < WORD_SAMPLES; lane++) begin
      int pos;
      pos = word * WORD_SAMPLES + lane - SEG_SKIP;
      if (pos >= 0 && pos < SEG_SAMPLES) begin
        data[16*lane+:12] = 12'(point.seg[line][row][pos]);
      end
    end
    return data;
  endfunction

  function automatic logic [pst_pkg::AXI_DATA_W-1:0] kern_word(point_c point, int line, int word);
    logic [pst_pkg::AXI_DATA_W-1:0] data;
    data = junk_word();
    for (int lane = 0; lane < WORD_SAMPLES; lane++) begin
      int pos;
      pos = word * WORD_SAMPLES + lane - KERN_SKIP;
      if (pos >= 0 && pos < KERNEL_SAMPLES) begin
        data[16*lane+:12] = 12'(point.kern[line][pos]);
      end
    end
    return data;
  endfunction

  // Band model: beat pulse, one line per beat, array slots from slot_start
  int unsigned phase = BEAT_CYCLES - 1;
  bit line_in_beat = 1'b0;
  int line_of_beat = 0;
  point_c point_of_beat;

  always @(posedge clk) begin
    int unsigned next;
    int unsigned load_base;
    if (!rst_n) begin
      phase = BEAT_CYCLES - 1;
      line_in_beat = 1'b0;
      band_corr_beat <= 1'b0;
      band_corr_line_valid <= 1'b0;
      band_corr_seg_valid <= 1'b0;
      band_corr_kern_valid <= 1'b0;
    end else begin
      // Ready is sampled in the beat cycle, which has just ended
      if (phase == 0) begin
        bit previous_done;
        previous_done = load_line >= KERNEL_LINES;
        line_in_beat  = 1'b0;
        if (!previous_done) begin
          line_in_beat  = 1'b1;
          line_of_beat  = load_line;
          point_of_beat = load_point;
          load_line++;
        end else if (band_enable && dispatch_queue.size() > 0) begin
          if (!corr_band_ready) begin
            dispatch_blocked++;
            if (back_to_back && drain_queue.size() > 0) begin
              bubbles++;
              fail("ready low with the previous point in its last line");
            end
          end else if ($urandom_range(99) < dispatch_percent) begin
            load_point = dispatch_queue.pop_front();
            drain_queue.push_back(load_point);
            if (back_to_back && drain_queue.size() > 1) begin
              back_to_back_starts++;
            end
            line_in_beat  = 1'b1;
            line_of_beat  = 0;
            point_of_beat = load_point;
            load_line     = 1;
          end
        end
      end

      next = (phase + 1) % BEAT_CYCLES;
      load_base = slot_start + LOAD_LATENCY;
      band_corr_beat <= next == 0;

      band_corr_line_valid <= line_in_beat && next == load_base;
      band_corr_line <= pst_pkg::pst_line_t'($bits(pst_pkg::pst_line_t)'({$urandom(), $urandom()}));
      if (line_in_beat && next == load_base) begin
        pst_pkg::pst_line_t line;
        line = pst_pkg::pst_line_t'($bits(pst_pkg::pst_line_t)'({$urandom(), $urandom()}));
        line.first = line_of_beat == 0;
        line.last = line_of_beat == KERNEL_LINES - 1;
        if (line_of_beat == 0) begin
          line.point = point_of_beat.desc;
        end
        band_corr_line <= line;
      end

      band_corr_seg_valid <= 1'b0;
      band_corr_seg_index <= SEG_INDEX_W'($urandom());
      for (int row = 0; row < ARRAY_ROWS; row++) begin
        band_corr_seg_word[row] <= junk_word();
      end
      if (line_in_beat && next >= load_base && next < load_base + SEG_WORDS) begin
        band_corr_seg_valid <= 1'b1;
        band_corr_seg_index <= SEG_INDEX_W'(next - load_base);
        for (int row = 0; row < ARRAY_ROWS; row++) begin
          band_corr_seg_word[row] <= seg_word(point_of_beat, line_of_beat, row, next - load_base);
        end
      end

      band_corr_kern_valid <= 1'b0;
      band_corr_kern_index <= KERN_INDEX_W'($urandom());
      band_corr_kern_word  <= junk_word();
      if (line_in_beat && next >= load_base && next < load_base + KERN_WORDS) begin
        band_corr_kern_valid <= 1'b1;
        band_corr_kern_index <= KERN_INDEX_W'(next - load_base);
        band_corr_kern_word  <= kern_word(point_of_beat, line_of_beat, next - load_base);
      end

      phase = next;
    end
  end

  // Norm side ready
  int unsigned ready_run = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      norm_corr_ready <= 1'b0;
      ready_run = 0;
    end else begin
      case (ready_mode)
        READY_RANDOM: norm_corr_ready <= $urandom_range(99) < ready_percent;
        READY_LONG_LOW: begin
          if (ready_run == 0) begin
            norm_corr_ready <= !norm_corr_ready;
            ready_run = norm_corr_ready ? $urandom_range(900, 300) : $urandom_range(20, 1);
          end else begin
            ready_run--;
          end
        end
        default: norm_corr_ready <= 1'b1;
      endcase
    end
  end

  // Drain scoreboard
  int unsigned drain_index = 0;
  int points_inside = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (corr_wstat_shift !== corr_norm_valid) begin
        fail("corr_wstat_shift differs from corr_norm_valid");
      end
      if (corr_csr_idle !== (points_inside == 0)) begin
        fail($sformatf("idle %b with %0d points inside", corr_csr_idle, points_inside));
      end
      if (u_corr.acc_done_q && u_corr.drain_full_q) begin
        hold_cycles++;
      end

      if (corr_norm_valid === 1'b1) begin
        check_beat();
      end else if (drain_index != 0) begin
        fail("drain stalled");
        drain_index = 0;
      end

      if (band_corr_line_valid && band_corr_line.first) begin
        points_inside++;
      end
      if (corr_norm_valid === 1'b1 && corr_norm_beat.last) begin
        points_inside--;
      end
    end
  end

  task automatic check_beat();
    point_c point;
    logic [LANES-1:0] mask;
    if (drain_queue.size() == 0) begin
      fail("drain beat with no point dispatched");
      return;
    end
    point = drain_queue[0];
    if (corr_norm_beat.first !== (drain_index == 0)) begin
      fail($sformatf("first flag %b in drain cycle %0d", corr_norm_beat.first, drain_index));
    end
    if (corr_norm_beat.last !== (drain_index == DRAIN_CYCLES - 1)) begin
      fail($sformatf("last flag %b in drain cycle %0d", corr_norm_beat.last, drain_index));
    end
    if (corr_norm_beat.point !== point.desc) begin
      fail($sformatf("descriptor %h, expected %h", corr_norm_beat.point, point.desc));
    end
    for (int lane = 0; lane < LANES; lane++) begin
      mask[lane] = LANES * drain_index + lane < CANDIDATES;
    end
    if (corr_norm_beat.valid !== mask) begin
      fail($sformatf("lane mask %b, expected %b", corr_norm_beat.valid, mask));
    end
    if (mask != '1) begin
      last_lane_beats++;
    end
    if (longint'($signed(
            wstat_norm_beat.sk
        )) != point.sk || longint'(wstat_norm_beat.skk) != point.skk) begin
      fail($sformatf(
           "Sk %0d Skk %0d, expected %0d %0d",
           $signed(
               wstat_norm_beat.sk
           ),
           wstat_norm_beat.skk,
           point.sk,
           point.skk
           ));
    end
    for (int lane = 0; lane < LANES; lane++) begin
      int c;
      c = LANES * drain_index + lane;
      if (mask[lane]) begin
        if (longint'($signed(corr_norm_beat.sks[lane])) != point.sks[c]) begin
          fail($sformatf(
               "candidate %0d Sks %0d, expected %0d",
               c,
               $signed(
                   corr_norm_beat.sks[lane]
               ),
               point.sks[c]
               ));
        end
        if (longint'($signed(wstat_norm_beat.ss[lane])) != point.ss[c]) begin
          fail($sformatf(
               "candidate %0d Ss %0d, expected %0d",
               c,
               $signed(
                   wstat_norm_beat.ss[lane]
               ),
               point.ss[c]
               ));
        end
        if (longint'(wstat_norm_beat.sss[lane]) != point.sss[c]) begin
          fail($sformatf(
               "candidate %0d Sss %0d, expected %0d", c, wstat_norm_beat.sss[lane], point.sss[c]));
        end
      end
    end
    drain_index++;
    if (drain_index == DRAIN_CYCLES) begin
      drain_index = 0;
      void'(drain_queue.pop_front());
      points_checked++;
    end
  endtask

  // Every kernel and segment sample pair through the multiplier, three cycles to the sum
  function automatic int sweep_kern_value(int pe, int step);
    return pe * (4096 / SWEEP_PES) + step / 4096 - 2048;
  endfunction

  task automatic sweep_multiplier();
    phase_name = "multiplier";
    for (int step = 0; step < SWEEP_STEPS + 3; step++) begin
      @(negedge clk);
      sweep_valid = 1'b1;
      for (int pe = 0; pe < SWEEP_PES; pe++) begin
        if (step >= 3) begin
          longint expected;
          expected = longint'(sweep_kern_value(pe, step - 3)) * longint'((step - 3) % 4096 - 2048);
          if (longint'(sweep_sum[pe]) != expected) begin
            fail($sformatf(
                 "product %0d x %0d gave %0d",
                 sweep_kern_value(
                     pe, step - 3
                 ),
                 (step - 3) % 4096 - 2048,
                 sweep_sum[pe]
                 ));
          end
        end
        sweep_kern[pe] = 12'(sweep_kern_value(pe, step));
        sweep_seg[pe]  = 12'(step % 4096 - 2048);
      end
    end
    sweep_valid = 1'b0;
    $display("tb_corr: %0d operand pairs checked in phase multiplier", SWEEP_STEPS * SWEEP_PES);
  endtask

  // One phase: queue the points, run them and wait until every one has drained
  task automatic run_phase(string name, int unsigned points, data_mode_e mode, ready_mode_e ready,
                           int unsigned percent, bit expect_back_to_back, int unsigned dispatch,
                           int unsigned slot);
    int unsigned start_checked;
    phase_name = name;
    start_checked = points_checked;
    for (int i = 0; i < points; i++) begin
      point_c point;
      point = new();
      point.fill((mode == DATA_MIXED) ? data_mode_e'($urandom_range(DATA_SMALL)) : mode);
      dispatch_queue.push_back(point);
    end
    ready_mode = ready;
    ready_percent = percent;
    back_to_back = expect_back_to_back && BACK_TO_BACK;
    dispatch_percent = dispatch;
    slot_start = slot;
    band_enable = 1'b1;
    wait (dispatch_queue.size() == 0 && drain_queue.size() == 0);
    band_enable = 1'b0;
    repeat (4) @(posedge clk);
    if (points_checked - start_checked != points) begin
      fail($sformatf("%0d points checked, %0d sent", points_checked - start_checked, points));
    end
    $display("tb_corr: %0d points checked in phase %s", points, name);
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    // A falling edge at time zero, so that the asynchronous reset acts from any start state
    rst_n = 1'b1;
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    if (corr_csr_idle !== 1'b1 || corr_band_ready !== 1'b1 || corr_norm_valid !== 1'b0) begin
      fail("not idle and ready after reset");
    end

    sweep_multiplier();

    run_phase("random", 30, DATA_RANDOM, READY_ALWAYS, 100, 1'b1, 100, 0);
    run_phase("full_pos", 3, DATA_FULL_POS, READY_ALWAYS, 100, 1'b1, 100, 0);
    run_phase("full_neg", 3, DATA_FULL_NEG, READY_ALWAYS, 100, 1'b1, 100, 0);
    run_phase("kern_pos_neg", 3, DATA_KERN_POS_SEG_NEG, READY_ALWAYS, 100, 1'b1, 100, 0);
    run_phase("kern_neg_pos", 3, DATA_KERN_NEG_SEG_POS, READY_ALWAYS, 100, 1'b1, 100, 0);
    run_phase("zero", 3, DATA_ZERO, READY_ALWAYS, 100, 1'b1, 100, 0);
    run_phase("constant", 6, DATA_CONSTANT, READY_ALWAYS, 100, 1'b1, 100, 0);
    run_phase("identical", 6, DATA_IDENTICAL, READY_ALWAYS, 100, 1'b1, 100, 0);
    run_phase("sparse", 6, DATA_SPARSE, READY_ALWAYS, 100, 1'b1, 100, 0);
    run_phase("random_ready", 40, DATA_RANDOM, READY_RANDOM, 30, 1'b0, 100, 0);
    run_phase("rare_ready", 20, DATA_SMALL, READY_RANDOM, 2, 1'b0, 100, 0);
    run_phase("hold", 20, DATA_RANDOM, READY_LONG_LOW, 0, 1'b0, 100, 0);
    run_phase("gaps", 30, DATA_SPARSE, READY_RANDOM, 50, 1'b0, 40, 0);
    run_phase("array1_slots", 20, DATA_RANDOM, READY_ALWAYS, 100, 1'b1, 100, SEG_WORDS);
    run_phase("mixed", 60, DATA_MIXED, READY_RANDOM, 70, 1'b0, 80, 0);
    run_phase("consecutive", 200, DATA_RANDOM, READY_ALWAYS, 100, 1'b1, 100, 0);

    if (hold_cycles == 0) begin
      fail("the accumulators never held a finished point");
    end
    if (dispatch_blocked == 0) begin
      fail("ready never blocked a dispatch");
    end
    if ((BACK_TO_BACK && back_to_back_starts == 0)
        || (CANDIDATES % LANES != 0 && last_lane_beats == 0)) begin
      fail("no back-to-back point or no partial last beat");
    end
    $display("tb_corr: %0d points, %0d cycles, %0d hold cycles, %0d blocked beats", points_checked,
             cycle, hold_cycles, dispatch_blocked);
    if (errors != 0) begin
      $fatal(1, "tb_corr: %0d errors", errors);
    end
    $display("PASS tb_corr");
    $finish;
  end

  initial begin
    #(2 * 2000000);
    $fatal(1, "tb_corr: timeout in phase %s", phase_name);
  end

endmodule
