// Peak unit: argmax with the tie rule, parabolic fit and the point's record
//
// While a point streams in, its lane values are written to four lane RAMs and the argmax keeps
// the running best. We then read the four neighbours of the peak from the RAMs and hand the
// point to the fit stage, which frees the stream stage for the next point while the divider and
// the record of this one finish. The record waits in the output register until pst_wdma takes it.
module pst_peak
  import pst_pkg::NORM_LANES, pst_pkg::LANE_W, pst_pkg::LANE_FRAC, pst_pkg::NCC_W, pst_pkg::DISP_W,
      pst_pkg::DISP_FRAC, pst_pkg::POINT_W, pst_pkg::pst_job_t, pst_pkg::pst_lane_beat_t,
      pst_pkg::pst_record_t;
#(
    parameter int unsigned ARRAY_ROWS = pst_pkg::ARRAY_ROWS,
    parameter int unsigned ARRAY_COLS = pst_pkg::ARRAY_COLS
) (
    input  logic           clk,
    input  logic           rst_n,
    // Only the threshold is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pst_job_t       csr_unit_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           norm_peak_valid,
    // The grid coordinates of the descriptor do not reach the record
    /* verilator lint_off UNUSEDSIGNAL */
    input  pst_lane_beat_t norm_peak_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           peak_norm_ready,
    output logic           peak_wdma_valid,
    output pst_record_t    peak_wdma_record,
    input  logic           wdma_peak_ready,
    output logic           peak_csr_idle
);

  localparam int unsigned ROW_W = (ARRAY_ROWS > 1) ? $clog2(ARRAY_ROWS) : 1;
  localparam int unsigned COL_W = (ARRAY_COLS > 1) ? $clog2(ARRAY_COLS) : 1;
  localparam int unsigned BEATS = (ARRAY_ROWS * ARRAY_COLS + NORM_LANES - 1) / NORM_LANES;
  localparam int unsigned RAM_ADDR_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned RAM_DEPTH = 1 << RAM_ADDR_W;
  localparam int unsigned LANE_SELECT_W = $clog2(NORM_LANES);
  localparam int unsigned INDEX_W = LANE_SELECT_W + RAM_ADDR_W;
  localparam int unsigned OFFSET_W = DISP_FRAC + 1;
  localparam int unsigned NCC_SHIFT = LANE_FRAC - (NCC_W - 1);
  localparam int unsigned ROW_CENTER = ARRAY_ROWS / 2;
  localparam int unsigned COL_CENTER = ARRAY_COLS / 2;
  localparam int unsigned NEIGHBOURS = 4;
  localparam int unsigned STEP_W = $clog2(NEIGHBOURS + 1);
  localparam logic signed [NCC_W-1:0] NCC_MAX = {1'b0, {(NCC_W - 1) {1'b1}}};

  // Descriptor fields that reach the record
  typedef struct packed {
    logic [POINT_W-1:0] index;
    logic               out_of_frame;
    logic               last;
  } point_t;

  typedef enum logic [1:0] {
    STREAM_IDLE,
    STREAM_ACTIVE,
    STREAM_READ,
    STREAM_HOLD
  } stream_state_e;

  // Stream stage
  stream_state_e                     stream_state_q;
  stream_state_e                     stream_state_next;
  point_t                            stream_point_q;
  logic                              stream_ek_zero_q;
  logic          [   RAM_ADDR_W-1:0] beat_count_q;
  logic          [   RAM_ADDR_W-1:0] write_addr;
  logic          [       STEP_W-1:0] read_step_q;
  logic                              capture_q;
  logic          [LANE_SELECT_W-1:0] capture_slot_q;
  logic          [LANE_SELECT_W-1:0] capture_lane_q;
  logic signed   [       LANE_W-1:0] neighbour_q       [NEIGHBOURS];

  // Argmax
  logic                              best_done;
  logic signed   [       LANE_W-1:0] best_value;
  logic          [        ROW_W-1:0] best_row;
  logic          [        COL_W-1:0] best_col;
  logic          [      INDEX_W-1:0] best_index;
  logic                              best_es_zero;

  // Neighbour reads
  logic          [      INDEX_W-1:0] neighbour_index   [NEIGHBOURS];
  logic          [   NEIGHBOURS-1:0] neighbour_exists;
  logic                              read_valid;
  logic          [      INDEX_W-1:0] read_index;
  logic          [   NORM_LANES-1:0] ram_enable;
  logic          [   RAM_ADDR_W-1:0] ram_addr;
  logic          [       LANE_W-1:0] ram_rdata         [NORM_LANES];

  // Fit stage
  logic                              handoff;
  logic                              fit_busy_q;
  logic                              fit_finished_q;
  logic                              fit_start_q;
  logic                              fit_done;
  point_t                            fit_point_q;
  logic                              fit_zero_energy_q;
  logic          [        ROW_W-1:0] fit_row_q;
  logic          [        COL_W-1:0] fit_col_q;
  logic signed   [       LANE_W-1:0] fit_center_q;
  logic signed   [        NCC_W-1:0] fit_ncc_q;
  logic signed   [       LANE_W-1:0] fit_minus_q       [         2];
  logic signed   [       LANE_W-1:0] fit_plus_q        [         2];
  logic          [              1:0] fit_edge_q;
  logic signed   [     OFFSET_W-1:0] fit_offset        [         2];

  // Record and output
  logic                              record_load;
  logic signed   [       LANE_W-1:0] ncc_rounded;
  logic signed   [        NCC_W-1:0] ncc;
  logic signed   [       DISP_W-1:0] axial;
  logic signed   [       DISP_W-1:0] lateral;
  logic                              flagged;
  pst_record_t                       record;
  logic                              out_valid_q;
  pst_record_t                       out_record_q;
  logic                              fit_busy_next;
  logic                              out_valid_next;
  logic                              ready_q;
  logic                              idle_q;

  // Lane RAMs, written by every beat at its drain cycle
  assign write_addr = norm_peak_beat.first ? '0 : beat_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
    end else if (norm_peak_valid) begin
      beat_count_q <= write_addr + RAM_ADDR_W'(1);
    end
  end

  assign read_index = neighbour_index[read_step_q[LANE_SELECT_W-1:0]];
  assign read_valid = stream_state_q == STREAM_READ && read_step_q < STEP_W'(NEIGHBOURS)
                      && neighbour_exists[read_step_q[LANE_SELECT_W-1:0]];
  assign ram_addr = norm_peak_valid ? write_addr : read_index[LANE_SELECT_W+:RAM_ADDR_W];

  for (genvar lane = 0; lane < NORM_LANES; lane++) begin : g_ram
    assign ram_enable[lane] = norm_peak_valid
                              || (read_valid && read_index[LANE_SELECT_W-1:0] == lane);

    pst_ram_sp #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(LANE_W)
    ) u_ram (
        .clk       (clk),
        .ram_enable(ram_enable[lane]),
        .ram_write (norm_peak_valid),
        .ram_addr  (ram_addr),
        .ram_wdata (norm_peak_beat.lane[lane]),
        .ram_rdata (ram_rdata[lane])
    );
  end

  // Argmax over the stream
  pst_peak_argmax #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS)
  ) u_argmax (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .peak_argmax_valid     (norm_peak_valid),
      .peak_argmax_first     (norm_peak_beat.first),
      .peak_argmax_last      (norm_peak_beat.last),
      .peak_argmax_lane_valid(norm_peak_beat.valid),
      .peak_argmax_lane      (norm_peak_beat.lane),
      .peak_argmax_es_zero   (norm_peak_beat.es_zero),
      .argmax_peak_done      (best_done),
      .argmax_peak_value     (best_value),
      .argmax_peak_row       (best_row),
      .argmax_peak_col       (best_col),
      .argmax_peak_index     (best_index),
      .argmax_peak_es_zero   (best_es_zero)
  );

  // Neighbours in the order axial minus, axial plus, lateral minus, lateral plus
  assign neighbour_index[0]  = best_index - INDEX_W'(1);
  assign neighbour_index[1]  = best_index + INDEX_W'(1);
  assign neighbour_index[2]  = best_index - INDEX_W'(ARRAY_COLS);
  assign neighbour_index[3]  = best_index + INDEX_W'(ARRAY_COLS);
  assign neighbour_exists[0] = best_col != '0;
  assign neighbour_exists[1] = best_col != COL_W'(ARRAY_COLS - 1);
  assign neighbour_exists[2] = best_row != '0;
  assign neighbour_exists[3] = best_row != ROW_W'(ARRAY_ROWS - 1);

  // Stream stage control
  always_comb begin
    stream_state_next = stream_state_q;
    unique case (stream_state_q)
      STREAM_IDLE: begin
        if (norm_peak_valid && norm_peak_beat.first) begin
          stream_state_next = STREAM_ACTIVE;
        end
      end
      STREAM_ACTIVE: begin
        if (best_done) begin
          stream_state_next = STREAM_READ;
        end
      end
      STREAM_READ: begin
        if (read_step_q == STEP_W'(NEIGHBOURS)) begin
          stream_state_next = STREAM_HOLD;
        end
      end
      STREAM_HOLD: begin
        if (!fit_busy_q) begin
          stream_state_next = STREAM_IDLE;
        end
      end
    endcase
  end

  assign handoff = stream_state_q == STREAM_HOLD && !fit_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_state_q <= STREAM_IDLE;
      read_step_q    <= '0;
      capture_q      <= 1'b0;
    end else begin
      stream_state_q <= stream_state_next;
      capture_q      <= stream_state_q == STREAM_READ && read_step_q < STEP_W'(NEIGHBOURS);
      if (stream_state_q == STREAM_READ) begin
        read_step_q <= read_step_q + STEP_W'(1);
      end else begin
        read_step_q <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stream_state_q == STREAM_IDLE && norm_peak_valid && norm_peak_beat.first) begin
      stream_point_q <= '{
          index: norm_peak_beat.point.index,
          out_of_frame: norm_peak_beat.point.out_of_frame,
          last: norm_peak_beat.point.last
      };
      stream_ek_zero_q <= norm_peak_beat.ek_zero;
    end
  end

  // Read data arrives a cycle after its read, on the lane of that read
  always_ff @(posedge clk) begin
    if (stream_state_q == STREAM_READ) begin
      capture_slot_q <= read_step_q[LANE_SELECT_W-1:0];
      capture_lane_q <= read_index[LANE_SELECT_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (capture_q) begin
      neighbour_q[capture_slot_q] <= $signed(ram_rdata[capture_lane_q]);
    end
  end

  // Peak NCC rounded and saturated at the hand-off, so that the record's valid bit waits on the
  // threshold compare alone
  assign ncc_rounded = (best_value + $signed(LANE_W'(1 << (NCC_SHIFT - 1)))) >>> NCC_SHIFT;
  assign ncc = (ncc_rounded > LANE_W'(NCC_MAX)) ? NCC_MAX : NCC_W'(ncc_rounded);

  // Fit stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_busy_q     <= 1'b0;
      fit_finished_q <= 1'b0;
      fit_start_q    <= 1'b0;
    end else begin
      fit_start_q <= handoff;
      fit_busy_q  <= fit_busy_next;
      if (fit_done) begin
        fit_finished_q <= 1'b1;
      end else if (record_load) begin
        fit_finished_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (handoff) begin
      fit_point_q <= stream_point_q;
      fit_zero_energy_q <= stream_ek_zero_q || best_es_zero;
      fit_row_q <= best_row;
      fit_col_q <= best_col;
      fit_center_q <= best_value;
      fit_ncc_q <= ncc;
      fit_minus_q[0] <= neighbour_q[0];
      fit_plus_q[0] <= neighbour_q[1];
      fit_minus_q[1] <= neighbour_q[2];
      fit_plus_q[1] <= neighbour_q[3];
      fit_edge_q <= {
        !neighbour_exists[2] || !neighbour_exists[3], !neighbour_exists[0] || !neighbour_exists[1]
      };
    end
  end

  pst_peak_fit u_fit (
      .clk            (clk),
      .rst_n          (rst_n),
      .peak_fit_start (fit_start_q),
      .peak_fit_center(fit_center_q),
      .peak_fit_minus (fit_minus_q),
      .peak_fit_plus  (fit_plus_q),
      .peak_fit_edge  (fit_edge_q),
      .fit_peak_done  (fit_done),
      .fit_peak_offset(fit_offset)
  );

  // Record
  assign axial = ((DISP_W'(fit_col_q) - DISP_W'(COL_CENTER)) << DISP_FRAC) + DISP_W'(fit_offset[0]);
  assign lateral = ((DISP_W'(fit_row_q) - DISP_W'(ROW_CENTER)) << DISP_FRAC)
                   + DISP_W'(fit_offset[1]);
  assign flagged = fit_edge_q[0] || fit_edge_q[1] || fit_zero_energy_q || fit_point_q.out_of_frame;

  always_comb begin
    record                   = '0;
    record.index             = fit_point_q.index;
    record.last              = fit_point_q.last;
    record.data.out_of_frame = fit_point_q.out_of_frame;
    record.data.zero_energy  = fit_zero_energy_q;
    record.data.lateral_edge = fit_edge_q[1];
    record.data.axial_edge   = fit_edge_q[0];
    record.data.valid        = !flagged && fit_ncc_q >= $signed(csr_unit_job.threshold);
    record.data.ncc          = fit_ncc_q;
    record.data.lateral      = lateral;
    record.data.axial        = axial;
  end

  // Output register, held until pst_wdma takes it
  assign record_load = fit_finished_q && (!out_valid_q || wdma_peak_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (record_load) begin
      out_valid_q <= 1'b1;
    end else if (wdma_peak_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (record_load) begin
      out_record_q <= record;
    end
  end

  // Ready and idle from the next state, so neither lags the point
  assign fit_busy_next  = handoff || (fit_busy_q && !record_load);
  assign out_valid_next = record_load || (out_valid_q && !wdma_peak_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      idle_q  <= 1'b1;
    end else begin
      ready_q <= stream_state_next == STREAM_IDLE;
      idle_q  <= stream_state_next == STREAM_IDLE && !fit_busy_next && !out_valid_next;
    end
  end

  assign peak_norm_ready  = ready_q;
  assign peak_wdma_valid  = out_valid_q;
  assign peak_wdma_record = out_record_q;
  assign peak_csr_idle    = idle_q;

endmodule
