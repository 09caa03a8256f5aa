// Unit testbench for pst_bf_sum: pixel sums, compounding over angles, rounding and counts
module tb_sum #(
    parameter int unsigned ELEMENTS = 8,
    parameter int unsigned BAND_SAMPLES = 16,
    parameter int unsigned MAX_LINES = 8
);

  import pst_bf_pkg::*;

  localparam int unsigned TIMEOUT_CYCLES = 8_000_000;
  localparam int unsigned OVERFLOW_BITS = ELEMENTS * GROUP_LINES;
  localparam longint COUNT_LIMIT = (longint'(1) << COUNT_W) - 1;
  localparam longint OUT_HIGH = (1 << (OUT_W - 1)) - 1;
  localparam longint OUT_LOW = -(1 << (OUT_W - 1));
  localparam int MAX_PRODUCT = 2047 * 4095;
  localparam int MIN_PRODUCT = -2048 * 4095;

  typedef enum int unsigned {
    PRODUCTS_RANDOM,
    PRODUCTS_SMALL,
    PRODUCTS_EXTREME,
    PRODUCTS_EDGE
  } products_e;

  typedef enum int unsigned {
    OVERFLOW_NONE,
    OVERFLOW_SPARSE,
    OVERFLOW_ALL
  } overflow_e;

  typedef struct {
    string       name;
    int unsigned lines;
    int unsigned samples;
    int unsigned angles;
    int unsigned shift;
    products_e   products;
    overflow_e   overflow;
    int unsigned group_gap_max;
    int unsigned depth_gap_percent;
    int unsigned repeats;
  } job_t;

  typedef struct {
    logic [GROUP_LINES-1:0]                    line_mask;
    logic [DEPTH_W-1:0]                        depth;
    logic [LINES_W-1:0]                        first_line;
    logic [BAND_W-1:0]                         band;
    logic                                      group_last;
    logic [GROUP_LINES-1:0][OUT_W-1:0] sample;
  } expected_t;

  typedef logic [ELEMENTS-1:0][GROUP_LINES-1:0][PRODUCT_W-1:0] products_t;
  typedef logic [ELEMENTS-1:0][GROUP_LINES-1:0] overflow_t;

  logic                        clk;
  logic                        rst_n;
  bf_job_t                     job;
  logic                        start;
  bf_sum_token_t               token;
  products_t                   products;
  overflow_t                   overflow;
  bf_out_t                     out;
  logic                        idle;
  logic          [COUNT_W-1:0] overflow_count;
  logic          [COUNT_W-1:0] saturated_count;

  pst_bf_sum #(
      .ELEMENTS    (ELEMENTS),
      .BAND_SAMPLES(BAND_SAMPLES),
      .MAX_LINES   (MAX_LINES)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .csr_unit_job           (job),
      .csr_unit_start         (start),
      .seq_sum_token          (token),
      .lane_sum_product       (products),
      .lane_sum_overflow      (overflow),
      .sum_wdma_out           (out),
      .sum_seq_idle           (idle),
      .sum_csr_overflow_count (overflow_count),
      .sum_csr_saturated_count(saturated_count)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Bookkeeping
  longint unsigned cycle;
  int unsigned     failures;
  expected_t       expected_queue  [           $];
  longint          model_sum       [   MAX_LINES] [BAND_SAMPLES];
  longint          model_overflow;
  longint          model_saturated;
  longint          outputs_seen;
  bf_sum_token_t   schedule        [           $];
  job_t            jobs            [           $];
  products_t       product_pipe    [ARRAY_LATENCY];
  overflow_t       overflow_pipe   [ARRAY_LATENCY];
  logic            pipe_valid      [ARRAY_LATENCY];

  task automatic fail(input string message);
    failures++;
    $error("tb_sum: %s (cycle %0d)", message, cycle);
    if (failures > 10) begin
      $fatal(1, "tb_sum: too many failures");
    end
  endtask

  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int product_of(input int sample, input int weight);
    return sample * weight;
  endfunction

  // Output of one compound sum, from the rounding and saturation rules
  function automatic longint rounded(input longint compound, input int unsigned shift);
    if (shift == 0) begin
      return compound;
    end
    return (compound + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  function automatic longint saturated(input longint value);
    if (value > OUT_HIGH) begin
      return OUT_HIGH;
    end
    if (value < OUT_LOW) begin
      return OUT_LOW;
    end
    return value;
  endfunction

  // Compound sums near the rounding and saturation edges, for a one-angle job
  function automatic longint edge_target(input int unsigned shift);
    longint edges[6] = '{2047, 2048, -2048, -2049, 0, -1};
    longint base;
    longint half;
    base = edges[$urandom%6] <<< shift;
    if (shift == 0) begin
      return base;
    end
    half = longint'(1) << (shift - 1);
    case ($urandom % 5)
      0: return base - half - 1;
      1: return base - half;
      2: return base + half - 1;
      3: return base + half;
      default: return base;
    endcase
  endfunction

  // One cycle: present a token (or none), its products ARRAY_LATENCY cycles later
  task automatic drive(input bf_sum_token_t next_token, input products_t next_products,
                       input overflow_t next_overflow);
    @(posedge clk);
    token <= next_token;
    if (pipe_valid[ARRAY_LATENCY-1]) begin
      products <= product_pipe[ARRAY_LATENCY-1];
      overflow <= overflow_pipe[ARRAY_LATENCY-1];
    end else begin
      // Junk between tokens, which the unit must ignore
      products <= junk_products();
      overflow <= overflow_t'(junk_products());
    end
    for (int stage = ARRAY_LATENCY - 1; stage > 0; stage--) begin
      product_pipe[stage]  = product_pipe[stage-1];
      overflow_pipe[stage] = overflow_pipe[stage-1];
      pipe_valid[stage]    = pipe_valid[stage-1];
    end
    product_pipe[0]  = next_products;
    overflow_pipe[0] = next_overflow;
    pipe_valid[0]    = next_token.valid;
  endtask

  function automatic products_t junk_products();
    products_t junk;
    for (int word = 0; word < $bits(products_t) / 32 + 1; word++) begin
      junk = (junk << 32) | products_t'($urandom);
    end
    return junk;
  endfunction

  // Token stream of one job in the sequencer's order: bands, angles, groups, depths
  function automatic void plan_job(input job_t spec);
    int unsigned bands;
    int unsigned groups;
    int unsigned angle_slot;
    logic        angle_started;

    bands = (spec.samples + BAND_SAMPLES - 1) / BAND_SAMPLES;
    groups = (spec.lines + GROUP_LINES - 1) / GROUP_LINES;
    angle_slot = 0;
    angle_started = 1'b0;
    for (int unsigned repeat_index = 0; repeat_index < spec.repeats; repeat_index++) begin
      for (int unsigned band = 0; band < bands; band++) begin
        int unsigned band_samples;
        band_samples = spec.samples - band * BAND_SAMPLES;
        if (band_samples > BAND_SAMPLES) begin
          band_samples = BAND_SAMPLES;
        end
        for (int unsigned angle = 0; angle < spec.angles; angle++) begin
          // The sequencer's spacing between the first groups of two angles
          while (angle_started && schedule.size() < angle_slot + ANGLE_MIN_CYCLES) begin
            schedule.push_back('0);
          end
          angle_started = 1'b1;
          angle_slot = schedule.size();
          for (int unsigned group = 0; group < groups; group++) begin
            if (group != 0 && spec.group_gap_max != 0) begin
              repeat ($urandom % (spec.group_gap_max + 1)) schedule.push_back('0);
            end
            for (int unsigned depth = 0; depth < band_samples; depth++) begin
              bf_sum_token_t next_token;
              int unsigned   first_line;
              if (depth != 0 && chance(spec.depth_gap_percent)) begin
                repeat (1 + $urandom % 2) schedule.push_back('0);
              end
              first_line            = GROUP_LINES * group;
              next_token            = '0;
              next_token.valid      = 1'b1;
              next_token.depth      = DEPTH_W'(depth);
              next_token.group      = GROUP_W'(group);
              next_token.first_line = LINES_W'(first_line);
              next_token.band       = BAND_W'(band);
              next_token.acc_read   = angle != 0;
              next_token.acc_write  = angle != spec.angles - 1;
              next_token.acc_output = angle == spec.angles - 1;
              next_token.group_last = depth == band_samples - 1;
              for (int line = 0; line < GROUP_LINES; line++) begin
                next_token.line_mask[line] = first_line + line < spec.lines;
              end
              schedule.push_back(next_token);
            end
          end
        end
      end
    end
  endfunction

  // Products of one token, the model's compound sums and the expected output
  function automatic void prepare(input job_t spec, input bf_sum_token_t next_token,
                                  output products_t next_products, output overflow_t next_overflow);
    expected_t   entry;
    int unsigned first_line;
    int unsigned depth;

    first_line    = int'(next_token.first_line);
    depth         = int'(next_token.depth);
    next_overflow = '0;
    next_products = '0;
    for (int line = 0; line < GROUP_LINES; line++) begin
      longint pixel;
      logic   high;
      longint target;
      pixel  = 0;
      high   = 1'($urandom);
      target = edge_target(spec.shift);
      for (int element = 0; element < ELEMENTS; element++) begin
        int product;
        case (spec.products)
          PRODUCTS_SMALL: product = product_of(int'($urandom % 16) - 8, int'($urandom % 4));
          PRODUCTS_EXTREME: product = high ? MAX_PRODUCT : MIN_PRODUCT;
          PRODUCTS_EDGE: begin
            product = int'(target / longint'(ELEMENTS));
            if (element == 0) begin
              product += int'(target % longint'(ELEMENTS));
            end
          end
          default: product = product_of(int'($urandom % 4096) - 2048, int'($urandom % 4096));
        endcase
        next_products[element][line] = PRODUCT_W'(product);
        pixel += longint'(product);
        case (spec.overflow)
          OVERFLOW_ALL: next_overflow[element][line] = 1'b1;
          OVERFLOW_SPARSE: next_overflow[element][line] = chance(6);
          default: next_overflow[element][line] = 1'b0;
        endcase
      end
      if (first_line + line < MAX_LINES) begin
        model_sum[first_line+line][depth] = next_token.acc_read ?
            model_sum[first_line+line][depth] + pixel : pixel;
      end
    end
    model_overflow = model_overflow + longint'($countones(next_overflow));
    if (model_overflow > COUNT_LIMIT) begin
      model_overflow = COUNT_LIMIT;
    end

    // Output of the last angle
    if (next_token.acc_output) begin
      entry.line_mask  = next_token.line_mask;
      entry.depth      = next_token.depth;
      entry.first_line = next_token.first_line;
      entry.band       = next_token.band;
      entry.group_last = next_token.group_last;
      entry.sample     = '0;
      for (int line = 0; line < GROUP_LINES; line++) begin
        if (next_token.line_mask[line]) begin
          longint value;
          value = rounded(model_sum[first_line+line][depth], spec.shift);
          entry.sample[line] = OUT_W'(saturated(value));
          if (saturated(value) != value && model_saturated < COUNT_LIMIT) begin
            model_saturated++;
          end
        end
      end
      expected_queue.push_back(entry);
    end
  endfunction

  task automatic run_job(input job_t spec);
    bf_sum_token_t next_token;
    products_t     next_products;
    overflow_t     next_overflow;
    int unsigned   drain_cycles;

    $display("tb_sum: %s (%0d lines, %0d samples, %0d angles, shift %0d)", spec.name, spec.lines,
             spec.samples, spec.angles, spec.shift);
    job         = '0;
    job.lines   = LINES_W'(spec.lines);
    job.samples = SAMPLES_W'(spec.samples);
    job.angles  = ANGLES_W'(spec.angles);
    job.shift   = SHIFT_W'(spec.shift);
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    model_overflow  = 0;
    model_saturated = 0;
    plan_job(spec);

    // Stream the job, then wait for the unit to drain
    drain_cycles = 0;
    while (schedule.size() != 0 || !idle || expected_queue.size() != 0) begin
      next_token    = schedule.size() != 0 ? schedule.pop_front() : '0;
      next_products = '0;
      next_overflow = '0;
      if (next_token.valid) begin
        prepare(spec, next_token, next_products, next_overflow);
      end
      drive(next_token, next_products, next_overflow);
      if (schedule.size() == 0) begin
        drain_cycles++;
        if (drain_cycles > 200) begin
          fail("sum_seq_idle stays low or outputs are missing");
          break;
        end
      end
    end

    // Counts settle with idle
    @(posedge clk);
    if (longint'(overflow_count) != model_overflow) begin
      fail($sformatf("overflow count %0d, expected %0d", overflow_count, model_overflow));
    end
    if (longint'(saturated_count) != model_saturated) begin
      fail($sformatf("saturated count %0d, expected %0d", saturated_count, model_saturated));
    end
  endtask

  // Output check against the model, in order
  always @(posedge clk) begin
    if (rst_n && out.valid) begin
      expected_t entry;
      outputs_seen++;
      if (expected_queue.size() == 0) begin
        fail("output without a last-angle token");
      end else begin
        entry = expected_queue.pop_front();
        if (out.line_mask != entry.line_mask || out.depth != entry.depth
            || out.first_line != entry.first_line || out.band != entry.band
            || out.group_last != entry.group_last) begin
          fail($sformatf(
               "output fields: line %0d depth %0d band %0d, expected line %0d depth %0d band %0d",
               out.first_line,
               out.depth,
               out.band,
               entry.first_line,
               entry.depth,
               entry.band
               ));
        end
        for (int line = 0; line < GROUP_LINES; line++) begin
          int sample_out;
          int sample_expected;
          sample_out = int'($signed(out.sample[line]));
          sample_expected = int'($signed(entry.sample[line]));
          if (entry.line_mask[line] && sample_out != sample_expected) begin
            fail($sformatf(
                 "line %0d depth %0d band %0d: sample %0d, expected %0d",
                 int'(entry.first_line) + line,
                 entry.depth,
                 entry.band,
                 sample_out,
                 sample_expected
                 ));
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(TIMEOUT_CYCLES)) begin
      $fatal(1, "tb_sum: watchdog expired at cycle %0d", cycle);
    end
  end

  function automatic job_t make_job(input string name, input int unsigned lines,
                                    input int unsigned samples, input int unsigned angles,
                                    input int unsigned shift, input products_e products_mode);
    job_t spec;
    spec.name              = name;
    spec.lines             = lines;
    spec.samples           = samples;
    spec.angles            = angles;
    spec.shift             = shift;
    spec.products          = products_mode;
    spec.overflow          = OVERFLOW_SPARSE;
    spec.group_gap_max     = 0;
    spec.depth_gap_percent = 0;
    spec.repeats           = 1;
    return spec;
  endfunction

  function automatic void add_job(input string name, input int unsigned lines,
                                  input int unsigned samples, input int unsigned angles,
                                  input int unsigned shift, input products_e products_mode);
    jobs.push_back(make_job(name, lines, samples, angles, shift, products_mode));
  endfunction

  initial begin
    job_t spec;
    int unsigned full_lines;
    int unsigned long_samples;
    int unsigned short_band_samples;

    cycle        = 0;
    failures     = 0;
    outputs_seen = 0;
    rst_n        = 1'b0;
    start        = 1'b0;
    job          = '0;
    token        = '0;
    products     = '0;
    overflow     = '0;
    for (int stage = 0; stage < ARRAY_LATENCY; stage++) begin
      pipe_valid[stage] = 1'b0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (!idle) begin
      fail("not idle after reset");
    end

    // The full build keeps most jobs to a few groups and one band, and one job takes every line
    full_lines = MAX_LINES > 28 ? 28 : MAX_LINES;
    long_samples = BAND_SAMPLES >= 256 ? BAND_SAMPLES : 4 * BAND_SAMPLES;
    short_band_samples = BAND_SAMPLES > 16 ? BAND_SAMPLES + 16 : 2 * BAND_SAMPLES;

    // One angle: P rounded directly, no accumulator access
    add_job("one angle, shift 0", full_lines, 2 * BAND_SAMPLES, 1, 0, PRODUCTS_SMALL);
    add_job("one angle, random", full_lines, BAND_SAMPLES, 1, 9, PRODUCTS_RANDOM);

    // Compounding over angles
    add_job("two angles, partial group", full_lines - 3, long_samples, 2, 4, PRODUCTS_RANDOM);
    add_job("three angles", full_lines, 2 * BAND_SAMPLES, 3, 12, PRODUCTS_RANDOM);
    add_job("eight angles, large shift", full_lines, long_samples, 8, 23, PRODUCTS_RANDOM);
    add_job("eight angles, small sums", full_lines - 1, 2 * BAND_SAMPLES, 8, 0, PRODUCTS_SMALL);

    // Every line of the build, and a band shorter than the others where the band is long enough
    add_job("every line", MAX_LINES, short_band_samples, 3, 6, PRODUCTS_RANDOM);

    // One group, so the angles are as close as the sequencer may place them
    add_job("angle spacing at its minimum", 1, 16, 2, 3, PRODUCTS_RANDOM);
    add_job("angle spacing, eight angles", 3, 16, 8, 5, PRODUCTS_RANDOM);

    // Saturation both ways
    add_job("saturation, shift 0", full_lines, 2 * BAND_SAMPLES, 3, 0, PRODUCTS_RANDOM);
    add_job("saturation, extreme sums", full_lines, long_samples, 8, 8, PRODUCTS_EXTREME);
    add_job("extreme sums, largest shift", full_lines, 2 * BAND_SAMPLES, 8, 23, PRODUCTS_EXTREME);
    for (int unsigned shift = 0; shift <= 12; shift += 3) begin
      add_job($sformatf("edges, shift %0d", shift), full_lines, 2 * BAND_SAMPLES, 1, shift,
              PRODUCTS_EDGE);
    end

    // Gaps between and inside groups, which line reads and writes up on one bank
    spec = make_job("gaps between groups", full_lines, long_samples, 4, 7, PRODUCTS_RANDOM);
    spec.group_gap_max = 5;
    jobs.push_back(spec);
    spec = make_job("gaps inside groups", full_lines - 2, long_samples, 5, 11, PRODUCTS_RANDOM);
    spec.group_gap_max = 3;
    spec.depth_gap_percent = 20;
    jobs.push_back(spec);

    // Overflow counts, up to the count's limit
    spec = make_job("overflow, every bit", full_lines, long_samples, 2, 0, PRODUCTS_SMALL);
    spec.overflow = OVERFLOW_ALL;
    jobs.push_back(spec);
    // The saturated count needs 2^22 outputs, so only the reduced build runs it to the limit
    if (OVERFLOW_BITS >= 128) begin
      spec = make_job("overflow count saturates", full_lines, BAND_SAMPLES, 1, 0, PRODUCTS_SMALL);
      spec.repeats = int'(COUNT_LIMIT / (longint'(OVERFLOW_BITS) * BAND_SAMPLES
                                         * ((full_lines + GROUP_LINES - 1) / GROUP_LINES))) + 2;
    end else begin
      spec = make_job("both counts saturate", full_lines, BAND_SAMPLES * (1 << BAND_W), 1, 0,
                      PRODUCTS_EXTREME);
      spec.repeats = int'(COUNT_LIMIT / (longint'(BAND_SAMPLES) * (1 << BAND_W) * full_lines)) + 2;
    end
    spec.overflow = OVERFLOW_ALL;
    jobs.push_back(spec);

    // The next job after a saturated one starts clean
    add_job("clean after saturation", full_lines, BAND_SAMPLES, 2, 5, PRODUCTS_RANDOM);

    foreach (jobs[index]) begin
      run_job(jobs[index]);
    end

    if (failures != 0) begin
      $fatal(1, "tb_sum: %0d failures", failures);
    end
    $display("tb_sum: %0d outputs checked in %0d cycles", outputs_seen, cycle);
    $display("PASS sum");
    $finish;
  end

endmodule
