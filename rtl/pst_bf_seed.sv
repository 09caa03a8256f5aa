// Seed unit: receive-distance seeds and transmit setup for the next group
//
// A group command first forms the group's depths, line positions and trig values, then streams
// the elements one per cycle, in RAM-interleaved order, through the offset, square and radicand
// stages into eight root pipelines (four lines at two depths). The seeds of an element leave as
// soon as its roots are out. The transmit accumulators and the segment reciprocals are built on
// the side and leave as one setup pulse, normally long before the last seed.
module pst_bf_seed #(
    parameter  int unsigned ELEMENTS     = pst_bf_pkg::ELEMENTS,
    parameter  int unsigned BAND_SAMPLES = pst_bf_pkg::BAND_SAMPLES,
    localparam int unsigned ELEMENT_W    = (ELEMENTS > 1) ? $clog2(ELEMENTS) : 1
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    // Only the geometry and the angle table are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  pst_bf_pkg::bf_job_t                                 csr_unit_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                csr_unit_start,
    input  logic                                                seq_seed_group_valid,
    output logic                                                seed_seq_group_ready,
    input  pst_bf_pkg::bf_group_t                               seq_seed_group,
    output logic                                                seed_seq_idle,
    output logic                                                seed_lane_seed_valid,
    output logic                  [              ELEMENT_W-1:0] seed_lane_seed_element,
    output pst_bf_pkg::bf_seed_t  [pst_bf_pkg::GROUP_LINES-1:0] seed_lane_seed,
    output logic                                                seed_seq_setup_valid,
    output pst_bf_pkg::bf_setup_t                               seed_seq_setup
);

  import pst_bf_pkg::*;

  // Element order
  localparam int unsigned RAMS = (ELEMENTS / LANES_PER_RAM > 1) ? ELEMENTS / LANES_PER_RAM : 1;
  localparam int unsigned RAM_LANES = ELEMENTS / RAMS;
  localparam int unsigned RAM_INDEX_W = (RAMS > 1) ? $clog2(RAMS) : 1;
  localparam int unsigned LANE_INDEX_W = (RAM_LANES > 1) ? $clog2(RAM_LANES) : 1;

  // Positions: depths and lines in Q6, lateral offsets in Q7
  localparam int unsigned SAMPLE_INDEX_W = $clog2(MAX_SAMPLES) + 1;
  localparam int unsigned DEPTH_POS_W = Z0_W + 1;
  localparam int unsigned LINE_POS_W = X0_W + 1;
  localparam int unsigned LINE_PRODUCT_W = LINES_W + LINE_PITCH_W;
  localparam int unsigned LINE_STEP_W = LINE_PITCH_W + 2;
  localparam int unsigned OFFSET_W = APERTURE_W - FNUM_W;
  localparam int unsigned DEPTHS = 2;
  localparam int unsigned DEPTH_SQUARE_W = 2 * (DEPTH_POS_W + 1);
  localparam int unsigned OFFSET_SQUARE_W = 2 * OFFSET_W;
  localparam int unsigned ROOT_W = (RADICAND_W + 1) / 2;
  localparam int unsigned REMAINDER_W = ROOT_W + 1;

  // Transmit terms, split for the multipliers
  localparam int unsigned CHUNKS = 3;
  localparam int unsigned CHUNK_W = (DEPTH_POS_W + CHUNKS - 1) / CHUNKS;
  localparam int unsigned LINE_TOP_W = LINE_POS_W - (CHUNKS - 1) * CHUNK_W;
  localparam int unsigned CHUNK_PRODUCT_W = CHUNK_W + 1 + TRIG_W;

  // Segment reciprocals
  localparam int unsigned SEGMENTS = BAND_SAMPLES / SEGMENT_SAMPLES;
  localparam int unsigned SEGMENT_W = (SEGMENTS > 1) ? $clog2(SEGMENTS) : 1;
  localparam int unsigned SEGMENT_DEPTH_SHIFT = $clog2(SEGMENT_SAMPLES) + 5;

  // Element stream stages, counted from the element counter
  localparam int unsigned OFFSET_LATENCY = 2;
  localparam int unsigned SQUARE_LATENCY = 2;
  localparam int unsigned RADICAND_STAGE = OFFSET_LATENCY + SQUARE_LATENCY + 1;
  localparam int unsigned ROOT_STAGE = RADICAND_STAGE + ROOT_W;
  localparam int unsigned APERTURE_STAGE = ROOT_STAGE - OFFSET_LATENCY - 1;

  localparam int unsigned GROUP_STAGES = 7;
  localparam int unsigned SEED_COUNT_W = $clog2(ELEMENTS + 1);

  // Command and control
  logic job_clear;
  logic group_take;
  logic group_ready_q;
  logic idle_q;
  logic seeds_pending_q;
  logic seeds_pending_next;
  logic setup_pending_q;
  logic setup_pending_next;
  logic setup_fire;
  logic setup_valid_q;
  logic transmit_ready_q;
  logic recip_ready_q;
  logic [GROUP_STAGES-1:0] group_stage_q;
  // Masked lines get seeds like the others, so the mask is not read
  /* verilator lint_off UNUSEDSIGNAL */
  bf_group_t group_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Group constants
  bf_angle_t angle_g1;
  logic [SAMPLE_INDEX_W-1:0] band_first_sample;
  logic [DEPTHS-1:0][DEPTH_POS_W-1:0] depth_pos_g1;
  logic [LINE_PRODUCT_W-1:0] line_base_g1;
  logic [GROUP_LINES-1:0][LINE_STEP_W-1:0] line_step_g1;
  logic signed [GROUP_LINES-1:0][LINE_POS_W-1:0] line_pos_g2;
  logic [DEPTHS-1:0] depth_square_valid_unused;
  logic [DEPTHS-1:0][DEPTH_SQUARE_W-1:0] depth_square;

  // Transmit accumulators
  logic signed [CHUNKS-1:0][CHUNK_PRODUCT_W-1:0] depth_cos_part_g2;
  logic signed [TX_ACC_W-1:0] transmit_time;
  logic signed [TX_ACC_W-1:0] depth_cos_low_g3;
  logic signed [TX_ACC_W-1:0] transmit_high_g3;
  logic signed [GROUP_LINES-1:0][CHUNKS-1:0][CHUNK_PRODUCT_W-1:0] line_sin_part_g3;
  logic signed [TX_ACC_W-1:0] transmit_base_g4;
  logic signed [GROUP_LINES-1:0][TX_ACC_W-1:0] line_sin_low_g4;
  logic signed [GROUP_LINES-1:0][TX_ACC_W-1:0] line_sin_high_g4;
  logic signed [GROUP_LINES-1:0][TX_ACC_W-1:0] line_sin_g5;
  logic signed [GROUP_LINES-1:0][TX_ACC_W-1:0] tx_acc_g6;
  logic signed [TX_ACC_W-1:0] tx_step_g6;

  // Reciprocals
  logic feed_active_q;
  logic [SEGMENT_W-1:0] feed_segment_q;
  logic divider_valid_q;
  logic [DEPTH_POS_W-1:0] divider_divisor_q;
  logic [SEGMENT_W-1:0] divider_segment_q;
  logic recip_valid;
  logic [SEGMENT_W-1:0] recip_segment;
  logic [RECIP_W-1:0] recip_quotient;
  logic [SEGMENTS-1:0][RECIP_W-1:0] recip_q;

  // Element stream
  logic stream_start;
  logic stream_active_q;
  logic [RAM_INDEX_W-1:0] stream_ram_q;
  logic [LANE_INDEX_W-1:0] stream_lane_q;
  logic [ROOT_STAGE:0] stream_valid;
  logic [ROOT_STAGE:0][ELEMENT_W-1:0] stream_element;
  logic offset_valid;
  logic [GROUP_LINES-1:0][OFFSET_W-1:0] offset;
  logic [GROUP_LINES-1:0] offset_square_valid_unused;
  logic [GROUP_LINES-1:0][OFFSET_SQUARE_W-1:0] offset_square;
  logic [GROUP_LINES-1:0][DEPTHS-1:0][RADICAND_W-1:0] radicand_s5;
  logic [GROUP_LINES-1:0][DEPTHS-1:0] root_valid_unused;
  logic [GROUP_LINES-1:0][DEPTHS-1:0][ROOT_W-1:0] root;
  logic [GROUP_LINES-1:0][DEPTHS-1:0][REMAINDER_W-1:0] remainder;
  logic aperture_offset_valid;
  logic [FNUM_W-1:0] fnum_g1;
  logic [GROUP_LINES-1:0][APERTURE_W-1:0] aperture_s25;
  logic [GROUP_LINES-1:0][OFFSET_W-1:0] aperture_offset;

  // Seed output
  logic seed_valid_q;
  logic [ELEMENT_W-1:0] seed_element_q;
  bf_seed_t [GROUP_LINES-1:0] seed_q;
  logic [SEED_COUNT_W-1:0] seed_count_q;
  logic seed_last;

  // Chunks as signed multiplicands, the top one of a line position carrying its sign
  function automatic logic signed [CHUNK_W:0] depth_chunk(input logic [DEPTH_POS_W-1:0] depth,
                                                          input int unsigned chunk);
    logic [CHUNKS*CHUNK_W-1:0] padded;
    padded = (CHUNKS * CHUNK_W)'(depth);
    return {1'b0, padded[chunk*CHUNK_W+:CHUNK_W]};
  endfunction

  function automatic logic signed [CHUNK_W:0] line_chunk(input logic [LINE_POS_W-1:0] position,
                                                         input int unsigned chunk);
    if (chunk == CHUNKS - 1) begin
      return (CHUNK_W + 1)'($signed(position[LINE_POS_W-1-:LINE_TOP_W]));
    end
    return {1'b0, position[chunk*CHUNK_W+:CHUNK_W]};
  endfunction

  // Sum of chunk products first to last, each at its weight
  function automatic logic signed [TX_ACC_W-1:0] chunk_sum(
      input logic [CHUNKS-1:0][CHUNK_PRODUCT_W-1:0] parts, input int unsigned first,
      input int unsigned last);
    logic signed [TX_ACC_W-1:0] sum;
    sum = '0;
    for (int unsigned chunk = first; chunk <= last; chunk++) begin
      sum = sum + (TX_ACC_W'($signed(parts[chunk])) <<< (chunk * CHUNK_W));
    end
    return sum;
  endfunction

  assign job_clear = csr_unit_start;
  assign band_first_sample = SAMPLE_INDEX_W'(group_q.band) * SAMPLE_INDEX_W'(BAND_SAMPLES);
  assign group_take = seq_seed_group_valid && group_ready_q;
  assign transmit_time = TX_ACC_W'(angle_g1.time_offset) <<< TX_ACC_FRAC;

  // Group command
  always_ff @(posedge clk) begin
    if (group_take) begin
      group_q <= seq_seed_group;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_stage_q <= '0;
    end else if (job_clear) begin
      group_stage_q <= '0;
    end else begin
      group_stage_q <= {group_stage_q[GROUP_STAGES-2:0], group_take};
    end
  end

  // Depths of k0 and k0 + 1, line products, angle
  always_ff @(posedge clk) begin
    if (group_stage_q[0]) begin
      angle_g1 <= csr_unit_job.angle_table[group_q.angle];
      fnum_g1  <= csr_unit_job.geometry.fnum;
      for (int depth = 0; depth < DEPTHS; depth++) begin
        depth_pos_g1[depth] <= DEPTH_POS_W'(csr_unit_job.geometry.z0)
            + (DEPTH_POS_W'(band_first_sample + SAMPLE_INDEX_W'(depth)) << 5);
      end
      line_base_g1 <= group_q.first_line * csr_unit_job.geometry.line_pitch;
      for (int line = 0; line < GROUP_LINES; line++) begin
        line_step_g1[line] <= LINE_STEP_W'(line) * LINE_STEP_W'(csr_unit_job.geometry.line_pitch);
      end
    end
  end

  // Line positions and the depth cosine products
  always_ff @(posedge clk) begin
    if (group_stage_q[1]) begin
      for (int line = 0; line < GROUP_LINES; line++) begin
        line_pos_g2[line] <= LINE_POS_W'(csr_unit_job.geometry.x0) + LINE_POS_W'(line_base_g1)
            + LINE_POS_W'(line_step_g1[line]);
      end
      for (int chunk = 0; chunk < CHUNKS; chunk++) begin
        depth_cos_part_g2[chunk] <= depth_chunk(depth_pos_g1[0], chunk) * angle_g1.cos;
      end
    end
  end

  for (genvar depth = 0; depth < DEPTHS; depth++) begin : g_depth_square
    pst_bf_seed_square #(
        .WIDTH(DEPTH_POS_W + 1)
    ) u_square (
        .clk               (clk),
        .rst_n             (rst_n),
        .square_clear      (job_clear),
        .seed_square_valid (group_stage_q[1]),
        .seed_square_value ({depth_pos_g1[depth], 1'b0}),
        .square_seed_valid (depth_square_valid_unused[depth]),
        .square_seed_square(depth_square[depth])
    );
  end

  // Line sine products, depth cosine in two sums
  always_ff @(posedge clk) begin
    if (group_stage_q[2]) begin
      depth_cos_low_g3 <= chunk_sum(depth_cos_part_g2, 0, 1);
      transmit_high_g3 <= transmit_time + chunk_sum(depth_cos_part_g2, 2, 2);
      for (int line = 0; line < GROUP_LINES; line++) begin
        for (int chunk = 0; chunk < CHUNKS; chunk++) begin
          line_sin_part_g3[line][chunk] <= line_chunk(line_pos_g2[line], chunk) * angle_g1.sin;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (group_stage_q[3]) begin
      transmit_base_g4 <= depth_cos_low_g3 + transmit_high_g3;
      for (int line = 0; line < GROUP_LINES; line++) begin
        line_sin_low_g4[line]  <= chunk_sum(line_sin_part_g3[line], 0, 1);
        line_sin_high_g4[line] <= chunk_sum(line_sin_part_g3[line], 2, 2);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (group_stage_q[4]) begin
      for (int line = 0; line < GROUP_LINES; line++) begin
        line_sin_g5[line] <= $signed(line_sin_low_g4[line]) + $signed(line_sin_high_g4[line]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (group_stage_q[5]) begin
      for (int line = 0; line < GROUP_LINES; line++) begin
        tx_acc_g6[line] <= transmit_base_g4 + $signed(line_sin_g5[line]);
      end
      tx_step_g6 <= TX_ACC_W'(angle_g1.cos) <<< 5;
    end
  end

  // Segment divisors ZS = ZK(k0) + 512 j, one per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_active_q   <= 1'b0;
      feed_segment_q  <= '0;
      divider_valid_q <= 1'b0;
    end else if (job_clear) begin
      feed_active_q   <= 1'b0;
      feed_segment_q  <= '0;
      divider_valid_q <= 1'b0;
    end else begin
      divider_valid_q <= feed_active_q;
      if (group_stage_q[1]) begin
        feed_active_q  <= 1'b1;
        feed_segment_q <= '0;
      end else if (feed_active_q) begin
        feed_active_q  <= feed_segment_q != SEGMENT_W'(SEGMENTS - 1);
        feed_segment_q <= feed_segment_q + SEGMENT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (feed_active_q) begin
      divider_divisor_q <= depth_pos_g1[0] + (DEPTH_POS_W'(feed_segment_q) << SEGMENT_DEPTH_SHIFT);
      divider_segment_q <= feed_segment_q;
    end
  end

  pst_bf_seed_recip #(
      .DIVISOR_W (DEPTH_POS_W),
      .QUOTIENT_W(RECIP_W),
      .TAG_W     (SEGMENT_W)
  ) u_recip (
      .clk                (clk),
      .rst_n              (rst_n),
      .recip_clear        (job_clear),
      .seed_recip_valid   (divider_valid_q),
      .seed_recip_divisor (divider_divisor_q),
      .seed_recip_tag     (divider_segment_q),
      .recip_seed_valid   (recip_valid),
      .recip_seed_tag     (recip_segment),
      .recip_seed_quotient(recip_quotient)
  );

  always_ff @(posedge clk) begin
    for (int segment = 0; segment < SEGMENTS; segment++) begin
      if (recip_valid && recip_segment == SEGMENT_W'(segment)) begin
        recip_q[segment] <= recip_quotient;
      end
    end
  end

  // Setup pulse, once both halves are in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transmit_ready_q <= 1'b0;
      recip_ready_q    <= 1'b0;
    end else if (job_clear || group_take) begin
      transmit_ready_q <= 1'b0;
      recip_ready_q    <= 1'b0;
    end else begin
      if (group_stage_q[6]) begin
        transmit_ready_q <= 1'b1;
      end
      if (recip_valid && recip_segment == SEGMENT_W'(SEGMENTS - 1)) begin
        recip_ready_q <= 1'b1;
      end
    end
  end

  assign setup_fire = setup_pending_q && transmit_ready_q && recip_ready_q && !setup_valid_q;

  always_comb begin
    seed_seq_setup = '0;
    seed_seq_setup.tx_acc = tx_acc_g6;
    seed_seq_setup.tx_step = tx_step_g6;
    for (int segment = 0; segment < SEGMENTS; segment++) begin
      seed_seq_setup.recip[segment] = recip_q[segment];
    end
  end

  assign seed_seq_setup_valid = setup_valid_q;

  // Element counter: transfer t carries element LANES_PER_RAM (t mod RAMS) + t / RAMS
  assign stream_start = group_stage_q[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_active_q <= 1'b0;
      stream_ram_q    <= '0;
      stream_lane_q   <= '0;
    end else if (job_clear) begin
      stream_active_q <= 1'b0;
      stream_ram_q    <= '0;
      stream_lane_q   <= '0;
    end else if (stream_start) begin
      stream_active_q <= 1'b1;
      stream_ram_q    <= '0;
      stream_lane_q   <= '0;
    end else if (stream_active_q) begin
      if (stream_ram_q == RAM_INDEX_W'(RAMS - 1)) begin
        stream_ram_q  <= '0;
        stream_lane_q <= stream_lane_q + LANE_INDEX_W'(1);
        if (stream_lane_q == LANE_INDEX_W'(RAM_LANES - 1)) begin
          stream_active_q <= 1'b0;
        end
      end else begin
        stream_ram_q <= stream_ram_q + RAM_INDEX_W'(1);
      end
    end
  end

  assign stream_valid[0] = stream_active_q;
  assign stream_element[0] = ELEMENT_W'(ELEMENT_W'(stream_ram_q) * ELEMENT_W'(LANES_PER_RAM))
      + ELEMENT_W'(stream_lane_q);

  for (genvar stage = 1; stage <= ROOT_STAGE; stage++) begin : g_stream
    logic                 valid_q;
    logic [ELEMENT_W-1:0] element_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
      end else if (job_clear) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= stream_valid[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      if (stream_valid[stage-1]) begin
        element_q <= stream_element[stage-1];
      end
    end

    assign stream_valid[stage]   = valid_q;
    assign stream_element[stage] = element_q;
  end

  // Offsets and their squares
  pst_bf_seed_offset #(
      .ELEMENTS  (ELEMENTS),
      .LINE_POS_W(LINE_POS_W),
      .OFFSET_W  (OFFSET_W)
  ) u_offset (
      .clk                 (clk),
      .rst_n               (rst_n),
      .offset_clear        (job_clear),
      .job_elem_pitch      (csr_unit_job.geometry.elem_pitch),
      .seed_offset_line_pos(line_pos_g2),
      .seed_offset_valid   (stream_valid[0]),
      .seed_offset_element (stream_element[0]),
      .offset_seed_valid   (offset_valid),
      .offset_seed_offset  (offset)
  );

  for (genvar line = 0; line < GROUP_LINES; line++) begin : g_offset_square
    pst_bf_seed_square #(
        .WIDTH(OFFSET_W)
    ) u_square (
        .clk               (clk),
        .rst_n             (rst_n),
        .square_clear      (job_clear),
        .seed_square_valid (offset_valid),
        .seed_square_value (offset[line]),
        .square_seed_valid (offset_square_valid_unused[line]),
        .square_seed_square(offset_square[line])
    );
  end

  // Radicands RT = (2 ZK)^2 + DX^2 at both depths
  always_ff @(posedge clk) begin
    if (stream_valid[RADICAND_STAGE-1]) begin
      for (int line = 0; line < GROUP_LINES; line++) begin
        for (int depth = 0; depth < DEPTHS; depth++) begin
          radicand_s5[line][depth] <= RADICAND_W'(depth_square[depth])
              + RADICAND_W'(offset_square[line]);
        end
      end
    end
  end

  for (genvar line = 0; line < GROUP_LINES; line++) begin : g_line
    for (genvar depth = 0; depth < DEPTHS; depth++) begin : g_depth
      pst_bf_seed_root #(
          .RADICAND_W(RADICAND_W)
      ) u_root (
          .clk                (clk),
          .rst_n              (rst_n),
          .root_clear         (job_clear),
          .seed_root_valid    (stream_valid[RADICAND_STAGE]),
          .seed_root_radicand (radicand_s5[line][depth]),
          .root_seed_valid    (root_valid_unused[line][depth]),
          .root_seed_root     (root[line][depth]),
          .root_seed_remainder(remainder[line][depth])
      );
    end
  end

  // Offsets again for the aperture, so they need not ride along the roots
  pst_bf_seed_offset #(
      .ELEMENTS  (ELEMENTS),
      .LINE_POS_W(LINE_POS_W),
      .OFFSET_W  (OFFSET_W)
  ) u_aperture_offset (
      .clk                 (clk),
      .rst_n               (rst_n),
      .offset_clear        (job_clear),
      .job_elem_pitch      (csr_unit_job.geometry.elem_pitch),
      .seed_offset_line_pos(line_pos_g2),
      .seed_offset_valid   (stream_valid[APERTURE_STAGE]),
      .seed_offset_element (stream_element[APERTURE_STAGE]),
      .offset_seed_valid   (aperture_offset_valid),
      .offset_seed_offset  (aperture_offset)
  );

  // Aperture F5 |DX|, one stage ahead of the seeds
  always_ff @(posedge clk) begin
    if (aperture_offset_valid) begin
      for (int line = 0; line < GROUP_LINES; line++) begin
        aperture_s25[line] <= fnum_g1 * aperture_offset[line];
      end
    end
  end

  // Seeds: RX = (q + 1) >> 1 at both depths, residual against 2 RX - 1 at k0 + 1
  always_ff @(posedge clk) begin
    if (stream_valid[ROOT_STAGE]) begin
      seed_element_q <= stream_element[ROOT_STAGE];
    end
  end

  for (genvar line = 0; line < GROUP_LINES; line++) begin : g_seed
    logic [ROOT_W:0] first_rx;
    logic [ROOT_W:0] second_rx;
    logic [ROOT_W-1:0] second_root;
    logic [RESIDUAL_W-1:0] second_remainder;

    assign first_rx = ((ROOT_W + 1)'(root[line][0]) + (ROOT_W + 1)'(1)) >> 1;
    assign second_rx = ((ROOT_W + 1)'(root[line][1]) + (ROOT_W + 1)'(1)) >> 1;
    assign second_root = root[line][1];
    assign second_remainder = RESIDUAL_W'(remainder[line][1]);

    bf_seed_t seed_line_q;

    // An even root is one above 2 RX - 1, so its remainder grows by 2q - 1
    always_ff @(posedge clk) begin
      if (stream_valid[ROOT_STAGE]) begin
        seed_line_q.rx <= RX_W'(second_rx);
        seed_line_q.residual <= second_root[0] ? second_remainder
            : second_remainder + (RESIDUAL_W'(second_root) << 1) - RESIDUAL_W'(1);
        seed_line_q.step <= STEP_W'(second_rx - first_rx);
        seed_line_q.aperture <= aperture_s25[line];
      end
    end

    assign seed_q[line] = seed_line_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_valid_q <= 1'b0;
      seed_count_q <= '0;
    end else if (job_clear || group_take) begin
      seed_valid_q <= 1'b0;
      seed_count_q <= '0;
    end else begin
      seed_valid_q <= stream_valid[ROOT_STAGE];
      if (seed_valid_q) begin
        seed_count_q <= seed_count_q + SEED_COUNT_W'(1);
      end
    end
  end

  assign seed_last = seed_valid_q && seed_count_q == SEED_COUNT_W'(ELEMENTS - 1);

  assign seed_lane_seed_valid = seed_valid_q;
  assign seed_lane_seed_element = seed_element_q;
  assign seed_lane_seed = seed_q;

  // Group bookkeeping: ready again once the seeds and the setup have all left
  assign seeds_pending_next = group_take || (seeds_pending_q && !seed_last);
  assign setup_pending_next = group_take || (setup_pending_q && !setup_valid_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seeds_pending_q <= 1'b0;
      setup_pending_q <= 1'b0;
      setup_valid_q   <= 1'b0;
      group_ready_q   <= 1'b0;
      idle_q          <= 1'b0;
    end else if (job_clear) begin
      seeds_pending_q <= 1'b0;
      setup_pending_q <= 1'b0;
      setup_valid_q   <= 1'b0;
      group_ready_q   <= 1'b1;
      idle_q          <= 1'b1;
    end else begin
      seeds_pending_q <= seeds_pending_next;
      setup_pending_q <= setup_pending_next;
      setup_valid_q   <= setup_fire;
      group_ready_q   <= !seeds_pending_next && !setup_pending_next;
      idle_q          <= !seeds_pending_next && !setup_pending_next;
    end
  end

  assign seed_seq_group_ready = group_ready_q;
  assign seed_seq_idle = idle_q;

endmodule
