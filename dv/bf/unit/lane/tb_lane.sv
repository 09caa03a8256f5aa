// Unit testbench for pst_bf_lane: distance walk and delayed, weighted samples
module tb_lane;

  import pst_bf_pkg::*;

  localparam int unsigned LANE_ELEMENT = 37;
  localparam int unsigned LINES = GROUP_LINES;
  localparam int unsigned JOBS = 120;
  localparam longint JOB_GROUPS_MAX = 8;
  localparam longint TIMEOUT_CYCLES = 2000000;
  localparam longint READY_TIMEOUT = 400;
  localparam longint DX_LIMIT = 3740 * 128 - 1;
  localparam longint RING = 16;

  logic                                                 clk;
  logic                                                 rst_n;
  bf_job_t                                              job;
  logic                                                 start;
  logic                                                 seed_valid;
  logic           [$clog2(ELEMENTS)-1:0]                seed_element;
  bf_seed_t       [           LINES-1:0]                seed;
  logic                                                 next_valid;
  bf_lane_group_t                                       next;
  logic                                                 ready;
  bf_token_t                                            token;
  logic                                                 req_valid;
  logic                                                 req_half;
  logic           [    WORD_INDEX_W-1:0]                req_word;
  logic                                                 req_ready;
  logic                                                 rsp_valid;
  logic           [    CHBUF_WORD_W-1:0]                rsp_data;
  logic signed    [           LINES-1:0][PRODUCT_W-1:0] product;
  logic           [           LINES-1:0]                overflow;

  pst_bf_lane u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .top_lane_element      ($clog2(ELEMENTS)'(LANE_ELEMENT)),
      .csr_unit_job          (job),
      .csr_unit_start        (start),
      .seed_lane_seed_valid  (seed_valid),
      .seed_lane_seed_element(seed_element),
      .seed_lane_seed        (seed),
      .seq_lane_next_valid   (next_valid),
      .seq_lane_next         (next),
      .lane_seq_ready        (ready),
      .seq_lane_token        (token),
      .lane_chbuf_req_valid  (req_valid),
      .lane_chbuf_req_half   (req_half),
      .lane_chbuf_req_word   (req_word),
      .chbuf_lane_req_ready  (req_ready),
      .chbuf_lane_rsp_valid  (rsp_valid),
      .chbuf_lane_rsp_data   (rsp_data),
      .lane_sum_product      (product),
      .lane_sum_overflow     (overflow)
  );

  // Group plans, slot 0 and 1 alternate between the running and the next group
  longint                         plan_z0          [      2];
  longint                         plan_k0          [      2];
  int                             plan_depths      [      2];
  longint                         plan_xl          [      2] [       LINES];
  longint                         plan_dx          [      2] [       LINES];
  logic        [       LINES-1:0] plan_mask        [      2];
  longint                         plan_sin         [      2];
  longint                         plan_cos         [      2];
  longint                         plan_time        [      2];
  longint                         plan_fnum        [      2];
  longint                         plan_window      [      2];
  bit                             plan_half        [      2];
  bit                             plan_gaps        [      2];
  bit                             plan_new_block   [      2];

  // Channel buffer halves and the job
  logic        [            15:0] memory           [      2] [WINDOW_WORDS] [WORD_SAMPLES];
  longint                         window_words;
  logic        [    WEIGHT_W-1:0] weights          [WEIGHTS];
  longint                         slot_phase;

  // Expected values by cycle
  bit                             expect_out       [   RING];
  longint                         expect_product   [   RING] [       LINES];
  bit                             expect_overflow  [   RING] [       LINES];
  bit                             expect_walk      [   RING];
  longint                         expect_rx        [   RING] [       LINES];
  bit                             response_due     [   RING];
  logic        [CHBUF_WORD_W-1:0] response_data    [   RING];

  // Run state
  longint                         cycle;
  int unsigned                    failures;
  int                             job_index;
  int                             job_groups;
  int                             groups_started;
  int                             current;
  int                             depth_index;
  int                             depths_left;
  bit                             next_planned;
  bit                             seeds_sent;
  bit                             descriptor_on;
  bit                             drop_late;
  longint                         seeds_due;
  longint                         descriptor_due;
  longint                         wait_start;
  longint                         drain_until;
  bit                             ready_driven;
  bit                             running;
  int                             block_half;
  longint                         block_window;
  bit                             boundary_job;

  // Coverage of the cases the test must reach
  longint                         walk_checks;
  longint                         product_checks;
  longint                         nonzero_products;
  longint                         overflow_bits;
  longint                         clamped_low;
  longint                         clamped_high;
  longint                         min_z0_groups;
  longint                         gap_groups;
  longint                         masked_groups;
  longint                         step_rises_two;
  longint                         step_falls;
  longint                         boundary_groups;

  task automatic fail(input string message);
    failures++;
    $error("tb_lane: %s (cycle %0d)", message, cycle);
    if (failures > 10) $fatal(1, "tb_lane: too many failures");
  endtask

  function automatic longint random_range(input longint low, input longint high);
    longint span;
    longint pick;
    span = high - low + 1;
    pick = longint'({$urandom, $urandom}) & 64'h7fff_ffff_ffff_ffff;
    return low + pick % span;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Reference arithmetic, written from the specification
  function automatic longint isqrt(input longint value);
    longint root;
    longint bit_value;
    longint rest;
    root = 0;
    rest = value;
    bit_value = 64'h1 << 62;
    while (bit_value > value) bit_value = bit_value >> 2;
    while (bit_value != 0) begin
      if (rest >= root + bit_value) begin
        rest = rest - (root + bit_value);
        root = (root >> 1) + bit_value;
      end else begin
        root = root >> 1;
      end
      bit_value = bit_value >> 2;
    end
    return root;
  endfunction

  function automatic longint depth_of(input int slot, input longint k);
    return plan_z0[slot] + 32 * k;
  endfunction

  function automatic longint radicand(input int slot, input int line, input longint k);
    longint zk;
    zk = depth_of(slot, k);
    return 4 * zk * zk + plan_dx[slot][line] * plan_dx[slot][line];
  endfunction

  function automatic longint receive(input int slot, input int line, input longint k);
    return (isqrt(radicand(slot, line, k)) + 1) >>> 1;
  endfunction

  function automatic longint transmit(input int slot, input int line, input longint k);
    longint accumulator;
    accumulator = plan_time[slot] * (64'sd1 <<< 15) + depth_of(slot, k) * plan_cos[slot] +
        plan_xl[slot][line] * plan_sin[slot];
    return (accumulator + (64'sd1 <<< 14)) >>> 15;
  endfunction

  function automatic longint sample_index(input int slot, input int line, input longint k);
    longint delay;
    delay = transmit(slot, line, k) + receive(slot, line, k);
    return ((delay + 2) >>> 2) >>> 4;
  endfunction

  function automatic longint reciprocal(input int slot, input longint segment);
    return (64'sd1 <<< 26) / (plan_z0[slot] + 512 * segment);
  endfunction

  function automatic longint weight_of(input int slot, input int line, input longint k);
    longint index;
    longint magnitude;
    logic [63:0] table_index;
    magnitude = (plan_dx[slot][line] < 0) ? -plan_dx[slot][line] : plan_dx[slot][line];
    index = (plan_fnum[slot] * magnitude * reciprocal(slot, k >>> 4)) >>> 26;
    table_index = index;
    return (index < 32) ? longint'(weights[table_index[4:0]]) : 0;
  endfunction

  function automatic longint channel(input int slot, input longint n);
    longint offset;
    logic [31:0] word;
    logic [31:0] sample;
    logic [15:0] raw;
    longint value;
    offset = n - plan_window[slot];
    word   = 32'(offset / 16);
    sample = 32'(offset % 16);
    raw    = memory[plan_half[slot]][word[4:0]][sample[3:0]];
    value  = longint'(raw[SAMPLE_W-1:0]);
    if (value >= 2048) value = value - 4096;
    return value;
  endfunction

  function automatic longint word_of(input int slot, input longint k);
    longint lowest;
    longint word;
    bit found;
    found  = 0;
    lowest = 0;
    for (int line = 0; line < LINES; line++) begin
      if (plan_mask[slot][line]) begin
        if (!found || sample_index(slot, line, k) < lowest) lowest = sample_index(slot, line, k);
        found = 1;
      end
    end
    word = (lowest - plan_window[slot]) >>> 4;
    if (word < 0) word = 0;
    if (word > window_words - 2) word = window_words - 2;
    return word;
  endfunction

  // Group boundary case: the lane moves to its second word on the group's second depth, and the
  // group ends four depths after a word change, so a prefetch of the group before can still wait
  // for its slot when the new group first asks for a word. Whole-sample steps of the transmit
  // time shift every delay by one sample, smaller ones move where the delay crosses a sample.
  task automatic plan_boundary(input int slot);
    longint lowest;
    longint second;
    longint shift;
    plan_mask[slot]   = 4'b1111;
    plan_gaps[slot]   = 0;
    plan_depths[slot] = 256;
    for (int attempt = 0; attempt < 64; attempt++) begin
      if (sample_index_min(slot, plan_k0[slot] + 1) > sample_index_min(slot, plan_k0[slot])) break;
      plan_time[slot] = plan_time[slot] + 7;
    end
    lowest = sample_index_min(slot, plan_k0[slot]);
    second = sample_index_min(slot, plan_k0[slot] + 1);
    if (second > lowest) begin
      shift = 15 - (lowest & 15);
      plan_time[slot] = plan_time[slot] + 64 * shift;
      for (longint index = 64; index < 252; index++) begin
        if ((sample_index_min(
                slot, plan_k0[slot] + index
            ) >>> 4) != (sample_index_min(
                slot, plan_k0[slot] + index - 1
            ) >>> 4)) begin
          plan_depths[slot] = int'(index) + 4;
          boundary_groups++;
          break;
        end
      end
    end
  endtask

  // Plan of one group
  task automatic plan_group(input int slot, input bit first_of_job);
    longint element_x;
    longint pitch;
    longint origin;
    longint line_pitch;
    bit stress;
    bit valid_plan;
    int directed;
    directed = boundary_job ? -1 : groups_started % 11;
    stress = chance(35);
    plan_z0[slot] = chance(12) ? 1024 : random_range(1024, 131071);
    plan_k0[slot] = 256 * random_range(0, 7);
    plan_depths[slot] = chance(80) ? 256 : 16 * int'(random_range(1, 15));
    plan_sin[slot] = random_range(-11207, 11207);
    plan_cos[slot] = random_range(30792, 32767);
    plan_time[slot] = random_range(-3000 * 64, 3000 * 64);
    plan_fnum[slot] = chance(20) ? 32 : random_range(32, 255);
    plan_gaps[slot] = chance(10);
    pitch = random_range(1, 1023);
    element_x = (2 * longint'(LANE_ELEMENT) - (longint'(ELEMENTS) - 1)) * pitch;
    valid_plan = 0;
    while (!valid_plan) begin
      valid_plan = 1;
      if (stress) begin
        for (int line = 0; line < LINES; line++) begin
          longint dx;
          dx = chance(15) ? (chance(50) ? DX_LIMIT : -DX_LIMIT) : random_range(-DX_LIMIT, DX_LIMIT);
          if (((dx ^ element_x) & 1) != 0) dx = dx - ((dx > 0) ? 1 : -1);
          plan_dx[slot][line] = dx;
          plan_xl[slot][line] = (dx + element_x) / 2;
        end
      end else begin
        origin = element_x / 2 + random_range(-plan_z0[slot] / 2, plan_z0[slot] / 2);
        line_pitch = random_range(1, 224);
        for (int line = 0; line < LINES; line++) begin
          plan_xl[slot][line] = origin + line * line_pitch;
          plan_dx[slot][line] = 2 * plan_xl[slot][line] - element_x;
          if (plan_dx[slot][line] > DX_LIMIT || plan_dx[slot][line] < -DX_LIMIT) valid_plan = 0;
        end
      end
    end

    // Directed corners of the walk
    if (directed == 3) begin
      plan_z0[slot] = 1024;
      plan_k0[slot] = 0;
      plan_depths[slot] = 256;
      plan_dx[slot][0] = element_x[0] ? DX_LIMIT : DX_LIMIT - 1;
      plan_dx[slot][1] = -plan_dx[slot][0];
      plan_dx[slot][2] = element_x[0] ? 1 : 0;
      plan_dx[slot][3] = element_x[0] ? 2049 : 2048;
      for (int line = 0; line < LINES; line++) begin
        plan_xl[slot][line] = (plan_dx[slot][line] + element_x) / 2;
      end
    end else if (directed == 5 || directed == 9) begin
      // Strong curvature near 16 samples, where the step grows by 2 now and then
      plan_z0[slot] = random_range(1024, 1535);
      plan_k0[slot] = 0;
      for (int line = 0; line < LINES; line++) begin
        longint dx;
        dx = random_range(2000, 5000);
        if (((dx ^ element_x) & 1) != 0) dx++;
        plan_dx[slot][line] = chance(50) ? dx : -dx;
        plan_xl[slot][line] = (plan_dx[slot][line] + element_x) / 2;
      end
    end else if (directed == 7) begin
      plan_z0[slot] = 131071;
      plan_k0[slot] = 1792;
      plan_depths[slot] = 256;
    end
    if (plan_z0[slot] == 1024) min_z0_groups++;
    if (plan_gaps[slot]) gap_groups++;

    case ($urandom % 8)
      0: plan_mask[slot] = 4'b0001;
      1: plan_mask[slot] = 4'b0011;
      2: plan_mask[slot] = 4'b0111;
      3: plan_mask[slot] = 4'b0101;
      default: plan_mask[slot] = 4'b1111;
    endcase
    if (plan_mask[slot] != 4'b1111) masked_groups++;
    if (boundary_job) plan_boundary(slot);

    // A new block loads the other half, otherwise the group shares the last one
    plan_new_block[slot] = first_of_job || stress || boundary_job || chance(40);
    if (plan_new_block[slot]) begin
      longint lowest;
      bit found;
      found  = 0;
      lowest = 0;
      for (int line = 0; line < LINES; line++) begin
        if (plan_mask[slot][line]) begin
          if (!found || sample_index(slot, line, plan_k0[slot]) < lowest) begin
            lowest = sample_index(slot, line, plan_k0[slot]);
          end
          found = 1;
        end
      end
      block_half = 1 - block_half;
      if (boundary_job) block_window = (lowest >>> 4) * 16;
      else if (chance(20)) block_window = ((lowest >>> 4) + random_range(1, 3)) * 16;
      else block_window = ((lowest >>> 4) - random_range(0, 1)) * 16;
    end
    plan_half[slot]   = block_half[0];
    plan_window[slot] = block_window;
  endtask

  task automatic fill_half(input int half);
    for (int word = 0; word < WINDOW_WORDS; word++) begin
      for (int sample = 0; sample < WORD_SAMPLES; sample ++) begin
        memory[half][word][sample] = 16'($urandom);
        if (chance(5)) memory[half][word][sample][11:0] = chance(50) ? 12'h800 : 12'h7ff;
      end
    end
  endtask

  // Token of one depth, and what the lane must show for it
  task automatic send_token(input int slot, input int index);
    longint k;
    int ring_out;
    int ring_walk;
    longint word;
    k = plan_k0[slot] + longint'(index);
    token.valid <= 1'b1;
    token.first <= index == 0;
    token.last  <= index == plan_depths[slot] - 1;
    for (int line = 0; line < LINES; line++) begin
      token.tx[line] <= DELAY_W'(transmit(slot, line, k));
    end
    token.t_step <= T_STEP_W'(256 * depth_of(slot, k) + 4096);
    token.segment_first <= (k % 16) == 0;
    token.recip_next <= RECIP_W'(reciprocal(slot, (k >>> 4) + 1));

    ring_out = int'((cycle + longint'(LANE_LATENCY) + 1) % RING);
    ring_walk = int'((cycle + 3) % RING);
    word = word_of(slot, k);
    if ((sample_index_min(slot, k) - plan_window[slot]) >>> 4 < 0) clamped_low++;
    if ((sample_index_min(slot, k) - plan_window[slot]) >>> 4 > window_words - 2) clamped_high++;
    expect_out[ring_out]   = 1;
    expect_walk[ring_walk] = 1;
    for (int line = 0; line < LINES; line++) begin
      longint n;
      longint delay16;
      longint fraction;
      longint value;
      longint weight;
      bit in_pair;
      delay16 = (transmit(slot, line, k) + receive(slot, line, k) + 2) >>> 2;
      n = delay16 >>> 4;
      fraction = delay16 & 15;
      in_pair = (plan_window[slot] + 16 * word <= n) && (n + 1 <= plan_window[slot] + 16 * word + 31);
      value = 0;
      if (in_pair) begin
        longint low;
        longint high;
        low   = channel(slot, n);
        high  = channel(slot, n + 1);
        value = low + (((high - low) * fraction + 8) >>> 4);
      end
      weight = weight_of(slot, line, k);
      expect_rx[ring_walk][line] = receive(slot, line, k);
      if (index >= 2) begin
        longint change;
        change = receive(slot, line, k) - 2 * receive(slot, line, k - 1) +
            receive(slot, line, k - 2);
        if (change == 2) step_rises_two++;
        if (change == -1) step_falls++;
      end
      expect_product[ring_out][line]  = plan_mask[slot][line] ? value * weight : 0;
      expect_overflow[ring_out][line] = plan_mask[slot][line] && weight != 0 && !in_pair;
    end
  endtask

  function automatic longint sample_index_min(input int slot, input longint k);
    longint lowest;
    bit found;
    found  = 0;
    lowest = 0;
    for (int line = 0; line < LINES; line++) begin
      if (plan_mask[slot][line]) begin
        if (!found || sample_index(slot, line, k) < lowest) lowest = sample_index(slot, line, k);
        found = 1;
      end
    end
    return lowest;
  endfunction

  task automatic send_seeds(input int slot);
    seed_valid   <= 1'b1;
    seed_element <= $clog2(ELEMENTS)'(LANE_ELEMENT);
    for (int line = 0; line < LINES; line++) begin
      longint rx_start;
      longint rx_next;
      longint magnitude;
      rx_start  = receive(slot, line, plan_k0[slot]);
      rx_next   = receive(slot, line, plan_k0[slot] + 1);
      magnitude = (plan_dx[slot][line] < 0) ? -plan_dx[slot][line] : plan_dx[slot][line];
      seed[line].rx <= RX_W'(rx_next);
      seed[line].residual <= RESIDUAL_W'(radicand(
          slot, line, plan_k0[slot] + 1
      ) - (2 * rx_next - 1) * (2 * rx_next - 1));
      seed[line].step <= STEP_W'(rx_next - rx_start);
      seed[line].aperture <= APERTURE_W'(plan_fnum[slot] * magnitude);
    end
  endtask

  task automatic send_descriptor(input int slot);
    next_valid <= 1'b1;
    next.half <= plan_half[slot];
    next.window_start <= INDEX_W'(plan_window[slot]);
    next.line_mask <= plan_mask[slot];
    for (int line = 0; line < LINES; line++) begin
      next.tx_first[line] <= DELAY_W'(transmit(slot, line, plan_k0[slot]));
    end
    next.recip_first <= RECIP_W'(reciprocal(slot, plan_k0[slot] >>> 4));
  endtask

  task automatic new_job();
    job = '0;
    case ($urandom % 8)
      0: job.window = 10'd32;
      1: job.window = 10'd64;
      2: job.window = 10'd128;
      3: job.window = 10'd256;
      4, 5: job.window = 10'd384;
      default: job.window = 10'd512;
    endcase
    if (job_index % 4 == 1) job.window = 10'd48;
    boundary_job = job_index % 4 == 3;
    if (boundary_job) job.window = 10'd512;
    window_words = longint'(job.window) / 16;
    for (int index = 0; index < WEIGHTS; index++) begin
      weights[index] = chance(15) ? '0 : WEIGHT_W'($urandom);
      job.weight_table[index] = weights[index];
    end
    job_groups = int'(random_range(2, JOB_GROUPS_MAX));
    slot_phase = longint'($urandom) % 8;
  endtask

  // Clock and reset
  int unsigned seed_value;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    seed_value = 20261220;
    void'($value$plusargs("seed=%d", seed_value));
    void'($urandom(seed_value));
    rst_n = 1'b0;
    job = '0;
    start = 1'b0;
    seed_valid = 1'b0;
    seed_element = '0;
    seed = '0;
    next_valid = 1'b0;
    next = '0;
    token = '0;
    req_ready = 1'b0;
    rsp_valid = 1'b0;
    rsp_data = '0;
    cycle = 0;
    failures = 0;
    job_index = -1;
    running = 0;
    block_half = 0;
    fill_half(0);
    fill_half(1);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  // Channel buffer model, one slot in eight and a fixed read latency
  task automatic chbuf_cycle();
    begin
      int ring_now;
      ring_now = int'(cycle % RING);
      if (req_valid && ready_driven) begin
        int ring_due;
        if (longint'(req_word) >= window_words) fail($sformatf("request of word %0d", req_word));
        ring_due = int'((cycle + longint'(CHBUF_READ_LATENCY) - 1) % RING);
        response_due[ring_due] = 1;
        for (int sample = 0; sample < WORD_SAMPLES; sample ++) begin
          response_data[ring_due][SAMPLE_BITS*sample+:SAMPLE_BITS] =
              memory[req_half][req_word][sample];
        end
      end
      rsp_valid <= response_due[ring_now];
      rsp_data  <= response_due[ring_now] ? response_data[ring_now] : CHBUF_WORD_W'({8{$urandom}});
      response_due[ring_now] = 0;
      ready_driven = ((cycle + 1) % 8) == slot_phase;
      req_ready <= ready_driven;
    end
  endtask

  // Output and walk checks
  task automatic check_cycle();
    begin
      int ring_now;
      ring_now = int'(cycle % RING);
      if (expect_walk[ring_now]) begin
        for (int line = 0; line < LINES; line++) begin
          walk_checks++;
          if (longint'(u_dut.rx_s2[line]) != expect_rx[ring_now][line]) begin
            fail($sformatf(
                 "line %0d RX %0d, expected %0d", line, u_dut.rx_s2[line], expect_rx[ring_now][line]
                 ));
          end
        end
        expect_walk[ring_now] = 0;
      end
      if (expect_out[ring_now]) begin
        for (int line = 0; line < LINES; line++) begin
          product_checks++;
          if (longint'($signed(
                  product[line]
              )) != expect_product[ring_now][line] ||
                  overflow[line] != expect_overflow[ring_now][line]) begin
            fail($sformatf(
                 "line %0d product %0d overflow %0d, expected %0d and %0d",
                 line,
                 product[line],
                 overflow[line],
                 expect_product[ring_now][line],
                 expect_overflow[ring_now][line]
                 ));
          end
          if (product[line] != 0) nonzero_products++;
          if (overflow[line]) overflow_bits++;
        end
        expect_out[ring_now] = 0;
      end
    end
  endtask

  // Jobs, groups and tokens
  task automatic drive_cycle();
    begin
      start <= 1'b0;
      token.valid <= 1'b0;
      seed_valid <= 1'b0;
      if (cycle > TIMEOUT_CYCLES) $fatal(1, "tb_lane: watchdog at cycle %0d", cycle);

      // Seeds of other elements are ignored by the lane
      if (!(next_planned && !seeds_sent && cycle >= seeds_due) && chance(10)) begin
        seed_valid <= 1'b1;
        seed_element <= $clog2(
            ELEMENTS
        )'((LANE_ELEMENT + 1 + $urandom % (ELEMENTS - 1)) % ELEMENTS);
        for (int line = 0; line < LINES; line++) begin
          seed[line] <= $bits(bf_seed_t)'({$urandom, $urandom, $urandom});
        end
      end

      if (drop_late) begin
        next_valid <= 1'b0;
        drop_late = 0;
      end

      if (!running) begin
        if (cycle > drain_until) begin
          job_index++;
          if (job_index == JOBS) begin
            if (walk_checks == 0 || overflow_bits == 0 || nonzero_products == 0
                || clamped_low == 0 || clamped_high == 0 || min_z0_groups == 0
                || gap_groups == 0 || masked_groups == 0 || step_rises_two == 0
                || step_falls == 0 || boundary_groups == 0) begin
              fail("a required case was not reached");
            end
            $display("tb_lane: %0d walk checks, %0d product checks, %0d nonzero, %0d overflow",
                     walk_checks, product_checks, nonzero_products, overflow_bits);
            $display("tb_lane: %0d clamped low, %0d clamped high, %0d z0 = 16, %0d gapped",
                     clamped_low, clamped_high, min_z0_groups, gap_groups);
            $display("tb_lane: step changes of +2 %0d, of -1 %0d", step_rises_two, step_falls);
            $display("tb_lane: %0d groups ending just after a word change", boundary_groups);
            if (failures != 0) $fatal(1, "tb_lane: %0d failures", failures);
            $display("PASS lane");
            $finish;
          end
          new_job();
          start <= 1'b1;
          running = 1;
          groups_started = 0;
          depths_left = 0;
          current = 1;
          plan_group(0, 1);
          fill_half(int'(plan_half[0]));
          next_planned = 1;
          seeds_sent = 0;
          descriptor_on = 0;
          seeds_due = cycle + random_range(2, 20);
          descriptor_due = cycle + random_range(2, 20);
          wait_start = cycle;
        end
      end else begin
        int slot_next;
        slot_next = 1 - current;

        // Seeds and descriptor of the next group
        if (next_planned && !seeds_sent && cycle >= seeds_due) begin
          send_seeds(slot_next);
          seeds_sent = 1;
        end
        if (next_planned && !descriptor_on && cycle >= descriptor_due) begin
          if (plan_new_block[slot_next] && groups_started > 0)
            fill_half(int'(plan_half[slot_next]));
          send_descriptor(slot_next);
          descriptor_on = 1;
        end

        if (depths_left > 0) begin
          if (!(plan_gaps[current] && chance(20))) begin
            send_token(current, depth_index);
            depth_index++;
            depths_left--;
          end
        end else if (next_planned && seeds_sent && descriptor_on && ready) begin
          current = slot_next;
          depth_index = 0;
          depths_left = plan_depths[current];
          send_token(current, depth_index);
          depth_index++;
          depths_left--;
          groups_started++;
          next_planned = 0;
          if (chance(50)) next_valid <= 1'b0;
          else drop_late = 1;
          if (groups_started < job_groups) begin
            plan_group(1 - current, 0);
            next_planned = 1;
            seeds_sent = 0;
            descriptor_on = 0;
            seeds_due = cycle + (boundary_job ? random_range(2, 6) : random_range(2, 60));
            descriptor_due = cycle + (boundary_job ? random_range(24, 30) : plan_new_block[
                                      1-current] ? random_range(24, 60) : random_range(1, 60));
            wait_start = cycle;
          end
        end else if (!next_planned) begin
          running = 0;
          drain_until = cycle + 20;
        end
        if (next_planned && depths_left == 0 && cycle - wait_start > READY_TIMEOUT) begin
          $display(
              "prep %0d held %0d active %b present %b %b fetch %0d req %0d pend %b %b mul %b nv %0d",
              u_dut.u_prep.prep_q, u_dut.u_prep.seed_held_q, u_dut.u_token.bank_active_q,
              u_dut.u_words.bank_present_q[0], u_dut.u_words.bank_present_q[1],
              u_dut.u_words.prep_fetch_q, u_dut.u_words.req_valid_q, u_dut.u_weight.first_pending_q,
              u_dut.u_weight.growth_pending_q, u_dut.u_weight.mul_valid_q, next_valid);
          $display("job window %0d tb ww %0d", job.window, window_words);
          $display("ww %0d word %0d %0d bank %0d fw %0d want %0d", u_dut.window_words,
                   u_dut.u_words.bank_word_q[0], u_dut.u_words.bank_word_q[1],
                   u_dut.u_token.bank_q, u_dut.u_words.fetch_word_after, u_dut.u_words.fetch_want);
          $fatal(1, "tb_lane: lane not ready after %0d cycles", READY_TIMEOUT);
        end
      end
    end
  endtask

  // One place advances the cycle count, so every part sees the same value
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      chbuf_cycle();
      check_cycle();
      drive_cycle();
    end
  end

endmodule
